# =============================================================================
# tests.mk: frame store unit tests
# =============================================================================

PBUF_FLISTS := rtl/common/common.f rtl/common/prims.f rtl/common/macros.f rtl/pbuf/pbuf.f \
  rtl/common/prims_chk.f rtl/pbuf/pbuf_chk.f
PBUF_TB     := dv/unit/pbuf/pbuf_tb.sv

# test name, seed
PBUF_TESTS := \
  pbuf_traffic:31 \
  pbuf_rate:32 \
  pbuf_exhaust:33 \
  pbuf_desc:34 \
  pbuf_back_traffic:35 \
  pbuf_back_line:36 \
  pbuf_back_reserve:37 \
  pbuf_back_rate:38

define pbuf_test
TESTS      += $1
$1_TOP     := tb_$1
$1_FLISTS  := $(PBUF_FLISTS)
$1_SRCS    := $(PBUF_TB) dv/unit/pbuf/tb_$1.sv
$1_DUT     := hd_pbuf
$1_SEED    := $2
$1_KNOWN   := $(PBUF_KNOWN_$1)
endef

$(foreach test,$(PBUF_TESTS),$(eval $(call pbuf_test,$(word 1,$(subst :, ,$(test))),$(word 2,$(subst :, ,$(test))))))
