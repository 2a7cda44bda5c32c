rtl/age/hd_age.sv
