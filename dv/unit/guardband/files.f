rtl/lat_guardband.sv
