syn/hd_engine_tied.sv
