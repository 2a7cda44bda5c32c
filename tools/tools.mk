# =============================================================================
# tools.mk: commands, options and message filters of every tool
# =============================================================================
# The Makefile names no tool. It calls the variables and functions below, so a
# change of tools stays in this folder.

NPROC         := $(shell nproc)
TOOLS_DIR     := $(patsubst %/,%,$(dir $(lastword $(MAKEFILE_LIST))))
TEST_TIMEOUT  ?= 2400
MODEL_TIMEOUT ?= 300

# $(call flist_args,LISTS): file lists as command-line arguments
flist_args = $(foreach list,$1,-f $(list))

# $(call checked,COMMAND,LOG,FAIL_PATTERN): run COMMAND into LOG; false on a
# non-zero exit or on any line of LOG that matches FAIL_PATTERN
checked = { { $1; } > $2 2>&1 && ! grep -Eq '$3' $2 \
  || { grep -E '$3' $2 | head -40 || tail -40 $2; echo "FAILED: $2"; false; }; }

# -----------------------------------------------------------------------------
# Lint: Verilator and slang
# -----------------------------------------------------------------------------
# Both see the checkers too, with their assertions. Every warning fails. The
# RAM wrappers unroll a generate loop for each bit of the large tables, past
# slang's default limit of generate steps.
LINT_VERILATOR_FLAGS := --lint-only -Wall --assert --timing --timescale 1ns/1ps
LINT_VERILATOR_FAIL  := ^%(Warning|Error)
LINT_SLANG_FLAGS     := -Werror --timescale 1ns/1ps -q --max-generate-steps 16000000
LINT_SLANG_FAIL      := (warning|error):

# A unit on its own has interface ports at the top. LINT_UNIT_FLAGS.tool lets
# them in, and for Verilator waives the undriven and unread half of each
# interface, with the reason in the file. The whole block has waivers of its
# own in rtl/lint/top.vlt.
LINT_UNIT_FLAGS.verilator := rtl/lint/unit.vlt
LINT_TOP_FLAGS.verilator  := rtl/lint/top.vlt
LINT_UNIT_FLAGS.slang     := --allow-toplevel-iface-ports

# $(call LINT_VERILATOR,TOP,LISTS,LOG,UNIT): UNIT is non-empty for a unit build
LINT_VERILATOR = $(call checked,verilator $(LINT_VERILATOR_FLAGS) $(if $4,$(LINT_UNIT_FLAGS.verilator),$(LINT_TOP_FLAGS.verilator)) \
  --top-module $1 $(call flist_args,$2),$3,$(LINT_VERILATOR_FAIL))

# $(call LINT_SLANG,TOPS,LISTS,LOG,UNIT)
LINT_SLANG = $(call checked,slang $(LINT_SLANG_FLAGS) $(if $4,$(LINT_UNIT_FLAGS.slang)) \
  $(foreach top,$1,--top $(top)) $(call flist_args,$2),$3,$(LINT_SLANG_FAIL))

# -----------------------------------------------------------------------------
# Elaboration check: gatesyn lint
# -----------------------------------------------------------------------------
# The chip rules refuse latches, loops and undriven or multiply driven nets.
# Clock-gate wrappers are the only black boxes, and the macro models are read
# as trusted files. Any warning or error fails.
ELAB_FLAGS := --rules chip --no-latches
ELAB_FAIL  := ^(Warning|ERROR|Error)

# $(call ELAB_LINT,TOP,LISTS,LOG,BLACKBOXES,MACRO_MODELS)
ELAB_LINT = $(call checked,gatesyn lint --top $1 $(ELAB_FLAGS) $(foreach box,$4,--blackbox $(box)) \
  $(foreach model,$5,--ours $(model)) $(call flist_args,$2),$3,$(ELAB_FAIL))

# -----------------------------------------------------------------------------
# Simulation
# -----------------------------------------------------------------------------
# A test runs in the simulator of its _SIM, or in SIM_DEFAULT. A simulator S
# provides $(call SIM_BUILD.S,TEST,DIR,LOG,PART) and $(call
# SIM_RUN.S,TEST,DIR,LOG); both append to LOG and return the simulator's exit
# status. They read the test's variables as $($1_TOP), $($1_FLISTS) and so on.
# A simulator named in SIM_PARTS also provides $(call SIM_PART.S,TEST,DIR,LOG),
# which builds the design part of TEST into DIR, and SIM_BUILD.S then gets that
# DIR as PART. SIM_EVENT is the event-driven simulator and SIM_CYCLE the
# cycle-based one, for a test that names either in its _SIM.
SIMULATORS  := poppy verilator
SIM_DEFAULT := poppy
SIM_EVENT   := poppy
SIM_CYCLE   := verilator
SIM_PARTS   := verilator

# Poppy compiles and runs in one step, four-state, with the DUT in two states
# from a random start. Poppy builds and runs a unit test in 1 to 70 s, where
# Verilator spent 20 to 100 s on the build alone.
SIM_POPPY_FLAGS = --timescale 1ns/1ps --threads 1 --build-threads 1

SIM_BUILD.poppy = true
SIM_RUN.poppy = timeout -k 10 $(TEST_TIMEOUT) poppy sim $(SIM_POPPY_FLAGS) \
  $(call flist_args,$($1_FLISTS)) $($1_SRCS) --top $($1_TOP) --seed $($1_SEED) \
  --two-state=random:$($1_SEED) --two-state-module $($1_DUT) >> $3 2>&1

# Groups of tests share one simulation in the simulators of SIM_GROUPS. Such
# a simulator S provides $(call SIM_GROUP_RUN.S,GROUP,TESTS,DIR,LOG,TIMES),
# which runs the group's suite top with the test list that DIR holds and
# passes the suite the file TIMES for its wall-clock stamps, and
# SIM_ERROR_LINE.S, a pattern of the lines with which S reports an error.
# Poppy takes the suite sources ahead of the tests', because the first of
# them sets the suite's macros for the files after it.
SIM_GROUPS := poppy

SIM_GROUP_RUN.poppy = timeout -k 10 $$(( $(TEST_TIMEOUT) * $(words $2) )) poppy sim $(SIM_POPPY_FLAGS) \
  $(call flist_args,$($(firstword $2)_FLISTS)) -I $3 $($1_SRCS) $(foreach test,$2,$($(test)_SRCS)) \
  --top $($1_TOP) --seed $($(firstword $2)_SEED) --two-state=random:$($(firstword $2)_SEED) \
  --two-state-module $($(firstword $2)_DUT) +suite_times=$5 >> $4 2>&1
SIM_ERROR_LINE.poppy := ^(ERROR|FATAL):|^poppy: error

# A run of a DUT in SLOT_DUTS (the whole block) took up to 5.2 GB since the
# segment store joined it, and five at once ran the 23 GB machine out of
# memory. POPPY_SLOTS takes one slot per POPPY_MEMORY_KB of the memory
# available when make starts, less 3 GB for the unit tests and lint beside
# them, at least one and at most eight. Unit tests take no slot. Poppy keeps
# a second thread busy beside the one that simulates (195% of a core on
# top_smoke with --threads 1), so a slot run holds two of make's job tokens.
POPPY_MEMORY_KB ?= 6000000
ifeq ($(origin POPPY_SLOTS),undefined)
POPPY_SLOTS := $(shell awk -v per=$(POPPY_MEMORY_KB) '/^MemAvailable:/ { \
  n = int(($$2 - 3000000) / per); print (n < 1) ? 1 : (n > 8 ? 8 : n) }' /proc/meminfo)
endif
SIM_SLOTS.poppy     = $(POPPY_SLOTS)
SIM_SLOT_JOBS.poppy = 2

# Verilator builds a binary through make, which shares this build's job slots.
# ccache keeps its runtime objects between tests when it is installed. A test
# is compiled as one file, without the two precompiled headers of a split
# build, and a unit test, which runs for seconds, at -O0. A prebuilt part is
# split for parallel compilation, with the code that runs once at -O0, which
# takes about a quarter of the time of the default -Os.
SIM_VERILATOR_FLAGS = --timing --assert --x-assign unique --x-initial unique \
  -Wno-fatal --timescale 1ns/1ps
SIM_VERILATOR_CACHE := $(if $(shell command -v ccache),OBJCACHE=ccache CCACHE_DIR=$(abspath $(BUILD)/ccache))
SIM_VERILATOR_MAKE  := VM_PARALLEL_BUILDS=0 OPT_FAST=-O0 OPT_SLOW=-O0 OPT_GLOBAL=-O1 $(SIM_VERILATOR_CACHE)
SIM_VERILATOR_TB_MAKE   := VM_PARALLEL_BUILDS=0 OPT_FAST=-O1 OPT_SLOW=-O0 OPT_GLOBAL=-O1 $(SIM_VERILATOR_CACHE)
SIM_VERILATOR_PART_MAKE := OPT_FAST=-O1 OPT_SLOW=-O0 OPT_GLOBAL=-O1 $(SIM_VERILATOR_CACHE)
SIM_VERILATOR_SUITE_MAKE := OPT_FAST=-O1 OPT_SLOW=-O0 OPT_GLOBAL=-O1 $(SIM_VERILATOR_CACHE)
SIM_VERILATOR_JOBS      := --verilate-jobs $(NPROC)

# Every file of a split build loads a precompiled header of about 180 MB,
# 1.2 s of processor time even for a file of under 1 KB, and the suite of 64
# tests came as 735 files, most of them small classes. The suite is
# therefore compiled as 32 groups of its fast code and 32 of its slow code,
# 76 files in all, of up to 4.5 MB. The block's files are larger and are
# left as Verilator splits them.
SIM_VERILATOR_GROUPS := --output-groups 32

# A test that builds the whole block without the prebuilt part still compiles
# the engine once, as a hierarchical block, and is split like a part.
sim_verilator_whole = $(if $4,,$(filter $($1_DUT),$(SLOT_DUTS)))

SIM_BUILD.verilator = $(if $(and $4,$($1_SUITE)),$(call sim_verilator_suite_link,$1,$2,$3,$4),\
  verilator --main --exe $(SIM_VERILATOR_FLAGS) --top-module $($1_TOP) --Mdir $2 -o sim \
  $(if $(sim_verilator_whole),--hierarchical $(SIM_VERILATOR_JOBS)) \
  $(if $4,-Werror-USERFATAL $4/part.sv $(abspath $4)/lib$($1_PART).a $(abspath $4)/V*/lib*.a $(call flist_args,$($1_TB_FLISTS)),\
  $(call flist_args,$($1_FLISTS))) $($1_SRCS) >> $3 2>&1 \
  && $(MAKE) -s -C $2 $(if $(sim_verilator_whole),-f V$($1_TOP)_hier.mk $(SIM_VERILATOR_PART_MAKE) hier_build,\
  -f V$($1_TOP).mk $(if $4,$(SIM_VERILATOR_TB_MAKE),$(SIM_VERILATOR_MAKE))) >> $3 2>&1)
SIM_RUN.verilator = rm -f $(call COVERAGE_FILE.verilator,$2) \
  && timeout -k 10 $(TEST_TIMEOUT) $2/sim +verilator+rand+reset+2 \
  +verilator+seed+$($1_SEED) $(if $($1_SUITE),+suite_test=$1 $(sim_verilator_coverage_run)) >> $3 2>&1

# A test that names a suite in _SUITE runs as a process of the suite binary
# that the part's build made for every selected test of that suite
sim_verilator_suite_link = test -x $4/suite/sim && mkdir -p $2 && ln -sfn $(abspath $4)/suite/sim $2/sim \
  && echo "runs $(abspath $4)/suite/sim +suite_test=$1" >> $3

# A part is verilated once as a library with its parameters fixed, behind a
# generated wrapper module of its own name that calls it at each input change
# and clock edge. The wrapper of a part with parameters gets them back, and a
# check that stops the build of a test that sets them otherwise. The library
# holds its own state, so the random start of every register still follows
# the test's seed. The tests of SUITE_TESTS, the fourth argument, are then
# built with the part into one suite binary, DIR/suite/sim, which runs the
# test named by +suite_test.
#
# The hierarchical blocks are verilated and compiled while the part itself
# is verilated (part_verilated in verilator_part.mk). A part without them is
# verilated by the first command alone. The part's library and
# the suite are then compiled side by side on the same job slots, and the
# suite is linked when both are done. Only the static library is built,
# because no test links the shared one.
SIM_VERILATOR_HELPER := $(abspath $(TOOLS_DIR))/verilator_part.mk

SIM_PART.verilator = $(if $(COVERAGE),$(call sim_verilator_coverage_config,$2) &&) \
  verilator --cc $(SIM_VERILATOR_FLAGS) $(sim_verilator_coverage_part) --top-module $($1_PART) \
  $(addprefix -G,$($1_PART_PARAMS)) --hierarchical $(SIM_VERILATOR_JOBS) --lib-create $($1_PART) --Mdir $2 \
  $(call flist_args,$($1_PART_FLISTS)) >> $3 2>&1 \
  && { [ ! -f $2/V$($1_PART)_hier.mk ] || $(MAKE) -s -C $2 -f V$($1_PART)_hier.mk -f $(SIM_VERILATOR_HELPER) \
    PART_MAKEFILE=V$($1_PART).mk $(SIM_VERILATOR_PART_MAKE) part_verilated >> $3 2>&1; } \
  && { $(call verilator_part_wrapper,$($1_PART),$($1_PART_PARAMS),$2); } \
  && $(if $4,{ $(call sim_verilator_part_library,$1,$2,$3) & part_job=$$!; \
    $(call sim_verilator_suite,$(firstword $4),$2,$3,$4); suite_status=$$?; \
    wait $$part_job && [ $$suite_status -eq 0 ]; } \
    && echo "part built at $$(date +%s.%N)" >> $3 \
    && $(MAKE) -s -C $2/suite -f V$($(firstword $4)_SUITE).mk $(SIM_VERILATOR_SUITE_MAKE) >> $3 2>&1 \
    && echo "suite of $(words $4) tests built at $$(date +%s.%N)" >> $3,\
  $(call sim_verilator_part_library,$1,$2,$3) && echo "part built at $$(date +%s.%N)" >> $3)

# $(call sim_verilator_part_library,TEST,DIR,LOG): the part's static library
sim_verilator_part_library = $(MAKE) -s -C $2 -f V$($1_PART).mk $(SIM_VERILATOR_PART_MAKE) lib$($1_PART).a >> $3 2>&1

# $(call sim_verilator_suite,TEST,PART_DIR,LOG,SUITE_TESTS): the suite's top
# and sources are those of TEST's suite, and the list of tests is written
# into the suite's folder for the top to include. The part's library need
# not exist yet, because the suite's objects are compiled before the link.
sim_verilator_suite = mkdir -p $2/suite \
  && { $(foreach test,$4,echo '`HD_SUITE_TEST($(test), $($(test)_SEED))';) } > $2/suite/hd_suite_tests.svh \
  && verilator $(if $(COVERAGE),--cc --exe $(abspath $(SIM_COVERAGE_MAIN)) -CFLAGS -DHD_MODEL=V$($1_SUITE),--main --exe) \
  $(SIM_VERILATOR_FLAGS) $(SIM_VERILATOR_GROUPS) $(sim_verilator_coverage_suite) --top-module $($1_SUITE) \
  --Mdir $2/suite -o sim \
  -Werror-USERFATAL $2/part.sv $(abspath $2)/lib$($1_PART).a $(abspath $2)/V*/lib*.a \
  $(call flist_args,$($1_TB_FLISTS)) +incdir+$2/suite $($($1_SUITE)_SRCS) $(foreach test,$4,$($(test)_SRCS)) >> $3 2>&1 \
  && $(MAKE) -s -C $2/suite -f V$($1_SUITE).mk -f $(SIM_VERILATOR_HELPER) $(SIM_VERILATOR_SUITE_MAKE) model_objects >> $3 2>&1

# -----------------------------------------------------------------------------
# Coverage: Verilator and verilator_coverage
# -----------------------------------------------------------------------------
# With COVERAGE set, the part is built with line and branch counters and the
# suite with the counters of its cover properties, and each run of the suite
# writes its own counts into the test's build folder. Verilator's branch
# points come with --coverage-line. The counters cost the processor time
# given in the Hiddenite-DPI Verification, section 4.4.
SIM_COVERAGE_PART_FLAGS  := --coverage-line
SIM_COVERAGE_SUITE_FLAGS := --coverage-user

# The files that the exclusion table marks "off" get no counters, through a
# configuration file written into the part's folder from that table. The
# leading wildcard lets each pattern match wherever a hierarchical block's
# build names the file from. The wrappers that Verilator writes into the
# part's folder for its hierarchical blocks lie outside rtl/, which the
# report counts, so they get none either.
# $(call sim_verilator_coverage_config,DIR): DIR/coverage_off.vlt
sim_verilator_coverage_config = { echo '`verilator_config'; \
  awk '$$1 !~ /^\#/ && NF >= 3 && $$2 == "off" { printf "coverage_off -file \"*%s\"\n", $$1 }' \
    $(COVERAGE_EXCLUDE); echo 'coverage_off -file "*$1/*"'; } > $1/coverage_off.vlt

# The main that --main generates writes the counts after the final call,
# which deletes the part's model and its counters with it, and top_reset
# died writing them. The suite of a coverage build has a main of its own.
SIM_COVERAGE_MAIN := $(TOOLS_DIR)/verilator_coverage_main.cpp
sim_verilator_coverage_part  = $(if $(COVERAGE),$(SIM_COVERAGE_PART_FLAGS) $2/coverage_off.vlt)
sim_verilator_coverage_suite = $(if $(COVERAGE),$(SIM_COVERAGE_SUITE_FLAGS))
sim_verilator_coverage_run   = $(if $(COVERAGE),+verilator+coverage+file+$(call COVERAGE_FILE.verilator,$2))

# $(call COVERAGE_FILE.verilator,DIR): the counts of the run whose build
# folder is DIR
COVERAGE_FILE.verilator = $1/coverage.dat

# $(call COVERAGE_INFO,FILES,INFO,LOG): the counts of FILES merged into INFO,
# an lcov trace file, whose DA lines are the lines and BRDA lines the branches
COVERAGE_INFO = $(call checked,verilator_coverage --write $(basename $2).dat $1 \
  && verilator_coverage --write-info $2 $(basename $2).dat,$3,^%(Warning|Error))

# $(call verilator_part_wrapper,MODULE,PARAMS,DIR): DIR/part.sv from DIR/MODULE.sv
verilator_part_wrapper = $(if $(strip $2),$(call verilator_part_parameters,$1,$2,$3),cp $3/$1.sv $3/part.sv)
verilator_part_parameters = declared=; differs=; \
  for param in $2; do \
    declared="$${declared:+$$declared, }parameter $${param%%=*} = $${param\#*=}"; \
    differs="$${differs:+$$differs || }$${param%%=*} != $${param\#*=}"; \
  done; \
  sed -E -e "0,/^module $1 \(/s//module $1 \#($$declared) (/" \
    -e "0,/^ *\);/s//&\n  if ($$differs) begin : g_part_parameters\n    \$$fatal(1, \"$1 was built with $2\");\n  end/" \
    $3/$1.sv > $3/part.sv && grep -q g_part_parameters $3/part.sv

# -----------------------------------------------------------------------------
# Synthesis: gatesyn at the ASAP7 slow corner
# -----------------------------------------------------------------------------
# The first library sets the time unit (ps), so macros come last.
ASAP7_LIB_DIR    := $(FLOW_HOME)/platforms/asap7/lib/NLDM
SYNTH_CELL_LIBS  := $(addprefix $(ASAP7_LIB_DIR)/asap7sc7p5t_, \
  SEQ_RVT_SS_nldm_220123.lib AO_RVT_SS_nldm_211120.lib.gz INVBUF_RVT_SS_nldm_220122.lib.gz \
  OA_RVT_SS_nldm_211120.lib.gz SIMPLE_RVT_SS_nldm_211120.lib.gz)
SYNTH_MACRO_LIBS := $(wildcard $(ASAP7_LIB_DIR)/fakeram*.lib $(ASAP7_LIB_DIR)/fakeregfile*.lib)
SYNTH_DONT_USE   := *x1p*_ASAP7* *xp*_ASAP7* SDF* ICG*

# $(call SYNTH,TOP,LISTS,SDC,OUTDIR,BLACKBOXES,RUNNER,STAGES,PARAMETERS):
# netlist, reports and log in OUTDIR; the modules of BLACKBOXES stay
# instances, and RUNNER, if any, is a command that runs the tool (a slot
# wrapper). STAGES, if given, is the folder of the inner stages for eqcheck,
# which do not change the netlist, and PARAMETERS are NAME=VALUE words for the
# top's parameters. A constraint line that gatesyn can't apply is only a
# warning there (SDC-002), so it fails the run.
SYNTH = test -d $(ASAP7_LIB_DIR) || { echo "no ASAP7 libraries under FLOW_HOME"; false; }; \
  SYNTH_TOP=$1 SYNTH_FLISTS='$2' SYNTH_SDC=$3 SYNTH_OUT=$4 SYNTH_THREADS=$(NPROC) \
  SYNTH_LIBS='$(SYNTH_CELL_LIBS) $(SYNTH_MACRO_LIBS)' SYNTH_DONT_USE='$(SYNTH_DONT_USE)' \
  SYNTH_BLACKBOXES='$5' SYNTH_STAGES='$7' SYNTH_PARAMETERS='$8' $6 gatesyn $(TOOLS_DIR)/synth.tcl > $4/synth.log 2>&1 \
  && { ! grep -h 'SDC-002' $4/synth.log || { echo "a constraint was not applied"; false; }; } \
  && grep -h 'FLOW-04[012]' $4/synth.log > $4/summary.txt \
  && cat $4/summary.txt $4/results.rpt \
  || { tail -40 $4/synth.log; echo "FAILED: $4/synth.log"; false; }

# The block is timed over the netlists of its units. A netlist of library
# cells is linked as written, so the run holds the flat block but builds
# nothing, and the unit syntheses each fit the machine on their own.
# $(call SYNTH_TIME,TOP,NETLISTS,SDC,OUTDIR,RUNNER): reports and log in OUTDIR
SYNTH_TIME = test -d $(ASAP7_LIB_DIR) || { echo "no ASAP7 libraries under FLOW_HOME"; false; }; \
  SYNTH_TOP=$1 SYNTH_NETLISTS='$2' SYNTH_SDC=$3 SYNTH_OUT=$4 SYNTH_THREADS=$(NPROC) \
  SYNTH_LIBS='$(SYNTH_CELL_LIBS) $(SYNTH_MACRO_LIBS)' \
  $5 gatesyn $(TOOLS_DIR)/synth_top.tcl > $4/time.log 2>&1 \
  && ! grep -q '^ERROR' $4/time.log \
  && { ! grep -h 'SDC-002' $4/time.log || { echo "a constraint was not applied"; false; }; } \
  || { tail -40 $4/time.log; echo "FAILED: $4/time.log"; false; }

# gatesyn leaves the buffers of high fan-out nets to the layout, and a
# netlist linked as written is timed as it stands, each such net driven by
# one cell. Each netlist of the block is therefore buffered by the layout tool
# before the block is timed (synth_repair.tcl): a buffer at each port, and
# repair_design for the libraries' slew, capacitance and fan-out limits, with
# no cell placed and no timing repair. The whole block does not fit the
# layout tool (6.5 GB for the 972,000 cells of hd_ftab), so each netlist is
# buffered alone, and a path between two units passes the buffers at both
# units' ports.
ASAP7_LEF_DIR     := $(FLOW_HOME)/platforms/asap7/lef
SYNTH_REPAIR_LEFS := $(ASAP7_LEF_DIR)/asap7_tech_1x_201209.lef $(ASAP7_LEF_DIR)/asap7sc7p5t_28_R_1x_220121a.lef \
  $(sort $(wildcard $(ASAP7_LEF_DIR)/fake*.lef))
SYNTH_REPAIR_THREADS ?= 2

# $(call SYNTH_REPAIR,TOP,NETLIST,SDC,OUTDIR,RUNNER,PORTS): the buffered
# netlist OUTDIR/TOP.v, its figures in OUTDIR/repair.rpt and the log; PORTS
# are the options of buffer_ports
SYNTH_REPAIR = { test -x "$(PNR_EXE)" || { echo "no laypnr on PATH" > $4/repair.log; false; }; } \
  && REPAIR_TOP=$1 REPAIR_NETLIST=$2 REPAIR_SDC=$3 REPAIR_OUT=$4 REPAIR_PORTS='$6' REPAIR_LEFS='$(SYNTH_REPAIR_LEFS)' \
  REPAIR_LIBS='$(SYNTH_CELL_LIBS) $(SYNTH_MACRO_LIBS)' REPAIR_DONT_USE='$(SYNTH_DONT_USE)' \
  $5 $(PNR_EXE) -exit -no_init -no_splash -threads $(SYNTH_REPAIR_THREADS) $(TOOLS_DIR)/synth_repair.tcl > $4/repair.log 2>&1 \
  && grep -q '^cells_after' $4/repair.rpt && ! grep -q '^\[ERROR' $4/repair.log \
  || { tail -30 $4/repair.log; echo "FAILED: $4/repair.log"; false; }

# The layout tool links a netlist beside LEF only from the cells of its
# libraries, and it ran out of memory in repair_design on the top's own
# netlist with the units as LEF and Liberty abstracts. The units' instances
# are therefore taken out of that netlist, the rest is buffered, with
# buffers at its inputs only, as an output port may be driven by a unit, and
# the instances are put back (synth_instances.sh), each input on the
# driver's side of its net.
# $(call SYNTH_REPAIR_OWN,TOP,NETLIST,SDC,OUTDIR,UNITS,RUNNER): the buffered
# netlist OUTDIR/TOP.v, with the instances of the modules UNITS
SYNTH_REPAIR_OWN = rm -rf $4 && mkdir -p $4/own \
  && $(TOOLS_DIR)/synth_instances.sh out $2 $4/own/own.v $4/own/instances.v $5 \
  && { $(call SYNTH_REPAIR,$1,$4/own/own.v,$3,$4/own,$6,-inputs); } \
  && mv $4/own/repair.rpt $4/own/repair.log $4/ \
  && $(TOOLS_DIR)/synth_instances.sh in $4/own/$1.v $4/own/instances.v $4/$1.v \
  && rm -rf $4/own

# $(call SYNTH_SUMMARY,BLOCK_DIR,TOP_PART_DIR,UNIT_DIRS,FILE): the figures of
# each unit and of the block, from the reports, into FILE; false if a unit or
# the block has no figures
SYNTH_SUMMARY = { $(TOOLS_DIR)/synth_summary.sh $(if $1,-b $1) $(if $2,-t $2) $3 > $4; \
  summary_status=$$?; cat $4; [ $$summary_status -eq 0 ]; }

# -----------------------------------------------------------------------------
# Place and route: laypnr under the OpenROAD flow scripts
# -----------------------------------------------------------------------------
# The stock flow runs from the gatesyn netlist (SYNTH_NETLIST_FILES), with
# laypnr in place of openroad, to GDS. The caller's make flags are cleared, so
# that the flow's own make runs its stages one after another. PNR_CORES is
# the flow's NUM_CORES.
PNR_EXE   ?= $(shell command -v laypnr)
PNR_CORES ?= $(NPROC)

# $(call PNR_FLOW,TOP,NETLIST,SDC,CONFIG,DIR,RUNNER): results, reports and
# logs of the flow under DIR, its output in DIR/flow.log
PNR_FLOW = test -x "$(PNR_EXE)" || { echo "no laypnr on PATH"; false; }; \
  test -f $(FLOW_HOME)/Makefile || { echo "no OpenROAD flow scripts under FLOW_HOME"; false; }; \
  env -u MAKEFLAGS -u MFLAGS -u MAKELEVEL $6 make -f $(FLOW_HOME)/Makefile \
    DESIGN_CONFIG=$(abspath $4) DESIGN_NAME=$1 SYNTH_NETLIST_FILES=$(abspath $2) \
    SDC_FILE=$(abspath $3) WORK_HOME=$(abspath $5) OPENROAD_EXE=$(PNR_EXE) \
    NUM_CORES=$(PNR_CORES) all > $5/flow.log 2>&1 \
  || { tail -30 $5/flow.log; echo "FAILED: $5/flow.log"; false; }

# $(call PNR_RESULTS,DIR,TOP): the flow's folders of TOP under DIR
PNR_RESULTS = $1/results/asap7/$2/base
PNR_REPORTS = $1/reports/asap7/$2/base
PNR_LOGS    = $1/logs/asap7/$2/base

# $(call PNR_CHECK,DIR,TOP,SUMMARY): the routing and timing checks of the
# layout, read from the flow's reports; figures into SUMMARY, false on a miss
# or a figure that is missing
PNR_CHECK = $(TOOLS_DIR)/pnr_check.sh $(call PNR_RESULTS,$1,$2) $(call PNR_REPORTS,$1,$2) \
  $(call PNR_LOGS,$1,$2) >> $3

# -----------------------------------------------------------------------------
# Equivalence of a routed netlist: gatesyn and eqcheck
# -----------------------------------------------------------------------------
# The RTL is written as the reference, and eqcheck proves the routed netlist
# against it after two cycles of rst_n low, guided by the stages of the
# synthesis run that built the netlist. Mode replace asks whether every
# power-up of the netlist acts as some power-up of the RTL, which has data
# registers without reset. Mode reset, which asks the same of both designs,
# gave no answer on hd_host_ring in 1,800 s, where mode replace proved it in
# 6 s. The flow's tap, fill and decap cells are not in the netlist it writes.
# Only exit 0 proves it. eqcheck refuses inputs in its working folder, so
# they lie in work/ below it.
PNR_EQUIV_LIBS = $(SYNTH_CELL_LIBS) $(SYNTH_MACRO_LIBS)
PNR_EQUIV_WALL ?= 900

# $(call PNR_EQUIV,TOP,LISTS,NETLIST,STAGES,DIR,PARAMETERS): log in
# DIR/equiv.log; PARAMETERS are NAME=VALUE words for the top's parameters
PNR_EQUIV = rm -rf $5 && mkdir -p $5/work && equiv_dir=$$(cd $5 && pwd -P) \
  && cp $3 $$equiv_dir/work/net.v && cp -r $4 $$equiv_dir/work/stages \
  && gatesyn ref --top $1 $(addprefix --lib ,$(PNR_EQUIV_LIBS)) $(addprefix -G ,$6) -o $$equiv_dir/work/ref.v \
    $(call flist_args,$2) > $5/equiv.log 2>&1 \
  && { echo "input_paths:"; \
    echo "  - ['work/ref.v', 'work/ref.v.boxes']"; \
    echo "  - ['work/net.v', 'work/ref.v.boxes']"; \
    echo "verilog_design1_top: '$1'"; \
    echo "verilog_design2_top: '$1'"; \
    echo "liberty_files: [$$(printf "'%s', " $(PNR_EQUIV_LIBS) | sed 's/, $$//')]"; \
    echo "mode: replace"; \
    echo "golden_x: free"; \
    echo "coarse_cells: true"; \
    echo "clock: ['clk']"; \
    echo "reset: {rst_n: 0}"; \
    echo "reset_cycles: 2"; \
    echo "hints: ['work/stages']"; \
    echo "report_json: 'report.json'"; \
    echo "budget_wall_s: $(PNR_EQUIV_WALL)"; } > $5/job.yaml \
  && (cd $5 && eqcheck --config job.yaml) >> $5/equiv.log 2>&1

# -----------------------------------------------------------------------------
# Netlist simulation: Poppy with the ASAP7 cell models
# -----------------------------------------------------------------------------
# A unit test runs with the routed netlist of one module in place of its RTL,
# four-state, so every register of the netlist starts unknown. The cell
# models are the kit's RVT models and the empty views of the physical cells,
# with their specify blocks off. HD_ROUTED_NETLIST is defined, so that a
# testbench leaves out the checks that look into the RTL.
PNR_CELL_DIR    := $(FLOW_HOME)/platforms/asap7/verilog/stdcell
PNR_CELL_MODELS := $(wildcard $(PNR_CELL_DIR)/*_RVT_*.v) $(PNR_CELL_DIR)/empty.v

# $(call PNR_SIM,TEST,LIST,NETLIST,LOG): TEST with the sources of the file
# list LIST and NETLIST; appends to LOG and returns Poppy's exit status
PNR_SIM = timeout -k 10 $(TEST_TIMEOUT) poppy sim $(SIM_POPPY_FLAGS) -nospecify -define HD_ROUTED_NETLIST \
  $(PNR_CELL_MODELS) $3 -f $2 $($1_SRCS) --top $($1_TOP) --seed $($1_SEED) >> $4 2>&1

# -----------------------------------------------------------------------------
# Protocol models: rumur
# -----------------------------------------------------------------------------
# The generated checker is built without -march=native, which gcc 12
# miscompiles on some hosts.
MODEL_CFLAGS := -O2 -mcx16

# $(call MODEL_RUN,MODEL,DIR,LOG)
MODEL_RUN = { rumur --output $2/checker.c $1 \
  && cc $(MODEL_CFLAGS) -o $2/checker $2/checker.c -lpthread \
  && timeout -k 10 $(MODEL_TIMEOUT) $2/checker; } > $3 2>&1

# -----------------------------------------------------------------------------
# Mutants: Poppy
# -----------------------------------------------------------------------------
# Mutants run in Poppy alone. It compiled and ran each unit test in 1 to 27 s,
# where Verilator took 84 s for parse_rate and 337 s for engine_inorder, build
# and run, on a shared machine. The status file tells a refused source from a
# run: its first word is "refused" or "ran".
MUTANT_TIMEOUT ?= 180

# $(call MUTANT_RUN,TEST,TREE,LOG,STATUS): run TEST in the tree TREE; LOG and
# STATUS are absolute
MUTANT_RUN = cd $2 && timeout -k 10 $(MUTANT_TIMEOUT) poppy sim $(SIM_POPPY_FLAGS) --status $4 \
  $(call flist_args,$($1_FLISTS)) $($1_SRCS) --top $($1_TOP) --seed $($1_SEED) \
  --two-state=random:$($1_SEED) --two-state-module $($1_DUT) >> $3 2>&1

# $(call MUTANT_BUILT,STATUS) and $(call MUTANT_REFUSED,STATUS)
MUTANT_BUILT   = grep -q '^ran' $1
MUTANT_REFUSED = grep -q '^refused' $1

# -----------------------------------------------------------------------------
# Mutant equivalence: gatesyn and eqcheck
# -----------------------------------------------------------------------------
# The unchanged unit is written as the reference and the mutant's copy is
# synthesized with its stages kept as hints. eqcheck then asks, in mode
# replace with an x of the reference free, whether the mutant can stand for
# the unit after two cycles of rst_n low. Only exit 0 proves it. eqcheck refuses inputs in its working
# folder, so they lie in work/ below it.
MUTANT_EQUIV_LIBS    = $(SYNTH_CELL_LIBS) $(SYNTH_MACRO_LIBS)
MUTANT_EQUIV_THREADS ?= 4
MUTANT_EQUIV_WALL    ?= 900

# $(call MUTANT_EQUIV,TOP,LISTS,UNCHANGED_TREE,MUTANT_TREE,DIR): log in DIR/equiv.log
MUTANT_EQUIV = test -d $(ASAP7_LIB_DIR) || { echo "no ASAP7 libraries under FLOW_HOME"; false; }; \
  rm -rf $5 && mkdir -p $5/work && dir=$$(cd $5 && pwd -P) \
  && (cd $3 && gatesyn ref --top $1 $(addprefix --lib ,$(MUTANT_EQUIV_LIBS)) -o $$dir/work/ref.v \
    $(call flist_args,$2)) > $5/equiv.log 2>&1 \
  && (cd $4 && gatesyn --top $1 $(addprefix --lib ,$(MUTANT_EQUIV_LIBS)) --threads $(MUTANT_EQUIV_THREADS) \
    $(foreach cell,$(SYNTH_DONT_USE),--dont-use '$(cell)') --same-polarity --stages $$dir/work/st \
    -o $$dir/work/net.v $(call flist_args,$2)) >> $5/equiv.log 2>&1 \
  && { echo "input_paths:"; \
    echo "  - ['work/ref.v', 'work/ref.v.boxes']"; \
    echo "  - ['work/net.v', 'work/ref.v.boxes']"; \
    echo "verilog_design1_top: '$1'"; \
    echo "verilog_design2_top: '$1'"; \
    echo "liberty_files: [$$(printf "'%s', " $(MUTANT_EQUIV_LIBS) | sed 's/, $$//')]"; \
    echo "mode: replace"; \
    echo "golden_x: free"; \
    echo "coarse_cells: true"; \
    echo "clock: ['clk']"; \
    echo "reset: {rst_n: 0}"; \
    echo "reset_cycles: 2"; \
    echo "hints: ['work/st']"; \
    echo "budget_wall_s: $(MUTANT_EQUIV_WALL)"; } > $5/job.yaml \
  && (cd $5 && eqcheck --config job.yaml) >> $5/equiv.log 2>&1

# -----------------------------------------------------------------------------
# Formal proofs: SymbiYosys
# -----------------------------------------------------------------------------
# Each task of a .sby file is one job. The job passes only when SymbiYosys
# writes PASS into the status file of its folder, so a failed, unknown or
# timed-out proof and an unreached cover all fail. A job always ends with its
# result line, and the formal target fails on any FAIL line. The line gives the
# mode, engine, depth and wall time that the task's own configuration names.
FORMAL_TIMEOUT ?= 600

# $(call FORMAL_TASKS,SBY): the task names of a .sby file
FORMAL_TASKS = $(shell sed -n '/^\[tasks\]/,/^\[/{/^[a-z][a-z0-9_]*$$/p}' $1)

# $(call FORMAL_RUN,SBY,TASK,DIR,RESULT): log in DIR.log, result line in RESULT
FORMAL_RUN = start=$$(date +%s.%N); rm -rf $3; \
  timeout -k 10 $(FORMAL_TIMEOUT) sby -f -d $3 $1 $2 > $3.log 2>&1; code=$$?; \
  seconds=$$(awk -v start=$$start -v end=$$(date +%s.%N) 'BEGIN { printf "%.0f", end - start }'); \
  status=$$(cut -d' ' -f1 $3/status 2> /dev/null); \
  [ $$code -ne 124 ] || status="TIMEOUT after $(FORMAL_TIMEOUT) s"; \
  mode=$$(sed -n 's/^mode //p' $3/config.sby 2> /dev/null); \
  depth=$$(sed -n 's/^depth //p' $3/config.sby 2> /dev/null); \
  engine=$$(sed -n '/^\[engines\]/{n;p;}' $3/config.sby 2> /dev/null); \
  failed=$$(grep -ho 'failed assertion [^ ]*\|unreached cover statement [^ ]*' $3.log | sort -u | tr '\n' ' '); \
  result=$$([ "$$status" = PASS ] && echo PASS || echo FAIL); \
  echo "$$result $(notdir $(basename $1)) $2: $${mode:-no mode} by $${engine:-no engine}, depth $${depth:-none}, $$seconds s ($${status:-no status}$${failed:+; $$failed})" \
    | tee $4
