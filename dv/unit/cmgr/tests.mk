# =============================================================================
# tests.mk: context manager unit tests
# =============================================================================

# The unit's own build lists, as the Makefile forms them for lint
CMGR_FLISTS := $(RTL.cmgr) $(MACROS_F) $(CHK.cmgr)
CMGR_ENV    := dv/unit/cmgr/hd_cmgr_env.sv

# test name, seed
CMGR_TESTS := \
  cmgr_rules:11 \
  cmgr_last_reference:12 \
  cmgr_waiting_context:13 \
  cmgr_superseded_wb:14 \
  cmgr_full:15 \
  cmgr_model_cases:18 \
  cmgr_page_limit:19 \
  cmgr_udp:20 \
  cmgr_drain_drop:21 \
  cmgr_random_dense:16 \
  cmgr_random_wide:17

define cmgr_test
TESTS      += $1
$1_TOP     := tb_$1
$1_FLISTS  := $(CMGR_FLISTS)
$1_SRCS    := $(CMGR_ENV) dv/unit/cmgr/tb_$1.sv
$1_DUT     := hd_cmgr
$1_SEED    := $2
endef

$(foreach test,$(CMGR_TESTS),$(eval $(call cmgr_test,$(word 1,$(subst :, ,$(test))),$(word 2,$(subst :, ,$(test))))))

# The same programs at 20 engines of two cells, the size of the unit's layout
CMGR_SMALL_TESTS := $(foreach test,$(CMGR_TESTS),cmgr_small_$(patsubst cmgr_%,%,$(test)))

$(foreach test,$(CMGR_SMALL_TESTS),$(eval $(call cmgr_test,$(word 1,$(subst :, ,$(test))),$(word 2,$(subst :, ,$(test))))))
