rtl/age/hd_age_reach.sv
rtl/age/hd_age_sweep.sv
rtl/age/hd_age_walk.sv
rtl/age/hd_age_lines.sv
rtl/age/hd_age_span.sv
rtl/age/hd_age_wheel.sv
rtl/age/hd_age_visit.sv
rtl/age/hd_age_release.sv
rtl/age/hd_age_mem.sv
rtl/age/hd_age.sv
