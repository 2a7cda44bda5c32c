# =============================================================================
# tests.mk: host unit tests
# =============================================================================

HOST_FLISTS := rtl/common/common.f rtl/common/prims.f rtl/common/macros.f rtl/common/prims_chk.f \
  rtl/host/host.f rtl/host/host_chk.f
HOST_ENV    := dv/unit/host/hd_host_env.sv

# test name, seed
HOST_TESTS := \
  host_regs:51 \
  host_counters:52 \
  host_irq:53 \
  host_irq_answer:59 \
  host_loader:54 \
  host_rings:55 \
  host_limiter:56 \
  host_segment:57 \
  host_retain:58

define host_test
TESTS      += $1
$1_TOP     := tb_$1
$1_FLISTS  := $(HOST_FLISTS)
$1_SRCS    := $(HOST_ENV) dv/unit/host/tb_$1.sv
$1_DUT     := hd_host
$1_SEED    := $2
endef

$(foreach test,$(HOST_TESTS),$(eval $(call host_test,$(word 1,$(subst :, ,$(test))),$(word 2,$(subst :, ,$(test))))))
