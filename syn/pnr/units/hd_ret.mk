# =============================================================================
# hd_ret.mk: layout of the retained store and its memory port
# =============================================================================
PNR_UNITS += hd_ret hd_ret_mem

PNR_MODULES.hd_ret     := hd_ret
PNR_MODULES.hd_ret_mem := hd_ret_mem

# The store is laid out whole at the block's sizes, which only ret_block and
# ret_exhaust use. The shell ties the request ports of the engines that
# ret_exhaust leaves out.
PNR_TESTS.hd_ret     := ret_block ret_exhaust
PNR_TESTS.hd_ret_mem := $(UNIT_TESTS.ret)

PNR_SHELL.hd_ret     := dv/pnr/hd_ret.sv
PNR_SHELL.hd_ret_mem := dv/pnr/hd_ret_mem.sv
