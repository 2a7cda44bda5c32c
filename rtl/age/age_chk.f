rtl/age/hd_age_chk.sv
rtl/age/hd_age_wheel_chk.sv
rtl/age/hd_age_walk_chk.sv
rtl/age/hd_age_lines_chk.sv
rtl/age/hd_age_visit_chk.sv
