rtl/top/hd_top.sv
