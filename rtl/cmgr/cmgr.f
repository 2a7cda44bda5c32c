rtl/cmgr/hd_cmgr_cam.sv
rtl/cmgr/hd_cmgr_dir.sv
rtl/cmgr/hd_cmgr_place.sv
rtl/cmgr/hd_cmgr_pages.sv
rtl/cmgr/hd_cmgr_wbq.sv
rtl/cmgr/hd_cmgr.sv
