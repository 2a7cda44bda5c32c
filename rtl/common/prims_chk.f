rtl/common/hd_hs_chk.sv
rtl/common/hd_fifo_chk.sv
rtl/common/hd_reg_slice_chk.sv
rtl/common/hd_order_slice_chk.sv
rtl/common/hd_arb_rr_chk.sv
rtl/common/hd_ram_sp_chk.sv
rtl/common/hd_ram_1r1w_chk.sv
