// =============================================================================
// hd_cmgr_fv.sv: context manager ownership and order proof harness
// =============================================================================

// One cell and one of the four flows are chosen by the solver and kept. A
// lookup of the watched flow carries its arrival number in the low handle
// bits and a set top bit, which no other lookup or control task has, so its
// task and its drop can be told apart at the outputs.
module hd_cmgr_fv
  import hd_pkg::*;
#(
    parameter  int ENGINE_COUNT = 2,
    parameter  int CELL_COUNT   = 2,
    parameter  int FLOW_COUNT   = 4,
    localparam int ENTRY_COUNT  = ENGINE_COUNT * CELL_COUNT,
    localparam int ENGINE_BITS  = $clog2(ENGINE_COUNT),
    localparam int CELL_BITS    = $clog2(CELL_COUNT),
    localparam int INDEX_W      = $clog2(ENTRY_COUNT),
    localparam int FLOW_W       = $clog2(FLOW_COUNT),
    localparam int ORDER_W      = 3
) (
    input logic                        clk,
    input logic                        rst_n,
    input hd_cfg_t                     cfg,
    input logic                        lookup_valid,
    input hd_lookup_t                  lookup_req,
    input logic                        control_valid,
    input hd_lookup_t                  control_req,
    input logic                        ctx_req_ready,
    input logic                        ctx_dlv_valid,
    input hd_ctx_dlv_t                 ctx_dlv_value,
    input logic                        drop_ready,
    input logic                        ref_valid,
    input hd_cell_ref_t                ref_value,
    input logic                        wb_cmd_ready,
    input logic                        wb_done_valid,
    input hd_wb_done_t                 wb_done_value,
    input logic                        desc_valid,
    input logic         [HANDLE_W-1:0] desc_handle,
    input hd_desc_t                    desc_value,
    input logic         [    PAGE_W:0] pages_free,
    input logic         [ INDEX_W-1:0] watch_cell,
    input logic         [  FLOW_W-1:0] watch_flow
);

  // ---------------------------------------------------------------------------
  // Unit
  // ---------------------------------------------------------------------------
  hd_lookup_if lookup ();
  hd_lookup_if control ();
  hd_task_if task_out ();
  hd_ctx_req_if ctx_req ();
  hd_ctx_dlv_if ctx_dlv ();
  hd_release_if drop_out ();
  hd_ref_if ref_in ();
  hd_wb_cmd_if wb_cmd ();
  hd_wb_done_if wb_done ();
  hd_desc_wr_if desc_wr ();

  assign lookup.valid    = lookup_valid;
  assign lookup.req      = lookup_req;
  assign control.valid   = control_valid;
  assign control.req     = control_req;
  assign ctx_req.ready   = ctx_req_ready;
  assign ctx_dlv.valid   = ctx_dlv_valid;
  assign ctx_dlv.dlv     = ctx_dlv_value;
  assign drop_out.ready  = drop_ready;
  assign ref_in.valid    = ref_valid;
  assign ref_in.ref_cell = ref_value;
  assign wb_cmd.ready    = wb_cmd_ready;
  assign wb_done.valid   = wb_done_valid;
  assign wb_done.done    = wb_done_value;
  assign desc_wr.valid   = desc_valid;
  assign desc_wr.handle  = desc_handle;
  assign desc_wr.desc    = desc_value;

  // Statistics and idle are not proved here
  /* verilator lint_off UNUSEDSIGNAL */
  logic idle;
  logic stat_lookup;
  logic stat_cell_hit;
  logic stat_cell_miss;
  logic stat_ref_cap_drop;
  logic stat_page_limit_drop;
  /* verilator lint_on UNUSEDSIGNAL */

  hd_cmgr #(
      .ENGINE_COUNT(ENGINE_COUNT),
      .CELL_COUNT  (CELL_COUNT)
  ) u_dut (
      .clk                 (clk),
      .rst_n               (rst_n),
      .cfg                 (cfg),
      .lookup              (lookup),
      .control             (control),
      .task_out            (task_out),
      .ctx_req             (ctx_req),
      .ctx_dlv             (ctx_dlv),
      .drop_out            (drop_out),
      .ref_in              (ref_in),
      .wb_cmd              (wb_cmd),
      .wb_done             (wb_done),
      .desc_wr             (desc_wr),
      .pages_free          (pages_free),
      .idle                (idle),
      .stat_lookup         (stat_lookup),
      .stat_cell_hit       (stat_cell_hit),
      .stat_cell_miss      (stat_cell_miss),
      .stat_ref_cap_drop   (stat_ref_cap_drop),
      .stat_page_limit_drop(stat_page_limit_drop)
  );

  // ---------------------------------------------------------------------------
  // Watched cell and flow
  // ---------------------------------------------------------------------------
  // The initial value marks the first state of every trace
  logic                  first_cycle = 1'b1;
  logic    [INDEX_W-1:0] watch_cell_last;
  logic    [ FLOW_W-1:0] watch_flow_last;
  hd_key_t               watch_key;

  always_ff @(posedge clk) begin
    first_cycle     <= 1'b0;
    watch_cell_last <= watch_cell;
    watch_flow_last <= watch_flow;
  end

  assign watch_key = KEY_W'(watch_flow);

  // The watched cell and flow stay as the solver picked them
  assume property (@(posedge clk) first_cycle || (watch_cell == watch_cell_last
      && watch_flow == watch_flow_last));
  // Reset is low in the first cycle and high after it
  assume property (@(posedge clk) !first_cycle || !rst_n);
  assume property (@(posedge clk) first_cycle || rst_n);

  // ---------------------------------------------------------------------------
  // Lookup and control inputs
  // ---------------------------------------------------------------------------
  logic                     lookup_wait;
  logic                     control_wait;
  hd_lookup_t               lookup_last;
  hd_lookup_t               control_last;
  logic       [ORDER_W-1:0] arrivals;
  logic                     watch_arrival;

  always_ff @(posedge clk) begin
    lookup_wait  <= rst_n && lookup.valid && !lookup.ready;
    control_wait <= rst_n && control.valid && !control.ready;
    lookup_last  <= lookup.req;
    control_last <= control.req;
  end

  assign watch_arrival = lookup.valid && lookup.ready && lookup.req.key == watch_key;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      arrivals <= '0;
    end else if (watch_arrival) begin
      arrivals <= arrivals + 1'b1;
    end
  end

  // A lookup or control task is held with its request until it is taken
  assume property (@(posedge clk) !lookup_wait || (lookup.valid && lookup.req == lookup_last));
  assume property (@(posedge clk) !control_wait || (control.valid && control.req == control_last));
  // A lookup is a packet of one of the four flows
  assume property (@(posedge clk) !lookup.valid || (lookup.req.kind == TASK_PACKET
      && lookup.req.key[KEY_W-1:FLOW_W] == '0));
  // A control task is not a packet, names one of the four flows and is untagged
  assume property (@(posedge clk) !control.valid || (control.req.kind != TASK_PACKET
      && control.req.key[KEY_W-1:FLOW_W] == '0 && !control.req.handle[HANDLE_W-1]));
  // Handles are free to the unit, so the watched flow's carry its arrival number
  assume property (@(posedge clk) !lookup.valid || (lookup.req.key == watch_key
      ? lookup.req.handle == {1'b1, (HANDLE_W - 1 - ORDER_W)'(0), arrivals}
      : !lookup.req.handle[HANDLE_W-1]));

  // ---------------------------------------------------------------------------
  // Engines and binder
  // ---------------------------------------------------------------------------
  // Every engine returns one reference for each task and finishes a
  // write-back only after taking its command.
  logic [ENTRY_COUNT-1:0][REF_W-1:0] references;
  logic [ENTRY_COUNT-1:0]            writing;
  logic [    INDEX_W-1:0]            task_index;
  logic [    INDEX_W-1:0]            ref_index;
  logic [    INDEX_W-1:0]            cmd_index;
  logic [    INDEX_W-1:0]            done_index;
  logic                              cmd_taken;

  assign task_index = {
    task_out.task_entry.engine[ENGINE_BITS-1:0], task_out.task_entry.cell_index[CELL_BITS-1:0]
  };
  assign ref_index = {ref_value.engine[ENGINE_BITS-1:0], ref_value.cell_index[CELL_BITS-1:0]};
  assign cmd_index = {wb_cmd.cmd.engine[ENGINE_BITS-1:0], wb_cmd.cmd.cell_index[CELL_BITS-1:0]};
  assign done_index = {
    wb_done_value.engine[ENGINE_BITS-1:0], wb_done_value.cell_index[CELL_BITS-1:0]
  };
  assign cmd_taken = wb_cmd.valid && wb_cmd.ready;

  for (genvar entry = 0; entry < ENTRY_COUNT; entry++) begin : g_engine_cell
    logic add;
    logic drop;

    assign add  = task_out.valid && task_index == INDEX_W'(entry);
    assign drop = ref_valid && ref_index == INDEX_W'(entry);

    always_ff @(posedge clk) begin
      if (!rst_n) begin
        references[entry] <= '0;
        writing[entry]    <= 1'b0;
      end else begin
        references[entry] <= references[entry] + REF_W'(add) - REF_W'(drop);
        if (cmd_taken && cmd_index == INDEX_W'(entry)) begin
          writing[entry] <= 1'b1;
        end else if (wb_done_valid && done_index == INDEX_W'(entry)) begin
          writing[entry] <= 1'b0;
        end
      end
    end
  end

  // A context is delivered only for a request the engine has taken, and a
  // reference returns only once the cell's context reached the engine (R5).
  // The unit registers a delivery, so delivered follows that copy.
  logic [ENTRY_COUNT-1:0][2:0] asked;
  logic [ENTRY_COUNT-1:0]      delivered;
  logic [    INDEX_W-1:0]      ask_index;
  logic [    INDEX_W-1:0]      deliver_index;

  assign ask_index = {ctx_req.req.engine[ENGINE_BITS-1:0], ctx_req.req.cell_index[CELL_BITS-1:0]};
  assign deliver_index = {
    ctx_dlv_value.engine[ENGINE_BITS-1:0], ctx_dlv_value.cell_index[CELL_BITS-1:0]
  };

  for (genvar entry = 0; entry < ENTRY_COUNT; entry++) begin : g_context
    logic ask;
    logic deliver;

    assign ask = ctx_req.valid && ctx_req.ready && ask_index == INDEX_W'(entry);
    assign deliver = ctx_dlv_valid && deliver_index == INDEX_W'(entry);

    always_ff @(posedge clk) begin
      if (!rst_n) begin
        asked[entry]     <= '0;
        delivered[entry] <= 1'b0;
      end else begin
        asked[entry] <= asked[entry] + 3'(ask) - 3'(deliver);
        if (!u_dut.occupied[entry]) begin
          delivered[entry] <= 1'b0;
        end else if (u_dut.loaded_valid && u_dut.loaded_index == INDEX_W'(entry)) begin
          delivered[entry] <= 1'b1;
        end
      end
    end
  end

  // A context is delivered only for a request the flow table took
  assume property (@(posedge clk) !ctx_dlv_valid || (asked[deliver_index] != '0
      && 32'(ctx_dlv_value.engine) < ENGINE_COUNT
      && 32'(ctx_dlv_value.cell_index) < CELL_COUNT));
  // A reference returns only after its cell's context reached the engine (R5)
  assume property (@(posedge clk) !ref_valid || delivered[ref_index]);
  // A reference returns only for a task of the cell that has not yet returned
  assume property (@(posedge clk) !ref_valid || (references[ref_index] != '0
      && 32'(ref_value.engine) < ENGINE_COUNT && 32'(ref_value.cell_index) < CELL_COUNT));
  // A write-back result follows its command, not in the cycle it is taken (R3)
  assume property (@(posedge clk) !wb_done_valid || (writing[done_index] && !(cmd_taken
      && cmd_index == done_index) && 32'(wb_done_value.engine) < ENGINE_COUNT
      && 32'(wb_done_value.cell_index) < CELL_COUNT));

  // ---------------------------------------------------------------------------
  // Watched cell
  // ---------------------------------------------------------------------------
  // unwritten: a reference came back since the cell's last command was taken
  // by the binder, so the context held by the engine is newer than any write.
  // returned_since_queued follows the unit's registered copy of the return,
  // because a return in the cycle a command leaves the queue is written by
  // that command's snapshot and needs no second write.
  logic watch_task;
  logic watch_alloc;
  logic watch_return;
  logic watch_cmd;
  logic watch_removed;
  logic watch_occupied_last;
  logic unwritten;
  logic returned_since_queued;
  logic watch_release;

  assign watch_task    = task_out.valid && task_index == watch_cell;
  assign watch_alloc   = watch_task && task_out.task_entry.alloc;
  assign watch_return  = ref_valid && ref_index == watch_cell;
  assign watch_cmd     = cmd_taken && cmd_index == watch_cell;
  assign watch_release = u_dut.release_valid && u_dut.release_index == watch_cell;
  assign watch_removed = watch_occupied_last && !u_dut.occupied[watch_cell];

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      watch_occupied_last   <= 1'b0;
      unwritten             <= 1'b0;
      returned_since_queued <= 1'b0;
    end else begin
      watch_occupied_last <= u_dut.occupied[watch_cell];
      if (watch_return) begin
        unwritten <= 1'b1;
      end else if (watch_cmd) begin
        unwritten <= 1'b0;
      end
      if (watch_release) begin
        returned_since_queued <= 1'b1;
      end else if (u_dut.writeback_taken[watch_cell]) begin
        returned_since_queued <= 1'b0;
      end
    end
  end

  // A new flow is given the cell only once the old context is written
  a_alloc_free :
  assert property (@(posedge clk) !rst_n || !watch_alloc
      || (references[watch_cell] == '0 && !writing[watch_cell] && !unwritten));

  // A cell leaves the directory with no reference out and its context written
  a_free_written :
  assert property (@(posedge clk) !rst_n || !watch_removed
      || (references[watch_cell] == '0 && !writing[watch_cell] && !unwritten));

  // At most one write-back of a cell is in progress
  a_write_single :
  assert property (@(posedge clk) !rst_n || !watch_cmd || !writing[watch_cell]);

  // A command leaves the queue only after a reference came back since the last one
  a_write_after_return :
  assert property (@(posedge clk) !rst_n || !u_dut.writeback_taken[watch_cell]
      || returned_since_queued);

  // Every task for the cell names the engine that owns the cell index
  a_task_engine :
  assert property (@(posedge clk) !rst_n || !task_out.valid
      || 32'(task_out.task_entry.engine) < ENGINE_COUNT
      && 32'(task_out.task_entry.cell_index) < CELL_COUNT);

  // ---------------------------------------------------------------------------
  // Watched flow
  // ---------------------------------------------------------------------------
  logic [ENTRY_COUNT-1:0][KEY_W-1:0] cell_key;
  logic [ENTRY_COUNT-1:0]            holds_flow;
  logic                              flow_task;
  logic                              flow_drop;
  logic [    ORDER_W-1:0]            flow_number;
  logic [    ORDER_W-1:0]            departures;
  logic                              flow_cell_valid;
  logic [    INDEX_W-1:0]            flow_cell;

  assign cell_key = u_dut.u_cam.u_fv_words.packed_words;

  for (genvar entry = 0; entry < ENTRY_COUNT; entry++) begin : g_holds
    assign holds_flow[entry] = u_dut.occupied[entry] && cell_key[entry] == watch_key;
  end

  assign flow_task = task_out.valid && task_out.task_entry.handle[HANDLE_W-1]
      && task_out.task_entry.kind == TASK_PACKET;
  assign flow_drop = u_dut.drop_push && u_dut.drop_entry.handle[HANDLE_W-1];
  assign flow_number = flow_task ? task_out.task_entry.handle[ORDER_W-1:0]
      : u_dut.drop_entry.handle[ORDER_W-1:0];

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      departures      <= '0;
      flow_cell_valid <= 1'b0;
    end else begin
      if (flow_task || flow_drop) begin
        departures <= departures + 1'b1;
      end
      if (flow_task) begin
        flow_cell_valid <= 1'b1;
        flow_cell       <= task_index;
      end
    end
  end

  // A flow's context is in at most one cell
  a_flow_one_cell :
  assert property (@(posedge clk) !rst_n || (holds_flow & (holds_flow - 1'b1)) == '0);

  // The flow's tasks and drops leave in arrival order, none twice or skipped
  a_flow_order :
  assert property (@(posedge clk) !rst_n || !(flow_task || flow_drop) || flow_number == departures);

  // A task of the flow goes to the cell that holds the flow
  a_flow_cell :
  assert property (@(posedge clk) !rst_n || !flow_task || holds_flow[task_index]);

  // The flow never departs twice in one cycle
  a_flow_single :
  assert property (@(posedge clk) !rst_n || !(flow_task && flow_drop));

  // ---------------------------------------------------------------------------
  // Invariants
  // ---------------------------------------------------------------------------
  logic [ENTRY_COUNT-1:0] stage_held;
  logic                   search_flow;
  logic                   decide_flow;
  logic                   out_flow;
  logic [    ORDER_W-1:0] in_flight;

  for (genvar entry = 0; entry < ENTRY_COUNT; entry++) begin : g_invariant
    logic task_here;
    logic release_here;
    logic done_here;

    assign task_here = task_out.valid && task_index == INDEX_W'(entry);
    assign release_here = u_dut.release_valid && u_dut.release_index == INDEX_W'(entry);
    assign done_here = u_dut.done_valid && u_dut.done_index == INDEX_W'(entry);
    assign stage_held[entry] = u_dut.u_wbq.pending[entry]
        || (u_dut.u_wbq.held_valid && u_dut.u_wbq.held_index == INDEX_W'(entry))
        || (wb_cmd.valid && cmd_index == INDEX_W'(entry)) || writing[entry] || done_here
        || u_dut.u_dir.done_held[entry];

    h_count :
    assert property (@(posedge clk) !rst_n || u_dut.count[entry]
        == references[entry] + REF_W'(task_here) + REF_W'(release_here));

    h_busy :
    assert property (@(posedge clk) !rst_n || u_dut.u_dir.wb_busy[entry] == stage_held[entry]);

    h_one_stage :
    assert property (@(posedge clk) !rst_n || 32'(u_dut.u_wbq.pending[entry])
        + 32'(u_dut.u_wbq.held_valid && u_dut.u_wbq.held_index == INDEX_W'(entry))
        + 32'(wb_cmd.valid && cmd_index == INDEX_W'(entry)) + 32'(writing[entry])
        + 32'(done_here) + 32'(u_dut.u_dir.done_held[entry]) <= 1);

    h_free :
    assert property (@(posedge clk) !rst_n || u_dut.occupied[entry] || (u_dut.count[entry] == '0
        && !u_dut.u_dir.wb_busy[entry] && !u_dut.u_dir.changed[entry] && references[entry] == '0));

    h_queued_changed :
    assert property (@(posedge clk) !rst_n || !(u_dut.u_wbq.pending[entry]
        || (u_dut.u_wbq.held_valid && u_dut.u_wbq.held_index == INDEX_W'(entry)))
        || u_dut.u_dir.changed[entry]);

    h_count_cap :
    assert property (@(posedge clk) !rst_n || u_dut.count[entry] <= REF_W'(REF_CAP));
  end

  logic [INDEX_W:0] free_count;
  logic             watch_draining;

  assign watch_draining = u_dut.u_dir.u_fv_states.packed_states[watch_cell] == 2'd3;

  always_comb begin
    free_count = '0;
    for (int entry = 0; entry < ENTRY_COUNT; entry++) begin
      free_count += (INDEX_W + 1)'(!u_dut.occupied[entry]);
    end
  end

  // A held write-back result waits only for the lookup that matched its cell,
  // and one lookup at a time is in resolve or commit
  logic [ENTRY_COUNT-1:0] pinned_last;

  always_ff @(posedge clk) begin
    pinned_last <= u_dut.pinned;
  end

  h_held_one :
  assert property (@(posedge clk) !rst_n
      || (u_dut.u_dir.done_held & (u_dut.u_dir.done_held - 1'b1)) == '0);

  for (genvar entry = 0; entry < ENTRY_COUNT; entry++) begin : g_held
    h_held :
    assert property (@(posedge clk) !rst_n || !u_dut.u_dir.done_held[entry]
        || (u_dut.occupied[entry] && u_dut.count[entry] == '0
        && (!u_dut.stage_commit || (u_dut.commit_hit && u_dut.commit_cell[entry]))));
  end

  // One lookup in each pair of stages, and admission only with compare empty
  h_slot :
  assert property (@(posedge clk) !rst_n || u_dut.slot_free == !u_dut.stage_compare);

  h_stages :
  assert property (@(posedge clk) !rst_n || !((u_dut.stage_compare && u_dut.stage_combine)
      || (u_dut.stage_combine && u_dut.stage_resolve)
      || (u_dut.stage_resolve && u_dut.stage_commit)));

  // Every key held by the unit is one of the four flows
  for (genvar entry = 0; entry < ENTRY_COUNT; entry++) begin : g_key_range
    h_cell_key :
    assert property (@(posedge clk) !rst_n || !u_dut.occupied[entry]
        || cell_key[entry][KEY_W-1:FLOW_W] == '0);
  end

  h_stage_keys :
  assert property (@(posedge clk) !rst_n
      || ((!(u_dut.stage_compare || u_dut.stage_combine)
      || u_dut.search_req.key[KEY_W-1:FLOW_W] == '0)
      && (!(u_dut.stage_resolve || u_dut.stage_commit)
      || u_dut.decide_req.key[KEY_W-1:FLOW_W] == '0)
      && (!u_dut.hold_valid || u_dut.hold_req.key[KEY_W-1:FLOW_W] == '0)));

  // A command on the port names a cell of the unit
  h_cmd_range :
  assert property (@(posedge clk) !rst_n || !wb_cmd.valid
      || (32'(wb_cmd.cmd.engine) < ENGINE_COUNT && 32'(wb_cmd.cmd.cell_index) < CELL_COUNT));

  h_free_cells :
  assert property (@(posedge clk) !rst_n
      || free_count == u_dut.free_cells + (INDEX_W + 1)'(u_dut.u_dir.removed));

  h_credit :
  assert property (@(posedge clk) !rst_n || (INDEX_W + 1)'(u_dut.in_flight) <= u_dut.free_cells);

  h_commit_cell :
  assert property (@(posedge clk) !rst_n || !u_dut.stage_commit
      || (u_dut.commit_cell == (ENTRY_COUNT)'(1) << u_dut.commit_index
      && u_dut.commit_hit == !u_dut.commit_alloc
      && u_dut.occupied[u_dut.commit_index] == u_dut.commit_hit));

  h_task_cell :
  assert property (@(posedge clk) !rst_n || !task_out.valid || u_dut.occupied[task_index]);

  for (genvar entry = 0; entry < ENTRY_COUNT; entry++) begin : g_state
    logic [1:0] state;

    assign state = u_dut.u_dir.u_fv_states.packed_states[entry];

    h_pending :
    assert property (@(posedge clk) !rst_n || (state == 2'd1) == (u_dut.occupied[entry]
        && !delivered[entry]));

    h_busy_loaded :
    assert property (@(posedge clk) !rst_n || !u_dut.u_dir.wb_busy[entry] || delivered[entry]);

    h_state_count :
    assert property (@(posedge clk) !rst_n || (state == 2'd3) == (u_dut.occupied[entry]
        && u_dut.count[entry] == '0));
  end

`ifdef HD_FV_DRAIN
  // A DRAINING cell has a write-back in progress, or the result of one held
  // while a lookup in flight has matched the cell
  a_drain_progress :
  assert property (@(posedge clk) !rst_n || !watch_draining || stage_held[watch_cell]);

  // A result is held only in the cycle after a lookup in flight matched the cell
  a_held_pinned :
  assert property (@(posedge clk) !rst_n || !u_dut.u_dir.done_held[watch_cell]
      || pinned_last[watch_cell]);
`endif

  h_changed :
  assert property (@(posedge clk) !rst_n || returned_since_queued == u_dut.u_dir.changed[watch_cell]);

  h_unwritten :
  assert property (@(posedge clk) !rst_n || !unwritten || u_dut.u_dir.changed[watch_cell]
      || watch_release || (wb_cmd.valid && cmd_index == watch_cell));

  for (genvar first = 0; first < ENTRY_COUNT; first++) begin : g_distinct
    for (genvar second = first + 1; second < ENTRY_COUNT; second++) begin : g_pair
      h_keys_distinct :
      assert property (@(posedge clk) !rst_n || !(u_dut.occupied[first] && u_dut.occupied[second]
          && cell_key[first] == cell_key[second]));
    end
  end

  assign search_flow = (u_dut.stage_compare || u_dut.stage_combine)
      && u_dut.search_req.handle[HANDLE_W-1];
  assign decide_flow = (u_dut.stage_resolve || u_dut.stage_commit)
      && u_dut.decide_req.handle[HANDLE_W-1];
  assign out_flow = flow_task;
  assign in_flight = ORDER_W'(search_flow) + ORDER_W'(decide_flow) + ORDER_W'(out_flow);

  h_arrivals :
  assert property (@(posedge clk) !rst_n || arrivals == departures + in_flight);

  h_out_number :
  assert property (@(posedge clk) !rst_n || !out_flow
      || task_out.task_entry.handle[ORDER_W-1:0] == departures);

  h_decide_number :
  assert property (@(posedge clk) !rst_n || !decide_flow
      || u_dut.decide_req.handle[ORDER_W-1:0] == departures + ORDER_W'(out_flow));

  h_search_number :
  assert property (@(posedge clk) !rst_n || !search_flow || u_dut.search_req.handle[ORDER_W-1:0]
      == departures + ORDER_W'(out_flow) + ORDER_W'(decide_flow));

  h_search_kind :
  assert property (@(posedge clk) !rst_n || !(u_dut.stage_compare || u_dut.stage_combine)
      || (u_dut.search_req.handle[HANDLE_W-1] == (u_dut.search_req.key == watch_key
      && !u_dut.search_control) && (u_dut.search_control
      == (u_dut.search_req.kind != TASK_PACKET))));

  h_decide_kind :
  assert property (@(posedge clk) !rst_n || !(u_dut.stage_resolve || u_dut.stage_commit)
      || (u_dut.decide_req.handle[HANDLE_W-1] == (u_dut.decide_req.key == watch_key
      && !u_dut.decide_control) && (u_dut.decide_control
      == (u_dut.decide_req.kind != TASK_PACKET))));

  h_hold_kind :
  assert property (@(posedge clk) !rst_n || !u_dut.hold_valid
      || (!u_dut.hold_req.handle[HANDLE_W-1] && u_dut.hold_req.kind != TASK_PACKET));

  h_out_kind :
  assert property (@(posedge clk) !rst_n || !task_out.valid
      || task_out.task_entry.handle[HANDLE_W-1] == (task_out.task_entry.kind == TASK_PACKET
      && holds_flow[task_index]) || !task_out.task_entry.handle[HANDLE_W-1]);

  // ---------------------------------------------------------------------------
  // Covers
  // ---------------------------------------------------------------------------
  // The deepest cover, at step 19, runs as a job of its own
`ifdef HD_FV_MOVED
  c_flow_moved :
  cover property (@(posedge clk) rst_n && flow_task && task_out.task_entry.alloc && flow_cell_valid
      && flow_cell != task_index);
`else
  c_rejoin :
  cover property (@(posedge clk) rst_n && watch_task && !task_out.task_entry.alloc
      && writing[watch_cell]);
  c_removed :
  cover property (@(posedge clk) rst_n && watch_removed);
  c_reissue :
  cover property (@(posedge clk) rst_n && watch_cmd && unwritten && u_dut.occupied[watch_cell]
      && references[watch_cell] == '0 && returned_since_queued);
  c_flow_drop_then_task :
  cover property (@(posedge clk) rst_n && flow_task && departures == ORDER_W'(2));
  c_held_dropped :
  cover property (@(posedge clk) rst_n && u_dut.u_dir.done_held[watch_cell]
      && !u_dut.pinned[watch_cell] && u_dut.occupied[watch_cell]);
`endif

endmodule

bind hd_cmgr_cam hd_ram_fv_words #(
    .WIDTH(KEY_W),
    .DEPTH(ENTRY_COUNT)
) u_fv_words (.words(cell_key));

bind hd_cmgr_dir hd_cmgr_fv_states #(
    .DEPTH(ENTRY_COUNT)
) u_fv_states (.packed_states({<<2{state}}));
