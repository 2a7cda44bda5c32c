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

TESTS += ref_refuse
ref_refuse_TOP    := tb_ref_refuse
ref_refuse_FLISTS := rtl/common/common.f dv/top/env/env.f dv/top/model/model.f
ref_refuse_SRCS   := dv/top/tests/tb_ref_refuse.sv
ref_refuse_DUT    := tb_ref_refuse
ref_refuse_SEED   := 42
ref_refuse_KNOWN  :=

# Top-level tests, as test name and seed. Runs start in this order after
# those of RUN_FIRST below.
TOP_TESTS := \
  top_reload_wrap:74 \
  top_rejoin_span:69 \
  top_line_rate:62 \
  top_syn_flood:76 \
  top_reset_access:55 \
  top_reset:56 \
  top_reasm_attack:82 \
  top_slow_writeback:58 \
  top_rejoin:57 \
  top_expiry_race:72 \
  top_reasm_cut:81 \
  top_ret_stale:80 \
  top_wb_throttle:67 \
  top_jumbo_pages:68 \
  top_ret_flood:90 \
  top_rst_ahead:64 \
  top_ret_window:79 \
  top_mem_errors:60 \
  top_reload:65 \
  top_smoke:51 \
  top_retransmit:63 \
  top_ret_slide:91 \
  top_ret_both:92 \
  top_reasm_directed:83 \
  top_reasm_fill:84 \
  top_drain:221 \
  top_new_flows:75 \
  top_page_share:66 \
  top_fast_flow:59 \
  top_corners:54 \
  top_split:61 \
  top_accounting:71 \
  top_random:52 \
  top_reload_race:73 \
  top_malformed_policy:70 \
  top_ret_forged:78 \
  top_ret_legit:77 \
  top_malformed:53 \
  top_fast_open:93 \
  top_synack_ack:94 \
  top_syn_payload:95 \
  top_syn_park:96 \
  top_ret_horizon:97 \
  top_reset_held:98 \
  top_reasm_evict:99 \
  top_holder_full:100 \
  top_expiry_busy:101 \
  top_expiry_late:102 \
  top_ctx_error:103 \
  top_synack_repeat:104 \
  top_clear_expiry:105 \
  top_load_admit:106 \
  top_reuse_created:107 \
  top_ipv6_routing:211 \
  top_seg_error:212 \
  top_seg_shrink:213 \
  top_ret_error:214 \
  top_seg_ranges:215 \
  top_seg_copy:216 \
  top_disabled_policy:217 \
  top_ring_irq:218 \
  top_timer_read_error:219 \
  top_timer_write_error:220 \
  top_seg_order:221 \
  top_evict_largest:222 \
  top_parked_release:223 \
  top_seg_inside:224 \
  top_new_flows_latency:225 \
  top_clear_visit:226 \
  top_evict_insert_cell:227 \
  top_ret_alert_length:228

# Runs that start first, longest first by their processor time in the last
# full run of the suite (Hiddenite-DPI Verification, section 3.4). The runs
# of the event-driven simulator lead, because memory slots are taken in this
# order and need no part. top_line_rate comes first of them, because it
# waits for two free slots and holds back every later run while it waits.
RUN_FIRST := top_line_rate top_reasm_attack top_syn_flood top_holder_full top_ret_both \
  top_ret_flood \
  top_reload_wrap top_rejoin_span top_page_share top_rejoin top_corners \
  top_jumbo_pages top_slow_writeback top_expiry_race top_reset top_ret_stale top_new_flows \
  top_fast_flow

# Every test shares one build of the block in a simulator that takes prebuilt
# parts. The table size is a register, which each test sets at start-up.
# The top-level tests run in the cycle-based simulator, which compiles the
# engine once as a hierarchical block and builds the selected tests with the
# block into one suite binary, so each test is a run of that binary. Tests
# that bind the fingerprint preload run in the event-driven simulator, below.
TOP_SIM         := $(SIM_CYCLE)
TOP_CYCLE_TESTS :=

define top_test
TESTS           += $1
$1_TOP          := tb_$1
$1_FLISTS       := $(TOP_FLISTS)
$1_SRCS         := dv/top/tests/tb_$1.sv
$1_DUT          := hd_top
$1_SEED         := $2
$1_SIM          := $(TOP_SIM)
$1_PART         := hd_top
$1_PART_FLISTS  := $(TOP_RTL_LISTS) $(TOP_CHK_LISTS)
$1_TB_FLISTS    := rtl/common/common.f dv/top/env/env.f dv/top/model/model.f
$1_SUITE        := tb_top_suite
endef

tb_top_suite_SRCS := dv/top/env/tb_top_suite.sv dv/top/env/hd_tb_limits.sv

$(foreach test,$(TOP_TESTS),$(eval $(call top_test,$(word 1,$(subst :, ,$(test))),$(word 2,$(subst :, ,$(test))))))
$(foreach test,$(TOP_CYCLE_TESTS),$(eval $(test)_SIM := $(SIM_CYCLE)))

# Known issues (Hiddenite-DPI Known Issues, section 4)
top_reasm_attack_KNOWN := in a run of 1237 errors before the mend of the conflict alert's length the block wrote 1098 eviction records of reason 2 against 1054 in the model (LOOKUPS 44 higher), 44 records of 1 or 2 chunks fit no state of the model, 984 victim checks failed (789 naming one rival whose eviction the model placed before a frame 278 ns ahead of it) and 54 frames the model took as refused at their hold left the block; whether the model's placement of an eviction against a close frame or the block is at fault was not decided

top_clear_visit_KNOWN := with the request and response slices of hd_mem the test's aim at the wheel's block read, taken from the ports, is off by up to 6 cycles, so whether any point's clear write meets a block-read response beat depends on the build: without coverage counters none does (nearest beats 2, 1, -1, 2 and 4), and the coverage build of the last CI run met two (beats 6, 1, 0, 1 and 0) and passed; every record and window check passes in both

# The preload of 2^20 flows takes top_line_rate to 6.5 GB resident, above the
# 6 GB of a memory slot, so its run takes two
top_line_rate_SLOTS := 2

# The fingerprint preload forces the pins of RAM models inside the block,
# which a prebuilt part hides, so these tests build the whole block with
# themselves and run in the event-driven simulator, where that build is fast
PRELOAD_TESTS := top_line_rate top_syn_flood top_ret_flood top_ret_both top_reasm_attack top_holder_full
$(foreach test,$(PRELOAD_TESTS),$(eval $(test)_PART :=)$(eval $(test)_SUITE :=)$(eval $(test)_SIM := $(SIM_EVENT)))

# -----------------------------------------------------------------------------
# Groups
# -----------------------------------------------------------------------------
# In the event-driven simulator the tests of each group share one
# simulation of tb_top_suite, so that the simulator's start is paid once for
# each. The cycle-based simulator runs every test alone from the suite
# binary. The tests with a known issue,
# those that bind the fingerprint preload into the harness and the other
# tests not listed here run alone.
# top_reload_race ends its group because its watcher of timer reads stays
# armed after the test.
# top_suite_d holds the tests of the parked contexts, the SYN payload rules,
# the wheel horizon, the segment region's watermark and reset with segments
# held.
# top_suite_f holds the tests of routed IPv6 checksums, segment-store
# errors, the cut segment region, retainer read errors, eviction ranges and
# held copies, the disabled policy, ring interrupts and timer region errors.
TEST_GROUPS += top_suite_a top_suite_c top_suite_d top_suite_f

top_suite_a_TESTS := top_reset_access top_reasm_directed top_rejoin_span \
  top_corners top_accounting top_split top_ret_forged top_random top_malformed top_reload_race
top_suite_c_TESTS := top_reset top_page_share top_reasm_fill top_ret_legit top_fast_flow \
  top_malformed_policy
top_suite_d_TESTS := top_fast_open top_synack_ack top_syn_payload top_syn_park top_ret_horizon \
  top_reset_held top_reasm_evict
top_suite_f_TESTS := top_ipv6_routing top_seg_error top_seg_shrink top_ret_error \
  top_seg_ranges top_seg_copy top_disabled_policy top_ring_irq top_timer_read_error \
  top_timer_write_error

# top_suite_e holds the tests of expiry against busy lanes and late frames,
# context read errors, repeated SYN-ACKs, a clear with expiry tasks in
# flight, a load with traffic and the reuse of a slot
TEST_GROUPS += top_suite_e
top_suite_e_TESTS := top_expiry_busy top_expiry_late top_ctx_error top_synack_repeat \
  top_clear_expiry top_load_admit top_reuse_created

$(foreach group,$(TEST_GROUPS),\
  $(eval $(group)_TOP := tb_top_suite)\
  $(eval $(group)_SRCS := $(tb_top_suite_SRCS)))
