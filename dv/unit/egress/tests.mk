# =============================================================================
# tests.mk: egress unit tests
# =============================================================================

EGRESS_FLISTS := rtl/common/common.f rtl/common/prims.f rtl/egress/egress.f \
  rtl/common/prims_chk.f rtl/egress/egress_chk.f
EGRESS_TB     := dv/unit/egress/egress_tb.sv

# test name, seed
EGRESS_TESTS := \
  egress_random:41 \
  egress_rate:42 \
  egress_mixed_rate:43 \
  egress_strip:44 \
  egress_strip_rate:45

define egress_test
TESTS      += $1
$1_TOP     := tb_$1
$1_FLISTS  := $(EGRESS_FLISTS)
$1_SRCS    := $(EGRESS_TB) dv/unit/egress/tb_$1.sv
$1_DUT     := hd_egress
$1_SEED    := $2
$1_KNOWN   := $(EGRESS_KNOWN_$1)
endef

$(foreach test,$(EGRESS_TESTS),$(eval $(call egress_test,$(word 1,$(subst :, ,$(test))),$(word 2,$(subst :, ,$(test))))))
