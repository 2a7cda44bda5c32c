rtl/egress/hd_egress.sv
