# =============================================================================
# hold.tcl: hold repair past the flow's buffer limit
# =============================================================================
# Inputs reach their registers with the port's minimum delay alone, while the
# clock arrives through the tree, so a module with many inputs needs more hold
# buffers than the flow's own repair inserts. Setup slack is not given up for
# hold.
estimate_parasitics -placement
repair_timing -hold -hold_margin $::env(HOLD_SLACK_MARGIN) -max_buffer_percent 100 -verbose

# New buffers
detailed_placement
check_placement -verbose
