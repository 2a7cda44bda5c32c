# =============================================================================
# tests.mk: binder unit tests
# =============================================================================

BIND_FLISTS := rtl/common/common.f rtl/common/prims.f rtl/common/macros.f rtl/common/prims_chk.f \
  rtl/bind/bind.f rtl/bind/bind_chk.f
BIND_ENV    := dv/unit/bind/hd_bind_env.sv

# test name, seed
BIND_TESTS := \
  bind_order:31 \
  bind_writeback:32 \
  bind_throttle:33 \
  bind_readback:34 \
  bind_release:35 \
  bind_park:36

define bind_test
TESTS      += $1
$1_TOP     := tb_$1
$1_FLISTS  := $(BIND_FLISTS)
$1_SRCS    := dv/formal/bind/hd_bind_cpl_fv_chk.sv dv/formal/bind/hd_bind_wb_fv_chk.sv $(BIND_ENV) dv/unit/bind/tb_$1.sv
$1_DUT     := hd_bind
$1_SEED    := $2
endef

$(foreach test,$(BIND_TESTS),$(eval $(call bind_test,$(word 1,$(subst :, ,$(test))),$(word 2,$(subst :, ,$(test))))))
