rtl/cmgr/hd_cmgr_chk.sv
