// =============================================================================
// hd_top.sv: Hiddenite-DPI inspection engine top level
// =============================================================================

module hd_top
  import hd_pkg::*;
(
    input  logic              clk,
    input  logic              rst_n,
    input  logic [TIME_W-1:0] time_ns,
    output logic              irq,

    // Ingress stream
    input  logic                 s_axis_rx_tvalid,
    output logic                 s_axis_rx_tready,
    input  logic [   DATA_W-1:0] s_axis_rx_tdata,
    input  logic [   KEEP_W-1:0] s_axis_rx_tkeep,
    input  logic                 s_axis_rx_tlast,
    input  logic [RX_USER_W-1:0] s_axis_rx_tuser,

    // Egress stream
    output logic                 m_axis_tx_tvalid,
    input  logic                 m_axis_tx_tready,
    output logic [   DATA_W-1:0] m_axis_tx_tdata,
    output logic [   KEEP_W-1:0] m_axis_tx_tkeep,
    output logic                 m_axis_tx_tlast,
    output logic [TX_USER_W-1:0] m_axis_tx_tuser,

    // HBM master
    output logic                  m_axi_hbm_awvalid,
    input  logic                  m_axi_hbm_awready,
    output logic [  HBM_ID_W-1:0] m_axi_hbm_awid,
    output logic [HBM_ADDR_W-1:0] m_axi_hbm_awaddr,
    output logic [           7:0] m_axi_hbm_awlen,
    output logic [           2:0] m_axi_hbm_awsize,
    output logic [           1:0] m_axi_hbm_awburst,
    output logic                  m_axi_hbm_wvalid,
    input  logic                  m_axi_hbm_wready,
    output logic [    LINE_W-1:0] m_axi_hbm_wdata,
    output logic [LINE_BYTES-1:0] m_axi_hbm_wstrb,
    output logic                  m_axi_hbm_wlast,
    input  logic                  m_axi_hbm_bvalid,
    output logic                  m_axi_hbm_bready,
    input  logic [  HBM_ID_W-1:0] m_axi_hbm_bid,
    input  logic [           1:0] m_axi_hbm_bresp,
    output logic                  m_axi_hbm_arvalid,
    input  logic                  m_axi_hbm_arready,
    output logic [  HBM_ID_W-1:0] m_axi_hbm_arid,
    output logic [HBM_ADDR_W-1:0] m_axi_hbm_araddr,
    output logic [           7:0] m_axi_hbm_arlen,
    output logic [           2:0] m_axi_hbm_arsize,
    output logic [           1:0] m_axi_hbm_arburst,
    input  logic                  m_axi_hbm_rvalid,
    output logic                  m_axi_hbm_rready,
    input  logic [  HBM_ID_W-1:0] m_axi_hbm_rid,
    input  logic [    LINE_W-1:0] m_axi_hbm_rdata,
    input  logic [           1:0] m_axi_hbm_rresp,
    input  logic                  m_axi_hbm_rlast,

    // Host master
    output logic                     m_axi_host_awvalid,
    input  logic                     m_axi_host_awready,
    output logic [    HOST_ID_W-1:0] m_axi_host_awid,
    output logic [  HOST_ADDR_W-1:0] m_axi_host_awaddr,
    output logic [              7:0] m_axi_host_awlen,
    output logic [              2:0] m_axi_host_awsize,
    output logic [              1:0] m_axi_host_awburst,
    output logic                     m_axi_host_wvalid,
    input  logic                     m_axi_host_wready,
    output logic [  HOST_DATA_W-1:0] m_axi_host_wdata,
    output logic [HOST_DATA_W/8-1:0] m_axi_host_wstrb,
    output logic                     m_axi_host_wlast,
    input  logic                     m_axi_host_bvalid,
    output logic                     m_axi_host_bready,
    input  logic [    HOST_ID_W-1:0] m_axi_host_bid,
    input  logic [              1:0] m_axi_host_bresp,
    output logic                     m_axi_host_arvalid,
    input  logic                     m_axi_host_arready,
    output logic [    HOST_ID_W-1:0] m_axi_host_arid,
    output logic [  HOST_ADDR_W-1:0] m_axi_host_araddr,
    output logic [              7:0] m_axi_host_arlen,
    output logic [              2:0] m_axi_host_arsize,
    output logic [              1:0] m_axi_host_arburst,
    input  logic                     m_axi_host_rvalid,
    output logic                     m_axi_host_rready,
    input  logic [    HOST_ID_W-1:0] m_axi_host_rid,
    input  logic [  HOST_DATA_W-1:0] m_axi_host_rdata,
    input  logic [              1:0] m_axi_host_rresp,
    input  logic                     m_axi_host_rlast,

    // Register slave
    input  logic                  s_axil_csr_awvalid,
    output logic                  s_axil_csr_awready,
    input  logic [CSR_ADDR_W-1:0] s_axil_csr_awaddr,
    input  logic                  s_axil_csr_wvalid,
    output logic                  s_axil_csr_wready,
    input  logic [CSR_DATA_W-1:0] s_axil_csr_wdata,
    input  logic [           3:0] s_axil_csr_wstrb,
    output logic                  s_axil_csr_bvalid,
    input  logic                  s_axil_csr_bready,
    output logic [           1:0] s_axil_csr_bresp,
    input  logic                  s_axil_csr_arvalid,
    output logic                  s_axil_csr_arready,
    input  logic [CSR_ADDR_W-1:0] s_axil_csr_araddr,
    output logic                  s_axil_csr_rvalid,
    input  logic                  s_axil_csr_rready,
    output logic [CSR_DATA_W-1:0] s_axil_csr_rdata,
    output logic [           1:0] s_axil_csr_rresp
);

  // Event ring sources: one per engine, then the flow table, the ager, the
  // segment store and the retained store
  localparam int EVENT_FTAB = ENGINES;
  localparam int EVENT_AGE = ENGINES + 1;
  localparam int EVENT_SEG = ENGINES + 2;
  localparam int EVENT_RET = ENGINES + 3;
  localparam int EVENT_SOURCES = ENGINES + 4;

  // ---------------------------------------------------------------------------
  // Interfaces
  // ---------------------------------------------------------------------------

  hd_frame_wr_if frame_wr ();
  hd_desc_wr_if desc_wr ();
  hd_lookup_if lookup ();
  hd_lookup_if control ();
  hd_release_if bypass ();
  hd_release_if cap_drop ();
  hd_release_if release_bind ();
  hd_task_if task_bus ();
  hd_ctx_req_if ctx_req ();
  hd_ctx_dlv_if ctx_dlv ();
  hd_ref_if ref_return ();
  hd_wb_cmd_if wb_cmd ();
  hd_wb_done_if wb_done ();
  hd_ftab_wb_if ftab_wb ();
  hd_slot_task_if slot_task[2] ();
  hd_slot_note_if slot_note ();
  hd_ctl_done_if ctl_done_ftab ();
  hd_ctl_done_if ctl_done_bind ();
  hd_teardown_if teardown ();
  hd_mem_if mem_ctx ();
  hd_mem_if mem_table ();
  hd_mem_if mem_wb ();
  hd_mem_if mem_seg ();
  hd_mem_if mem_seg_store ();
  hd_mem_if mem_ret ();
  hd_mem_if mem_timer ();
  hd_desc_rd_if desc_rd_egress ();
  hd_desc_rd_if desc_rd_engine[ENGINES] ();
  hd_frame_rd_if frame_rd_egress ();
  hd_frame_rd_if frame_rd_engine[ENGINES] ();
  hd_page_free_if page_free[2] ();
  hd_frame_rd_if frame_rd_seg ();
  hd_frame_rd_if frame_rd_ret ();
  hd_ret_req_if ret_req[ENGINES] ();
  hd_ret_age_if ret_age ();
  hd_seg_pbuf_if seg_wr ();
  hd_seg_hold_if seg_hold[ENGINES] ();
  hd_seg_flow_if seg_flow[ENGINES] ();
  hd_seg_dlv_if seg_dlv[ENGINES] ();
  hd_cpl_if completion[ENGINES] ();
  hd_snap_if snap[ENGINES] ();
  hd_hit_if hit[ENGINES] ();
  hd_event_if events[EVENT_SOURCES] ();
  hd_load_if automaton_load ();
  hd_axi_if #(
      .ADDR_W(HBM_ADDR_W),
      .DATA_W(LINE_W),
      .ID_W  (HBM_ID_W)
  ) hbm ();
  hd_axi_if #(
      .ADDR_W(HOST_ADDR_W),
      .DATA_W(HOST_DATA_W),
      .ID_W  (HOST_ID_W)
  ) host ();
  hd_axil_if csr ();

  hd_cfg_t                    cfg;
  hd_stat_t                   stat;

  // ---------------------------------------------------------------------------
  // Measurement outputs
  // ---------------------------------------------------------------------------

  // No block counter takes these. The unit tests read them.
  /* verilator lint_off UNUSEDSIGNAL */
  logic     [       PAGE_W:0] pages_peak;
  logic     [            7:0] mem_poisoned_count;
  logic     [            7:0] mem_reads_outstanding;
  logic                       bind_completion;
  logic                       bind_state_write;
  logic                       bind_teardown;
  logic                       ftab_untracked;
  logic                       age_entry_lost;
  logic                       age_expiry_task;
  logic                       age_renumber_task;
  logic     [      CHUNK_W:0] seg_chunks_free;
  /* verilator lint_on UNUSEDSIGNAL */

  // ---------------------------------------------------------------------------
  // Parse and frame store
  // ---------------------------------------------------------------------------

  logic                       rx_tready;
  logic                       stat_rx_frame;
  logic     [      LEN_W-1:0] stat_rx_bytes;
  logic                       stat_bypass_frame;
  logic     [ERR_CLASSES-1:0] stat_err_class;

  hd_parse u_parse (
      .clk              (clk),
      .rst_n            (rst_n),
      .cfg              (cfg),
      .rx_tvalid        (s_axis_rx_tvalid),
      .rx_tready        (rx_tready),
      .rx_tdata         (s_axis_rx_tdata),
      .rx_tkeep         (s_axis_rx_tkeep),
      .rx_tlast         (s_axis_rx_tlast),
      .rx_tuser         (s_axis_rx_tuser),
      .frame_wr         (frame_wr),
      .desc_wr          (desc_wr),
      .lookup           (lookup),
      .bypass           (bypass),
      .stat_rx_frame    (stat_rx_frame),
      .stat_rx_bytes    (stat_rx_bytes),
      .stat_bypass_frame(stat_bypass_frame),
      .stat_err_class   (stat_err_class)
  );

  logic [PAGE_W:0] pages_in_use;
  logic [PAGE_W:0] pages_free;

  hd_pbuf u_pbuf (
      .clk            (clk),
      .rst_n          (rst_n),
      .frame_wr       (frame_wr),
      .desc_wr        (desc_wr),
      .desc_rd_egress (desc_rd_egress),
      .desc_rd_engine (desc_rd_engine),
      .frame_rd_egress(frame_rd_egress),
      .frame_rd_engine(frame_rd_engine),
      .page_free      (page_free),
      .seg_wr         (seg_wr),
      .frame_rd_seg   (frame_rd_seg),
      .frame_rd_ret   (frame_rd_ret),
      .pages_in_use   (pages_in_use),
      .pages_free     (pages_free),
      .pages_peak     (pages_peak)
  );

  // ---------------------------------------------------------------------------
  // Context manager and flow table
  // ---------------------------------------------------------------------------

  logic cmgr_idle;
  logic stat_lookup;
  logic stat_cell_hit;
  logic stat_cell_miss;
  logic stat_ref_cap_drop;
  logic stat_page_limit_drop;

  hd_cmgr u_cmgr (
      .clk                 (clk),
      .rst_n               (rst_n),
      .cfg                 (cfg),
      .lookup              (lookup),
      .control             (control),
      .task_out            (task_bus),
      .ctx_req             (ctx_req),
      .ctx_dlv             (ctx_dlv),
      .drop_out            (cap_drop),
      .ref_in              (ref_return),
      .wb_cmd              (wb_cmd),
      .wb_done             (wb_done),
      .desc_wr             (desc_wr),
      .pages_free          (pages_free),
      .idle                (cmgr_idle),
      .stat_lookup         (stat_lookup),
      .stat_cell_hit       (stat_cell_hit),
      .stat_cell_miss      (stat_cell_miss),
      .stat_ref_cap_drop   (stat_ref_cap_drop),
      .stat_page_limit_drop(stat_page_limit_drop)
  );

  logic clear_start;
  logic clear_busy;
  logic ftab_clear_busy;
  logic age_clear_busy;
  logic stat_insert;
  logic stat_remove;
  logic stat_table_full;
  logic stat_refused_insert;
  logic stat_half_open_hit;
  logic stat_park_refused;
  logic [LOAD_W-1:0] ftab_load_number;

  hd_ftab u_ftab (
      .clk                (clk),
      .rst_n              (rst_n),
      .cfg                (cfg),
      .ctx_req            (ctx_req),
      .ctx_dlv            (ctx_dlv),
      .wb                 (ftab_wb),
      .slot_task          (slot_task),
      .control            (control),
      .ctl_done           (ctl_done_ftab),
      .mem_ctx            (mem_ctx),
      .mem_table          (mem_table),
      .event_out          (events[EVENT_FTAB]),
      .slot_note          (slot_note),
      .clear_start        (clear_start),
      .clear_busy         (ftab_clear_busy),
      .stat_insert        (stat_insert),
      .stat_remove        (stat_remove),
      .stat_table_full    (stat_table_full),
      .stat_refused_insert(stat_refused_insert),
      .stat_half_open_hit (stat_half_open_hit),
      .stat_untracked     (ftab_untracked),
      .time_ns            (time_ns),
      .load_number        (ftab_load_number),
      .stat_park_refused  (stat_park_refused)
  );

  // ---------------------------------------------------------------------------
  // Memory master
  // ---------------------------------------------------------------------------

  logic hbm_read_error;
  logic hbm_read_poisoned;
  logic hbm_write_error;
  logic stat_hbm_read;
  logic stat_hbm_write;

  hd_mem u_mem (
      .clk              (clk),
      .rst_n            (rst_n),
      .ctx              (mem_ctx),
      .flow_table       (mem_table),
      .wb               (mem_wb),
      .seg              (mem_seg),
      .timer            (mem_timer),
      .hbm              (hbm),
      .read_error       (hbm_read_error),
      .read_poisoned    (hbm_read_poisoned),
      .write_error      (hbm_write_error),
      .poisoned_count   (mem_poisoned_count),
      .hbm_read         (stat_hbm_read),
      .hbm_write        (stat_hbm_write),
      .reads_outstanding(mem_reads_outstanding)
  );

  // ---------------------------------------------------------------------------
  // Engines
  // ---------------------------------------------------------------------------

  logic [   ENGINES-1:0] engine_idle;
  logic [   ENGINES-1:0] engine_out_of_window;
  logic [   ENGINES-1:0] engine_retransmit;
  logic [   ENGINES-1:0] engine_untracked;
  logic [   ENGINES-1:0] engine_held_drop;
  logic [   ENGINES-1:0] engine_ack_ahead;
  logic [   ENGINES-1:0] engine_stripped;
  logic [   ENGINES-1:0] engine_slide;
  logic [   ENGINES-1:0] engine_window_drop;
  logic [   ENGINES-1:0] engine_full_drop;
  logic [   ENGINES-1:0] engine_parked_drop;
  logic [   ENGINES-1:0] engine_early_drop;
  logic [   ENGINES-1:0] engine_syn_data;
  logic [   ENGINES-1:0] engine_synack_drop;
  logic [RET_TICK_W-1:0] ret_tick;
  logic [           1:0] engine_hits          [ENGINES];
  logic [    LOAD_W-1:0] load_number;

  assign ftab_load_number = load_number;

  for (genvar engine = 0; engine < ENGINES; engine++) begin : g_engine
    hd_engine_shell u_engine (
        .clk               (clk),
        .rst_n             (rst_n),
        .engine_index      (ENGINE_W'(engine)),
        .cfg               (cfg),
        .time_ns           (time_ns),
        .ret_tick          (ret_tick),
        .task_in           (task_bus),
        .dlv_in            (ctx_dlv),
        .wb_done_in        (wb_done),
        .snap              (snap[engine]),
        .desc_rd           (desc_rd_engine[engine]),
        .frame_rd          (frame_rd_engine[engine]),
        .cpl_out           (completion[engine]),
        .hit_out           (hit[engine]),
        .event_out         (events[engine]),
        .load_in           (automaton_load),
        .load_number       (load_number),
        .seg_hold          (seg_hold[engine]),
        .seg_flow          (seg_flow[engine]),
        .seg_dlv           (seg_dlv[engine]),
        .ret_req           (ret_req[engine]),
        .idle              (engine_idle[engine]),
        .stat_out_of_window(engine_out_of_window[engine]),
        .stat_retransmit   (engine_retransmit[engine]),
        .stat_untracked    (engine_untracked[engine]),
        .stat_held_drop    (engine_held_drop[engine]),
        .stat_hits         (engine_hits[engine]),
        .stat_ack_ahead    (engine_ack_ahead[engine]),
        .stat_stripped     (engine_stripped[engine]),
        .stat_slide        (engine_slide[engine]),
        .stat_window_drop  (engine_window_drop[engine]),
        .stat_full_drop    (engine_full_drop[engine]),
        .stat_parked_drop  (engine_parked_drop[engine]),
        .stat_early_drop   (engine_early_drop[engine]),
        .stat_syn_data     (engine_syn_data[engine]),
        .stat_synack_drop  (engine_synack_drop[engine])
    );
  end

  // ---------------------------------------------------------------------------
  // Segment store
  // ---------------------------------------------------------------------------

  hd_seg_stat_t                 seg_stats;

  logic                         seg_ready;
  // Slots that inserts gave to holding flows, from the binder
  logic                         seg_note_valid;
  logic                         seg_note_ready;
  logic         [ HOLDER_W-1:0] seg_note_holder;
  logic         [FLOW_ID_W-1:0] seg_note_flow_id;
  logic         [   SLOT_W-1:0] seg_note_slot;

  hd_seg u_seg (
      .clk            (clk),
      .rst_n          (rst_n),
      .segment_base   (cfg.segment_base),
      .segment_chunks (cfg.segment_chunks),
      .evict_watermark(cfg.segment_watermark),
      .time_ns        (time_ns),
      .hold           (seg_hold),
      .flow           (seg_flow),
      .deliver        (seg_dlv),
      .frame_rd       (frame_rd_seg),
      .pbuf_wr        (seg_wr),
      .page_free      (page_free[1]),
      .mem            (mem_seg_store),
      .slot_task      (slot_task[1]),
      .ctl_done       (ctl_done_ftab),
      .events         (events[EVENT_SEG]),
      .note_valid     (seg_note_valid),
      .note_ready     (seg_note_ready),
      .note_holder    (seg_note_holder),
      .note_flow_id   (seg_note_flow_id),
      .note_slot      (seg_note_slot),
      .stats          (seg_stats),
      .chunks_free    (seg_chunks_free),
      .ready          (seg_ready)
  );

  // ---------------------------------------------------------------------------
  // Retained store
  // ---------------------------------------------------------------------------

  // HBM errors of the store are counted by the memory master. Window and
  // full answers are counted by the engines, which know whether a segment
  // was dropped or a read-back frame went on.
  /* verilator lint_off UNUSEDSIGNAL */
  hd_ret_stat_t ret_stats;
  /* verilator lint_on UNUSEDSIGNAL */
  logic         ret_ready;

  hd_ret u_ret (
      .clk          (clk),
      .rst_n        (rst_n),
      .clear        (clear_start),
      .req          (ret_req),
      .age          (ret_age),
      .frame_rd     (frame_rd_ret),
      .mem          (mem_ret),
      .events       (events[EVENT_RET]),
      .retain_base  (cfg.retain_base),
      .retain_pages (cfg.retain_pages),
      .retain_window(cfg.retain_window),
      .time_ns      (time_ns),
      .ready        (ret_ready),
      .stats        (ret_stats)
  );

  // Both stores take the guaranteed segment share of the memory master
  hd_ret_mem u_ret_mem (
      .clk  (clk),
      .rst_n(rst_n),
      .seg  (mem_seg_store),
      .ret  (mem_ret),
      .mem  (mem_seg)
  );

  // ---------------------------------------------------------------------------
  // Binder, egress and flow-end records
  // ---------------------------------------------------------------------------

  hd_bind u_bind (
      .clk                (clk),
      .rst_n              (rst_n),
      .cfg                (cfg),
      .cpl                (completion),
      .release_out        (release_bind),
      .ref_out            (ref_return),
      .ctl_done           (ctl_done_bind),
      .wb_cmd             (wb_cmd),
      .snap               (snap),
      .mem                (mem_wb),
      .ftab_wb            (ftab_wb),
      .teardown           (teardown),
      .wb_done            (wb_done),
      .ctx_dlv            (ctx_dlv),
      .note_valid         (seg_note_valid),
      .note_ready         (seg_note_ready),
      .note_holder        (seg_note_holder),
      .note_flow_id       (seg_note_flow_id),
      .note_slot          (seg_note_slot),
      .stat_completion    (bind_completion),
      .stat_state_write   (bind_state_write),
      .stat_teardown      (bind_teardown)
  );

  logic             tx_tvalid;
  logic             stat_tx_frame;
  logic [LEN_W-1:0] stat_tx_bytes;
  logic             stat_drop_frame;
  logic             stat_mirror_frame;

  hd_egress u_egress (
      .clk              (clk),
      .rst_n            (rst_n),
      .rel_bind         (release_bind),
      .rel_bypass       (bypass),
      .rel_drop         (cap_drop),
      .desc_rd          (desc_rd_egress),
      .frame_rd         (frame_rd_egress),
      .page_free        (page_free[0]),
      .tx_tvalid        (tx_tvalid),
      .tx_tready        (m_axis_tx_tready),
      .tx_tdata         (m_axis_tx_tdata),
      .tx_tkeep         (m_axis_tx_tkeep),
      .tx_tlast         (m_axis_tx_tlast),
      .tx_tuser         (m_axis_tx_tuser),
      .stat_tx_frame    (stat_tx_frame),
      .stat_tx_bytes    (stat_tx_bytes),
      .stat_drop_frame  (stat_drop_frame),
      .stat_mirror_frame(stat_mirror_frame)
  );

  logic               stat_flow_end;

  // Reuse flow-end records come from the engines. The event merge takes one
  // record a cycle, so one is counted a cycle.
  logic [ENGINES-1:0] engine_flow_end_take;
  logic               engine_flow_end;

  for (genvar engine = 0; engine < ENGINES; engine++) begin : g_engine_flow_end
    assign engine_flow_end_take[engine] = events[engine].valid && events[engine].ready &&
        (events[engine].event_rec.hdr.kind == EVENT_FLOW_END);
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      engine_flow_end <= 1'b0;
    end else begin
      engine_flow_end <= engine_flow_end_take != '0;
    end
  end

  logic [LOAD_W-1:0] load_floor;

  hd_age u_age (
      .clk               (clk),
      .rst_n             (rst_n),
      .time_ns           (time_ns),
      .cfg               (cfg),
      .load_number       (load_number),
      .clear_start       (clear_start),
      .clear_busy        (age_clear_busy),
      .teardown          (teardown),
      .event_out         (events[EVENT_AGE]),
      .slot_note         (slot_note),
      .slot_task         (slot_task[0]),
      .ctl_done_ftab     (ctl_done_ftab),
      .ctl_done_bind     (ctl_done_bind),
      .mem               (mem_timer),
      .ret_age           (ret_age),
      .load_floor        (load_floor),
      .ret_tick          (ret_tick),
      .stat_flow_end     (stat_flow_end),
      .stat_entry_lost   (age_entry_lost),
      .stat_expiry_task  (age_expiry_task),
      .stat_renumber_task(age_renumber_task)
  );

  // The start-up of both stores after reset counts as a table clear, so
  // software that waits for CLEAR_BUSY to fall also waits for the stores
  assign clear_busy = ftab_clear_busy || age_clear_busy || !seg_ready || !ret_ready;

  // ---------------------------------------------------------------------------
  // Host interface
  // ---------------------------------------------------------------------------

  logic drained;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      drained <= 1'b0;
    end else begin
      drained <= cmgr_idle && (&engine_idle);
    end
  end

  hd_host #(
      .EVENT_SOURCES(EVENT_SOURCES)
  ) u_host (
      .clk          (clk),
      .rst_n        (rst_n),
      .time_ns      (time_ns),
      .csr          (csr),
      .host         (host),
      .cfg          (cfg),
      .drained      (drained),
      .clear_busy   (clear_busy),
      .clear_start  (clear_start),
      .pages_in_use (16'(pages_in_use)),
      .stat         (stat),
      .seg_stat     (seg_stats),
      .err_hbm_read (hbm_read_error),
      .err_hbm_write(hbm_write_error),
      .err_poisoned (hbm_read_poisoned),
      .load_out     (automaton_load),
      .load_number  (load_number),
      .load_floor   (load_floor),
      .hit          (hit),
      .events       (events),
      .irq          (irq)
  );

  // ---------------------------------------------------------------------------
  // Statistics
  // ---------------------------------------------------------------------------

  // Engine events are summed over the engines in one registered stage
  logic [4:0] sum_out_of_window;
  logic [4:0] sum_retransmit;
  logic [4:0] sum_untracked;
  logic [4:0] sum_held_drop;
  logic [4:0] sum_ack_ahead;
  logic [4:0] sum_stripped;
  logic [4:0] sum_slide;
  logic [4:0] sum_window_drop;
  logic [4:0] sum_full_drop;
  logic [7:0] sum_hits;
  logic [4:0] sum_parked_drop;
  logic [4:0] sum_early_drop;
  logic [4:0] sum_syn_data;
  logic [4:0] sum_synack_drop;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      sum_out_of_window <= '0;
      sum_retransmit    <= '0;
      sum_untracked     <= '0;
      sum_held_drop     <= '0;
      sum_ack_ahead     <= '0;
      sum_stripped      <= '0;
      sum_slide         <= '0;
      sum_window_drop   <= '0;
      sum_full_drop     <= '0;
      sum_hits          <= '0;
      sum_parked_drop   <= '0;
      sum_early_drop    <= '0;
      sum_syn_data      <= '0;
      sum_synack_drop   <= '0;
    end else begin
      sum_out_of_window <= 5'($countones(engine_out_of_window));
      sum_retransmit    <= 5'($countones(engine_retransmit));
      sum_untracked     <= 5'($countones(engine_untracked));
      sum_held_drop     <= 5'($countones(engine_held_drop));
      sum_ack_ahead     <= 5'($countones(engine_ack_ahead));
      sum_stripped      <= 5'($countones(engine_stripped));
      sum_slide         <= 5'($countones(engine_slide));
      sum_window_drop   <= 5'($countones(engine_window_drop));
      sum_full_drop     <= 5'($countones(engine_full_drop));
      sum_hits          <= total_hits(engine_hits);
      sum_parked_drop   <= 5'($countones(engine_parked_drop));
      sum_early_drop    <= 5'($countones(engine_early_drop));
      sum_syn_data      <= 5'($countones(engine_syn_data));
      sum_synack_drop   <= 5'($countones(engine_synack_drop));
    end
  end

  function automatic logic [7:0] total_hits(input logic [1:0] hits[ENGINES]);
    logic [7:0] total;
    total = '0;
    for (int engine = 0; engine < ENGINES; engine++) begin
      total = total + 8'(hits[engine]);
    end
    return total;
  endfunction

  always_comb begin
    stat                    = '0;
    stat.rx_frame           = stat_rx_frame;
    stat.rx_bytes           = stat_rx_frame ? stat_rx_bytes : '0;
    stat.tx_frame           = stat_tx_frame;
    stat.tx_bytes           = stat_tx_frame ? stat_tx_bytes : '0;
    stat.drop_frame         = stat_drop_frame;
    stat.mirror_frame       = stat_mirror_frame;
    stat.bypass_frame       = stat_bypass_frame;
    stat.lookup             = stat_lookup;
    stat.cell_hit           = stat_cell_hit;
    stat.cell_miss          = stat_cell_miss;
    stat.ref_cap_drop       = stat_ref_cap_drop;
    stat.page_limit_drop    = stat_page_limit_drop;
    stat.untracked          = sum_untracked;
    stat.out_of_window      = sum_out_of_window;
    stat.retransmit         = sum_retransmit;
    stat.held_drop          = sum_held_drop;
    stat.insert             = stat_insert;
    stat.remove             = stat_remove;
    stat.table_full         = stat_table_full;
    stat.refused_insert     = stat_refused_insert;
    stat.half_open_hit      = stat_half_open_hit;
    stat.hbm_read           = stat_hbm_read;
    stat.hbm_write          = stat_hbm_write;
    stat.hits               = sum_hits;
    stat.flow_end           = 2'(stat_flow_end) + 2'(engine_flow_end);
    stat.mem_error          = (hbm_read_error && !hbm_read_poisoned) || hbm_write_error;
    stat.err_class          = stat_err_class;
    stat.retain_window_drop = sum_window_drop;
    stat.retain_full_drop   = sum_full_drop;
    stat.retain_busy_drop   = ret_stats.busy_drop;
    stat.ack_ahead_drop     = sum_ack_ahead;
    stat.stripped           = sum_stripped;
    stat.retain_conflict    = ret_stats.conflict;
    stat.retain_release     = ret_stats.release_event;
    stat.retain_slide       = sum_slide;
    stat.parked_drop        = sum_parked_drop;
    stat.early_drop         = sum_early_drop;
    stat.syn_data           = sum_syn_data;
    stat.synack_drop        = sum_synack_drop;
    stat.wheel_no_block     = age_entry_lost;
    stat.park_refused       = stat_park_refused;
  end

  // ---------------------------------------------------------------------------
  // Flat ports
  // ---------------------------------------------------------------------------

  // Every handshake output is forced low while rst_n is low, so no port
  // accepts or offers a transfer in reset, from the first edge on. The
  // register slave's readies are registers that hold their old value until
  // that edge, so they are gated here too.
  assign s_axis_rx_tready   = rx_tready && rst_n;
  assign m_axis_tx_tvalid   = tx_tvalid && rst_n;

  assign m_axi_hbm_awvalid  = hbm.awvalid && rst_n;
  assign hbm.awready        = m_axi_hbm_awready;
  assign m_axi_hbm_awid     = hbm.awid;
  assign m_axi_hbm_awaddr   = hbm.awaddr;
  assign m_axi_hbm_awlen    = hbm.awlen;
  assign m_axi_hbm_awsize   = hbm.awsize;
  assign m_axi_hbm_awburst  = hbm.awburst;
  assign m_axi_hbm_wvalid   = hbm.wvalid && rst_n;
  assign hbm.wready         = m_axi_hbm_wready;
  assign m_axi_hbm_wdata    = hbm.wdata;
  assign m_axi_hbm_wstrb    = hbm.wstrb;
  assign m_axi_hbm_wlast    = hbm.wlast;
  assign hbm.bvalid         = m_axi_hbm_bvalid;
  assign m_axi_hbm_bready   = hbm.bready && rst_n;
  assign hbm.bid            = m_axi_hbm_bid;
  assign hbm.bresp          = m_axi_hbm_bresp;
  assign m_axi_hbm_arvalid  = hbm.arvalid && rst_n;
  assign hbm.arready        = m_axi_hbm_arready;
  assign m_axi_hbm_arid     = hbm.arid;
  assign m_axi_hbm_araddr   = hbm.araddr;
  assign m_axi_hbm_arlen    = hbm.arlen;
  assign m_axi_hbm_arsize   = hbm.arsize;
  assign m_axi_hbm_arburst  = hbm.arburst;
  assign hbm.rvalid         = m_axi_hbm_rvalid;
  assign m_axi_hbm_rready   = hbm.rready && rst_n;
  assign hbm.rid            = m_axi_hbm_rid;
  assign hbm.rdata          = m_axi_hbm_rdata;
  assign hbm.rresp          = m_axi_hbm_rresp;
  assign hbm.rlast          = m_axi_hbm_rlast;

  assign m_axi_host_awvalid = host.awvalid && rst_n;
  assign host.awready       = m_axi_host_awready;
  assign m_axi_host_awid    = host.awid;
  assign m_axi_host_awaddr  = host.awaddr;
  assign m_axi_host_awlen   = host.awlen;
  assign m_axi_host_awsize  = host.awsize;
  assign m_axi_host_awburst = host.awburst;
  assign m_axi_host_wvalid  = host.wvalid && rst_n;
  assign host.wready        = m_axi_host_wready;
  assign m_axi_host_wdata   = host.wdata;
  assign m_axi_host_wstrb   = host.wstrb;
  assign m_axi_host_wlast   = host.wlast;
  assign host.bvalid        = m_axi_host_bvalid;
  assign m_axi_host_bready  = host.bready && rst_n;
  assign host.bid           = m_axi_host_bid;
  assign host.bresp         = m_axi_host_bresp;
  assign m_axi_host_arvalid = host.arvalid && rst_n;
  assign host.arready       = m_axi_host_arready;
  assign m_axi_host_arid    = host.arid;
  assign m_axi_host_araddr  = host.araddr;
  assign m_axi_host_arlen   = host.arlen;
  assign m_axi_host_arsize  = host.arsize;
  assign m_axi_host_arburst = host.arburst;
  assign host.rvalid        = m_axi_host_rvalid;
  assign m_axi_host_rready  = host.rready && rst_n;
  assign host.rid           = m_axi_host_rid;
  assign host.rdata         = m_axi_host_rdata;
  assign host.rresp         = m_axi_host_rresp;
  assign host.rlast         = m_axi_host_rlast;

  assign csr.awvalid        = s_axil_csr_awvalid;
  assign s_axil_csr_awready = csr.awready && rst_n;
  assign csr.awaddr         = s_axil_csr_awaddr;
  assign csr.wvalid         = s_axil_csr_wvalid;
  assign s_axil_csr_wready  = csr.wready && rst_n;
  assign csr.wdata          = s_axil_csr_wdata;
  assign csr.wstrb          = s_axil_csr_wstrb;
  assign s_axil_csr_bvalid  = csr.bvalid && rst_n;
  assign csr.bready         = s_axil_csr_bready;
  assign s_axil_csr_bresp   = csr.bresp;
  assign csr.arvalid        = s_axil_csr_arvalid;
  assign s_axil_csr_arready = csr.arready && rst_n;
  assign csr.araddr         = s_axil_csr_araddr;
  assign s_axil_csr_rvalid  = csr.rvalid && rst_n;
  assign csr.rready         = s_axil_csr_rready;
  assign s_axil_csr_rdata   = csr.rdata;
  assign s_axil_csr_rresp   = csr.rresp;

endmodule
