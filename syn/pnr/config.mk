# =============================================================================
# config.mk: layout settings of the modules on ASAP7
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
# RAM macros
# -----------------------------------------------------------------------------
# The kit's RAMs are abstracts: a LEF, one Liberty view that serves both
# corners, and no layout, so their cells stay empty in the GDS. Their halo
# is kept small, because the platform's 10 um would not fit the small RAMs
# of a module into its die.
export ADDITIONAL_LEFS   = $(sort $(wildcard $(FLOW_HOME)/platforms/asap7/lef/fake*.lef))
export ADDITIONAL_LIBS   = $(sort $(wildcard $(FLOW_HOME)/platforms/asap7/lib/NLDM/fake*.lib))
export GDS_ALLOW_EMPTY   = fake(ram|regfile).*
export MACRO_PLACE_HALO  = 2 2

# -----------------------------------------------------------------------------
# Floorplan and placement
# -----------------------------------------------------------------------------
# A module whose ports outnumber the pin places of a die at the common
# utilization gets a square die sized for its pins, about ten places per
# micron of edge with a third to spare. Its ports are nets inside the unit,
# so the sparse die stands only for the layout of the module alone. The 64
# register files of the fingerprint store and of the half-open table keep the
# platform's halo, because at 2 um their pins could not all be reached and
# the router left thousands of violations.
ifeq ($(DESIGN_NAME),hd_host_evt)
  export DIE_AREA  = 0 0 140 140
  export CORE_AREA = 2 2 138 138
else ifeq ($(DESIGN_NAME),hd_host_hit)
  export DIE_AREA  = 0 0 90 90
  export CORE_AREA = 2 2 88 88
else ifeq ($(DESIGN_NAME),$(filter $(DESIGN_NAME),hd_host_ring hd_host_csr hd_ftab_park))
  export DIE_AREA  = 0 0 60 60
  export CORE_AREA = 2 2 58 58
else ifeq ($(DESIGN_NAME),hd_ftab_look)
  export DIE_AREA  = 0 0 230 230
  export CORE_AREA = 2 2 228 228
else ifeq ($(DESIGN_NAME),hd_ftab_own)
  export DIE_AREA  = 0 0 190 190
  export CORE_AREA = 2 2 188 188
else ifeq ($(DESIGN_NAME),hd_ftab_slow)
  export DIE_AREA  = 0 0 270 270
  export CORE_AREA = 2 2 268 268
else ifeq ($(DESIGN_NAME),$(filter $(DESIGN_NAME),hd_ftab_fp hd_ftab_half))
  export DIE_AREA         = 0 0 380 380
  export CORE_AREA        = 2 2 378 378
  export MACRO_PLACE_HALO = 10 10
else ifeq ($(DESIGN_NAME),hd_ftab_task)
  export DIE_AREA  = 0 0 80 80
  export CORE_AREA = 2 2 78 78
else
  export CORE_UTILIZATION  = 45
  export CORE_ASPECT_RATIO = 1
  export CORE_MARGIN       = 2
endif
export PLACE_DENSITY = 0.60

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

# -----------------------------------------------------------------------------
# Hold repair
# -----------------------------------------------------------------------------
export POST_CTS_TCL = $(dir $(DESIGN_CONFIG))hold.tcl
