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

TESTS += age_visit_burst
age_visit_burst_TOP    := tb_age_visit_burst
age_visit_burst_FLISTS := $(AGE_FLISTS)
age_visit_burst_SRCS   := dv/unit/age/tb_age_wheel.sv
age_visit_burst_DUT    := hd_age
age_visit_burst_SEED   := 94

TESTS += age_close_burst
age_close_burst_TOP    := tb_age_close_burst
age_close_burst_FLISTS := $(AGE_FLISTS)
age_close_burst_SRCS   := dv/unit/age/tb_age_wheel.sv
age_close_burst_DUT    := hd_age
age_close_burst_SEED   := 95

TESTS += age_tick_burst
age_tick_burst_TOP    := tb_age_tick_burst
age_tick_burst_FLISTS := $(AGE_FLISTS)
age_tick_burst_SRCS   := dv/unit/age/tb_age_wheel.sv
age_tick_burst_DUT    := hd_age
age_tick_burst_SEED   := 96

TESTS += age_timer_error
age_timer_error_TOP    := tb_age_timer_error
age_timer_error_FLISTS := $(AGE_FLISTS)
age_timer_error_SRCS   := dv/unit/age/tb_age_wheel.sv
age_timer_error_DUT    := hd_age
age_timer_error_SEED   := 97

TESTS += age_clear
age_clear_TOP    := tb_age_clear
age_clear_FLISTS := $(AGE_FLISTS)
age_clear_SRCS   := dv/unit/age/tb_age_clear.sv
age_clear_DUT    := hd_age_wheel
age_clear_SEED   := 71

TESTS += age_clear_release
age_clear_release_TOP    := tb_age_clear_release
age_clear_release_FLISTS := $(AGE_FLISTS)
age_clear_release_SRCS   := dv/unit/age/tb_age_wheel.sv
age_clear_release_DUT    := hd_age
age_clear_release_SEED   := 98

TESTS += age_clear_task
age_clear_task_TOP    := tb_age_clear_task
age_clear_task_FLISTS := $(AGE_FLISTS)
age_clear_task_SRCS   := dv/unit/age/tb_age_wheel.sv
age_clear_task_DUT    := hd_age
age_clear_task_SEED   := 99

TESTS += age_tick_start
age_tick_start_TOP    := tb_age_tick_start
age_tick_start_FLISTS := $(AGE_FLISTS)
age_tick_start_SRCS   := dv/unit/age/tb_age_wheel.sv
age_tick_start_DUT    := hd_age
age_tick_start_SEED   := 99

TESTS += age_tail_fire
age_tail_fire_TOP    := tb_age_tail_fire
age_tail_fire_FLISTS := $(AGE_FLISTS)
age_tail_fire_SRCS   := dv/unit/age/tb_age_tail.sv
age_tail_fire_DUT    := hd_age_wheel
age_tail_fire_SEED   := 101

TESTS += age_tail_flood
age_tail_flood_TOP    := tb_age_tail_flood
age_tail_flood_FLISTS := $(AGE_FLISTS)
age_tail_flood_SRCS   := dv/unit/age/tb_age_tail.sv
age_tail_flood_DUT    := hd_age_wheel
age_tail_flood_SEED   := 102

TESTS += age_tail_clear
age_tail_clear_TOP    := tb_age_tail_clear
age_tail_clear_FLISTS := $(AGE_FLISTS)
age_tail_clear_SRCS   := dv/unit/age/tb_age_tail.sv
age_tail_clear_DUT    := hd_age_wheel
age_tail_clear_SEED   := 103

TESTS += age_tail_race
age_tail_race_TOP    := tb_age_tail_race
age_tail_race_FLISTS := $(AGE_FLISTS)
age_tail_race_SRCS   := dv/unit/age/tb_age_tail.sv
age_tail_race_DUT    := hd_age_wheel
age_tail_race_SEED   := 104
