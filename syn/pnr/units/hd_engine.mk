# =============================================================================
# hd_engine.mk: layout of the engine, whole
# =============================================================================
PNR_UNITS += hd_engine

PNR_MODULES.hd_engine := hd_engine

# The engine is laid out as the block builds it, with engine_index as a port
# that takes the full input delay, so one layout serves every instance. A
# netlist run of an engine test takes about 90 s, so eight tests that reach
# the lanes, the automaton load, the snapshot and the retained store stand
# for the 33.
PNR_TESTS.hd_engine := engine_inorder engine_lanes engine_reload engine_snapshot engine_window \
  engine_ret_classes engine_synack engine_store

PNR_SHELL.hd_engine := dv/pnr/hd_engine.sv
