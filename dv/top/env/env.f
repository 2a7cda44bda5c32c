dv/top/env/hd_tb_pkg.sv
dv/top/env/hd_tb_axis_source.sv
dv/top/env/hd_tb_axis_sink.sv
dv/top/env/hd_tb_axi_mem.sv
dv/top/env/hd_tb_axil_master.sv
dv/top/env/hd_tb_axi_master.sv
dv/top/env/hd_tb_axis_chk.sv
dv/top/env/hd_tb_axi_chk.sv
dv/top/env/hd_tb_axil_chk.sv
dv/top/env/hd_tb_loopback.sv
dv/top/env/hd_tb_cover.sv
dv/top/env/hd_tb_harness.sv
dv/top/env/hd_tb_preload_pkg.sv
dv/top/env/hd_tb_preload_tile.sv
dv/top/env/hd_tb_preload.sv
