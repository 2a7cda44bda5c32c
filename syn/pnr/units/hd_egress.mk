# =============================================================================
# hd_egress.mk: layout of the egress unit, whole
# =============================================================================
PNR_UNITS += hd_egress

PNR_MODULES.hd_egress := hd_egress

PNR_TESTS.hd_egress := $(UNIT_TESTS.egress)

PNR_SHELL.hd_egress := dv/pnr/hd_egress.sv
