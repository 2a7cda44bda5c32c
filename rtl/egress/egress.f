rtl/egress/hd_egress_strip.sv
rtl/egress/hd_egress.sv
