rtl/bind/hd_bind_chk.sv
