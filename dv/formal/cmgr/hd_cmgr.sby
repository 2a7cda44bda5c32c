# =============================================================================
# hd_cmgr.sby: context ownership and per-flow order proof and cover
# =============================================================================
# The input rules assumed stand in hd_cmgr_fv.sv, a line each.

[tasks]
prove
drain
cover
cover_moved

[options]
prove: mode prove
prove: depth 6
drain: mode prove
drain: depth 6
cover: mode cover
cover: depth 18
cover: vcd off
cover_moved: mode cover
cover_moved: depth 20
cover_moved: vcd off

[engines]
smtbmc bitwuzla

[script]
prove: read_slang --top hd_cmgr_fv hd_pkg.sv hd_lookup_if.sv hd_task_if.sv hd_ctx_req_if.sv hd_ctx_dlv_if.sv hd_release_if.sv hd_ref_if.sv hd_wb_cmd_if.sv hd_wb_done_if.sv hd_desc_wr_if.sv hd_prio_enc.sv hd_fifo.sv hd_ram_1r1w.sv hd_ram_array_free.sv hd_cmgr_cam.sv hd_cmgr_dir.sv hd_cmgr_place.sv hd_cmgr_pages.sv hd_cmgr_wbq.sv hd_cmgr.sv hd_ram_fv_words.sv hd_cmgr_fv_states.sv hd_cmgr_fv.sv
drain: read_slang -D HD_FV_DRAIN --top hd_cmgr_fv hd_pkg.sv hd_lookup_if.sv hd_task_if.sv hd_ctx_req_if.sv hd_ctx_dlv_if.sv hd_release_if.sv hd_ref_if.sv hd_wb_cmd_if.sv hd_wb_done_if.sv hd_desc_wr_if.sv hd_prio_enc.sv hd_fifo.sv hd_ram_1r1w.sv hd_ram_array_free.sv hd_cmgr_cam.sv hd_cmgr_dir.sv hd_cmgr_place.sv hd_cmgr_pages.sv hd_cmgr_wbq.sv hd_cmgr.sv hd_ram_fv_words.sv hd_cmgr_fv_states.sv hd_cmgr_fv.sv
cover: read_slang --top hd_cmgr_fv hd_pkg.sv hd_lookup_if.sv hd_task_if.sv hd_ctx_req_if.sv hd_ctx_dlv_if.sv hd_release_if.sv hd_ref_if.sv hd_wb_cmd_if.sv hd_wb_done_if.sv hd_desc_wr_if.sv hd_prio_enc.sv hd_fifo.sv hd_ram_1r1w.sv hd_ram_array_free.sv hd_cmgr_cam.sv hd_cmgr_dir.sv hd_cmgr_place.sv hd_cmgr_pages.sv hd_cmgr_wbq.sv hd_cmgr.sv hd_ram_fv_words.sv hd_cmgr_fv_states.sv hd_cmgr_fv.sv
cover_moved: read_slang -D HD_FV_MOVED --top hd_cmgr_fv hd_pkg.sv hd_lookup_if.sv hd_task_if.sv hd_ctx_req_if.sv hd_ctx_dlv_if.sv hd_release_if.sv hd_ref_if.sv hd_wb_cmd_if.sv hd_wb_done_if.sv hd_desc_wr_if.sv hd_prio_enc.sv hd_fifo.sv hd_ram_1r1w.sv hd_ram_array_free.sv hd_cmgr_cam.sv hd_cmgr_dir.sv hd_cmgr_place.sv hd_cmgr_pages.sv hd_cmgr_wbq.sv hd_cmgr.sv hd_ram_fv_words.sv hd_cmgr_fv_states.sv hd_cmgr_fv.sv
prep -top hd_cmgr_fv
cover: chformal -assert -remove
cover_moved: chformal -assert -remove
techmap t:$shiftx
opt_clean
setundef -anyseq

[files]
rtl/common/hd_pkg.sv
rtl/common/hd_lookup_if.sv
rtl/common/hd_task_if.sv
rtl/common/hd_ctx_req_if.sv
rtl/common/hd_ctx_dlv_if.sv
rtl/common/hd_release_if.sv
rtl/common/hd_ref_if.sv
rtl/common/hd_wb_cmd_if.sv
rtl/common/hd_wb_done_if.sv
rtl/common/hd_desc_wr_if.sv
rtl/common/hd_prio_enc.sv
rtl/common/hd_fifo.sv
rtl/common/hd_ram_1r1w.sv
dv/formal/cmgr/hd_ram_array_free.sv
rtl/cmgr/hd_cmgr_cam.sv
rtl/cmgr/hd_cmgr_dir.sv
rtl/cmgr/hd_cmgr_place.sv
rtl/cmgr/hd_cmgr_pages.sv
rtl/cmgr/hd_cmgr_wbq.sv
rtl/cmgr/hd_cmgr.sv
dv/formal/common/hd_ram_fv_words.sv
dv/formal/cmgr/hd_cmgr_fv_states.sv
dv/formal/cmgr/hd_cmgr_fv.sv
