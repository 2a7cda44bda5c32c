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

# test name and seed, ordered by the processor time of the last full run,
# longest first, so that the longest runs start first; tests not yet
# measured stand at the end
TOP_TESTS := \
  top_reasm_attack:82 \
  top_line_rate:62 \
  top_syn_flood:76 \
  top_reasm_fill:84 \
  top_reasm_cut:81 \
  top_reasm_directed:83 \
  top_ret_flood:90 \
  top_ret_stale:80 \
  top_rejoin_span:69 \
  top_reload_wrap:74 \
  top_slow_writeback:58 \
  top_page_share:66 \
  top_reset:56 \
  top_rejoin:57 \
  top_new_flows:75 \
  top_expiry_race:72 \
  top_fast_flow:59 \
  top_jumbo_pages:68 \
  top_corners:54 \
  top_accounting:71 \
  top_reload_race:73 \
  top_wb_throttle:67 \
  top_random:52 \
  top_mem_errors:60 \
  top_rst_ahead:64 \
  top_split:61 \
  top_malformed:53 \
  top_reload:65 \
  top_malformed_policy:70 \
  top_retransmit:63 \
  top_smoke:51 \
  top_reset_access:55 \
  top_ret_legit:77 \
  top_ret_forged:78 \
  top_ret_window:79

# Every test shares one build of the block in a simulator that takes prebuilt
# parts. The table size is a register, which each test sets at start-up.
# The top-level tests run in the event-driven simulator. Its build of the
# whole block takes about a minute, while the cycle-based build generates the
# engines' code once per instance and takes longer to compile than all these
# tests take to run.
TOP_SIM := $(SIM_EVENT)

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
endef

top_retransmit_KNOWN := the retained copy is not connected, so the changed copy below the scan point leaves unscanned without a conflict alert and the copy below the acknowledgement point leaves with its payload
top_ret_legit_KNOWN  := the retained copy is not connected, so resends and keep-alive probes below the acknowledgement point leave with their payload and STRIPPED stays 0
top_ret_forged_KNOWN := the retained copy is not connected, so an acknowledgement above the scan point passes and changed resends leave
top_ret_window_KNOWN := the retained copy is not connected, so segments past RETAIN_WINDOW leave and changed resends at the acknowledgement point leave without a conflict alert
top_ret_flood_KNOWN  := the retained copy is not connected, so changed 64 B resends leave and no resend is refused as busy
top_ret_stale_KNOWN  := the retained copy is not connected, so no segment is refused for want of a page, released bytes leave with their payload and no release record is written
top_new_flows_KNOWN  := the model has no rule for refused inserts and expects table-full records for the 4,323 inserts refused at line rate (100.00 Gb/s taken, no stall cycle)
top_expiry_race_KNOWN := in the relocation phase 23 of 210 flows are refused inserts (REFUSED_INSERTS 22, TABLE_FULL 1) and end in no flow-end record; the DR-6 race phase passes
top_jumbo_pages_KNOWN    := the flow table refuses 19 inserts under 9,000 B frames with no relocation holding its queue, and the refused flows lose their first frame's context (hit offsets and state lines differ from the model)
top_reasm_cut_KNOWN      := the flow table refuses 219 inserts under this load (REFUSED_INSERTS), which the model does not follow, and the refused flows' held frames never leave, so frames, verdicts, mirror flags and hits (193 against 258) differ from the model
top_reasm_attack_KNOWN   := two differing held frames are not compared, so 19 later-arrived held frames leave without a conflict alert; 9 in-order segments that differ from held bytes leave; 55 refused inserts are not followed by the model (benign hits 248 of 248 and 186 of 186 tshark streams agree)
top_reasm_directed_KNOWN := passes, but its run in CI took 2,098 s after the simulator restarted it at a slower level, close to the 2,400 s limit of a test

$(foreach test,$(TOP_TESTS),$(eval $(call top_test,$(word 1,$(subst :, ,$(test))),$(word 2,$(subst :, ,$(test))))))

# The fingerprint preload reaches into the block, which a prebuilt part hides
top_line_rate_PART :=
top_syn_flood_PART :=
top_ret_flood_PART :=
