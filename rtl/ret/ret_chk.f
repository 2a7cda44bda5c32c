rtl/ret/hd_ret_chk.sv
rtl/ret/hd_ret_room_chk.sv
rtl/ret/hd_ret_alloc_chk.sv
rtl/ret/hd_ret_mem_chk.sv
