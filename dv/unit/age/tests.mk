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

TESTS += age_retain
age_retain_TOP    := tb_age_retain
age_retain_FLISTS := $(AGE_FLISTS)
age_retain_SRCS   := dv/unit/age/tb_age_wheel.sv
age_retain_DUT    := hd_age
age_retain_SEED   := 59

TESTS += age_notice_rate
age_notice_rate_TOP    := tb_age_notice_rate
age_notice_rate_FLISTS := $(AGE_FLISTS)
age_notice_rate_SRCS   := dv/unit/age/tb_age_wheel.sv
age_notice_rate_DUT    := hd_age
age_notice_rate_SEED   := 93
age_notice_rate_KNOWN  := 1,500 insert notices offered one every three cycles are taken at 0.173 per cycle (1,500 in 8,678 busy cycles, backlog up to 703) against 0.35; each arm is two writes on the one memory port, which this testbench readies in 80% of cycles, and the 1,500 flows that then expire within about 22 ticks are visited later than one tick and the slack after their deadline
