# =============================================================================
# tests.mk: flow-end record unit tests
# =============================================================================

TESTS += age_records
age_records_TOP    := tb_age_records
age_records_FLISTS := rtl/common/common.f rtl/common/prims.f rtl/common/macros.f \
  rtl/common/prims_chk.f rtl/age/age.f rtl/age/age_chk.f
age_records_SRCS   := dv/unit/age/tb_age_records.sv
age_records_DUT    := hd_age
age_records_SEED   := 41
