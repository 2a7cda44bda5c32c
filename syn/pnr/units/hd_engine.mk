# =============================================================================
# hd_engine.mk: layout of the engine, whole
# =============================================================================
PNR_UNITS += hd_engine

PNR_MODULES.hd_engine := hd_engine

# The engine is laid out as the block builds it, with engine_index as a port
# that takes the full input delay, so one layout serves every instance
PNR_TESTS.hd_engine := $(UNIT_TESTS.engine)

PNR_SHELL.hd_engine := dv/pnr/hd_engine.sv
