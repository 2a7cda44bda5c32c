rtl/pbuf/hd_pbuf_chk.sv
