rtl/ftab/hd_ftab_pkg.sv
rtl/ftab/hd_ftab_fp.sv
rtl/ftab/hd_ftab_half.sv
rtl/ftab/hd_ftab_park.sv
rtl/ftab/hd_ftab_look.sv
rtl/ftab/hd_ftab_dlv.sv
rtl/ftab/hd_ftab_resid.sv
rtl/ftab/hd_ftab_own.sv
rtl/ftab/hd_ftab_slow.sv
rtl/ftab/hd_ftab_movers.sv
rtl/ftab/hd_ftab_op.sv
rtl/ftab/hd_ftab_task.sv
rtl/ftab/hd_ftab.sv
