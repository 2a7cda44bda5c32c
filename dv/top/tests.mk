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

# test name and seed, ordered by the wall time of each run in the last CI run,
# longest first, so that the longest runs start first; tests not yet
# measured stand at the end. top_reasm_directed leads because its run there
# took 2,098 s after the simulator restarted it at a slower level.
TOP_TESTS := \
  top_reasm_directed:83 \
  top_line_rate:62 \
  top_syn_flood:76 \
  top_reasm_attack:82 \
  top_rejoin_span:69 \
  top_reset:56 \
  top_reload_wrap:74 \
  top_slow_writeback:58 \
  top_rejoin:57 \
  top_reasm_fill:84 \
  top_expiry_race:72 \
  top_new_flows:75 \
  top_page_share:66 \
  top_fast_flow:59 \
  top_corners:54 \
  top_reasm_cut:81 \
  top_split:61 \
  top_accounting:71 \
  top_ret_stale:80 \
  top_wb_throttle:67 \
  top_jumbo_pages:68 \
  top_random:52 \
  top_ret_flood:90 \
  top_rst_ahead:64 \
  top_ret_window:79 \
  top_reload_race:73 \
  top_malformed_policy:70 \
  top_mem_errors:60 \
  top_reload:65 \
  top_ret_forged:78 \
  top_smoke:51 \
  top_ret_legit:77 \
  top_retransmit:63 \
  top_malformed:53 \
  top_reset_access:55 \
  top_ret_slide:91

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

top_ret_stale_KNOWN  := the store refuses late stale connection 247 for want of a page and takes a later one, where the model refuses the last two; the benign acknowledgements that free four pages reach the store about 2 us after that append, because the test waits only for ingress before its late phase and the store decides requests in the order they reach it, so the test or the model must take the order from the block (RETAIN_FULL_DROPS 2, RETAIN_RELEASES 251 and STRIPPED 21 agree)
top_expiry_race_KNOWN := the DR-6 race phase passes; in the relocation phase the 3 table-full records carry a count of 1, a field the specification gives to alerts and evictions only (the 3 inserts without a place and 1 refused insert are followed, every other check passes)
top_reasm_cut_KNOWN      := the flow table refuses 129 inserts under this load (all placed by the model), which lose the held frames of 33 connections, so 214 of the generator's 258 hits are reported and 33 streams differ from tshark; the block writes 1 eviction record of reason 5 where the model expects 33 (EVICTIONS 1 against 33, DROP_FRAMES 79 against 115)
top_reasm_attack_KNOWN   := 3 in-order segments that differ from held bytes leave without a conflict alert, 2 unchecked overlaps leave without an alert, 7 of 19 refused inserts fit no rule because the refused connections' held frames are neither sent nor announced, and one RST-released flow's held frames never leave (13 eviction records for 13 releases, benign hits 248 of 248, 186 of 186 tshark streams agree)

$(foreach test,$(TOP_TESTS),$(eval $(call top_test,$(word 1,$(subst :, ,$(test))),$(word 2,$(subst :, ,$(test))))))

# The preload of 2^20 flows takes top_line_rate to 6.5 GB resident, above the
# 6 GB of a memory slot, so its run takes two
top_line_rate_SLOTS := 2

# The fingerprint preload reaches into the block, which a prebuilt part hides
top_line_rate_PART :=
top_syn_flood_PART :=
top_ret_flood_PART :=
