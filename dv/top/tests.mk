# =============================================================================
# tests.mk: top-level tests and the reference model self-test
# =============================================================================

TOP_RTL_LISTS := rtl/common/common.f \
  $(filter-out rtl/common/common.f rtl/common/macros.f %_chk.f,$(wildcard rtl/common/*.f)) \
  $(filter-out rtl/common/% rtl/top/% %_chk.f,$(wildcard rtl/*/*.f)) \
  rtl/top/top.f rtl/common/macros.f
TOP_CHK_LISTS := $(wildcard rtl/*/*_chk.f)
TOP_FLISTS    := $(TOP_RTL_LISTS) $(TOP_CHK_LISTS) dv/top/env/env.f dv/top/model/model.f
TOP_TEST_INC  := dv/top/tests/hd_ref_test.svh

-include dv/top/env/tests.mk

TESTS += ref_selftest
ref_selftest_TOP    := tb_ref_selftest
ref_selftest_FLISTS := rtl/common/common.f dv/top/env/env.f dv/top/model/model.f
ref_selftest_SRCS   := dv/top/tests/tb_ref_selftest.sv
ref_selftest_DUT    := tb_ref_selftest
ref_selftest_SEED   := 41
ref_selftest_KNOWN  :=

# test name and seed
TOP_TESTS := \
  top_smoke:51 \
  top_random:52 \
  top_malformed:53 \
  top_corners:54 \
  top_reset_access:55 \
  top_reset:56 \
  top_rejoin:57 \
  top_slow_writeback:58 \
  top_fast_flow:59 \
  top_mem_errors:60 \
  top_split:61 \
  top_line_rate:62 \
  top_retransmit:63 \
  top_rst_ahead:64 \
  top_reload:65 \
  top_page_share:66 \
  top_wb_throttle:67 \
  top_jumbo_pages:68 \
  top_rejoin_span:69

# Tests that give the harness the same table size share one build of the
# block in a simulator that takes prebuilt parts. A test whose size is not a
# plain number in its source builds the block on its own.
top_bucket_bits = $(firstword $(subst _,,$(shell sed -nE \
  's/.*\.TABLE_BUCKET_BITS[[:space:]]*\([[:space:]]*([0-9_]+)[[:space:]]*\).*/\1/p' $1)))

define top_test
TESTS           += $1
$1_TOP          := tb_$1
$1_FLISTS       := $(TOP_FLISTS)
$1_SRCS         := dv/top/tests/tb_$1.sv
$1_DUT          := hd_top
$1_SEED         := $2
$1_BUCKET_BITS  := $(call top_bucket_bits,dv/top/tests/tb_$1.sv)
$1_PART         := $$(if $$($1_BUCKET_BITS),hd_top)
$1_PART_PARAMS  := TABLE_BUCKET_BITS=$$($1_BUCKET_BITS)
$1_PART_FLISTS  := $(TOP_RTL_LISTS) $(TOP_CHK_LISTS)
$1_TB_FLISTS    := rtl/common/common.f dv/top/env/env.f dv/top/model/model.f
endef

top_retransmit_KNOWN := the specification forwards bytes below the scan point unscanned and raises no conflict alert (listed weakness)
top_line_rate_KNOWN  := ingress stalls about 5,000 cycles when every 64 B frame reads its context from HBM (96.7 Gb/s taken)
top_rejoin_span_KNOWN := in Verilator every frame of both sweeps arrives before the key-line write, so the sweeps do not reach across it; the cause is not found

$(foreach test,$(TOP_TESTS),$(eval $(call top_test,$(word 1,$(subst :, ,$(test))),$(word 2,$(subst :, ,$(test))))))
