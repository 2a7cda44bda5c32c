// =============================================================================
// hd_ftab_park.sv: retry queue of parked half-open ways
// =============================================================================

// Every way of the half-open table holds at most one place in the queue, kept
// by its retry mark, so the queue of one place per way never overflows. A
// retry takes the oldest way from the table and sends a control task for its
// key, which loads the parked context into a cell like a frame would.
module hd_ftab_park #(
    parameter  int SET_BITS    = 13,
    parameter  int RETRY_GAP   = 16,
    parameter  int RETRY_QUIET = 1024,
    localparam int WAY_W       = SET_BITS + 2
) (
    input  logic                                               clk,
    input  logic                                               rst_n,
    input  logic                                               hold,
    input  logic                          [hd_pkg::TIME_W-1:0] time_ns,
    input  logic                                               refusal,
    // ways that became parked
    input  logic                                               queue_valid,
    input  logic                          [         WAY_W-1:0] queue_way,
    // takes from the half-open table
    output logic                                               take_valid,
    input  logic                                               take_ready,
    output logic                          [      SET_BITS-1:0] take_set,
    output logic                          [               1:0] take_way,
    input  logic                                               take_done,
    input  logic                                               take_hit,
    // of the entry only the key line is used
    /* verilator lint_off UNUSEDSIGNAL */
    input  hd_ftab_pkg::ftab_half_entry_t                      take_entry,
    /* verilator lint_on UNUSEDSIGNAL */
    // retry tasks
    output logic                                               control_valid,
    input  logic                                               control_ready,
    output hd_pkg::hd_lookup_t                                 control_req
);
  import hd_pkg::*;
  import hd_ftab_pkg::*;

  localparam int WAYS = (1 << SET_BITS) * HALF_OPEN_WAYS;
  localparam int GAP_W = $clog2(RETRY_GAP + 1);
  localparam int QUIET_W = $clog2(RETRY_QUIET + 1);

  // ---------------------------------------------------------------------------
  // Queue
  // ---------------------------------------------------------------------------

  logic                      queue_rst_n;
  logic                      head_valid;
  logic [         WAY_W-1:0] head;
  logic                      take_fire;

  // A way is queued only while its mark is clear, so there is always room
  /* verilator lint_off UNUSEDSIGNAL */
  logic                      queue_ready;
  logic [$clog2(WAYS+1)-1:0] queue_count;
  /* verilator lint_on UNUSEDSIGNAL */

  // A table clear drops every mark, so the queue is emptied with it
  assign queue_rst_n = rst_n && !hold;

  hd_fifo_ram #(
      .WIDTH(WAY_W),
      .DEPTH(WAYS)
  ) u_queue (
      .clk      (clk),
      .rst_n    (queue_rst_n),
      .in_valid (queue_valid),
      .in_ready (queue_ready),
      .in_data  (queue_way),
      .out_valid(head_valid),
      .out_ready(take_fire),
      .out_data (head),
      .count    (queue_count)
  );

  // ---------------------------------------------------------------------------
  // Pace
  // ---------------------------------------------------------------------------

  // Retries wait until no insert has been refused for RETRY_QUIET cycles, and
  // each waits RETRY_GAP cycles after the one before
  logic [  GAP_W-1:0] gap;
  logic [QUIET_W-1:0] quiet;
  logic               busy;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      gap   <= '0;
      quiet <= '0;
    end else begin
      if (take_fire) begin
        gap <= '0;
      end else if (gap != GAP_W'(RETRY_GAP)) begin
        gap <= gap + 1'b1;
      end
      if (refusal) begin
        quiet <= '0;
      end else if (quiet != QUIET_W'(RETRY_QUIET)) begin
        quiet <= quiet + 1'b1;
      end
    end
  end

  assign take_valid = head_valid && !busy && !hold && (gap == GAP_W'(RETRY_GAP)) &&
      (quiet == QUIET_W'(RETRY_QUIET));
  assign take_fire = take_valid && take_ready;
  assign take_set = head[WAY_W-1:2];
  assign take_way = head[1:0];

  // ---------------------------------------------------------------------------
  // Retry task
  // ---------------------------------------------------------------------------

  hd_lookup_t retry;

  // Of the entry only its key and hashes are used
  /* verilator lint_off UNUSEDSIGNAL */
  hd_key_hashes_t hashes;
  /* verilator lint_on UNUSEDSIGNAL */

  assign hashes = take_entry.key_line.hashes;

  always_comb begin
    retry           = '0;
    retry.kind      = TASK_RETRY;
    retry.key       = take_entry.key_line.key;
    retry.flow_id   = take_entry.key_line.flow_id;
    retry.bucket1   = hashes.bucket1;
    retry.bucket2   = hashes.bucket2;
    retry.fp        = hashes.fp;
    retry.is_tcp    = 1'b1;
    retry.timestamp = time_ns;
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      busy          <= 1'b0;
      control_valid <= 1'b0;
    end else begin
      if (take_fire) begin
        busy <= 1'b1;
      end else if (take_done && !take_hit) begin
        busy <= 1'b0;
      end else if (control_valid && control_ready) begin
        busy <= 1'b0;
      end
      if (take_done && take_hit) begin
        control_valid <= 1'b1;
      end else if (control_ready) begin
        control_valid <= 1'b0;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (take_done && take_hit) begin
      control_req <= retry;
    end
  end

endmodule
