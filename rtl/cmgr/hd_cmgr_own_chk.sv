// =============================================================================
// hd_cmgr_own_chk.sv: ownership and per-flow order assertions
// =============================================================================

// Every cell is followed here, where the proof follows one. Order is checked
// over all packets at once: each packet that leaves, as a task or as a drop,
// must be the oldest packet accepted, so the order of every flow follows.
module hd_cmgr_own_chk
  import hd_pkg::*;
#(
    parameter  int ENGINE_COUNT = ENGINES,
    parameter  int CELL_COUNT   = CELLS,
    localparam int ENTRY_COUNT  = ENGINE_COUNT * CELL_COUNT,
    localparam int ENGINE_BITS  = $clog2(ENGINE_COUNT),
    localparam int CELL_BITS    = $clog2(CELL_COUNT),
    localparam int INDEX_W      = $clog2(ENTRY_COUNT),
    localparam int ORDER_DEPTH  = 8,
    localparam int ORDER_W      = $clog2(ORDER_DEPTH)
) (
    input logic                                      clk,
    input logic                                      rst_n,
    input logic                                      take_packet,
    input logic         [   HANDLE_W-1:0]            lookup_handle,
    input hd_key_t                                   lookup_key,
    input logic                                      task_valid,
    // The reread bit is not checked here
    /* verilator lint_off UNUSEDSIGNAL */
    input hd_task_t                                  task_entry,
    /* verilator lint_on UNUSEDSIGNAL */
    input logic                                      drop_push,
    input logic         [   HANDLE_W-1:0]            drop_handle,
    input logic                                      ref_valid,
    input hd_cell_ref_t                              ref_cell,
    input logic                                      release_valid,
    input logic         [    INDEX_W-1:0]            release_index,
    input logic                                      cmd_valid,
    input logic                                      cmd_ready,
    input hd_cell_ref_t                              cmd,
    input logic                                      done_valid,
    input hd_cell_ref_t                              done,
    input logic         [ENTRY_COUNT-1:0]            occupied,
    input logic         [ENTRY_COUNT-1:0]            writeback_taken,
    input logic         [ENTRY_COUNT-1:0][REF_W-1:0] count,
    input logic         [ENTRY_COUNT-1:0]            writeback_pending,
    input logic                                      picked_valid,
    input logic         [    INDEX_W-1:0]            picked_index,
    input logic                                      done_applied,
    input logic         [    INDEX_W-1:0]            done_applied_index,
    input logic         [ENTRY_COUNT-1:0]            done_held,
    input logic         [ENTRY_COUNT-1:0]            pinned,
    input logic                                      stage_commit,
    input logic                                      commit_alloc,
    input logic         [    INDEX_W-1:0]            commit_index,
    input hd_key_t                                   commit_key,
    input logic         [      KEY_W-1:0]            cell_key          [ENTRY_COUNT]
);

  // ---------------------------------------------------------------------------
  // Cells
  // ---------------------------------------------------------------------------
  logic [INDEX_W-1:0] task_index;
  logic [INDEX_W-1:0] ref_index;
  logic [INDEX_W-1:0] cmd_index;
  logic [INDEX_W-1:0] done_index;
  logic               cmd_taken;

  assign task_index = {task_entry.engine[ENGINE_BITS-1:0], task_entry.cell_index[CELL_BITS-1:0]};
  assign ref_index  = {ref_cell.engine[ENGINE_BITS-1:0], ref_cell.cell_index[CELL_BITS-1:0]};
  assign cmd_index  = {cmd.engine[ENGINE_BITS-1:0], cmd.cell_index[CELL_BITS-1:0]};
  assign done_index = {done.engine[ENGINE_BITS-1:0], done.cell_index[CELL_BITS-1:0]};
  assign cmd_taken  = cmd_valid && cmd_ready;

  for (genvar entry = 0; entry < ENTRY_COUNT; entry++) begin : g_cell
    logic [REF_W-1:0] references;
    logic             writing;
    logic             unwritten;
    logic             returned_since_queued;
    logic             occupied_last;
    logic             add;
    logic             back;
    logic             written;
    logic             alloc;
    logic             removed;

    assign add = task_valid && task_index == INDEX_W'(entry);
    assign back = ref_valid && ref_index == INDEX_W'(entry);
    assign written = cmd_taken && cmd_index == INDEX_W'(entry);
    assign alloc = add && task_entry.alloc;
    assign removed = occupied_last && !occupied[entry];

    always_ff @(posedge clk) begin
      if (!rst_n) begin
        references            <= '0;
        writing               <= 1'b0;
        unwritten             <= 1'b0;
        returned_since_queued <= 1'b0;
        occupied_last         <= 1'b0;
      end else begin
        references    <= references + REF_W'(add) - REF_W'(back);
        occupied_last <= occupied[entry];
        if (written) begin
          writing <= 1'b1;
        end else if (done_valid && done_index == INDEX_W'(entry)) begin
          writing <= 1'b0;
        end
        if (back) begin
          unwritten <= 1'b1;
        end else if (written) begin
          unwritten <= 1'b0;
        end
        if (release_valid && release_index == INDEX_W'(entry)) begin
          returned_since_queued <= 1'b1;
        end else if (writeback_taken[entry]) begin
          returned_since_queued <= 1'b0;
        end
      end
    end

    a_alloc_free :
    assert property (@(posedge clk) disable iff (!rst_n) alloc
        |-> references == '0 && !writing && !unwritten);

    a_free_written :
    assert property (@(posedge clk) disable iff (!rst_n) removed
        |-> references == '0 && !writing && !unwritten);

    a_write_single :
    assert property (@(posedge clk) disable iff (!rst_n) written |-> !writing);

    // A DRAINING cell has a write-back in progress, or the result of one held
    // while a lookup in flight has matched the cell
    a_drain_progress :
    assert property (@(posedge clk) disable iff (!rst_n) occupied[entry] && count[entry] == '0
        |-> writeback_pending[entry] || (picked_valid && picked_index == INDEX_W'(entry))
        || (cmd_valid && cmd_index == INDEX_W'(entry)) || writing
        || (done_applied && done_applied_index == INDEX_W'(entry)) || done_held[entry]);

    a_held_pinned :
    assert property (@(posedge clk) disable iff (!rst_n) done_held[entry] |-> $past(pinned[entry]));

    a_write_after_return :
    assert property (@(posedge clk) disable iff (!rst_n) writeback_taken[entry]
        |-> returned_since_queued);
  end

  a_task_engine :
  assert property (@(posedge clk) disable iff (!rst_n) task_valid
      |-> 32'(task_entry.engine) < ENGINE_COUNT && 32'(task_entry.cell_index) < CELL_COUNT);

  // ---------------------------------------------------------------------------
  // Flows
  // ---------------------------------------------------------------------------
  logic key_elsewhere;

  always_comb begin
    key_elsewhere = 1'b0;
    for (int entry = 0; entry < ENTRY_COUNT; entry++) begin
      key_elsewhere |= occupied[entry] && cell_key[entry] == commit_key
          && commit_index != INDEX_W'(entry);
    end
  end

  a_flow_one_cell :
  assert property (@(posedge clk) disable iff (!rst_n) stage_commit && commit_alloc
      |-> !key_elsewhere);

  // Accepted packets in order, oldest at the head
  logic    [HANDLE_W-1:0] order_handle     [ORDER_DEPTH];
  hd_key_t                order_key        [ORDER_DEPTH];
  logic    [ ORDER_W-1:0] order_head;
  logic    [ ORDER_W-1:0] order_tail;
  logic    [   ORDER_W:0] order_count;
  logic                   packet_task;
  logic                   departure;
  logic    [HANDLE_W-1:0] departing_handle;

  assign packet_task = task_valid && task_entry.kind == TASK_PACKET;
  assign departure = packet_task || drop_push;
  assign departing_handle = packet_task ? task_entry.handle : drop_handle;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      order_head  <= '0;
      order_tail  <= '0;
      order_count <= '0;
    end else begin
      if (take_packet) begin
        order_handle[order_tail] <= lookup_handle;
        order_key[order_tail]    <= lookup_key;
        order_tail               <= order_tail + 1'b1;
      end
      if (departure) begin
        order_head <= order_head + 1'b1;
      end
      order_count <= order_count + (ORDER_W + 1)'(take_packet) - (ORDER_W + 1)'(departure);
    end
  end

  a_flow_order :
  assert property (@(posedge clk) disable iff (!rst_n) departure
      |-> order_count != '0 && departing_handle == order_handle[order_head]);

  a_flow_cell :
  assert property (@(posedge clk) disable iff (!rst_n) packet_task
      |-> occupied[task_index] && cell_key[task_index] == order_key[order_head]);

  a_flow_single :
  assert property (@(posedge clk) disable iff (!rst_n) !(packet_task && drop_push));

  a_order_depth :
  assert property (@(posedge clk) disable iff (!rst_n) order_count < (ORDER_W + 1)'(ORDER_DEPTH));

endmodule

bind hd_cmgr hd_cmgr_own_chk #(
    .ENGINE_COUNT(ENGINE_COUNT),
    .CELL_COUNT  (CELL_COUNT)
) u_own_chk (
    .clk               (clk),
    .rst_n             (rst_n),
    .take_packet       (take_packet),
    .lookup_handle     (lookup.req.handle),
    .lookup_key        (lookup.req.key),
    .task_valid        (task_out.valid),
    .task_entry        (task_out.task_entry),
    .drop_push         (drop_push),
    .drop_handle       (drop_entry.handle),
    .ref_valid         (ref_in.valid),
    .ref_cell          (ref_in.ref_cell),
    .release_valid     (release_valid),
    .release_index     (release_index),
    .cmd_valid         (wb_cmd.valid),
    .cmd_ready         (wb_cmd.ready),
    .cmd               ({wb_cmd.cmd.engine, wb_cmd.cmd.cell_index}),
    .done_valid        (wb_done.valid),
    .done              ({wb_done.done.engine, wb_done.done.cell_index}),
    .occupied          (occupied),
    .writeback_taken   (writeback_taken),
    .count             (count),
    .writeback_pending (writeback_pending),
    .picked_valid      (u_wbq.held_valid),
    .picked_index      (u_wbq.held_index),
    .done_applied      (done_valid),
    .done_applied_index(done_index),
    .done_held         (u_dir.done_held),
    .pinned            (pinned),
    .stage_commit      (stage_commit),
    .commit_alloc      (commit_alloc),
    .commit_index      (commit_index),
    .commit_key        (decide_req.key),
    .cell_key          (u_cam.cell_key)
);
