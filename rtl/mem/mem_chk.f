rtl/mem/hd_mem_chk.sv
