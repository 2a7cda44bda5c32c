rtl/egress/hd_egress_chk.sv
