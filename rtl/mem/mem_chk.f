rtl/mem/hd_mem_chk.sv
rtl/mem/hd_mem_pick_chk.sv
rtl/mem/hd_mem_fresh_chk.sv
rtl/mem/hd_mem_order_chk.sv
