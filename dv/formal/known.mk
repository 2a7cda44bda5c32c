# =============================================================================
# known.mk: proof jobs with a known issue
# =============================================================================

FORMAL_KNOWN.cmgr/hd_cmgr.drain := a_drain_progress fails at step 17, a cell left DRAINING with no write-back in flight after a write-back done met a lookup that the page limit then dropped, so the cell is neither written again nor removed until its flow returns
