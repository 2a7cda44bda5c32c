// =============================================================================
// hd_pbuf_chk.sv: handshake, page ownership and queue assertions for hd_pbuf
// =============================================================================

// Page ownership is tracked beside the design: a page is owned from the beat
// that takes it until the walker frees it, and a beat may be read only once it
// has been accepted in an earlier cycle of the page's current use.
module hd_pbuf_chk
  import hd_pkg::*;
  import hd_pbuf_pkg::*;
(
    input logic clk,
    input logic rst_n,

    // Ingress
    input logic                          frame_valid,
    input logic                          frame_ready,
    input logic [DATA_W-1:0]             frame_data,
    input logic                          frame_first,
    input logic                          frame_last,
    input logic [       6:0]             frame_bytes,
    input logic                          in_frame,
    input logic                          ingress_accept,
    input logic                          accept,
    input logic                          take,
    input logic [PAGE_W-1:0]             head_page,
    input logic [PAGE_W-1:0]             beat_page,
    input logic [BEAT_W-1:0]             write_beat,
    input logic                          pending_valid,
    input logic [       4:0]             queue_count,
    input logic [       4:0]             queue_depth,
    input logic [       1:0]             issue_valid,
    input logic [       1:0][BANK_W-1:0] issue_bank,
    input logic [ BANKS-1:0]             busy,
    input logic                          chain_new,
    input logic                          mark_new,

    // Read-back
    input logic               res_valid,
    input logic               res_ready,
    input logic [   PAGE_W:0] res_pages,
    input logic               back_valid,
    input logic               back_ready,
    input logic [ DATA_W-1:0] back_data,
    input logic               back_first,
    input logic               back_last,
    input logic [        6:0] back_bytes,
    input logic               back_in_frame,
    input logic               back_accept,
    input logic               back_take,
    input logic [COUNT_W-1:0] reserved,

    // Readers
    input logic                              desc_egress_valid,
    input logic                              desc_egress_ready,
    input logic [HANDLE_W-1:0]               desc_egress_handle,
    input logic [ ENGINES-1:0]               desc_engine_valid,
    input logic [ ENGINES-1:0]               desc_engine_ready,
    input logic [ ENGINES-1:0][HANDLE_W-1:0] desc_engine_handle,
    input logic [ ENGINES-1:0]               desc_engine_rsp,
    input logic                              frame_egress_valid,
    input logic                              frame_egress_ready,
    input logic [  PAGE_W-1:0]               frame_egress_page,
    input logic [  BEAT_W-1:0]               frame_egress_beat,
    input logic [ ENGINES+1:0]               frame_engine_valid,
    input logic [ ENGINES+1:0]               frame_engine_ready,
    input logic [ ENGINES+1:0][  PAGE_W-1:0] frame_engine_page,
    input logic [ ENGINES+1:0][  BEAT_W-1:0] frame_engine_beat,
    input logic [ ENGINES+1:0]               frame_engine_rsp,
    input logic                              egress_read,
    input logic [  BANK_W-1:0]               egress_read_bank,
    input logic                              engine_read,
    input logic [  BANK_W-1:0]               engine_read_bank,

    // Allocator
    input logic [FREE_PORTS-1:0]               free_valid,
    input logic [FREE_PORTS-1:0]               free_ready,
    input logic [FREE_PORTS-1:0][HANDLE_W-1:0] free_handle,
    input logic                                walk_valid,
    input logic [    PAGE_W-1:0]               walk_page,
    input logic                                list_room,
    input logic [   COUNT_W-1:0]               pages_in_use,
    input logic [   COUNT_W-1:0]               pages_free,
    input logic [   COUNT_W-1:0]               pages_peak
);

  // ---------------------------------------------------------------------------
  // Handshakes
  // ---------------------------------------------------------------------------

  hd_hs_chk #(
      .WIDTH(DATA_W + 9)
  ) u_frame_wr_hs (
      .clk  (clk),
      .rst_n(rst_n),
      .valid(frame_valid),
      .ready(frame_ready),
      .data ({frame_data, frame_first, frame_last, frame_bytes})
  );

  hd_hs_chk #(
      .WIDTH(HANDLE_W)
  ) u_desc_egress_hs (
      .clk  (clk),
      .rst_n(rst_n),
      .valid(desc_egress_valid),
      .ready(desc_egress_ready),
      .data (desc_egress_handle)
  );

  hd_hs_chk #(
      .WIDTH(PAGE_W + BEAT_W)
  ) u_frame_egress_hs (
      .clk  (clk),
      .rst_n(rst_n),
      .valid(frame_egress_valid),
      .ready(frame_egress_ready),
      .data ({frame_egress_page, frame_egress_beat})
  );

  for (genvar engine = 0; engine < ENGINES; engine++) begin : g_engine
    hd_hs_chk #(
        .WIDTH(HANDLE_W)
    ) u_desc_hs (
        .clk  (clk),
        .rst_n(rst_n),
        .valid(desc_engine_valid[engine]),
        .ready(desc_engine_ready[engine]),
        .data (desc_engine_handle[engine])
    );
  end

  // The segment store and the retained store read as the last two engines
  for (genvar engine = 0; engine <= ENGINES + 1; engine++) begin : g_reader
    hd_hs_chk #(
        .WIDTH(PAGE_W + BEAT_W)
    ) u_frame_hs (
        .clk  (clk),
        .rst_n(rst_n),
        .valid(frame_engine_valid[engine]),
        .ready(frame_engine_ready[engine]),
        .data ({frame_engine_page[engine], frame_engine_beat[engine]})
    );
  end

  hd_hs_chk #(
      .WIDTH(PAGE_W + 1)
  ) u_reserve_hs (
      .clk  (clk),
      .rst_n(rst_n),
      .valid(res_valid),
      .ready(res_ready),
      .data (res_pages)
  );

  hd_hs_chk #(
      .WIDTH(DATA_W + 9)
  ) u_back_hs (
      .clk  (clk),
      .rst_n(rst_n),
      .valid(back_valid),
      .ready(back_ready),
      .data ({back_data, back_first, back_last, back_bytes})
  );

  for (genvar port = 0; port < FREE_PORTS; port++) begin : g_free
    hd_hs_chk #(
        .WIDTH(HANDLE_W)
    ) u_free_hs (
        .clk  (clk),
        .rst_n(rst_n),
        .valid(free_valid[port]),
        .ready(free_ready[port]),
        .data (free_handle[port])
    );
  end

  a_no_ready_in_reset :
  assert property (@(posedge clk) !rst_n |-> !frame_ready && !desc_egress_ready &&
      desc_engine_ready == '0 && !frame_egress_ready && frame_engine_ready == '0 &&
      free_ready == '0 && !res_ready && !back_ready)
  else $error("a ready is high in reset");

  // ---------------------------------------------------------------------------
  // Ingress
  // ---------------------------------------------------------------------------

  a_first_marks_frame :
  assert property (@(posedge clk) disable iff (!rst_n) ingress_accept |-> frame_first == !in_frame)
  else $error("first beat flag disagrees with the frame in progress");

  a_beat_bytes :
  assert property (@(posedge clk) disable iff (!rst_n)
      ingress_accept |-> frame_bytes >= 7'd1 && frame_bytes <= 7'(BEAT_BYTES) &&
      (frame_last || frame_bytes == 7'(BEAT_BYTES)))
  else $error("beat byte count %0d out of range", frame_bytes);

  // ---------------------------------------------------------------------------
  // Read-back
  // ---------------------------------------------------------------------------

  a_back_after_ingress :
  assert property (@(posedge clk) disable iff (!rst_n) back_accept |-> !frame_valid)
  else $error("read-back beat taken beside an ingress beat");

  a_back_first :
  assert property (@(posedge clk) disable iff (!rst_n) back_accept |-> back_first == !back_in_frame)
  else $error("read-back first flag disagrees with the frame in progress");

  a_back_bytes :
  assert property (@(posedge clk) disable iff (!rst_n)
      back_accept |-> back_bytes >= 7'd1 && back_bytes <= 7'(BEAT_BYTES) &&
      (back_last || back_bytes == 7'(BEAT_BYTES)))
  else $error("read-back beat byte count %0d out of range", back_bytes);

  a_back_reserved :
  assert property (@(posedge clk) disable iff (!rst_n) back_take |-> reserved != '0)
  else $error("read-back takes a page it did not reserve");

  a_reserve_keeps_ingress :
  assert property (@(posedge clk) disable iff (!rst_n)
      res_valid && res_ready |->
      int'(pages_free) - int'(reserved) - int'(res_pages) >= INGRESS_RESERVE_PAGES)
  else $error("reservation of %0d pages leaves fewer than the ingress reserve", res_pages);

  a_one_pending_link :
  assert property (@(posedge clk) disable iff (!rst_n) pending_valid |-> !(chain_new && mark_new))
  else $error("three chain entries in one cycle");

  a_queue_count :
  assert property (@(posedge clk) disable iff (!rst_n) queue_count <= queue_depth)
  else $error("write queue holds %0d beats", queue_count);

  a_write_bank_free :
  assert property (@(posedge clk) disable iff (!rst_n)
      !(issue_valid[0] && busy[issue_bank[0]]) && !(issue_valid[1] && busy[issue_bank[1]]))
  else $error("write issued to a bank being read");

  a_write_banks_differ :
  assert property (@(posedge clk) disable iff (!rst_n)
      &issue_valid |-> issue_bank[0] != issue_bank[1])
  else $error("two writes issued to bank %0d", issue_bank[0]);

  a_free_list_room :
  assert property (@(posedge clk) disable iff (!rst_n) walk_valid |-> list_room)
  else $error("free list full");

  // ---------------------------------------------------------------------------
  // Readers
  // ---------------------------------------------------------------------------

  a_banks_apart :
  assert property (@(posedge clk) disable iff (!rst_n)
      egress_read && engine_read |-> egress_read_bank != engine_read_bank)
  else $error("egress and engine read one bank");

  a_desc_rsp_onehot :
  assert property (@(posedge clk) disable iff (!rst_n) $onehot0(desc_engine_rsp))
  else $error("descriptor response to several engines");

  a_frame_rsp_onehot :
  assert property (@(posedge clk) disable iff (!rst_n) $onehot0(frame_engine_rsp))
  else $error("frame response to several engines");

  a_peak :
  assert property (@(posedge clk) disable iff (!rst_n) pages_in_use <= COUNT_W'(PAGES))
  else $error("pages in use %0d", pages_in_use);

  a_free_count :
  assert property (@(posedge clk) disable iff (!rst_n) pages_free + pages_in_use == COUNT_W'(PAGES))
  else $error("pages free %0d beside %0d in use", pages_free, pages_in_use);

  a_peak_holds :
  assert property (@(posedge clk) disable iff (!rst_n) 1'b1 |=> pages_peak >= $past(pages_peak))
  else $error("peak page count fell");

  // ---------------------------------------------------------------------------
  // Page ownership
  // ---------------------------------------------------------------------------

  logic                      owned       [PAGES];
  logic [BEATS_PER_PAGE-1:0] written     [PAGES];
  int                        owned_count;

  task automatic check_read(logic [PAGE_W-1:0] page, logic [BEAT_W-1:0] beat, string who);
    a_read_owned :
    assert (owned[page] && written[page][beat])
    else
      $error(
          "%s reads page %0d beat %0d, owned %b written %b",
          who,
          page,
          beat,
          owned[page],
          written[page]
      );
  endtask

  // Model state is written with blocking assignments in this block only
  /* verilator lint_off BLKSEQ */
  always @(posedge clk) begin
    if (!rst_n) begin
      for (int page = 0; page < PAGES; page++) begin
        owned[page]   = 1'b0;
        written[page] = '0;
      end
      owned_count = 0;
    end else begin
      a_count :
      assert (int'(pages_in_use) == owned_count)
      else $error("pages in use %0d, model %0d", pages_in_use, owned_count);

      if (frame_egress_valid && frame_egress_ready) begin
        check_read(frame_egress_page, frame_egress_beat, "egress");
      end
      for (int engine = 0; engine <= ENGINES + 1; engine++) begin
        if (frame_engine_valid[engine] && frame_engine_ready[engine]) begin
          check_read(frame_engine_page[engine], frame_engine_beat[engine],
                     engine == ENGINES ? "segment store" :
                     engine == ENGINES + 1 ? "retained store" : "engine");
        end
      end

      if (walk_valid) begin
        a_free_owned :
        assert (owned[walk_page])
        else $error("page %0d freed while not owned", walk_page);
        owned[walk_page]   = 1'b0;
        written[walk_page] = '0;
        owned_count--;
      end
      if (take) begin
        a_take_free :
        assert (!owned[head_page])
        else $error("page %0d taken while owned", head_page);
        owned[head_page]   = 1'b1;
        written[head_page] = '0;
        owned_count++;
      end
      if (accept) begin
        written[beat_page][write_beat] = 1'b1;
      end
    end
  end
  /* verilator lint_on BLKSEQ */

endmodule

bind hd_pbuf hd_pbuf_chk u_chk (
    .clk               (clk),
    .rst_n             (rst_n),
    .frame_valid       (frame_wr.valid),
    .frame_ready       (frame_wr.ready),
    .frame_data        (frame_wr.data),
    .frame_first       (frame_wr.first),
    .frame_last        (frame_wr.last),
    .frame_bytes       (frame_wr.bytes),
    .in_frame          (in_frame),
    .ingress_accept    (ingress_accept),
    .accept            (accept),
    .take              (take),
    .head_page         (head_page),
    .beat_page         (beat_page),
    .write_beat        (beat_index),
    .pending_valid     (pending_valid),
    .queue_count       (5'(queue_count)),
    .queue_depth       (5'(WRITE_QUEUE_DEPTH)),
    .issue_valid       (issue_valid),
    .issue_bank        (issue_bank),
    .busy              (busy),
    .chain_new         (chain_new),
    .mark_new          (mark_new),
    .res_valid         (seg_wr.res_valid),
    .res_ready         (seg_wr.res_ready),
    .res_pages         (seg_wr.res_pages),
    .back_valid        (seg_wr.wr_valid),
    .back_ready        (seg_wr.wr_ready),
    .back_data         (seg_wr.wr_data),
    .back_first        (seg_wr.wr_first),
    .back_last         (seg_wr.wr_last),
    .back_bytes        (seg_wr.wr_bytes),
    .back_in_frame     (back_in_frame),
    .back_accept       (back_accept),
    .back_take         (back_take),
    .reserved          (reserved),
    .desc_egress_valid (desc_rd_egress.req_valid),
    .desc_egress_ready (desc_rd_egress.req_ready),
    .desc_egress_handle(desc_rd_egress.req_handle),
    .desc_engine_valid (desc_req_valid),
    .desc_engine_ready (desc_req_ready),
    .desc_engine_handle(desc_req_handle),
    .desc_engine_rsp   (desc_rsp_valid),
    .frame_egress_valid(frame_rd_egress.req_valid),
    .frame_egress_ready(frame_rd_egress.req_ready),
    .frame_egress_page (frame_rd_egress.req_page),
    .frame_egress_beat (frame_rd_egress.req_beat),
    .frame_engine_valid(frame_req_valid),
    .frame_engine_ready(frame_req_ready),
    .frame_engine_page (frame_req_page),
    .frame_engine_beat (frame_req_beat),
    .frame_engine_rsp  (frame_rsp_valid),
    .egress_read       (egress_read),
    .egress_read_bank  (egress_read_bank),
    .engine_read       (engine_read),
    .engine_read_bank  (engine_read_bank),
    .free_valid        (free_valid),
    .free_ready        (free_ready),
    .free_handle       (free_handle),
    .walk_valid        (walk_valid),
    .walk_page         (walk_page),
    .list_room         (u_alloc.list_room),
    .pages_in_use      (pages_in_use),
    .pages_free        (pages_free),
    .pages_peak        (pages_peak)
);
