rtl/host/hd_host_chk.sv
