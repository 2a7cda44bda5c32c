rtl/engine/hd_engine_chk.sv
