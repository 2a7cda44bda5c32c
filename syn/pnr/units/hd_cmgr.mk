# =============================================================================
# hd_cmgr.mk: layout of the context manager, whole at 20 engines of two cells
# =============================================================================
PNR_UNITS += hd_cmgr

PNR_MODULES.hd_cmgr := hd_cmgr

# The placement choice keeps all 20 engines, and the directory, keys and page
# counts shrink to 40 cells, which the layout's run time allows
PNR_PARAMS.hd_cmgr := ENGINE_COUNT=20 CELL_COUNT=2

PNR_TESTS.hd_cmgr := $(filter cmgr_small_%,$(TESTS))

PNR_SHELL.hd_cmgr := dv/pnr/hd_cmgr.sv
