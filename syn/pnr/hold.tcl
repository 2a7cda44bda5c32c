# =============================================================================
# hold.tcl: hold repair past the flow's buffer limit
# =============================================================================
# Inputs reach their registers with the port's minimum delay alone, while the
# clock arrives through the tree, so a module with many inputs needs more hold
# buffers than the flow's repair inserts. Repair hold again without that
# limit, then legalize the new buffers.
estimate_parasitics -placement
repair_timing -hold -hold_margin $::env(HOLD_SLACK_MARGIN) -max_buffer_percent 100 -verbose
detailed_placement
check_placement -verbose
