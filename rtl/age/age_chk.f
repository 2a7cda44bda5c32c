rtl/age/hd_age_chk.sv
