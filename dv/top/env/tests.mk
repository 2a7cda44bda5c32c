# =============================================================================
# tests.mk: top testbench environment self-test
# =============================================================================

TESTS += env_selftest
env_selftest_TOP    := tb_env_selftest
env_selftest_FLISTS := rtl/common/common.f dv/top/env/env.f
env_selftest_SRCS   := dv/top/env/tb_env_selftest.sv
env_selftest_DUT    := hd_tb_loopback
env_selftest_SEED   := 5
env_selftest_KNOWN  :=
