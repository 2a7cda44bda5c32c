rtl/pbuf/hd_pbuf_pkg.sv
rtl/pbuf/hd_pbuf_wq.sv
rtl/pbuf/hd_pbuf_rd.sv
rtl/pbuf/hd_pbuf_alloc.sv
rtl/pbuf/hd_pbuf_desc.sv
rtl/pbuf/hd_pbuf.sv
