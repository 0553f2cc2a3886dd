rtl/lat_droop_fe.sv
rtl/lat_droop_seq.sv
rtl/lat_cur_therm.sv
