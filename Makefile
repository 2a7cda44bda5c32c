# =============================================================================
# Makefile: lint, tests, elaboration, synthesis and protocol models
# =============================================================================
# Tool commands live in tools/tools.mk. Targets: lint, test (T=test or
# UNIT=unit or GROUP=group, SIM=simulators), coverage, elab, mutants, synth
# (TOP=module, FLIST='lists'), model and clean. Make runs silent and on every
# core.

SHELL       := /bin/bash
.SHELLFLAGS := -o pipefail -c
.SUFFIXES:
MAKEFLAGS   += --no-builtin-rules --no-print-directory --output-sync=target --silent
ifeq ($(filter -j%,$(MAKEFLAGS)),)
MAKEFLAGS   += -j$(shell nproc)
endif

BUILD := build
include tools/tools.mk

.PHONY: lint test coverage elab synth pnr pnr-block model clean FORCE

# -----------------------------------------------------------------------------
# Shipped builds
# -----------------------------------------------------------------------------
# A unit joins when rtl/<unit>/<unit>.f exists. Its build is the common lists
# and its own, with hd_<unit> as top; lint adds the checker lists (*_chk.f) of
# the unit and of rtl/common. The common build checks each primitive as a top,
# and the top build takes every unit. Simulation models of the RAM macros
# (MACROS_F) are read by lint and trusted by the elaboration check; synthesis
# takes the macros from their libraries instead.
unit_of = $(notdir $(patsubst %/,%,$(dir $1)))

# $(call flist_sources,LIST): the sources of a file list, nested lists included
flist_sources = $(foreach word,$(shell sed -E -e 's,//.*,,' -e 's,#.*,,' -e 's,^[[:space:]]*-[fF][[:space:]]+,@,' $1),\
  $(if $(filter @%,$(word)),$(call flist_sources,$(word:@%=%)),$(word)))

UNITS        := $(foreach u,$(notdir $(patsubst %/,%,$(wildcard rtl/*/))),$(if $(wildcard rtl/$(u)/$(u).f),$(u)))
BLOCKS       := $(filter-out common top,$(UNITS))
MACROS_F     := $(wildcard rtl/common/macros.f)
COMMON_CHK   := $(wildcard rtl/common/*_chk.f)
COMMON_LISTS := $(filter-out $(MACROS_F) $(COMMON_CHK),$(wildcard rtl/common/*.f))
COMMON_LISTS := $(filter-out $(foreach list,$(COMMON_LISTS),$(filter %.f,$(call flist_sources,$(list)))),$(COMMON_LISTS))

COMMON_SOURCES := $(foreach list,$(COMMON_LISTS),$(call flist_sources,$(list)))
COMMON_MODULES := $(basename $(notdir $(filter-out %_pkg.sv %_if.sv,$(filter %.sv %.v,$(COMMON_SOURCES)))))
MACRO_SOURCES  := $(if $(MACROS_F),$(call flist_sources,$(MACROS_F)))
CLOCK_GATES    := $(filter hd_clock_gate%,$(COMMON_MODULES))

define build_lists
RTL.$1  := $(COMMON_LISTS) $(if $(filter top,$1),$(foreach b,$(BLOCKS),rtl/$(b)/$(b).f)) $(if $(filter-out common,$1),rtl/$1/$1.f)
CHK.$1  := $(sort $(COMMON_CHK) $(wildcard $(if $(filter top,$1),$(foreach b,$(BLOCKS),rtl/$(b)/$(b)_chk.f)) rtl/$1/$1_chk.f))
TOPS.$1 := $(if $(filter common,$1),$(COMMON_MODULES),hd_$1)
endef
$(foreach unit,$(UNITS),$(eval $(call build_lists,$(unit))))

# -----------------------------------------------------------------------------
# Lint and elaboration
# -----------------------------------------------------------------------------
lint: $(UNITS:%=lint-%)
	test -n "$(UNITS)" || { echo "no file list rtl/<unit>/<unit>.f to lint"; exit 1; }
lint-%: FORCE
	mkdir -p $(BUILD)/lint/$*
	status=0; \
	$(foreach top,$(TOPS.$*),$(call LINT_VERILATOR,$(top),$(RTL.$*) $(MACROS_F) $(CHK.$*),$(BUILD)/lint/$*/$(top).log,$(filter $(BLOCKS),$*)) || status=1;) \
	$(call LINT_SLANG,$(TOPS.$*),$(RTL.$*) $(MACROS_F) $(CHK.$*),$(BUILD)/lint/$*/all-tops.log,$(filter $(BLOCKS),$*)) || status=1; \
	exit $$status
	echo "lint $*: clean ($(words $(TOPS.$*)) tops)"

elab: $(UNITS:%=elab-%)
	test -n "$(UNITS)" || { echo "no file list rtl/<unit>/<unit>.f to check"; exit 1; }
elab-%: FORCE
	mkdir -p $(BUILD)/elab/$*
	status=0; \
	$(foreach top,$(TOPS.$*),$(call ELAB_LINT,$(top),$(RTL.$*),$(BUILD)/elab/$*/$(top).log,$(CLOCK_GATES),$(MACRO_SOURCES)) || status=1;) \
	exit $$status
	echo "elab $*: clean ($(words $(TOPS.$*)) tops)"

# -----------------------------------------------------------------------------
# Tests
# -----------------------------------------------------------------------------
# Each tests.mk adds names to TESTS and sets <test>_TOP, _FLISTS, _SRCS, _DUT,
# _SEED and _KNOWN, optionally _SIM, and for a shared design part _PART,
# _PART_PARAMS, _PART_FLISTS and _TB_FLISTS (see dv/README.rst).
TESTS :=
define include_tests
TESTS_BEFORE := $$(TESTS)
include $1
UNIT_TESTS.$(call unit_of,$1) := $$(filter-out $$(TESTS_BEFORE),$$(TESTS))
endef
$(foreach file,$(wildcard dv/top/tests.mk dv/unit/*/tests.mk),$(eval $(call include_tests,$(file))))

$(if $(filter-out $(words $(TESTS)),$(words $(sort $(TESTS)))),$(error a test name is registered twice))
$(foreach test,$(TESTS),$(foreach field,TOP FLISTS SRCS DUT SEED,\
  $(if $($(test)_$(field)),,$(error test $(test) sets no $(test)_$(field)))))
$(foreach test,$(T),$(if $(filter $(test),$(TESTS)),,$(error no test named $(test))))
$(if $(UNIT),$(if $(UNIT_TESTS.$(UNIT)),,$(error no tests for unit $(UNIT))))

$(if $(GROUP),$(if $(filter $(GROUP),$(TEST_GROUPS)),,$(error no test group named $(GROUP))))

SELECTED := $(or $(T),$(if $(GROUP),$($(GROUP)_TESTS)),$(if $(UNIT),$(UNIT_TESTS.$(UNIT)),$(TESTS)))

# A run of the whole block takes gigabytes, so the simulator limits how many
# runs of these DUTs share the machine at once
SLOT_DUTS ?= hd_top

# A test runs in the simulators of its _SIM, or SIM_DEFAULT. SIM on the
# command line runs every selected test in the simulators it names instead.
sims_of = $(or $(SIM),$($1_SIM),$(SIM_DEFAULT))
$(foreach test,$(SELECTED),$(foreach sim,$(call sims_of,$(test)),$(if $(filter $(sim),$(SIMULATORS)),,\
  $(error test $(test): no simulator named $(sim), only $(SIMULATORS)))))
RESULTS := $(foreach test,$(SELECTED),$(foreach sim,$(call sims_of,$(test)),$(BUILD)/test/$(sim)/$(test).result))

# A part is named after its module and parameters. A simulator in SIM_PARTS
# builds it once, for the first selected test that uses it, before any of them.
empty :=
space := $(empty) $(empty)
part_name = $(if $($1_PART),$(subst $(space),,$($1_PART)$(subst =,-,$(addprefix .,$($1_PART_PARAMS)))))
part_dir  = $(if $(filter $1,$(SIM_PARTS)),$(if $(call part_name,$2),$(BUILD)/test/$1/$(call part_name,$2).part.obj))

$(foreach test,$(SELECTED),$(if $(call part_name,$(test)),$(if $(PART_TEST.$(call part_name,$(test))),,\
  $(eval PART_TEST.$(call part_name,$(test)) := $(test)))))
PARTS :=
$(foreach result,$(RESULTS),$(if $(call part_dir,$(notdir $(patsubst %/,%,$(dir $(result)))),$(basename $(notdir $(result)))),\
  $(eval PARTS += $(dir $(result))$(call part_name,$(basename $(notdir $(result)))).part)\
  $(eval $(result): $(dir $(result))$(call part_name,$(basename $(notdir $(result)))).part)))
PARTS := $(sort $(PARTS))

# Parts and the tests that wait for them start first, because they take the
# longest, and the other tests fill the remaining job slots meanwhile.
RESULTS := $(foreach result,$(RESULTS),$(if $(call part_dir,$(notdir $(patsubst %/,%,$(dir $(result)))),$(basename $(notdir $(result)))),$(result))) \
  $(foreach result,$(RESULTS),$(if $(call part_dir,$(notdir $(patsubst %/,%,$(dir $(result)))),$(basename $(notdir $(result)))),,$(result)))

# The runs of RUN_FIRST, which a tests.mk may list longest first, start ahead
# of the others, so that no long run starts late and ends the target alone
RUN_FIRST ?=
RESULTS := $(foreach test,$(RUN_FIRST),$(filter %/$(test).result,$(RESULTS))) \
  $(filter-out $(foreach test,$(RUN_FIRST),%/$(test).result),$(RESULTS))

# -----------------------------------------------------------------------------
# Groups
# -----------------------------------------------------------------------------
# A tests.mk may add groups to TEST_GROUPS and set <group>_TESTS, and the
# suite top <group>_TOP with its sources <group>_SRCS. Without T, the selected
# tests of a group that run in a simulator of SIM_GROUPS share one simulation,
# which runs them one after another on the file lists, DUT and seed of the
# first, and pays the simulator's start once. Each test still gets its own
# log, result file and line. A group takes the place in RESULTS of its first
# test, and a group with one selected test runs it alone.
$(foreach group,$(TEST_GROUPS),$(foreach field,TESTS TOP SRCS,\
  $(if $($(group)_$(field)),,$(error group $(group) sets no $(group)_$(field)))))
$(foreach group,$(TEST_GROUPS),$(foreach test,$($(group)_TESTS),\
  $(if $(filter $(test),$(TESTS)),,$(error group $(group): no test named $(test)))\
  $(if $(IN_GROUP.$(test)),$(error test $(test) is in groups $(IN_GROUP.$(test)) and $(group)))\
  $(eval IN_GROUP.$(test) := $(group))\
  $(foreach field,FLISTS DUT,$(if $(filter-out $($(test)_$(field)),$($(firstword $($(group)_TESTS))_$(field))),\
    $(error group $(group): $(test)_$(field) differs from the first test's)))))

group_members = $(foreach test,$($1_TESTS),$(if $(filter $(test),$(SELECTED)),$(if $(filter $2,$(call sims_of,$(test))),$(test))))

define group_rules
GROUP_RUNS += $(BUILD)/test/$2/$1.group
$(BUILD)/test/$2/$1.group: GROUP_TESTS := $3
GROUP_TESTS.$(BUILD)/test/$2/$1.group := $3
$(foreach test,$3,$(eval GROUP_OF.$(BUILD)/test/$2/$(test).result := $(BUILD)/test/$2/$1.group))
endef
GROUP_RUNS :=
$(if $(T),,$(foreach sim,$(SIM_GROUPS),$(foreach group,$(TEST_GROUPS),\
  $(if $(word 2,$(call group_members,$(group),$(sim))),\
    $(eval $(call group_rules,$(group),$(sim),$(call group_members,$(group),$(sim))))))))

# RUNS holds what make runs: each group once, in its first test's place, and
# every result outside a group. RUN_TEST gives the test whose DUT a run has.
RUNS :=
$(foreach result,$(RESULTS),$(if $(GROUP_OF.$(result)),\
  $(if $(filter $(GROUP_OF.$(result)),$(RUNS)),,$(eval RUNS += $(GROUP_OF.$(result)))),\
  $(eval RUNS += $(result))))
run_test = $(if $(filter %.group,$1),$(firstword $(GROUP_TESTS.$1)),$(basename $(notdir $1)))

# -----------------------------------------------------------------------------
# Memory slots
# -----------------------------------------------------------------------------
# A run of a DUT in SLOT_DUTS takes one of the SIM_SLOTS.<sim> slot locks in
# its simulator's folder before it starts, or <test>_SLOTS of them for a test
# that needs more memory, and holds SIM_SLOT_JOBS.<sim> of make's job tokens
# while it runs. While it waits for a slot it hands its own job back to make,
# so unit tests and lint use the cores meanwhile. Waiting runs take free
# slots in the order of their rank, which follows RUNS.
slot_runs = $(foreach run,$(RUNS),$(if $(filter $($(call run_test,$(run))_DUT),$(SLOT_DUTS)),\
  $(if $(SIM_SLOTS.$(notdir $(patsubst %/,%,$(dir $(run))))),$(run))))
SLOT_RUNS := $(call slot_runs)
RUNS      := $(SLOT_RUNS) $(filter-out $(SLOT_RUNS),$(RUNS))
$(foreach rank,$(shell seq 1 $(words $(SLOT_RUNS))),$(eval $(word $(rank),$(SLOT_RUNS)): SLOT_RANK := $(rank)))

# The job tokens of a parallel make come from its jobserver, a named pipe or a
# pair of descriptors given in MAKEFLAGS. Without one, make runs a job at a
# time and a run needs no token.
jobserver_open = jobserver_read=; jobserver_write=; jobserver_size=; \
  for word in $$MAKEFLAGS; do case $$word in \
    -j[0-9]*) jobserver_size=$${word\#-j} ;; \
    --jobserver-auth=fifo:*) exec {jobserver_read}<> "$${word\#--jobserver-auth=fifo:}"; \
      jobserver_write=$$jobserver_read ;; \
    --jobserver-auth=*,*) pair=$${word\#--jobserver-auth=}; \
      [ -e /proc/$$BASHPID/fd/$${pair%,*} ] && { jobserver_read=$${pair%,*}; jobserver_write=$${pair\#*,}; } ;; \
  esac; done;

# $(call jobserver_put,COUNT) and $(call jobserver_take,COUNT); a run takes
# no more tokens than make has jobs
jobserver_put = [ -z "$$jobserver_write" ] || for ((token = 0; token < $1; token++)); do \
  printf + >&$$jobserver_write; done;
jobserver_take = [ -z "$$jobserver_read" ] || for ((token = 0; token < $1; token++)); do \
  IFS= read -r -n 1 -u $$jobserver_read byte; done;

# A ticket holds the waiting shell's process ID and start time, so that the
# ticket of a shell that died is passed over
process_start = { read -r -a fields < /proc/$1/stat && echo "$${fields[21]}"; } 2> /dev/null
ticket_live   = { read -r pid start < $1 && [ "$$($(call process_start,$$pid))" = "$$start" ]; } 2> /dev/null

# $(call slot_take,DIR,SLOTS,RANK,JOBS,LOG,WEIGHT): wait for WEIGHT of the
# slots at once and for JOBS tokens; the slots are held until the calling
# shell ends
slot_take = $(jobserver_open) queue=$1/slot-queue; mkdir -p $$queue; \
  printf -v ticket '%s/%05d' $$queue $3; \
  echo "$$BASHPID $$($(call process_start,$$BASHPID))" > $$ticket; \
  $(call jobserver_put,1) \
  job_count=$4; [ -z "$$jobserver_size" ] || [ $$job_count -le $$jobserver_size ] || job_count=$$jobserver_size; \
  need=$$(( $6 < $2 ? $6 : $2 )); waiting=$$(date +%s.%N); taken=(); got=0; slots=; \
  while [ $$got -lt $$need ]; do \
    ahead=; \
    for other in $$queue/*; do \
      [[ $$other < $$ticket ]] || break; \
      if $(call ticket_live,$$other); then ahead=1; break; fi; \
    done; \
    for ((number = 1; number <= $2 && ! ahead && got < need; number++)); do \
      exec {slot_lock}> $1/slot.$$number; \
      if flock -n $$slot_lock; then taken+=($$slot_lock); got=$$((got + 1)); slots="$$slots $$number"; \
      else exec {slot_lock}>&-; fi; \
    done; \
    if [ $$got -lt $$need ]; then \
      for slot_lock in "$${taken[@]}"; do exec {slot_lock}>&-; done; \
      taken=(); got=0; slots=; sleep 2; \
    fi; \
  done; \
  rm -f $$ticket; \
  exec {token_lock}> $1/slot-tokens; flock $$token_lock; $(call jobserver_take,$$job_count) exec {token_lock}>&-; \
  echo "slot$$slots of $2 taken after $$($(call seconds_since,$$waiting)) s" >> $5;

# $(call slot_give): hand back all but the job that make counts
slot_give = $(call jobserver_put,$$((job_count - 1)))
SLOT_JOBS = $(or $(SIM_SLOT_JOBS.$(*D)),1)

# $(call seconds_since,START): wall time from START (date +%s.%N) to now
seconds_since = awk -v start=$1 -v end=$$(date +%s.%N) 'BEGIN { printf "%.1f", end - start }'

# $(call processor_seconds,FILE): user and system time of the children, from
# the output of the shell's times, which must run in the recipe's own shell
processor_seconds = awk 'END { sub(/m/, " ", $$1); sub(/m/, " ", $$2); split($$1, user, " "); \
  split($$2, kernel, " "); printf "%.1f", 60 * (user[1] + kernel[1]) + user[2] + kernel[2] }' $1

# $(call log_processor,LOG): the processor seconds on the last line of a run's
# or part's own log, or - where there is none
log_processor = { sed -n 's/.*; processor time \([0-9.]*\) s$$/\1/p' $1 2> /dev/null | tail -n 1 | grep . || echo -; }

# $(call suite_tests,SIM,PART): the selected tests that run in SIM with PART
# as their part and name a suite (_SUITE), which the part's build then builds
suite_tests = $(foreach test,$(SELECTED),$(if $($(test)_SUITE),$(if $(filter $1,$(call sims_of,$(test))),\
  $(if $(filter $2,$(call part_name,$(test))),$(test)))))

# The part file holds "built" and the build's wall time, or the reason why
# not, which fails every test that uses the part.
$(BUILD)/test/%.part: FORCE
	+dir=$(@D)/$(*F).part.obj; log=$(@D)/$(*F).part.log; start=$$(date +%s.%N); \
	mkdir -p $$dir; rm -f $$log $@; \
	if ( $(call SIM_PART.$(*D),$(PART_TEST.$(*F)),$(@D)/$(*F).part.obj,$(@D)/$(*F).part.log,$(call suite_tests,$(*D),$(*F))) ); then \
	  echo "built $$($(call seconds_since,$$start))" > $@; \
	else \
	  echo "part $(*F) failed to build ($$log)" > $@; \
	fi; \
	times > $@.times; cpu=$$($(call processor_seconds,$@.times)); rm -f $@.times; \
	echo "wall time: build $$($(call seconds_since,$$start)) s; processor time $$cpu s" >> $$log

# A run passes when the simulator exits 0 and the last RESULT line of its log
# is "RESULT: PASS <test>". The result file holds status, simulator, test,
# wall time in seconds (build and run, not the shared part or the wait for a
# slot) and reason; a test with a known issue is reported but does not fail
# the target.
$(BUILD)/test/%.result: FORCE
	+sim=$(*D); test=$(*F); dir=$(@D); log=$(@D)/$(*F).log; why=; start=$$(date +%s.%N); \
	mkdir -p $$dir; rm -f $$log $@; \
	part='$(call part_dir,$(*D),$(*F))'; \
	[ -z "$$part" ] || [ "$$(cut -d' ' -f1 $${part%.obj} 2> /dev/null)" = built ] \
	  || { why="$$(cat $${part%.obj} 2> /dev/null || echo "part $${part%.obj} not built")"; echo "$$why" > $$log; }; \
	[ -n "$$why" ] || ( $(call SIM_BUILD.$(*D),$(*F),$(@D)/$(*F).obj,$(@D)/$(*F).log,$(call part_dir,$(*D),$(*F))) ) \
	  || why="build failed"; \
	built=$$($(call seconds_since,$$start)); ran=0.0; \
	waited=0; \
	if [ -z "$$why" ]; then \
	  ran_start=$$(date +%s.%N); \
	  ( $(if $(SLOT_RANK),$(call slot_take,$(@D),$(SIM_SLOTS.$(*D)),$(SLOT_RANK),$(SLOT_JOBS),$$log,$(or $($(*F)_SLOTS),1))) \
	    $(call SIM_RUN.$(*D),$(*F),$(@D)/$(*F).obj,$(@D)/$(*F).log); status=$$?; \
	    $(if $(SLOT_RANK),$(slot_give)) exit $$status ); status=$$?; \
	  waited=$$(sed -n 's/^slot[0-9 ]* of [0-9]* taken after \([0-9.]*\) s$$/\1/p' $$log | tail -n 1); \
	  waited=$${waited:-0}; \
	  ran=$$(awk -v all=$$($(call seconds_since,$$ran_start)) -v waited=$$waited 'BEGIN { printf "%.1f", all - waited }'); \
	  [ $$status -eq 0 ] || why="exit status $$status"; \
	  [ $$status -ne 124 ] || why="timed out after $(TEST_TIMEOUT) s"; \
	fi; \
	last=$$(grep -a '^RESULT:' $$log | tail -n 1); \
	[ -n "$$why" ] || [ "$$last" = "RESULT: PASS $$test" ] || why="$${last:-no RESULT line}"; \
	total=$$(awk -v all=$$($(call seconds_since,$$start)) -v waited=$$waited 'BEGIN { printf "%.1f", all - waited }'); \
	times > $@.times; cpu=$$($(call processor_seconds,$@.times)); rm -f $@.times; \
	echo "wall time: build $$built s, run $$ran s, total $$total s, slot wait $$waited s; processor time $$cpu s" >> $$log; \
	result=$$([ -z "$$why" ] && echo PASS || echo FAIL); \
	known='$(subst ',,$($(*F)_KNOWN))'; \
	[ -z "$$known" ] || { result=KNOWN-$$result; why="$${why:+$$why; }known issue: $$known"; }; \
	echo "$$result $$sim $$test $$total s$${why:+ ($$why)}" | tee $@

# A group writes the result file of each of its tests from its own log,
# which it splits at the suite's start lines into one log a test; the lines
# before the first start line go to the first test's log. A test passes when
# its own last RESULT line is "RESULT: PASS <test>" and its part of the log
# holds no error line of the simulator (SIM_ERROR_LINE.<sim>). A non-zero exit
# fails every test with such a line, and the test that ran last when there is
# none, or every test when the run reached its end. A test that the run never
# started fails. The wall time of a test runs from its start line to the next
# one, the first test's from the group's start, build included. The group
# may take as long as TEST_TIMEOUT for each of its tests.
$(BUILD)/test/%.group: FORCE
	+sim=$(*D); group=$(*F); dir=$(@D); log=$(@D)/$(*F).log; times=$(@D)/$(*F).times; \
	status=0; why=; start=$$(date +%s.%N); \
	mkdir -p $(@D)/$(*F).obj; rm -f $$log $$times $@ $(foreach test,$(GROUP_TESTS),$(@D)/$(test).result $(@D)/$(test).log); \
	{ $(foreach test,$(GROUP_TESTS),echo '`HD_SUITE_TEST($(test), $($(test)_SEED))';) } > $(@D)/$(*F).obj/hd_suite_tests.svh; \
	( $(call SIM_BUILD.$(*D),$(*F),$(@D)/$(*F).obj,$$log,) ) || { status=1; why="build failed"; }; \
	waited=0; \
	if [ -z "$$why" ]; then \
	  ( $(if $(SLOT_RANK),$(call slot_take,$(@D),$(SIM_SLOTS.$(*D)),$(SLOT_RANK),$(SLOT_JOBS),$$log,$(or $($(*F)_SLOTS),1))) \
	    $(call SIM_GROUP_RUN.$(*D),$(*F),$(GROUP_TESTS),$(@D)/$(*F).obj,$$log,$$times); status=$$?; \
	    $(if $(SLOT_RANK),$(slot_give)) exit $$status ); status=$$?; \
	  waited=$$(sed -n 's/^slot[0-9 ]* of [0-9]* taken after \([0-9.]*\) s$$/\1/p' $$log | tail -n 1); \
	  waited=$${waited:-0}; \
	  [ $$status -eq 0 ] || why="exit status $$status"; \
	  [ $$status -ne 124 ] || why="timed out after $$(( $(TEST_TIMEOUT) * $(words $(GROUP_TESTS)) )) s"; \
	fi; \
	end=$$(date +%s.%N); \
	times > $@.times; cpu=$$($(call processor_seconds,$@.times)); rm -f $@.times; \
	total=$$(awk -v all=$$($(call seconds_since,$$start)) -v waited=$$waited 'BEGIN { printf "%.1f", all - waited }'); \
	error_lines=$$(grep -Eac '$(SIM_ERROR_LINE.$(*D))' $$log); \
	last_started=$$(sed -n 's/^SUITE: start \([^ ]*\) .*/\1/p' $$log | tail -n 1); \
	ended=$$(grep -ac '^SUITE: end' $$log); \
	first=1; \
	$(foreach test,$(GROUP_TESTS),$(call group_result,$(test))) \
	echo "wall time: total $$total s, slot wait $$waited s; processor time $$cpu s" >> $$log; \
	echo "$(words $(GROUP_TESTS)) tests, $${why:-exit status 0}, $$total s" > $@

# $(call group_result,TEST): TEST's log, result file and line, in the shell
# of the group's recipe
group_result = test=$1; test_log=$$dir/$1.log; test_why=; \
  awk -v name=$1 -v on=$$first '/^SUITE: (start|end)/ { on = ($$2 == "start" && $$3 == name) } on' $$log > $$test_log; \
  test_start=$$(awk -v name=$1 '$$1 == name { print $$2 }' $$times 2> /dev/null); \
  test_end=$$(awk -v name=$1 'found { print $$2; exit } $$1 == name { found = 1 }' $$times 2> /dev/null); \
  [ $$first -eq 0 ] || test_start=$$start; test_end=$${test_end:-$$end}; \
  if ! grep -aq '^SUITE: start $1 ' $$log; then \
    test_why="not run, the group ended first$${why:+ with $$why}"; test_start=$$end; \
  else \
    test_last=$$(grep -a '^RESULT:' $$test_log | tail -n 1); \
    [ "$$test_last" = "RESULT: PASS $1" ] || test_why="$${test_last:-no RESULT line}"; \
    if [ $$status -ne 0 ] && { grep -Eaq '$(SIM_ERROR_LINE.$(*D))' $$test_log \
      || { [ $$error_lines -eq 0 ] && { [ $$ended -gt 0 ] || [ "$$last_started" = $1 ]; }; }; }; then \
      test_why="$$why$${test_why:+; $$test_why}"; \
    fi; \
  fi; \
  seconds=$$(awk -v from=$$test_start -v to=$$test_end 'BEGIN { printf "%.1f", to - from }'); \
  echo "wall time: run $$seconds s in group $$group ($$group.log), slot wait $$waited s; processor time of the group $$cpu s" >> $$test_log; \
  result=$$([ -z "$$test_why" ] && echo PASS || echo FAIL); \
  known='$(subst ',,$($1_KNOWN))'; \
  [ -z "$$known" ] || { result=KNOWN-$$result; test_why="$${test_why:+$$test_why; }known issue: $$known"; }; \
  echo "$$result $$sim $1 $$seconds s$${test_why:+ ($$test_why)}" | tee $$dir/$1.result; \
  first=0;

test: $(PARTS) $(RUNS) | $(filter lint elab,$(MAKECMDGOALS))
	results="$$(cat /dev/null $(RESULTS))"; \
	passed=$$(grep -cE '^(KNOWN-)?PASS' <<< "$$results"); \
	failed=$$(grep -c '^FAIL' <<< "$$results"); \
	echo "slowest runs, wall and processor time:"; \
	{ for result in $(RESULTS); do \
	    read -r state sim test seconds rest < $$result; \
	    echo "$$seconds $$($(call log_processor,$${result%.result}.log)) $$sim $$test"; \
	  done; \
	  for part in $(PARTS); do \
	    read -r state seconds < $$part; \
	    [ "$$state" != built ] || echo "$$seconds $$($(call log_processor,$$part.log)) $$(basename $$(dirname $$part)) part:$$(basename $$part .part)"; \
	  done; } | sort -k1,1gr | head -n 10 | awk '{ printf "  %8.1f s %8s s  %s %s\n", $$1, $$2, $$3, $$4 }'; \
	parts=$$(for part in $(PARTS); do $(call log_processor,$$part.log); done | awk '{ sum += $$1 } END { printf "%.1f", sum }'); \
	runs=$$(for run in $(RUNS); do $(call log_processor,$${run%.*}.log); done | awk '{ sum += $$1 } END { printf "%.1f", sum }'); \
	echo "processor time: $$parts s in parts, $$runs s in runs"; \
	grep -E '^(FAIL|KNOWN)' <<< "$$results" | sed 's/^/  /'; \
	known=$$(grep -c '^KNOWN-FAIL' <<< "$$results"); \
	[ $$known -eq 0 ] || echo "$$known runs of known issues failed and are not counted"; \
	echo "$$passed passed, $$failed failed"; \
	[ $$failed -eq 0 ]

# -----------------------------------------------------------------------------
# Mutants
# -----------------------------------------------------------------------------
-include dv/mutants/mutants.mk

# -----------------------------------------------------------------------------
# Synthesis and protocol models
# -----------------------------------------------------------------------------
TOP ?= hd_top

# The block is built from its units. Each unit of SYNTH_UNITS is synthesized
# alone into $(BUILD)/synth/<unit>/, and again only when its sources, the
# constraints or the scripts change. The engine is built once with
# engine_index as a port, and its netlist serves all its instances. The top's
# own logic and the host unit, whose ports take the top's parameters, are then
# synthesized with the units as black boxes. Each of these netlists is then
# buffered as the layout's first repair would buffer it, and the block is
# timed over the buffered netlists with the block's constraints. The target
# fails unless every part's layout estimate and the block meet the clock and
# the block holds exactly the cells and macros of its parts.
SYNTH_SDC   := syn/hd.sdc
SYNTH_UNITS := hd_pbuf hd_parse hd_mem hd_engine hd_bind hd_egress hd_age hd_ret_mem hd_ret \
  hd_cmgr hd_seg hd_ftab
SYNTH_LISTS.hd_ret_mem := $(RTL.ret)
synth_lists = $(or $(SYNTH_LISTS.$1),$(RTL.$(1:hd_%=%)))
FLIST ?= $(call synth_lists,$(TOP))

# SYNTH_SLOT runs a unit synthesis, and SYNTH_SLOT_LARGE a large one and the
# timing of the block, in a memory slot of a shared machine; both are empty
# by default
SYNTH_SLOT       ?=
SYNTH_SLOT_LARGE ?= $(SYNTH_SLOT)
SYNTH_LARGE      := hd_ftab hd_seg hd_cmgr hd_ret
synth_slot = $(if $(filter $1,$(SYNTH_LARGE)),$(SYNTH_SLOT_LARGE),$(SYNTH_SLOT))

SYNTH_BLOCK := $(BUILD)/synth/hd_top
SYNTH_PART  := $(SYNTH_BLOCK)/top

define synth_unit
$(BUILD)/synth/$1/$1.v: $(call synth_lists,$1) $(foreach list,$(call synth_lists,$1),$(call flist_sources,$(list))) \
  $(SYNTH_SDC) tools/synth.tcl
	rm -f $$@ $$(@D)/*.rpt $$(@D)/summary.txt && mkdir -p $$(@D)
	{ $$(call SYNTH,$1,$(call synth_lists,$1),$(SYNTH_SDC),$$(@D),,$(call synth_slot,$1)); } || { rm -f $$@; false; }
endef
$(foreach unit,$(SYNTH_UNITS),$(eval $(call synth_unit,$(unit))))

# Each netlist of the block is buffered into <dir>/repair/ as the layout's
# first repair would buffer it, and the block is timed over these netlists
define synth_repair
$(BUILD)/synth/$1/repair/$1.v: $(BUILD)/synth/$1/$1.v $(SYNTH_SDC) tools/synth_repair.tcl
	rm -rf $$(@D) && mkdir -p $$(@D)
	{ $$(call SYNTH_REPAIR,$1,$$<,$(SYNTH_SDC),$$(@D),$(call synth_slot,$1)); } || { rm -f $$@; false; }
endef
$(foreach unit,$(SYNTH_UNITS),$(eval $(call synth_repair,$(unit))))

# The top's own logic and hd_host, with the units as black boxes
$(SYNTH_PART)/hd_top.v: $(RTL.top) $(foreach list,$(RTL.top),$(call flist_sources,$(list))) $(SYNTH_SDC) tools/synth.tcl
	rm -f $@ $(@D)/*.rpt $(@D)/summary.txt && mkdir -p $(@D)
	{ $(call SYNTH,hd_top,$(RTL.top),$(SYNTH_SDC),$(@D),$(SYNTH_UNITS)); } || { rm -f $@; false; }

ifeq ($(TOP),hd_top)
synth:
	failed=; \
	for unit in $(SYNTH_UNITS); do \
	  echo "synthesis of $$unit"; \
	  $(MAKE) $(BUILD)/synth/$$unit/repair/$$unit.v || failed="$$failed $$unit"; \
	done; \
	if [ -n "$$failed" ]; then \
	  echo "FAILED: no buffered netlist of$$failed, so the block is not timed"; \
	  $(call SYNTH_SUMMARY,,,$(SYNTH_UNITS:%=$(BUILD)/synth/%),$(BUILD)/synth/summary.txt); \
	  exit 1; \
	fi
	$(MAKE) $(SYNTH_PART)/hd_top.v
	$(call SYNTH_REPAIR_OWN,hd_top,$(SYNTH_PART)/hd_top.v,$(SYNTH_SDC),$(SYNTH_PART)/repair,$(SYNTH_UNITS))
	rm -f $(SYNTH_BLOCK)/*.rpt
	{ $(call SYNTH_TIME,hd_top,$(SYNTH_PART)/repair/hd_top.v $(foreach unit,$(SYNTH_UNITS),$(BUILD)/synth/$(unit)/repair/$(unit).v),$(SYNTH_SDC),$(SYNTH_BLOCK),$(SYNTH_SLOT_LARGE)); } \
	  || echo "FAILED: the block was not timed"; \
	$(call SYNTH_SUMMARY,$(SYNTH_BLOCK),$(SYNTH_PART),$(SYNTH_UNITS:%=$(BUILD)/synth/%),$(BUILD)/synth/summary.txt)
else ifeq ($(filter $(TOP),$(SYNTH_UNITS)) $(origin FLIST),$(TOP) file)
synth: $(BUILD)/synth/$(TOP)/$(TOP).v
	cat $(BUILD)/synth/$(TOP)/summary.txt $(BUILD)/synth/$(TOP)/results.rpt
else
synth:
	test -n "$(FLIST)" || { echo "no file list for $(TOP): give FLIST='lists'"; exit 1; }
	mkdir -p $(BUILD)/synth/$(TOP)
	$(call SYNTH,$(TOP),$(FLIST),$(SYNTH_SDC),$(BUILD)/synth/$(TOP),,$(call synth_slot,$(TOP)))
endif

# -----------------------------------------------------------------------------
# Place and route
# -----------------------------------------------------------------------------
# Every unit is laid out, whole or module by module, as its file in
# syn/pnr/units/ sets: PNR_MODULES.<unit> names the modules (the unit itself
# when it is laid out whole), each taken at the parameters of
# PNR_PARAMS.<module>. A module is synthesized with its inner stages, laid
# out by the flow from PNR_CONFIG and the block's constraints, and checked:
# every net routed, no violation left by the router, setup and hold slack of
# zero or more at both corners, the routed netlist proved equal to the
# module's RTL, and the unit tests of PNR_TESTS.<module> run with the routed
# netlist in place of the module's RTL, without the checkers, which look into
# the RTL. Such a run defines ROUTED_<module>, so that a testbench can leave
# out what it reads inside that module. TOP names a unit or a module; by
# default every module of every unit is laid out, and the target fails when a
# unit has no layout. PNR_SLOT names a command that runs each layout in a
# memory slot of a shared machine.
PNR_CONFIG := syn/pnr/config.mk
PNR_SDC    := $(SYNTH_SDC)
PNR_SLOT   ?=
PNR_UNITS  :=
PNR_BLOCK_UNITS := $(sort $(SYNTH_UNITS) hd_host)

# A module with an interface port has it as flat ports in its netlist. Its
# shell in dv/pnr takes the RTL's ports and holds the netlist, whose module
# is renamed <module>_routed for these runs (PNR_SHELL.<module>). A module
# laid out at other parameters than its default has a shell too.
include $(sort $(wildcard syn/pnr/units/*.mk))
PNR_MISSING := $(filter-out $(PNR_UNITS),$(PNR_BLOCK_UNITS))

PNR_ALL := $(foreach unit,$(PNR_UNITS),$(PNR_MODULES.$(unit)))
$(foreach unit,$(PNR_UNITS),$(foreach module,$(PNR_MODULES.$(unit)),$(eval PNR_UNIT.$(module) := $(unit))))
PNR_SELECTED := $(if $(filter hd_top,$(TOP)),$(PNR_ALL),$(or $(PNR_MODULES.$(TOP)),$(filter $(TOP),$(PNR_ALL))))

$(foreach module,$(PNR_ALL),$(foreach test,$(PNR_TESTS.$(module)),\
  $(if $(filter $(test),$(TESTS)),,$(error PNR_TESTS.$(module) names no test $(test)))))

ifneq ($(filter pnr,$(MAKECMDGOALS)),)
$(if $(PNR_SELECTED),,$(error make pnr: $(TOP) is neither a unit of PNR_UNITS nor one of its modules))
endif

# $(call pnr_lists,MODULE): the file lists of the module's unit, as its
# synthesis takes them
pnr_lists = $(call synth_lists,$(PNR_UNIT.$1))
# $(call pnr_source,MODULE): the module's own RTL file
pnr_source = $(filter %/$1.sv,$(foreach list,$(call pnr_lists,$1),$(call flist_sources,$(list))))

define pnr_synth
$(BUILD)/pnr/$1/synth/$1.v: $(call pnr_lists,$1) $(foreach list,$(call pnr_lists,$1),$(call flist_sources,$(list))) \
  $(SYNTH_SDC) tools/synth.tcl
	rm -rf $$(@D) && mkdir -p $$(@D)
	{ $$(call SYNTH,$1,$(call pnr_lists,$1),$(SYNTH_SDC),$$(@D),,,$$(@D)/stages,$(PNR_PARAMS.$1)); } || { rm -f $$@; false; }
endef
$(foreach module,$(PNR_ALL),$(eval $(call pnr_synth,$(module))))

# The summary of each module holds its figures and one line per check, PASS
# or FAIL with the reason. Every check runs that has its inputs, and the
# target fails if any check fails or can't run.
# The layouts run one after another, each on every core, because several
# large layouts at once outgrow the memory of an 8-core machine of 24 GB
.NOTPARALLEL: pnr
pnr: $(PNR_SELECTED:%=pnr-%)
	for module in $(PNR_SELECTED); do cat $(BUILD)/pnr/$$module/summary.txt; done
	$(if $(and $(filter hd_top,$(TOP)),$(PNR_MISSING)),echo "FAILED: no layout of $(PNR_MISSING)"; exit 1)

# make pnr-block runs the block's synthesized netlist, the top's own netlist
# and one netlist of each unit as make synth builds them, one after another
# so that the large syntheses do not share the machine, through
# PNR_BLOCK_TEST four-state, with the RAM macros' models of the RTL runs and
# without the checkers. Every register starts unknown. The test must pass,
# and PNR_BLOCK_CHECK, bound into hd_top, must find every valid, ready and
# interrupt output known at every clock edge out of reset, from the first
# cycle after each reset. Plain make pnr does not run it: the run held over
# 12 GB, more than a memory slot of the shared machine, and the kernel
# stopped it there (README, section 5.1).
PNR_BLOCK_TEST     := top_reset_access
PNR_BLOCK_CHECK    := dv/pnr/hd_top_xcheck.sv
PNR_BLOCK_NETLISTS := $(SYNTH_PART)/hd_top.v $(foreach unit,$(SYNTH_UNITS),$(BUILD)/synth/$(unit)/$(unit).v)
PNR_BLOCK_LISTS    := rtl/common/common.f rtl/common/macros.f dv/top/env/env.f dv/top/model/model.f
PNR_BLOCK_TIMEOUT  ?= 5400

pnr-block: TEST_TIMEOUT = $(PNR_BLOCK_TIMEOUT)
pnr-block: FORCE
	rm -rf $(BUILD)/pnr/block && mkdir -p $(BUILD)/pnr/block
	for netlist in $(PNR_BLOCK_NETLISTS); do \
	  $(MAKE) $$netlist || { echo "FAIL simulation $(PNR_BLOCK_TEST): no netlist $$netlist" \
	    | tee $(BUILD)/pnr/block/summary.txt; exit 1; }; \
	done
	dir=$(BUILD)/pnr/block; summary=$$dir/summary.txt; log=$$dir/$(PNR_BLOCK_TEST).log; \
	rm -f $$log; \
	echo "block netlist: $(words $(PNR_BLOCK_NETLISTS)) netlists of make synth" > $$summary; \
	printf '%s\n' $(foreach list,$(PNR_BLOCK_LISTS),$(call flist_sources,$(list))) > $$dir/sources.f; \
	start=$$(date +%s); code=0; \
	$(PNR_SLOT) $(call PNR_SIM,$(PNR_BLOCK_TEST),$$dir/sources.f,$(PNR_BLOCK_NETLISTS) $(PNR_BLOCK_CHECK),$$log) || code=$$?; \
	seconds=$$(( $$(date +%s) - start )); \
	last=$$(grep -a '^RESULT:' $$log | tail -n 1); \
	xcheck=$$(grep -a '^XCHECK: [0-9]* cycles' $$log | tail -n 1); \
	errors=$$(grep -aEc '$(SIM_ERROR_LINE.$(SIM_EVENT))' $$log); \
	status=0; \
	if [ $$code -eq 0 ] && [ "$$last" = "RESULT: PASS $(PNR_BLOCK_TEST)" ] && [ "$$errors" -eq 0 ]; then \
	  echo "PASS simulation $(PNR_BLOCK_TEST) on the block's synthesized netlist ($$seconds s)" >> $$summary; \
	else \
	  echo "FAIL simulation $(PNR_BLOCK_TEST): exit $$code, $${last:-no RESULT line}, $$errors error lines ($$log)" >> $$summary; status=1; \
	fi; \
	if [[ "$$xcheck" =~ ^XCHECK:\ ([0-9]+)\ cycles\ out\ of\ ([0-9]+)\ resets\ checked,\ 0\ with ]] \
	  && [ $${BASH_REMATCH[1]} -gt 0 ] && [ $${BASH_REMATCH[2]} -gt 0 ]; then \
	  echo "PASS control outputs known out of reset: $${xcheck#XCHECK: }" >> $$summary; \
	else \
	  echo "FAIL control outputs known out of reset: $${xcheck:-no XCHECK count} ($$log)" >> $$summary; status=1; \
	fi; \
	cat $$summary; exit $$status
$(foreach module,$(PNR_ALL),$(eval pnr-$(module): $(BUILD)/pnr/$(module)/synth/$(module).v))
pnr-%: FORCE
	dir=$(BUILD)/pnr/$*; summary=$$dir/summary.txt; status=0; \
	rm -rf $$dir/layout $$dir/equiv $$dir/sim && mkdir -p $$dir/layout $$dir/sim; \
	echo "module $* of $(PNR_UNIT.$*)" > $$summary; \
	sed -n 's/^cells /synthesis cells /p; s/^area /synthesis area_um2 /p' $$dir/synth/results.rpt >> $$summary; \
	start=$$(date +%s); \
	if { $(call PNR_FLOW,$*,$(BUILD)/pnr/$*/synth/$*.v,$(PNR_SDC),$(PNR_CONFIG),$(BUILD)/pnr/$*/layout,$(PNR_SLOT)); }; then \
	  echo "layout_seconds $$(( $$(date +%s) - start ))" >> $$summary; \
	  $(call PNR_CHECK,$(BUILD)/pnr/$*/layout,$*,$$summary) || status=1; \
	else \
	  echo "layout_seconds $$(( $$(date +%s) - start ))" >> $$summary; \
	  echo "FAIL layout: the flow stopped ($$dir/layout/flow.log)" >> $$summary; status=1; \
	fi; \
	netlist=$(call PNR_RESULTS,$(BUILD)/pnr/$*/layout,$*)/6_final.v; \
	if [ ! -s $$netlist ]; then \
	  echo "FAIL equivalence: no routed netlist" >> $$summary; \
	  echo "FAIL simulation: no routed netlist" >> $$summary; cat $$summary; exit 1; \
	fi; \
	start=$$(date +%s); \
	if { $(call PNR_EQUIV,$*,$(call pnr_lists,$*),$$netlist,$$dir/synth/stages,$$dir/equiv,$(PNR_PARAMS.$*)); }; then \
	  echo "PASS equivalence of the routed netlist to the RTL ($$(( $$(date +%s) - start )) s)" >> $$summary; \
	else \
	  echo "FAIL equivalence: no proof ($$dir/equiv/equiv.log)" >> $$summary; status=1; \
	fi; \
	test -n "$(PNR_TESTS.$*)" || { echo "FAIL simulation: no test named in PNR_TESTS.$*" >> $$summary; status=1; }; \
	sim_netlist=$$netlist; \
	if [ -n "$(PNR_SHELL.$*)" ]; then \
	  sed -E 's/^module $* ?\(/module $*_routed (/' $$netlist > $$dir/sim/$*_routed.v; \
	  sim_netlist="$$dir/sim/$*_routed.v $(PNR_SHELL.$*)"; \
	fi; \
	$(foreach test,$(PNR_TESTS.$*),\
	  list=$$dir/sim/$(test).f; log=$$dir/sim/$(test).log; \
	  printf '%s\n' +define+ROUTED_$* $(filter-out $(call pnr_source,$*),$(foreach list,$(filter-out %_chk.f,$($(test)_FLISTS)),$(call flist_sources,$(list)))) > $$list; \
	  start=$$(date +%s); code=0; \
	  $(call PNR_SIM,$(test),$$list,$$sim_netlist,$$log) || code=$$?; \
	  last=$$(grep -a '^RESULT:' $$log | tail -n 1); \
	  if [ $$code -eq 0 ] && [ "$$last" = "RESULT: PASS $(test)" ]; then \
	    echo "PASS simulation $(test) on the routed netlist ($$(( $$(date +%s) - start )) s)" >> $$summary; \
	  else \
	    echo "FAIL simulation $(test): exit $$code, $${last:-no RESULT line} ($$log)" >> $$summary; status=1; \
	  fi;) \
	cat $$summary; \
	exit $$status

# -----------------------------------------------------------------------------
# Coverage
# -----------------------------------------------------------------------------
# COVERAGE, which the coverage goal sets, builds the block's part and the
# suite of the cycle-based simulator with coverage counters, and each
# top-level run of the suite then writes its own counts into its build
# folder. The coverage target runs no test. It merges the counts of the
# selected runs of make test, in the same call or an earlier one, and
# reports lines and branches of rtl/ by unit and in total, less the
# exclusions of dv/coverage/exclusions.txt, with the cover points of the
# harness. A selected run without counts fails it. A total below
# COVERAGE_TARGET fails it too, unless COVERAGE_KNOWN names the known issue.
COVERAGE        ?= $(if $(filter coverage,$(MAKECMDGOALS)),1)
COVERAGE_TARGET := 90
COVERAGE_KNOWN  := lines and branches below the target (Hiddenite-DPI Known Issues, section 5)
COVERAGE_DIR    := $(BUILD)/coverage
COVERAGE_EXCLUDE := dv/coverage/exclusions.txt
COVERAGE_POINTS  := dv/top/env/hd_tb_cover.sv
COVERAGE_TESTS  := $(foreach test,$(SELECTED),$(if $($(test)_SUITE),$(if $(filter $(SIM_CYCLE),$(call sims_of,$(test))),$(test))))
COVERAGE_FILES  := $(foreach test,$(COVERAGE_TESTS),$(call COVERAGE_FILE.$(SIM_CYCLE),$(BUILD)/test/$(SIM_CYCLE)/$(test).obj))

coverage: | $(filter test,$(MAKECMDGOALS))
	test -n "$(COVERAGE_TESTS)" || { echo "coverage: no selected top-level run of the cycle-based simulator"; exit 1; }
	mkdir -p $(COVERAGE_DIR)
	rm -f $(COVERAGE_DIR)/*
	missing=0; \
	for file in $(COVERAGE_FILES); do \
	  [ -s $$file ] || { echo "coverage: no counts in $$file"; missing=$$((missing + 1)); }; \
	done; \
	[ $$missing -eq 0 ] || { echo "FAILED: $$missing of $(words $(COVERAGE_FILES)) runs left no counts"; exit 1; }
	$(call COVERAGE_INFO,$(COVERAGE_FILES),$(COVERAGE_DIR)/merged.info,$(COVERAGE_DIR)/merge.log)
	status=0; \
	python3 dv/coverage/coverage_report.py --info $(COVERAGE_DIR)/merged.info --root rtl \
	  --exclude $(COVERAGE_EXCLUDE) --points $(COVERAGE_POINTS) --target $(COVERAGE_TARGET) \
	  --runs $(words $(COVERAGE_FILES)) > $(COVERAGE_DIR)/summary.txt || status=$$?; \
	cat $(COVERAGE_DIR)/summary.txt; \
	if [ $$status -eq 2 ] && [ -n '$(COVERAGE_KNOWN)' ]; then \
	  echo "KNOWN-FAIL coverage: known issue: $(COVERAGE_KNOWN)"; \
	elif [ $$status -ne 0 ]; then \
	  echo "FAILED: coverage ($(COVERAGE_DIR)/summary.txt)"; exit 1; \
	fi

MODELS := $(wildcard model/*.m)

model: $(MODELS:model/%.m=model-%)
	test -n "$(MODELS)" || { echo "no models in model/"; exit 1; }
model-%: model/%.m FORCE
	mkdir -p $(BUILD)/model/$*
	$(call MODEL_RUN,$<,$(BUILD)/model/$*,$(BUILD)/model/$*.log) && echo "model $*: pass" \
	  || { tail -30 $(BUILD)/model/$*.log; echo "model $*: FAILED ($(BUILD)/model/$*.log)"; exit 1; }

clean:
	rm -rf $(BUILD)/lint $(BUILD)/elab $(BUILD)/test $(BUILD)/coverage $(BUILD)/synth $(BUILD)/model $(BUILD)/pnr

FORCE:

# -----------------------------------------------------------------------------
# Formal proofs
# -----------------------------------------------------------------------------
# Every task of every dv/formal/<unit>/<proof>.sby is a job, and each job's
# result line is kept in $(BUILD)/formal/<unit>/<proof>.<task>.result. A job
# with a known issue names it in FORMAL_KNOWN.<unit>/<proof>.<task>, in
# dv/formal/known.mk, and is reported but does not fail the target.
-include dv/formal/known.mk
FORMAL_SBY     := $(wildcard dv/formal/*/*.sby)
$(if $(filter formal,$(MAKECMDGOALS)),$(foreach file,$(FORMAL_SBY),\
  $(if $(call FORMAL_TASKS,$(file)),,$(error $(file) lists no tasks))))
FORMAL_RESULTS := $(foreach file,$(FORMAL_SBY),$(foreach task,$(call FORMAL_TASKS,$(file)),\
  $(BUILD)/formal/$(basename $(file:dv/formal/%=%)).$(task).result))

.PHONY: formal
formal: $(FORMAL_RESULTS)
	test -n "$(FORMAL_RESULTS)" || { echo "no proofs in dv/formal"; exit 1; }
	results="$$(cat /dev/null $(FORMAL_RESULTS))"; \
	echo "$$(grep -cE '^(KNOWN-)?PASS' <<< "$$results") of $(words $(FORMAL_RESULTS)) proof jobs passed, $$(grep -c '^KNOWN-FAIL' <<< "$$results") known issues"; \
	grep -E '^(FAIL|KNOWN)' <<< "$$results" | sed 's/^/  /'; \
	! grep -q '^FAIL' <<< "$$results"

$(BUILD)/formal/%.result: FORCE
	mkdir -p $(@D)
	$(call FORMAL_RUN,dv/formal/$(basename $*).sby,$(patsubst .%,%,$(suffix $*)),$(BUILD)/formal/$*,$@)
	known='$(subst ',,$(FORMAL_KNOWN.$*))'; \
	[ -z "$$known" ] || sed -i "s/^\(PASS\|FAIL\)\(.*\)$$/KNOWN-\1\2; known issue: $$known/" $@
