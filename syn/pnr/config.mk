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
# so the sparse die stands only for the layout of the module alone.
#
# Modules with many register files get room around them. The segment
# store's read-back left global routing congested at 45% utilization, once
# hold buffers were in front of its inputs, and its allocator and buckets
# left detailed routing violations between macros 2 um apart, so the
# read-back gets a die at about 28%, the allocator, the buckets and the
# records 25%, and all four a halo of 5 um. The 64 register files of the
# fingerprint store and of the half-open table get a halo of 10 um, because
# at 2 um their pins could not all be reached. The holder pipeline puts a pin
# on every track, because a die sized for its 11,619 pins at every second
# track (390 um) left its intake registers short of setup once hold buffers
# were in.
ifeq ($(DESIGN_NAME),hd_host_evt)
  export DIE_AREA  = 0 0 860 860
  export CORE_AREA = 2 2 858 858
else ifeq ($(DESIGN_NAME),hd_ret_mem)
  export DIE_AREA  = 0 0 120 120
  export CORE_AREA = 2 2 118 118
else ifeq ($(DESIGN_NAME),hd_host_hit)
  export DIE_AREA  = 0 0 90 90
  export CORE_AREA = 2 2 88 88
else ifeq ($(DESIGN_NAME),$(filter $(DESIGN_NAME),hd_host_ring hd_host_csr hd_ftab_park))
  export DIE_AREA  = 0 0 60 60
  export CORE_AREA = 2 2 58 58
# The binder and the frame store have some 30,000 port bits each. At two
# tracks between pins their dies were about a millimetre wide, and their port
# paths missed the clock by 1.5 ns or more. Their pins go on every track
# instead, some 20 places per micron of edge, which sizes the binder's die for
# its pins with a third to spare and the frame store's die for its 432 RAM
# macros.
else ifeq ($(DESIGN_NAME),hd_bind)
  export DIE_AREA        = 0 0 500 500
  export CORE_AREA       = 2 2 498 498
  export PLACE_PINS_ARGS = -min_distance 1 -min_distance_in_tracks
else ifeq ($(DESIGN_NAME),hd_pbuf)
  export DIE_AREA        = 0 0 800 800
  export CORE_AREA       = 2 2 798 798
  export PLACE_PINS_ARGS = -min_distance 1 -min_distance_in_tracks
else ifeq ($(DESIGN_NAME),hd_seg_hold)
  export CORE_UTILIZATION  = 35
  export CORE_ASPECT_RATIO = 1
  export CORE_MARGIN       = 2
  export PLACE_PINS_ARGS   = -min_distance 1 -min_distance_in_tracks
else ifeq ($(DESIGN_NAME),hd_seg_readback)
  export DIE_AREA         = 0 0 250 250
  export CORE_AREA        = 2 2 248 248
  export MACRO_PLACE_HALO = 5 5
else ifeq ($(DESIGN_NAME),$(filter $(DESIGN_NAME),hd_seg_chunks hd_seg_records hd_seg_buckets))
  export CORE_UTILIZATION  = 25
  export CORE_ASPECT_RATIO = 1
  export CORE_MARGIN       = 2
  export MACRO_PLACE_HALO  = 5 5
else ifeq ($(DESIGN_NAME),hd_seg_ports)
  export DIE_AREA  = 0 0 70 70
  export CORE_AREA = 2 2 68 68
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

# The memory master's 52 register files sit in tight rows, where the router
# was left with spacing violations on M4 beside their pins and the supply
# straps, so it gets wider channels between the macros and sparser cells.
ifeq ($(DESIGN_NAME),hd_mem)
  export CORE_UTILIZATION = 30
  export MACRO_PLACE_HALO = 6 6
  export PLACE_DENSITY    = 0.50
endif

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
# The flow's hold repair after the clock tree stops at a buffer count of a
# fifth of the design, which a module with many inputs exceeds. The hook
# repairs hold once more without that limit. The engine is left to the
# flow's own repair, because on hd_ret, a die of over 500 um whose clock
# tree's insertion delay is hundreds of picoseconds against a minimum input
# delay of 30 ps, the hook added 195,677 buffers in 36 minutes and still
# missed hold by 628 ps.
ifneq ($(DESIGN_NAME),hd_engine)
  export POST_CTS_TCL = $(dir $(DESIGN_CONFIG))hold.tcl
endif
