rtl/age/hd_age_chk.sv
rtl/age/hd_age_wheel_chk.sv
