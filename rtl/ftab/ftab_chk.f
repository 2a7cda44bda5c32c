rtl/ftab/hd_ftab_chk.sv
