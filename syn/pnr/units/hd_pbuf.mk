# =============================================================================
# hd_pbuf.mk: layout of the frame store unit, whole
# =============================================================================
PNR_UNITS += hd_pbuf

PNR_MODULES.hd_pbuf := hd_pbuf

# The eight tests take over an hour on the netlist, so it runs the three that
# cover descriptors, the line rate of every reader and a full store
PNR_TESTS.hd_pbuf := pbuf_desc pbuf_rate pbuf_exhaust

PNR_SHELL.hd_pbuf := dv/pnr/hd_pbuf.sv
