# =============================================================================
# hd_host.mk: layout of the host unit, module by module
# =============================================================================
PNR_UNITS += hd_host

PNR_MODULES.hd_host := hd_host_csr hd_host_evt hd_host_count hd_host_load hd_host_hit hd_host_ring

# The event module is taken at the block's 24 sources, so that its merge and
# arbiters have their full depth. Its shell leaves the sources above the host
# tests' three idle.
PNR_PARAMS.hd_host_evt := EVENT_SOURCES=24

PNR_TESTS.hd_host_hit   := $(UNIT_TESTS.host)
PNR_TESTS.hd_host_ring  := $(UNIT_TESTS.host)
PNR_TESTS.hd_host_count := $(UNIT_TESTS.host)
PNR_TESTS.hd_host_load  := $(UNIT_TESTS.host)
PNR_TESTS.hd_host_csr   := $(UNIT_TESTS.host)
PNR_TESTS.hd_host_evt   := $(UNIT_TESTS.host)

PNR_SHELL.hd_host_csr := dv/pnr/hd_host_csr.sv
PNR_SHELL.hd_host_evt := dv/pnr/hd_host_evt.sv
