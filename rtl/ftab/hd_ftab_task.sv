// =============================================================================
// hd_ftab_task.sv: tasks by slot from the timer and segment store
// =============================================================================

// A task reads the key line of its slot. When the line is valid and holds the
// task's flow ID, a control lookup with the record's key and hashes goes to
// the context manager; otherwise the requester is told found = 0. A table
// clear drops the tasks in progress with found = 0, except a lookup already
// offered to the context manager, which the handshake keeps.
module hd_ftab_task #(
    parameter int SOURCES = 2
) (
    input  logic                                                clk,
    input  logic                                                rst_n,
    input  logic                  [hd_pkg::HBM_LINE_ADDR_W-1:0] table_line_base,
    input  logic                                                hold,
    output logic                                                idle,
    // tasks
    input  logic                  [                SOURCES-1:0] task_valid,
    output logic                  [                SOURCES-1:0] task_ready,
    input  hd_pkg::hd_slot_task_t [                SOURCES-1:0] task_req,
    // table port
    output logic                                                mem_req_valid,
    input  logic                                                mem_req_ready,
    output hd_pkg::hd_mem_req_t                                 mem_req,
    input  logic                                                mem_rsp_valid,
    input  hd_pkg::hd_mem_rsp_t                                 mem_rsp,
    // outcomes
    output logic                                                control_valid,
    input  logic                                                control_granted,
    input  logic                                                control_ready,
    output hd_pkg::hd_lookup_t                                  control_req,
    output logic                                                done_valid,
    output hd_pkg::hd_ctl_done_t                                done
);
  import hd_pkg::*;
  import hd_ftab_pkg::*;

  localparam int ENTRY_W = $clog2(TASK_TAGS);
  localparam int COUNT_W = $clog2(TASK_TAGS + 1);
  localparam int SOURCE_W = (SOURCES > 1) ? $clog2(SOURCES) : 1;
  localparam logic [7:0] PROTOCOL_TCP = 8'd6;

  // ---------------------------------------------------------------------------
  // Admission
  // ---------------------------------------------------------------------------

  logic          [  SOURCES-1:0] grant;
  logic          [ SOURCE_W-1:0] grant_index;
  logic                          grant_valid;
  logic          [TASK_TAGS-1:0] entry_free;
  logic          [  ENTRY_W-1:0] next_entry;
  logic                          entry_available;
  logic          [  COUNT_W-1:0] in_use;
  logic          [  COUNT_W-1:0] control_count;
  logic          [  COUNT_W-1:0] done_count;
  logic                          room;
  logic                          can_accept;
  logic                          accept;
  hd_slot_task_t                 task_in;
  hd_slot_task_t [TASK_TAGS-1:0] entries;

  hd_arb_rr #(
      .N(SOURCES)
  ) u_arbiter (
      .clk        (clk),
      .rst_n      (rst_n),
      .request    (task_valid),
      .advance    (accept),
      .grant      (grant),
      .grant_index(grant_index),
      .grant_valid(grant_valid)
  );

  hd_prio_enc #(
      .N(TASK_TAGS)
  ) u_entry (
      .request(entry_free),
      .index  (next_entry),
      .found  (entry_available)
  );

  assign room = (32'(in_use) + 32'(control_count) + 32'(done_count)) < TASK_TAGS;
  assign can_accept = rst_n && !hold && entry_available && room && (!mem_req_valid || mem_req_ready);
  assign accept = grant_valid && can_accept;
  assign task_ready = can_accept ? grant : '0;
  assign task_in = task_req[grant_index];

  // Key line address of every source, so the add runs beside the arbiter
  logic [SOURCES-1:0][HBM_LINE_ADDR_W-1:0] source_line;

  always_comb begin
    for (int source = 0; source < SOURCES; source++) begin
      source_line[source] = table_line_base + HBM_LINE_ADDR_W'({task_req[source].slot, 1'b0});
    end
  end

  // ---------------------------------------------------------------------------
  // Key line read
  // ---------------------------------------------------------------------------

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      mem_req_valid <= 1'b0;
    end else if (accept) begin
      mem_req_valid <= 1'b1;
    end else if (mem_req_ready) begin
      mem_req_valid <= 1'b0;
    end
  end

  always_ff @(posedge clk) begin
    if (accept) begin
      mem_req.write           <= 1'b0;
      mem_req.line            <= source_line[grant_index];
      mem_req.lines_minus_one <= 2'd0;
      mem_req.tag             <= {TAG_GROUP_TASK, (TAG_W - 2 - ENTRY_W)'(0), next_entry};
      mem_req.group_last      <= 1'b1;
      mem_req.strobe          <= '0;
      mem_req.data            <= '0;
      entries[next_entry]     <= task_in;
    end
  end

  // ---------------------------------------------------------------------------
  // Flow ID check
  // ---------------------------------------------------------------------------

  // Only the flow ID, key and hashes of the key line are needed
  /* verilator lint_off UNUSEDSIGNAL */
  logic                         response_valid;
  hd_mem_rsp_t                  response;
  hd_key_line_t                 line;
  hd_key_hashes_t               hashes;
  /* verilator lint_on UNUSEDSIGNAL */
  hd_slot_task_t                entry;
  logic                         found;
  logic           [ENTRY_W-1:0] response_entry;
  hd_lookup_t                   lookup;
  hd_ctl_done_t                 refusal;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      response_valid <= 1'b0;
    end else begin
      response_valid <= mem_rsp_valid;
    end
  end

  always_ff @(posedge clk) begin
    response <= mem_rsp;
  end

  assign response_entry = response.tag[ENTRY_W-1:0];
  assign line = response.data;
  assign hashes = line.hashes;
  assign entry = entries[response_entry];
  assign found = !response.error && line.flags[KEY_LINE_VALID] &&
      (line.flow_id == entry.flow_id) && !hold;

  always_comb begin
    lookup              = '0;
    lookup.kind         = entry.kind;
    lookup.handle       = entry.tag;
    lookup.key          = line.key;
    lookup.flow_id      = line.flow_id;
    lookup.bucket1      = hashes.bucket1;
    lookup.bucket2      = hashes.bucket2;
    lookup.fp           = hashes.fp;
    lookup.is_tcp       = line.key.protocol == PROTOCOL_TCP;
    lookup.slot_valid   = 1'b1;
    lookup.slot         = entry.slot;

    refusal             = '0;
    refusal.kind        = entry.kind;
    refusal.tag         = entry.tag;
    refusal.found       = 1'b0;
    refusal.flow_active = 1'b0;
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      entry_free <= '1;
      in_use     <= '0;
    end else begin
      for (int index = 0; index < TASK_TAGS; index++) begin
        if (accept && (next_entry == ENTRY_W'(index))) begin
          entry_free[index] <= 1'b0;
        end else if (response_valid && (response_entry == ENTRY_W'(index))) begin
          entry_free[index] <= 1'b1;
        end
      end
      in_use <= in_use + COUNT_W'(accept) - COUNT_W'(response_valid);
    end
  end

  // ---------------------------------------------------------------------------
  // Outcomes
  // ---------------------------------------------------------------------------

  logic                       done_out_valid;
  logic                       queue_valid;
  logic                       queue_ready;
  hd_lookup_t                 queue_head;
  logic                       hold_last;
  logic                       offered;
  logic         [COUNT_W-1:0] stale_count;
  logic                       stale_head;
  logic                       drop;
  logic                       done_push;
  hd_ctl_done_t               done_in;
  hd_ctl_done_t               drop_refusal;

  hd_fifo_ram #(
      .WIDTH($bits(hd_lookup_t)),
      .DEPTH(TASK_TAGS)
  ) u_control (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (response_valid && found),
      /* verilator lint_off PINCONNECTEMPTY */
      .in_ready (),
      /* verilator lint_on PINCONNECTEMPTY */
      .in_data  (lookup),
      .out_valid(queue_valid),
      .out_ready(queue_ready),
      .out_data (queue_head),
      .count    (control_count)
  );

  // Lookups queued at a clear's start. The control port is shared with the
  // retries, so a head counts as offered only in a cycle the port carried it.
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      hold_last   <= 1'b0;
      offered     <= 1'b0;
      stale_count <= '0;
    end else begin
      hold_last <= hold;
      offered   <= control_valid && control_granted && !control_ready;
      if (hold && !hold_last) begin
        stale_count <= control_count - COUNT_W'(queue_valid && queue_ready);
      end else if (queue_valid && queue_ready && (stale_count != '0)) begin
        stale_count <= stale_count - COUNT_W'(1);
      end
    end
  end

  // A stale head that is not on offer yet becomes a refusal, in a cycle
  // that no key-line outcome takes the refusal queue
  assign stale_head = (stale_count != '0) || (hold && !hold_last);
  assign drop = queue_valid && stale_head && !offered && !(response_valid && !found);
  assign control_valid = queue_valid && !(stale_head && !offered);
  assign control_req = queue_head;
  assign queue_ready = (control_valid && control_ready) || drop;

  always_comb begin
    drop_refusal             = '0;
    drop_refusal.kind        = queue_head.kind;
    drop_refusal.tag         = queue_head.handle;
    drop_refusal.found       = 1'b0;
    drop_refusal.flow_active = 1'b0;
  end

  assign done_push = (response_valid && !found) || drop;
  assign done_in   = (response_valid && !found) ? refusal : drop_refusal;

  hd_fifo #(
      .WIDTH($bits(hd_ctl_done_t)),
      .DEPTH(TASK_TAGS)
  ) u_done (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (done_push),
      /* verilator lint_off PINCONNECTEMPTY */
      .in_ready (),
      /* verilator lint_on PINCONNECTEMPTY */
      .in_data  (done_in),
      .out_valid(done_out_valid),
      .out_ready(1'b1),
      .out_data (done),
      .count    (done_count)
  );

  assign done_valid = done_out_valid;
  // Queued lookups and refusals need no table access, so a clear waits only
  // for the key-line reads
  assign idle = (in_use == '0) && !mem_req_valid;

endmodule
