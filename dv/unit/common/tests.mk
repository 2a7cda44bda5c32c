# =============================================================================
# tests.mk: unit tests of the shared primitives and RAM wrappers
# =============================================================================

COMMON_PRIM_FLISTS := rtl/common/prims.f rtl/common/macros.f rtl/common/prims_chk.f
COMMON_TEST_DIR    := dv/unit/common

TESTS += hd_fifo_test
hd_fifo_test_TOP    := hd_fifo_test
hd_fifo_test_FLISTS := $(COMMON_PRIM_FLISTS)
hd_fifo_test_SRCS   := $(COMMON_TEST_DIR)/hd_stream_tester.sv $(COMMON_TEST_DIR)/hd_fifo_test.sv
hd_fifo_test_DUT    := hd_fifo
hd_fifo_test_SEED   := 11

TESTS += hd_fifo_ram_test
hd_fifo_ram_test_TOP    := hd_fifo_ram_test
hd_fifo_ram_test_FLISTS := $(COMMON_PRIM_FLISTS)
hd_fifo_ram_test_SRCS   := $(COMMON_TEST_DIR)/hd_stream_tester.sv $(COMMON_TEST_DIR)/hd_fifo_ram_test.sv
hd_fifo_ram_test_DUT    := hd_fifo_ram
hd_fifo_ram_test_SEED   := 12

TESTS += hd_reg_slice_test
hd_reg_slice_test_TOP    := hd_reg_slice_test
hd_reg_slice_test_FLISTS := $(COMMON_PRIM_FLISTS)
hd_reg_slice_test_SRCS   := $(COMMON_TEST_DIR)/hd_stream_tester.sv $(COMMON_TEST_DIR)/hd_reg_slice_test.sv
hd_reg_slice_test_DUT    := hd_reg_slice
hd_reg_slice_test_SEED   := 13

TESTS += hd_order_slice_test
hd_order_slice_test_TOP    := hd_order_slice_test
hd_order_slice_test_FLISTS := $(COMMON_PRIM_FLISTS)
hd_order_slice_test_SRCS   := $(COMMON_TEST_DIR)/hd_order_slice_test.sv
hd_order_slice_test_DUT    := hd_order_slice
hd_order_slice_test_SEED   := 24

TESTS += hd_ram_sp_test
hd_ram_sp_test_TOP    := hd_ram_sp_test
hd_ram_sp_test_FLISTS := $(COMMON_PRIM_FLISTS)
hd_ram_sp_test_SRCS   := $(COMMON_TEST_DIR)/hd_ram_sp_tester.sv $(COMMON_TEST_DIR)/hd_ram_sp_test.sv
hd_ram_sp_test_DUT    := hd_ram_sp
hd_ram_sp_test_SEED   := 14

TESTS += hd_ram_sp_wmask_test
hd_ram_sp_wmask_test_TOP    := hd_ram_sp_wmask_test
hd_ram_sp_wmask_test_FLISTS := $(COMMON_PRIM_FLISTS)
hd_ram_sp_wmask_test_SRCS   := $(COMMON_TEST_DIR)/hd_ram_sp_tester.sv \
  $(COMMON_TEST_DIR)/hd_ram_sp_wmask_test.sv
hd_ram_sp_wmask_test_DUT    := hd_ram_sp_wmask
hd_ram_sp_wmask_test_SEED   := 15

TESTS += hd_ram_1r1w_test
hd_ram_1r1w_test_TOP    := hd_ram_1r1w_test
hd_ram_1r1w_test_FLISTS := $(COMMON_PRIM_FLISTS)
hd_ram_1r1w_test_SRCS   := $(COMMON_TEST_DIR)/hd_ram_1r1w_tester.sv $(COMMON_TEST_DIR)/hd_ram_1r1w_test.sv
hd_ram_1r1w_test_DUT    := hd_ram_1r1w
hd_ram_1r1w_test_SEED   := 16

TESTS += hd_ram_2r1w_test
hd_ram_2r1w_test_TOP    := hd_ram_2r1w_test
hd_ram_2r1w_test_FLISTS := $(COMMON_PRIM_FLISTS)
hd_ram_2r1w_test_SRCS   := $(COMMON_TEST_DIR)/hd_ram_1r1w_tester.sv $(COMMON_TEST_DIR)/hd_ram_2r1w_test.sv
hd_ram_2r1w_test_DUT    := hd_ram_2r1w
hd_ram_2r1w_test_SEED   := 17

TESTS += hd_arb_rr_test
hd_arb_rr_test_TOP    := hd_arb_rr_test
hd_arb_rr_test_FLISTS := $(COMMON_PRIM_FLISTS)
hd_arb_rr_test_SRCS   := $(COMMON_TEST_DIR)/hd_arb_rr_tester.sv $(COMMON_TEST_DIR)/hd_arb_rr_test.sv
hd_arb_rr_test_DUT    := hd_arb_rr
hd_arb_rr_test_SEED   := 18

TESTS += hd_prio_enc_test
hd_prio_enc_test_TOP    := hd_prio_enc_test
hd_prio_enc_test_FLISTS := $(COMMON_PRIM_FLISTS)
hd_prio_enc_test_SRCS   := $(COMMON_TEST_DIR)/hd_prio_enc_test.sv
hd_prio_enc_test_DUT    := hd_prio_enc
hd_prio_enc_test_SEED   := 19
