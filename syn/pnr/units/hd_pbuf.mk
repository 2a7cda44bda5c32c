# =============================================================================
# hd_pbuf.mk: layout of the frame store unit, whole
# =============================================================================
PNR_UNITS += hd_pbuf

PNR_MODULES.hd_pbuf := hd_pbuf

PNR_TESTS.hd_pbuf := $(UNIT_TESTS.pbuf)

PNR_SHELL.hd_pbuf := dv/pnr/hd_pbuf.sv
