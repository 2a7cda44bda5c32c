rtl/mem/hd_mem_pkg.sv
rtl/mem/hd_mem_arb.sv
rtl/mem/hd_mem_pick_tree.sv
rtl/mem/hd_mem_pick.sv
rtl/mem/hd_mem_line_ram.sv
rtl/mem/hd_mem_poison.sv
rtl/mem/hd_mem_wq.sv
rtl/mem/hd_mem_wrsp.sv
rtl/mem/hd_mem_rcmp.sv
rtl/mem/hd_mem_rd.sv
rtl/mem/hd_mem_order.sv
rtl/mem/hd_mem_port.sv
rtl/mem/hd_mem.sv
