# =============================================================================
# hd_bind.mk: layout of the binder unit, whole
# =============================================================================
PNR_UNITS += hd_bind

PNR_MODULES.hd_bind := hd_bind

PNR_TESTS.hd_bind := $(UNIT_TESTS.bind)

PNR_SHELL.hd_bind := dv/pnr/hd_bind.sv
