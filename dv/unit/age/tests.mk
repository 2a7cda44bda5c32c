# =============================================================================
# tests.mk: aging unit tests
# =============================================================================

AGE_FLISTS := rtl/common/common.f rtl/common/prims.f rtl/common/macros.f \
  rtl/common/prims_chk.f rtl/age/age.f rtl/age/age_chk.f

TESTS += age_records
age_records_TOP    := tb_age_records
age_records_FLISTS := $(AGE_FLISTS)
age_records_SRCS   := dv/unit/age/tb_age_records.sv
age_records_DUT    := hd_age
age_records_SEED   := 41

TESTS += age_wheel
age_wheel_TOP    := tb_age_wheel
age_wheel_FLISTS := $(AGE_FLISTS)
age_wheel_SRCS   := dv/unit/age/tb_age_wheel.sv
age_wheel_DUT    := hd_age
age_wheel_SEED   := 57

TESTS += age_sweep
age_sweep_TOP    := tb_age_sweep
age_sweep_FLISTS := $(AGE_FLISTS)
age_sweep_SRCS   := dv/unit/age/tb_age_wheel.sv
age_sweep_DUT    := hd_age
age_sweep_SEED   := 58
