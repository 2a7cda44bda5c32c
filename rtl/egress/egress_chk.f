rtl/egress/hd_egress_chk.sv
rtl/egress/hd_egress_strip_chk.sv
