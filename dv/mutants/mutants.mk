# =============================================================================
# mutants.mk: planted one-line faults run against their unit tests
# =============================================================================
# Included by the Makefile after the tests.mk files, whose test variables it
# reads. UNIT=<unit> runs the share of one unit.

MUTANT_TABLE  ?= dv/mutants/mutants.tsv
MUTANT_DIR    ?= $(BUILD)/mutants
MUTANT_SCRIPT := python3 dv/mutants/mutants.py

# Draw settings: the units and the files left out of the first draw
MUTANT_DRAW_UNITS   ?= parse pbuf cmgr mem engine bind egress host
MUTANT_DRAW_EXCLUDE ?= rtl/mem/hd_mem_rd\.sv
MUTANT_DRAW_COUNT   ?= 30

# A proof of equivalence takes minutes of synthesis and search, so the
# target reruns it only with MUTANT_PROVE=1 and otherwise reports it as not
# rerun
MUTANT_PROVE ?= 0

.PHONY: mutants mutants-equiv mutants-draw mutants-prune

# -----------------------------------------------------------------------------
# Rows
# -----------------------------------------------------------------------------
# Each row gives id, file, test and whether the note claims equivalence:
# M01|rtl/engine/hd_tcp.sv|engine_window|-
MUTANT_ROWS := $(if $(wildcard $(MUTANT_TABLE)),$(shell awk -F'\t' '$$1 ~ /^M[0-9]+$$/ \
  { print $$1 "|" $$2 "|" $$6 "|" ($$9 ~ /^equivalent/ ? "equivalent" : "-") }' $(MUTANT_TABLE)))
$(foreach row,$(MUTANT_ROWS),$(eval MUTANT_TEST.$(word 1,$(subst |, ,$(row))) := $(word 3,$(subst |, ,$(row)))) \
  $(eval MUTANT_UNIT.$(word 1,$(subst |, ,$(row))) := $(call unit_of,$(word 2,$(subst |, ,$(row))))) \
  $(eval MUTANT_NOTE.$(word 1,$(subst |, ,$(row))) := $(word 4,$(subst |, ,$(row)))))

MUTANT_ALL   := $(foreach row,$(MUTANT_ROWS),$(word 1,$(subst |, ,$(row))))
MUTANT_IDS   := $(foreach id,$(MUTANT_ALL),$(if $(UNIT),$(if $(filter $(UNIT),$(MUTANT_UNIT.$(id))),$(id)),$(id)))

$(foreach id,$(MUTANT_IDS),$(eval $(MUTANT_DIR)/$(id).result: $(MUTANT_DIR)/base/$(MUTANT_TEST.$(id)).result))

# -----------------------------------------------------------------------------
# Runs
# -----------------------------------------------------------------------------
# Every run works in a copy of rtl with dv linked beside it. The unchanged copy
# runs each test of the table first, and a mutant of a test that fails there
# is not judged. A kill is a failing run of a source that built: an assertion,
# a mismatch or the testbench's cycle watchdog. A refused build, a wall-clock
# time-out and a lost line are no kill.

# $(call mutant_tree,DIR): fresh copy of the RTL in DIR
mutant_tree = rm -rf $1 && mkdir -p $1 && cp -r rtl $1/rtl && ln -s $(abspath dv) $1/dv

# $(call mutant_outcome,TEST,TREE,LOG,STATUS): sets outcome and detail
mutant_outcome = start=$$(date +%s); \
  ( $(call MUTANT_RUN,$1,$2,$3,$4) ); code=$$?; \
  seconds=$$(( $$(date +%s) - start )); \
  last=$$(grep -a '^RESULT:' $3 | tail -n 1); \
  if $(call MUTANT_REFUSED,$4); then outcome=no-build; detail="refused by the simulator"; \
  elif [ $$code -eq 124 ] || [ $$code -eq 137 ]; then outcome=timeout; detail="no end after $(MUTANT_TIMEOUT) s"; \
  elif ! $(call MUTANT_BUILT,$4); then outcome=error; detail="no status, exit $$code"; \
  elif [ $$code -eq 0 ] && [ "$$last" = "RESULT: PASS $1" ]; then outcome=survived; detail="$$last"; \
  elif [ $$code -ne 0 ]; then outcome=killed; detail="exit status $$code$${last:+ after $$last}"; \
  else outcome=killed; detail="$$last"; fi; \
  detail="$$detail, $$seconds s"

# $(call mutant_equiv,ID): prove the mutant's copy equal to the unchanged unit
mutant_equiv = $(call MUTANT_EQUIV,hd_$(MUTANT_UNIT.$1),$(RTL.$(MUTANT_UNIT.$1)),$(MUTANT_DIR)/base/tree,\
  $(MUTANT_DIR)/$1,$(MUTANT_DIR)/$1.equiv)

# $(call mutant_proof,ID): turns a survivor into equivalent or not-proved
mutant_proof = if [ $$outcome = survived ] && [ "$(MUTANT_PROVE)" != 1 ]; then \
  outcome=equivalent; detail="survived, proof recorded in the table and not rerun"; \
  elif [ $$outcome = survived ]; then \
  if ( $(call mutant_equiv,$1) ); then outcome=equivalent; detail="proved equal to hd_$(MUTANT_UNIT.$1)"; \
  else outcome=not-proved; detail="no proof, see $(MUTANT_DIR)/$1.equiv/equiv.log"; fi; fi;

$(MUTANT_DIR)/base/tree.stamp: FORCE
	$(call mutant_tree,$(@D)/tree) && touch $@

$(MUTANT_DIR)/base/%.result: $(MUTANT_DIR)/base/tree.stamp FORCE
	test=$*; log=$(abspath $(@D))/$*.log; status=$(abspath $(@D))/$*.status; \
	rm -f $$log $$status $@; \
	$(if $(filter $*,$(TESTS)),$(call mutant_outcome,$*,$(@D)/tree,$$log,$$status),outcome=error; detail="no test named $*"); \
	case $$outcome in survived) outcome=pass;; killed) outcome=fail;; esac; \
	echo "$$test $$outcome ($$detail)" | tee $@

# A test that make test runs alone in the mutants' simulator in the same call
# takes its unchanged outcome from that run instead, so that no test runs
# twice in CI. That run has the same sources, command and seed, but a longer
# time limit, so a pass that took longer than a mutant may counts as a
# time-out here.
mutant_shared = $(if $(filter test,$(MAKECMDGOALS)),$(foreach test,$(sort $(foreach id,$(MUTANT_IDS),$(MUTANT_TEST.$(id)))),\
  $(if $(and $(filter $(test),$(SELECTED)),$(filter $(SIM_EVENT),$(call sims_of,$(test))),$(if $(IN_GROUP.$(test)),,1)),$(test))))
MUTANT_SHARED := $(mutant_shared)

define mutant_shared_base
$(MUTANT_DIR)/base/$1.result: $(BUILD)/test/$(SIM_EVENT)/$1.result $(MUTANT_DIR)/base/tree.stamp FORCE
	read -r state sim name seconds rest < $$<; \
	if [ "$$$${state#KNOWN-}" = PASS ] && awk -v seconds=$$$$seconds 'BEGIN { exit !(seconds <= $(MUTANT_TIMEOUT)) }'; then \
	  outcome=pass; detail="RESULT: PASS $1, $$$$seconds s in make test"; \
	elif [ "$$$${state#KNOWN-}" = PASS ]; then \
	  outcome=timeout; detail="passed in make test after $$$$seconds s, over $(MUTANT_TIMEOUT) s"; \
	else \
	  outcome=fail; detail="$$$$(cat $$<) in make test"; \
	fi; \
	echo "$1 $$$$outcome ($$$$detail)" | tee $$@
endef
$(foreach test,$(MUTANT_SHARED),$(eval $(call mutant_shared_base,$(test))))

$(MUTANT_DIR)/%.result: FORCE
	id=$*; test=$(MUTANT_TEST.$*); tree=$(MUTANT_DIR)/$*; \
	log=$(abspath $(MUTANT_DIR))/$*.log; status=$(abspath $(MUTANT_DIR))/$*.status; \
	rm -f $$log $$status $@; \
	$(call mutant_tree,$$tree); \
	$(MUTANT_SCRIPT) apply $(MUTANT_TABLE) $$id $$tree > $$log 2>&1; applied=$$?; \
	base=$$(cut -d' ' -f2 $(MUTANT_DIR)/base/$$test.result); \
	if [ $$applied -eq 3 ]; then outcome=line-gone; detail="$$(tail -n 1 $$log)"; \
	elif [ $$applied -ne 0 ]; then outcome=error; detail="not applied, see $$log"; \
	elif [ "$$base" != pass ]; then outcome=no-baseline; detail="$$test does not pass unchanged"; \
	else $(call mutant_outcome,$(MUTANT_TEST.$*),$$tree,$$log,$$status); fi; \
	$(if $(filter equivalent,$(MUTANT_NOTE.$*)),$(call mutant_proof,$*)) \
	echo "$$id $$outcome $$test ($$detail)" | tee $@

# -----------------------------------------------------------------------------
# Targets
# -----------------------------------------------------------------------------
mutants: $(MUTANT_IDS:%=$(MUTANT_DIR)/%.result)
	test -n "$(MUTANT_IDS)" || { echo "no mutant rows$(if $(UNIT), for unit $(UNIT)) in $(MUTANT_TABLE)"; exit 1; }
	$(MUTANT_SCRIPT) report $(MUTANT_TABLE) $(MUTANT_DIR) $(MUTANT_IDS) | tee $(MUTANT_DIR)/report.txt

# ID=<id>: prove one mutant, whatever its note, before the note claims it
mutants-equiv: $(MUTANT_DIR)/base/tree.stamp
	test -n "$(MUTANT_UNIT.$(ID))" || { echo "give ID=<id> of a row in $(MUTANT_TABLE)"; exit 1; }
	$(call mutant_tree,$(MUTANT_DIR)/$(ID)) && $(MUTANT_SCRIPT) apply $(MUTANT_TABLE) $(ID) $(MUTANT_DIR)/$(ID)
	if ( $(call mutant_equiv,$(ID)) ); then echo "$(ID): equivalent"; \
	else tail -n 5 $(MUTANT_DIR)/$(ID).equiv/equiv.log; echo "$(ID): not proved"; exit 1; fi

mutants-draw:
	$(MUTANT_SCRIPT) draw $(MUTANT_TABLE) --count $(MUTANT_DRAW_COUNT) --work $(MUTANT_DIR) \
	  --units $(MUTANT_DRAW_UNITS) --exclude $(foreach pattern,$(MUTANT_DRAW_EXCLUDE),'$(pattern)')

mutants-prune:
	$(MUTANT_SCRIPT) prune $(MUTANT_TABLE) $(MUTANT_DIR)
