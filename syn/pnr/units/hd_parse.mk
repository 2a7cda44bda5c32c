# =============================================================================
# hd_parse.mk: layout of the parser unit, whole
# =============================================================================
PNR_UNITS += hd_parse

PNR_MODULES.hd_parse := hd_parse

PNR_TESTS.hd_parse := $(UNIT_TESTS.parse)

PNR_SHELL.hd_parse := dv/pnr/hd_parse.sv
