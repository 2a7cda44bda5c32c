rtl/common/hd_pkg.sv
rtl/common/hd_frame_wr_if.sv
rtl/common/hd_desc_wr_if.sv
rtl/common/hd_desc_rd_if.sv
rtl/common/hd_frame_rd_if.sv
rtl/common/hd_page_free_if.sv
rtl/common/hd_lookup_if.sv
rtl/common/hd_ctx_req_if.sv
rtl/common/hd_ctx_dlv_if.sv
rtl/common/hd_task_if.sv
rtl/common/hd_cpl_if.sv
rtl/common/hd_release_if.sv
rtl/common/hd_ref_if.sv
rtl/common/hd_wb_cmd_if.sv
rtl/common/hd_wb_done_if.sv
rtl/common/hd_snap_if.sv
rtl/common/hd_ftab_wb_if.sv
rtl/common/hd_slot_task_if.sv
rtl/common/hd_slot_note_if.sv
rtl/common/hd_ctl_done_if.sv
rtl/common/hd_mem_if.sv
rtl/common/hd_hit_if.sv
rtl/common/hd_event_if.sv
rtl/common/hd_load_if.sv
rtl/common/hd_axi_if.sv
rtl/common/hd_axil_if.sv
rtl/common/hd_teardown_if.sv
rtl/common/hd_seg_hold_if.sv
rtl/common/hd_seg_flow_if.sv
rtl/common/hd_seg_dlv_if.sv
rtl/common/hd_seg_pbuf_if.sv
rtl/common/hd_ret_req_if.sv
rtl/common/hd_ret_age_if.sv
