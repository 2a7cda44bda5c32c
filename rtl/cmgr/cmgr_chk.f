rtl/cmgr/hd_cmgr_chk.sv
rtl/cmgr/hd_cmgr_own_chk.sv
