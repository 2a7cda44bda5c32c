rtl/parse/hd_parse_chk.sv
