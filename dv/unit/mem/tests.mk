# =============================================================================
# tests.mk: hd_mem unit tests
# =============================================================================

MEM_TB_FLISTS := rtl/common/common.f rtl/common/prims.f rtl/common/macros.f \
  rtl/common/prims_chk.f rtl/mem/mem.f rtl/mem/mem_chk.f
MEM_TB_SRCS   := dv/unit/mem/tb_mem_pkg.sv dv/unit/mem/tb_mem_slave.sv dv/unit/mem/tb_mem_env.sv

define mem_test
TESTS += mem_$1
mem_$1_TOP    := tb_mem_$1
mem_$1_FLISTS := $(MEM_TB_FLISTS)
mem_$1_SRCS   := $(MEM_TB_SRCS) dv/unit/mem/tb_mem_$1.sv
mem_$1_DUT    := hd_mem
mem_$1_SEED   := $2
mem_$1_KNOWN  :=
endef

$(eval $(call mem_test,forward,11))
$(eval $(call mem_test,merge,12))
$(eval $(call mem_test,same_line,13))
$(eval $(call mem_test,error,14))
$(eval $(call mem_test,share,15))
$(eval $(call mem_test,backpressure,16))
$(eval $(call mem_test,random,17))
$(eval $(call mem_test,random_error,18))
$(eval $(call mem_test,ctx_order,19))
$(eval $(call mem_test,reset,20))
$(eval $(call mem_test,poison_lanes,22))
$(eval $(call mem_test,line_order,23))

# The data-carrying arbiter of the three 128-way picks, against hd_arb_rr
TESTS += mem_pick
mem_pick_TOP    := tb_mem_pick
mem_pick_FLISTS := $(MEM_TB_FLISTS)
mem_pick_SRCS   := dv/unit/mem/tb_mem_pick_tester.sv dv/unit/mem/tb_mem_pick.sv
mem_pick_DUT    := hd_mem_pick
mem_pick_SEED   := 21
mem_pick_KNOWN  :=
