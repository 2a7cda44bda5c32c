rtl/common/hd_prio_enc.sv
rtl/common/hd_arb_rr.sv
rtl/common/hd_reg_slice.sv
rtl/common/hd_order_slice.sv
rtl/common/hd_fifo.sv
rtl/common/hd_ram_array.sv
rtl/common/hd_ram_sp.sv
rtl/common/hd_ram_sp_wmask.sv
rtl/common/hd_ram_1r1w.sv
rtl/common/hd_ram_2r1w.sv
rtl/common/hd_fifo_ram.sv
