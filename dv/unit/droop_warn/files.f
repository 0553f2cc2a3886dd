rtl/lat_droop_warn.sv
