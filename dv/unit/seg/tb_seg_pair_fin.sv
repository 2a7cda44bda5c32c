// =============================================================================
// tb_seg_pair_fin.sv: read-back deliveries of frames that carry FIN
// =============================================================================

// The pair stage alone, fed written frames directly and answering its
// comparisons. A delivered frame, kept or dropped, must give its own
// sequence number and payload length, which the lane puts in the conflict
// alert of a dropped one. The FIN that a frame carries is not part of it.
module tb_seg_pair_fin
  import hd_pkg::*;
  import hd_seg_pkg::*;
#(
    parameter string TEST = "seg_pair_fin"
);

  localparam int WATCHDOG = 20000;
  localparam int ENGINE = 5;

  logic clk = 1'b0;
  logic rst_n = 1'b0;
  longint cycle = 0;
  int errors = 0;

  always #1 clk = !clk;

  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (cycle > WATCHDOG) begin
      $display("RESULT: FAIL %s watchdog after %0d cycles", TEST, cycle);
      $finish;
    end
  end

  // ---------------------------------------------------------------------------
  // Design
  // ---------------------------------------------------------------------------

  logic                        entry_valid = 1'b0;
  logic                        entry_room;
  seg_pair_t                   entry = '0;
  logic                        compare_valid;
  logic                        compare_ready = 1'b0;
  seg_cmp_t                    compare_job;
  logic                        compare_done = 1'b0;
  logic                        compare_differs = 1'b0;
  logic                        deliver_busy;
  logic      [    ENGINES-1:0] dlv_valid;
  hd_dlv_t                     dlv;
  logic                        delivered;
  logic                        delivered_skip;
  logic      [READ_SLOT_W-1:0] delivered_slot;
  logic                        fix_valid;
  logic      [READ_SLOT_W-1:0] fix_slot;
  logic                        fix_dir;
  logic      [      SEQ_W-1:0] fix_point;
  logic                        dropped;
  logic                        lost;
  logic      [READ_SLOT_W-1:0] lost_slot;
  logic                        lost_dir;
  logic      [      SEQ_W-1:0] lost_seq;
  logic      [      SEQ_W-1:0] lost_end;
  logic      [      SEQ_W-1:0] lost_lane;

  hd_seg_pair u_dut (
      .clk            (clk),
      .rst_n          (rst_n),
      .entry_valid    (entry_valid),
      .entry_room     (entry_room),
      .entry          (entry),
      .compare_valid  (compare_valid),
      .compare_ready  (compare_ready),
      .compare_job    (compare_job),
      .compare_done   (compare_done),
      .compare_differs(compare_differs),
      .walker_wants   (1'b0),
      .walker_engine  ('0),
      .walker_dlv     ('0),
      .deliver_busy   (deliver_busy),
      .dlv_valid      (dlv_valid),
      .dlv            (dlv),
      .delivered      (delivered),
      .delivered_skip (delivered_skip),
      .delivered_slot (delivered_slot),
      .fix_valid      (fix_valid),
      .fix_slot       (fix_slot),
      .fix_dir        (fix_dir),
      .fix_point      (fix_point),
      .dropped        (dropped),
      .lost_room      (1'b1),
      .lost           (lost),
      .lost_slot      (lost_slot),
      .lost_dir       (lost_dir),
      .lost_seq       (lost_seq),
      .lost_end       (lost_end),
      .lost_lane      (lost_lane)
  );

  // ---------------------------------------------------------------------------
  // Comparison answers
  // ---------------------------------------------------------------------------

  // Every comparison finds a difference, a few cycles after it is taken
  int compares = 0;
  int compare_wait = -1;

  always @(posedge clk) begin
    compare_ready <= rst_n;
    compare_done  <= 1'b0;
    if (compare_valid && compare_ready) begin
      compares++;
      compare_wait = 3;
    end else if (compare_wait > 0) begin
      compare_wait--;
    end else if (compare_wait == 0) begin
      compare_wait = -1;
      compare_done    <= 1'b1;
      compare_differs <= 1'b1;
    end
  end

  // ---------------------------------------------------------------------------
  // Deliveries
  // ---------------------------------------------------------------------------

  hd_dlv_t deliveries[$];
  int      drops = 0;

  always @(posedge clk) begin
    if (rst_n && dlv_valid != '0) begin
      if (dlv_valid != ENGINES'(1) << ENGINE) begin
        $display("ERROR: delivery to engines %h, expected engine %0d", dlv_valid, ENGINE);
        errors++;
      end
      deliveries.push_back(dlv);
    end
    if (rst_n && dropped) drops++;
  end

  // ---------------------------------------------------------------------------
  // Stimulus and checks
  // ---------------------------------------------------------------------------

  task automatic send(int slot, int handle, logic [SEQ_W-1:0] seq, int length, bit fin, int rank,
                      bit first, bit last, logic [SEQ_W-1:0] point);
    seg_pair_t frame = '0;
    frame.slot = READ_SLOT_W'(slot);
    frame.engine = ENGINE_W'(ENGINE);
    frame.cell_index = CELL_W'(2);
    frame.dir = 1'b1;
    frame.handle = HANDLE_W'(handle);
    frame.seq = seq;
    frame.length = LEN_W'(length);
    frame.fin = fin;
    frame.payload_offset = 8'd54;
    frame.rank = FRAMES_W'(rank);
    frame.first = first;
    frame.last = last;
    frame.point = point;
    @(negedge clk);
    while (!entry_room) @(negedge clk);
    entry_valid = 1'b1;
    entry = frame;
    @(negedge clk);
    entry_valid = 1'b0;
  endtask

  task automatic expect_frame(int index, int handle, logic [SEQ_W-1:0] seq, int length, bit drop);
    hd_dlv_t got;
    if (index >= deliveries.size()) begin
      $display("ERROR: delivery %0d missing", index);
      errors++;
      return;
    end
    got = deliveries[index];
    if (got.kind != DLV_FRAME || got.handle != HANDLE_W'(handle) || got.seq != seq ||
        got.length != SEQ_W'(length) || got.drop != drop || !got.dir) begin
      $display("ERROR: delivery %0d: %s handle %0d seq %0d length %0d drop %0d", index,
               got.kind.name(), got.handle, got.seq, got.length, got.drop);
      $display("       expected DLV_FRAME handle %0d seq %0d length %0d drop %0d", handle, seq,
               length, drop);
      errors++;
    end
  endtask

  task automatic settle();
    repeat (60) @(posedge clk);
  endtask

  initial begin
    repeat (5) @(posedge clk);
    rst_n <= 1'b1;
    repeat (3) @(posedge clk);

    // A frame with FIN that overlaps an earlier arrival and differs from it
    // is dropped, and its delivery gives its payload of 100 bytes
    send(0, 11, 32'd1000, 100, 1'b0, 0, 1'b1, 1'b0, 32'd1000);
    send(0, 12, 32'd1050, 100, 1'b1, 1, 1'b0, 1'b1, 32'd1000);
    settle();
    expect_frame(0, 11, 32'd1000, 100, 1'b0);
    expect_frame(1, 12, 32'd1050, 100, 1'b1);

    // A kept frame with FIN gives its payload length too
    send(1, 21, 32'd5000, 80, 1'b1, 0, 1'b1, 1'b1, 32'd5000);
    settle();
    expect_frame(2, 21, 32'd5000, 80, 1'b0);

    if (deliveries.size() != 3 || compares != 1 || drops != 1) begin
      $display("ERROR: %0d deliveries, %0d comparisons, %0d drops; expected 3, 1 and 1",
               deliveries.size(), compares, drops);
      errors++;
    end

    if (errors == 0) begin
      $display("RESULT: PASS %s", TEST);
    end else begin
      $display("RESULT: FAIL %s %0d errors", TEST, errors);
    end
    $finish;
  end

endmodule
