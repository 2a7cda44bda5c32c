# =============================================================================
# tests.mk: parser unit tests
# =============================================================================

PARSE_FLISTS := rtl/common/common.f rtl/common/prims.f rtl/common/macros.f rtl/parse/parse.f \
  rtl/common/prims_chk.f \
  rtl/parse/parse_chk.f
PARSE_TB     := dv/unit/parse/parse_tb.sv

# test name, seed
PARSE_TESTS := \
  parse_rate:21 \
  parse_stall:22 \
  parse_mask:23 \
  parse_disabled_drop:24 \
  parse_disabled_forward:25 \
  parse_route:26

define parse_test
TESTS      += $1
$1_TOP     := tb_$1
$1_FLISTS  := $(PARSE_FLISTS)
$1_SRCS    := $(PARSE_TB) dv/unit/parse/tb_$1.sv
$1_DUT     := hd_parse
$1_SEED    := $2
endef

$(foreach test,$(PARSE_TESTS),$(eval $(call parse_test,$(word 1,$(subst :, ,$(test))),$(word 2,$(subst :, ,$(test))))))
