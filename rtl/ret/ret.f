rtl/ret/hd_ret_pkg.sv
rtl/ret/hd_ret_alloc.sv
rtl/ret/hd_ret_align.sv
rtl/ret/hd_ret_write.sv
rtl/ret/hd_ret_read.sv
rtl/ret/hd_ret_mem.sv
rtl/ret/hd_ret_pick.sv
rtl/ret/hd_ret_pool.sv
rtl/ret/hd_ret_readers.sv
rtl/ret/hd_ret.sv
