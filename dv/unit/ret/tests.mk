# =============================================================================
# tests.mk: retained store unit tests
# =============================================================================

RET_FLISTS := rtl/common/common.f rtl/common/prims.f rtl/common/macros.f rtl/ret/ret.f \
  rtl/common/prims_chk.f rtl/ret/ret_chk.f
RET_TB     := dv/unit/ret/ret_tb.sv

# test name, seed
RET_TESTS := \
  ret_append:61 \
  ret_random:62 \
  ret_window:63 \
  ret_busy:64 \
  ret_errors:65 \
  ret_entry_errors:97 \
  ret_release:66 \
  ret_full:67 \
  ret_reset:68 \
  ret_rate:69 \
  ret_rate_open:93 \
  ret_clear:70 \
  ret_churn:94 \
  ret_refill:95 \
  ret_exhaust:92 \
  ret_undo:96 \
  ret_block:98

define ret_test
TESTS      += $1
$1_TOP     := tb_$1
$1_FLISTS  := $(RET_FLISTS)
$1_SRCS    := $(RET_TB) dv/unit/ret/tb_$1.sv
$1_DUT     := hd_ret
$1_SEED    := $2
$1_KNOWN   := $(RET_KNOWN_$1)
endef

$(foreach test,$(RET_TESTS),$(eval $(call ret_test,$(word 1,$(subst :, ,$(test))),$(word 2,$(subst :, ,$(test))))))
