dv/top/model/hd_ref_pkg.sv
dv/top/model/hd_ref_table_pkg.sv
