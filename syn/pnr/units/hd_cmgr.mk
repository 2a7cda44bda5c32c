# =============================================================================
# hd_cmgr.mk: layout of the context manager, whole at full size
# =============================================================================
PNR_UNITS += hd_cmgr

PNR_MODULES.hd_cmgr := hd_cmgr

PNR_TESTS.hd_cmgr := $(filter cmgr_%,$(TESTS))

PNR_SHELL.hd_cmgr := dv/pnr/hd_cmgr.sv
