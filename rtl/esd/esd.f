rtl/esd/stn_esd.sv
