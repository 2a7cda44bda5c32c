# =============================================================================
# config.mk: layout settings of the units on ASAP7
# =============================================================================
# The Makefile gives DESIGN_NAME, SYNTH_NETLIST_FILES, SDC_FILE and NUM_CORES.

export PLATFORM = asap7

# -----------------------------------------------------------------------------
# Corners
# -----------------------------------------------------------------------------
# Setup and hold are both checked at the slow (SS, 0.63 V, 100 C) and the fast
# (FF, 0.77 V, 25 C) corner. The RAM macros have one view, which serves both.
export CORNERS      = WC BC
export WC_LIB_FILES = $(WC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)
export BC_LIB_FILES = $(BC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)

# -----------------------------------------------------------------------------
# Floorplan and placement
# -----------------------------------------------------------------------------
export CORE_UTILIZATION  ?= 45
export CORE_ASPECT_RATIO ?= 1
export CORE_MARGIN       ?= 2
export PLACE_DENSITY     ?= 0.60

# -----------------------------------------------------------------------------
# Timing repair
# -----------------------------------------------------------------------------
# Small margins keep the repair working past zero, so that the extracted
# parasitics of the routed design do not turn a met path into a miss.
export SETUP_SLACK_MARGIN ?= 10
export HOLD_SLACK_MARGIN  ?= 10

# -----------------------------------------------------------------------------
# Reports
# -----------------------------------------------------------------------------
# The routed design is measured at each corner after the final report, in the
# flow's own run.
export POST_FINAL_REPORT_TCL = $(dir $(DESIGN_CONFIG))measure.tcl
