# =============================================================================
# tests.mk: engine unit tests
# =============================================================================

define engine_test
TESTS += engine_$1
engine_$1_TOP    := engine_$1_test
engine_$1_FLISTS := rtl/common/common.f rtl/common/prims.f rtl/common/macros.f \
  rtl/engine/engine.f rtl/engine/engine_chk.f
engine_$1_SRCS   := dv/unit/engine/hd_engine_tb.sv dv/unit/engine/engine_$1_test.sv
engine_$1_DUT    := hd_engine
engine_$1_SEED   := $2
endef

$(eval $(call engine_test,inorder,11))
$(eval $(call engine_test,retransmit,12))
$(eval $(call engine_test,window,13))
$(eval $(call engine_test,rst,14))
$(eval $(call engine_test,lanes,15))
$(eval $(call engine_test,order,16))
$(eval $(call engine_test,snapshot,17))
$(eval $(call engine_test,wrap,18))
$(eval $(call engine_test,control,19))
$(eval $(call engine_test,reread,20))
$(eval $(call engine_test,rst_ahead,21))
$(eval $(call engine_test,reload,22))
$(eval $(call engine_test,synack,23))
$(eval $(call engine_test,store,24))
$(eval $(call engine_test,expiry_rejoin,25))
$(eval $(call engine_test,ret_classes,26))
$(eval $(call engine_test,ret_ack,27))
$(eval $(call engine_test,ret_window,28))
$(eval $(call engine_test,ret_wrap,29))
$(eval $(call engine_test,ret_teardown,30))
$(eval $(call engine_test,ret_hold,31))
$(eval $(call engine_test,ret_syn,32))
$(eval $(call engine_test,ret_fin,33))
$(eval $(call engine_test,ret_rate,34))
$(eval $(call engine_test,syn_data,35))
$(eval $(call engine_test,synack_ack,36))
$(eval $(call engine_test,early_drop,37))
$(eval $(call engine_test,parked_drop,38))
$(eval $(call engine_test,ret_undo,41))
$(eval $(call engine_test,expiry_wait,42))
$(eval $(call engine_test,expiry_scan,43))
$(eval $(call engine_test,synack_repeat,44))
$(eval $(call engine_test,release_job,45))
$(eval $(call engine_test,ret_alert_length,46))
