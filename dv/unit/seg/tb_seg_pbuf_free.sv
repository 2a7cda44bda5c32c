// =============================================================================
// tb_seg_pbuf_free.sv: frame store, read-back frames freed at once
// =============================================================================

// The segment store frees a read-back frame that met an HBM error in the
// cycle after its last beat is written, as hd_seg_write does. The frame
// store's chain entries of that frame may still be in flight then. Pages are
// first cycled through frames of two pages, so the chain table holds old
// entries that point on, and then frames of one page and of 4k + 1 beats are
// written and freed at once. The frame store's checker follows every page.
module tb_seg_pbuf_free
  import hd_pkg::*;
#(
    parameter int SEED = 65
);

  localparam int WARM_FRAMES = 1200;
  localparam int QUICK_FRAMES = 1500;
  localparam int WATCHDOG = 400000;

  logic clk = 1'b0;
  logic rst_n = 1'b0;
  always #1 clk = !clk;

  int errors = 0;

  function automatic void fail(string message);
    if (errors < 20) $display("ERROR %0t: %s", $time, message);
    errors++;
  endfunction

  // ---------------------------------------------------------------------------
  // Design
  // ---------------------------------------------------------------------------

  hd_frame_wr_if frame_wr ();
  hd_desc_wr_if desc_wr ();
  hd_desc_rd_if desc_egress ();
  hd_desc_rd_if desc_engine[ENGINES] ();
  hd_frame_rd_if frame_egress ();
  hd_frame_rd_if frame_engine[ENGINES] ();
  hd_page_free_if page_free[2] ();
  hd_seg_pbuf_if seg_wr ();
  hd_frame_rd_if frame_seg ();
  hd_frame_rd_if frame_ret ();

  logic [PAGE_W:0] pages_in_use;
  logic [PAGE_W:0] pages_free;
  logic [PAGE_W:0] pages_peak;

  hd_pbuf u_dut (
      .clk            (clk),
      .rst_n          (rst_n),
      .frame_wr       (frame_wr),
      .desc_wr        (desc_wr),
      .desc_rd_egress (desc_egress),
      .desc_rd_engine (desc_engine),
      .frame_rd_egress(frame_egress),
      .frame_rd_engine(frame_engine),
      .page_free      (page_free),
      .seg_wr         (seg_wr),
      .frame_rd_seg   (frame_seg),
      .frame_rd_ret   (frame_ret),
      .pages_in_use   (pages_in_use),
      .pages_free     (pages_free),
      .pages_peak     (pages_peak)
  );

  // ---------------------------------------------------------------------------
  // Idle ports
  // ---------------------------------------------------------------------------

  for (genvar engine = 0; engine < ENGINES; engine++) begin : g_idle
    assign desc_engine[engine].req_valid = 1'b0;
    assign desc_engine[engine].req_handle = '0;
    assign frame_engine[engine].req_valid = 1'b0;
    assign frame_engine[engine].req_page = '0;
    assign frame_engine[engine].req_beat = '0;
  end

  assign frame_wr.valid = 1'b0;
  assign frame_wr.data = '0;
  assign frame_wr.first = 1'b0;
  assign frame_wr.last = 1'b0;
  assign frame_wr.bytes = '0;
  assign desc_wr.valid = 1'b0;
  assign desc_wr.handle = '0;
  assign desc_wr.desc = '0;
  assign desc_egress.req_valid = 1'b0;
  assign desc_egress.req_handle = '0;
  assign frame_egress.req_valid = 1'b0;
  assign frame_egress.req_page = '0;
  assign frame_egress.req_beat = '0;
  assign frame_seg.req_valid = 1'b0;
  assign frame_seg.req_page = '0;
  assign frame_seg.req_beat = '0;
  assign frame_ret.req_valid = 1'b0;
  assign frame_ret.req_page = '0;
  assign frame_ret.req_beat = '0;
  assign page_free[0].valid = 1'b0;
  assign page_free[0].handle = '0;

  initial begin
    seg_wr.res_valid = 1'b0;
    seg_wr.res_pages = '0;
    seg_wr.wr_valid = 1'b0;
    seg_wr.wr_data = '0;
    seg_wr.wr_first = 1'b0;
    seg_wr.wr_last = 1'b0;
    seg_wr.wr_bytes = '0;
    seg_wr.wr_desc = '0;
    page_free[1].valid = 1'b0;
    page_free[1].handle = '0;
  end

  // ---------------------------------------------------------------------------
  // Drivers
  // ---------------------------------------------------------------------------

  task automatic reserve(int pages);
    @(negedge clk);
    seg_wr.res_valid = 1'b1;
    seg_wr.res_pages = (PAGE_W + 1)'(pages);
    do @(posedge clk); while (!seg_wr.res_ready);
    @(negedge clk);
    seg_wr.res_valid = 1'b0;
  endtask

  task automatic free_frame(logic [HANDLE_W-1:0] handle);
    page_free[1].valid  = 1'b1;
    page_free[1].handle = handle;
    do @(posedge clk); while (!page_free[1].ready);
    @(negedge clk);
    page_free[1].valid = 1'b0;
  endtask

  // Writes a frame of the given beats; with at_once set, its free is offered
  // in the cycle after its last beat is taken
  task automatic write_frame(int beats, bit at_once);
    logic [HANDLE_W-1:0] handle;
    reserve((beats + BEATS_PER_PAGE - 1) / BEATS_PER_PAGE);
    for (int beat = 0; beat < beats; beat++) begin
      @(negedge clk);
      seg_wr.wr_valid = 1'b1;
      seg_wr.wr_data  = {(DATA_W / 32) {32'(beat) ^ 32'h5A5A_0F0F}};
      seg_wr.wr_first = beat == 0;
      seg_wr.wr_last  = beat == beats - 1;
      seg_wr.wr_bytes = 7'(BEAT_BYTES);
      do @(posedge clk); while (!seg_wr.wr_ready);
      if (beat == 0) handle = seg_wr.wr_handle;
    end
    @(negedge clk);
    seg_wr.wr_valid = 1'b0;
    if (!at_once) repeat (12) @(negedge clk);
    free_frame(handle);
  endtask

  // ---------------------------------------------------------------------------
  // Sequence
  // ---------------------------------------------------------------------------

  initial begin
    process::self().srandom(SEED);
    repeat (5) @(posedge clk);
    @(negedge clk);
    rst_n = 1'b1;
    repeat (20) @(posedge clk);

    for (int frame = 0; frame < WARM_FRAMES; frame++) begin
      write_frame(2 * BEATS_PER_PAGE, 1'b0);
    end
    for (int frame = 0; frame < QUICK_FRAMES; frame++) begin
      case ($urandom_range(2))
        0: write_frame(1, 1'b1);
        1: write_frame(BEATS_PER_PAGE + 1, 1'b1);
        default: write_frame($urandom_range(3 * BEATS_PER_PAGE, 1), 1'b1);
      endcase
    end

    repeat (50) @(posedge clk);
    if (int'(pages_in_use) != 0 || int'(pages_free) != PAGES) begin
      fail($sformatf("%0d pages in use and %0d free after every frame was freed", pages_in_use,
                     pages_free));
    end
    if (errors == 0) $display("RESULT: PASS seg_pbuf_free");
    else $display("RESULT: FAIL seg_pbuf_free %0d errors", errors);
    $finish;
  end

  initial begin
    repeat (WATCHDOG) @(posedge clk);
    $display("RESULT: FAIL seg_pbuf_free watchdog after %0d cycles", WATCHDOG);
    $finish;
  end

endmodule
