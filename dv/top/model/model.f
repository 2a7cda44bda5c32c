dv/top/model/hd_ref_pkg.sv
