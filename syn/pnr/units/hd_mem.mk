# =============================================================================
# hd_mem.mk: layout of the memory master, whole at full size
# =============================================================================
PNR_UNITS += hd_mem

PNR_MODULES.hd_mem := hd_mem

PNR_TESTS.hd_mem := $(filter-out mem_pick,$(filter mem_%,$(TESTS)))

PNR_SHELL.hd_mem := dv/pnr/hd_mem.sv
