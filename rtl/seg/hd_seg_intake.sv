// =============================================================================
// hd_seg_intake.sv: holder pipeline requests as ops
// =============================================================================

// Each engine port and the binder's note input keep one request in a
// register until the arbiter takes it. Every source is offered to the
// arbiter as an op, behind the room checks of the queues it fills.
module hd_seg_intake
  import hd_pkg::*;
  import hd_seg_pkg::*;
#(
    parameter  int QUEUE_DEPTH   = 16,
    localparam int QUEUE_COUNT_W = $clog2(QUEUE_DEPTH + 1),
    localparam int SOURCE_CODES  = 1 << OP_SOURCE_W
) (
    input  logic                                               clk,
    input  logic                                               rst_n,
    // Engine requests
    input  logic             [      ENGINES-1:0]               hold_valid,
    output logic             [      ENGINES-1:0]               hold_ready,
    input  hd_hold_req_t     [      ENGINES-1:0]               hold_req,
    input  logic             [      ENGINES-1:0]               flow_valid,
    output logic             [      ENGINES-1:0]               flow_ready,
    input  hd_seg_flow_req_t [      ENGINES-1:0]               flow_req,
    // Internal ops and comparison outcomes
    input  logic                                               internal_valid,
    input  seg_op_t                                            internal_op,
    input  logic             [    EVICTIONS-1:0][HOLDER_W-1:0] victim_holder,
    input  logic                                               result_valid,
    input  seg_op_t                                            result_op,
    // Slots of holders whose flow's insert was taken, from the binder
    input  logic                                               note_valid,
    output logic                                               note_ready,
    input  logic             [     HOLDER_W-1:0]               note_holder,
    input  logic             [    FLOW_ID_W-1:0]               note_flow_id,
    input  logic             [       SLOT_W-1:0]               note_slot,
    // Holds back from a walk of their run
    input  logic                                               walk_valid,
    input  seg_op_t                                            walk_op,
    // Fill of the queues downstream
    input  logic             [ COPY_COUNT_W-1:0]               copy_count,
    input  logic             [              4:0]               move_count,
    input  logic             [QUEUE_COUNT_W-1:0]               read_count,
    input  logic             [QUEUE_COUNT_W-1:0]               event_count,
    input  logic                                               compare_room,
    // Arbiter
    output logic             [   OP_SOURCES-1:0]               request,
    output seg_op_t          [ SOURCE_CODES-1:0]               source_op,
    input  logic                                               accept,
    input  logic             [   OP_SOURCES-1:0]               grant
);

  // ---------------------------------------------------------------------------
  // Taken requests
  // ---------------------------------------------------------------------------

  logic [ENGINES-1:0] hold_taken;
  logic [ENGINES-1:0] flow_taken;
  logic               note_taken;

  assign hold_taken = accept ? grant[ENGINES-1:0] : '0;
  assign flow_taken = accept ? grant[2*ENGINES-1:ENGINES] : '0;
  assign note_taken = accept && grant[NOTE_SOURCE];

  // ---------------------------------------------------------------------------
  // Engine requests, one register each
  // ---------------------------------------------------------------------------

  // Each engine port takes a request into its own register and is ready
  // again once the arbiter has taken it, so no path runs from an engine's
  // valid through the arbiter and the hazard check to another's ready
  logic             [ENGINES-1:0] hold_full;
  hd_hold_req_t     [ENGINES-1:0] hold_held;
  logic             [ENGINES-1:0] flow_full;
  hd_seg_flow_req_t [ENGINES-1:0] flow_held;

  assign hold_ready = ~hold_full;
  assign flow_ready = ~flow_full;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      hold_full <= '0;
      flow_full <= '0;
    end else begin
      hold_full <= (hold_full & ~hold_taken) | (hold_valid & hold_ready);
      flow_full <= (flow_full & ~flow_taken) | (flow_valid & flow_ready);
    end
  end

  for (genvar engine = 0; engine < ENGINES; engine++) begin : g_held
    always_ff @(posedge clk) begin
      if (hold_valid[engine] && hold_ready[engine]) begin
        hold_held[engine] <= hold_req[engine];
      end
      if (flow_valid[engine] && flow_ready[engine]) begin
        flow_held[engine] <= flow_req[engine];
      end
    end
  end

  // Binder slot notes, one register
  logic                 note_full;
  logic [ HOLDER_W-1:0] note_held_holder;
  logic [FLOW_ID_W-1:0] note_held_flow_id;
  logic [   SLOT_W-1:0] note_held_slot;

  assign note_ready = !note_full;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      note_full <= 1'b0;
    end else begin
      note_full <= (note_full && !note_taken) || (note_valid && note_ready);
    end
  end

  always_ff @(posedge clk) begin
    if (note_valid && note_ready) begin
      note_held_holder  <= note_holder;
      note_held_flow_id <= note_flow_id;
      note_held_slot    <= note_slot;
    end
  end

  // ---------------------------------------------------------------------------
  // Queue room
  // ---------------------------------------------------------------------------

  // Room for every op in the pipeline and the one being accepted, registered
  localparam int ROOM = QUEUE_DEPTH - 7;

  logic copy_room;
  logic move_room;
  logic read_room;
  logic event_room;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      copy_room  <= 1'b0;
      move_room  <= 1'b0;
      read_room  <= 1'b0;
      event_room <= 1'b0;
    end else begin
      copy_room  <= copy_count <= COPY_COUNT_W'(COPY_QUEUE - 8);
      move_room  <= 32'(move_count) <= ROOM - 1;
      read_room  <= read_count <= QUEUE_COUNT_W'(ROOM - 1);
      event_room <= event_count <= QUEUE_COUNT_W'(ROOM - 1);
    end
  end

  // Every op but a hold waits for room in the queues it fills, and an
  // engine's advance also for a free compare place. A hold never waits: one
  // taken without copy and move room is answered SHARE, so a burst of holds
  // that outruns the copies never backs up into the engine lanes.
  logic flow_room;
  logic engine_room;
  assign flow_room   = read_room && event_room && move_room;
  assign engine_room = flow_room && compare_room;
  logic hold_room;
  assign hold_room = copy_room && move_room;
  // A slot note writes the holder entry alone, so it needs no queue room
  assign request = {
    walk_valid,
    note_full,
    result_valid && flow_room,
    internal_valid && flow_room,
    flow_full & {ENGINES{engine_room}},
    hold_full
  };

  // ---------------------------------------------------------------------------
  // Requests as ops
  // ---------------------------------------------------------------------------

  localparam int TAG_CODES = 1 << EVICT_W;

  logic [TAG_CODES-1:0][HOLDER_W-1:0] victim;

  // Indexed by codes that can pass the arrays' ends, so padded
  assign victim = (TAG_CODES * HOLDER_W)'(victim_holder);
  for (genvar source = OP_SOURCES; source < SOURCE_CODES; source++) begin : g_pad
    assign source_op[source] = '0;
  end

  for (genvar engine = 0; engine < ENGINES; engine++) begin : g_source
    always_comb begin
      source_op[engine]                = '0;
      source_op[engine].op             = OP_HOLD;
      source_op[engine].engine         = ENGINE_W'(engine);
      source_op[engine].cell_index     = hold_held[engine].cell_index;
      source_op[engine].holder_valid   = hold_held[engine].holder_valid;
      source_op[engine].holder         = hold_held[engine].holder;
      source_op[engine].slot_valid     = hold_held[engine].slot_valid;
      source_op[engine].slot           = hold_held[engine].slot;
      source_op[engine].flow_id        = hold_held[engine].flow_id;
      source_op[engine].dir            = hold_held[engine].dir;
      source_op[engine].scan_point     = hold_held[engine].scan_point;
      source_op[engine].other_point    = hold_held[engine].scan_point;
      source_op[engine].seq            = hold_held[engine].seq;
      source_op[engine].length         = hold_held[engine].length;
      source_op[engine].fin            = hold_held[engine].fin;
      source_op[engine].handle         = hold_held[engine].handle;
      source_op[engine].frame_len      = hold_held[engine].frame_len;
      source_op[engine].payload_offset = hold_held[engine].payload_offset;
      source_op[engine].tcp_flags      = hold_held[engine].tcp_flags;
      source_op[engine].timestamp      = hold_held[engine].timestamp;
      source_op[engine].queues_full    = !hold_room;
    end

    always_comb begin
      source_op[ENGINES+engine]                = '0;
      source_op[ENGINES+engine].engine         = ENGINE_W'(engine);
      source_op[ENGINES+engine].cell_index     = flow_held[engine].cell_index;
      source_op[ENGINES+engine].flow_id        = flow_held[engine].flow_id;
      source_op[ENGINES+engine].tag            = flow_held[engine].tag;
      source_op[ENGINES+engine].dir            = flow_held[engine].dir;
      source_op[ENGINES+engine].handle         = flow_held[engine].handle;
      source_op[ENGINES+engine].payload_offset = flow_held[engine].payload_offset;
      source_op[ENGINES+engine].holder_valid   = flow_held[engine].holder_valid;
      source_op[ENGINES+engine].holder         = flow_held[engine].holder;
      case (flow_held[engine].op)
        SEGOP_EVICT: begin
          source_op[ENGINES+engine].op = OP_EVICT;
          source_op[ENGINES+engine].holder_valid = 1'b1;
          source_op[ENGINES+engine].holder = victim[flow_held[engine].tag];
          source_op[ENGINES+engine].claimed = flow_held[engine].holder_valid &&
              flow_held[engine].holder == victim[flow_held[engine].tag];
          source_op[ENGINES+engine].scan_point = flow_held[engine].seq;
          source_op[ENGINES+engine].other_point = flow_held[engine].end_seq;
        end
        SEGOP_RELEASE: begin
          source_op[ENGINES+engine].op = OP_RELEASE;
          source_op[ENGINES+engine].scan_point = flow_held[engine].seq;
          source_op[ENGINES+engine].other_point = flow_held[engine].end_seq;
        end
        default: begin
          // Offsets of an advance are taken from the segment's start
          source_op[ENGINES+engine].op = OP_ADVANCE;
          source_op[ENGINES+engine].scan_point = flow_held[engine].seq;
          source_op[ENGINES+engine].other_point = flow_held[engine].seq;
          source_op[ENGINES+engine].seq = flow_held[engine].end_seq;
        end
      endcase
    end
  end

  assign source_op[2*ENGINES]   = internal_op;
  assign source_op[2*ENGINES+1] = result_op;

  // A hold back from its walk takes the queue room of the present cycle
  always_comb begin
    source_op[WALK_SOURCE]             = walk_op;
    source_op[WALK_SOURCE].queues_full = !hold_room;
  end

  always_comb begin
    source_op[NOTE_SOURCE]              = '0;
    source_op[NOTE_SOURCE].op           = OP_SLOT;
    source_op[NOTE_SOURCE].holder_valid = 1'b1;
    source_op[NOTE_SOURCE].holder       = note_held_holder;
    source_op[NOTE_SOURCE].flow_id      = note_held_flow_id;
    source_op[NOTE_SOURCE].slot_valid   = 1'b1;
    source_op[NOTE_SOURCE].slot         = note_held_slot;
  end

endmodule
