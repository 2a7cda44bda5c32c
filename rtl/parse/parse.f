rtl/parse/hd_parse_pkg.sv
rtl/parse/hd_parse_csum_tree.sv
rtl/parse/hd_parse_delay.sv
rtl/parse/hd_parse_crc32.sv
rtl/parse/hd_parse_toeplitz.sv
rtl/parse/hd_parse_key.sv
rtl/parse/hd_parse_tcp_options.sv
rtl/parse/hd_parse_header.sv
rtl/parse/hd_parse_stream.sv
rtl/parse/hd_parse.sv
