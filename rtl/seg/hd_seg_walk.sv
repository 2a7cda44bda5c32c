// =============================================================================
// hd_seg_walk.sv: run walk for holds inside a run
// =============================================================================

// A hold that starts inside a run leaves S4 unanswered and waits here with
// its holder locked. Its run is walked from the first frame, one record read
// a frame, to the last frame that starts at or below the hold, and the hold
// goes back into the pipeline naming that frame and its successor.
module hd_seg_walk
  import hd_pkg::*;
  import hd_seg_pkg::*;
(
    input  logic                                   clk,
    input  logic                                   rst_n,
    // Holds from S4
    input  logic                                   start,
    input  seg_op_t                                start_op,
    input  logic       [CHUNK_W-1:0]               start_first,
    input  logic       [  SEQ_W-1:0]               start_run_start,
    input  logic                                   start_join,
    input  logic       [CHUNK_W-1:0]               start_join_from,
    input  logic       [CHUNK_W-1:0]               start_join_to,
    output logic                                   room,
    // Holders of the waiting holds
    output logic       [  WALKS-1:0]               lock_valid,
    output logic       [  WALKS-1:0][HOLDER_W-1:0] lock_holder,
    // Frame records and next frames
    output logic                                   read,
    output logic       [CHUNK_W-1:0]               read_chunk,
    input  logic                                   read_grant,
    input  seg_frame_t                             record,
    input  logic       [CHUNK_W-1:0]               next_frame,
    // Link writes, in cycles that the pipeline leaves free
    output logic                                   write_wait,
    input  logic                                   write_free,
    output logic                                   record_write,
    output logic       [CHUNK_W-1:0]               record_chunk,
    output seg_frame_t                             record_data,
    output logic                                   next_write,
    output logic       [CHUNK_W-1:0]               next_chunk,
    output logic       [CHUNK_W-1:0]               next_target,
    // Holds back to the pipeline
    output logic                                   op_valid,
    input  logic                                   op_ready,
    output seg_op_t                                op
);

  localparam int WALK_W = $clog2(WALKS);

  typedef struct packed {
    seg_op_t                 op;
    logic [CHUNK_W-1:0]      first;
    logic [RUN_OFFSET_W-1:0] run_base;
    logic [SEQ_W-1:0]        hold_offset;
    logic                    joins;
    logic [CHUNK_W-1:0]      join_from;
    logic [CHUNK_W-1:0]      join_to;
  } walk_job_t;

  typedef enum logic [2:0] {
    WALK_IDLE   = 3'd0,
    WALK_READ   = 3'd1,
    WALK_LOOK   = 3'd2,
    WALK_RELINK = 3'd3,
    WALK_JOIN   = 3'd4,
    WALK_BACK   = 3'd5
  } walk_state_e;

  // ---------------------------------------------------------------------------
  // Waiting holds
  // ---------------------------------------------------------------------------

  logic      [ WALKS-1:0] job_valid;
  walk_job_t [ WALKS-1:0] jobs;
  logic      [WALK_W-1:0] head;
  logic      [WALK_W-1:0] tail;
  logic      [  WALK_W:0] count;
  logic                   finish;

  // The hold in S3 sees the one in S4 as taken
  assign room = 32'(count) + 32'(start) < WALKS;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      job_valid <= '0;
      head      <= '0;
      tail      <= '0;
      count     <= '0;
    end else begin
      if (start) begin
        job_valid[tail] <= 1'b1;
        tail <= tail + 1'b1;
      end
      if (finish) begin
        job_valid[head] <= 1'b0;
        head <= head + 1'b1;
      end
      count <= count + (WALK_W + 1)'(start) - (WALK_W + 1)'(finish);
    end
  end

  always_ff @(posedge clk) begin
    if (start) begin
      jobs[tail] <= '{
          op: start_op,
          first: start_first,
          run_base: start_run_start[RUN_OFFSET_W-1:0],
          hold_offset: start_op.seq - start_run_start,
          joins: start_join,
          join_from: start_join_from,
          join_to: start_join_to
      };
    end
  end

  assign lock_valid = job_valid;
  for (genvar index = 0; index < WALKS; index++) begin : g_lock
    assign lock_holder[index] = jobs[index].op.holder;
  end

  // ---------------------------------------------------------------------------
  // Walk
  // ---------------------------------------------------------------------------

  walk_state_e               state;
  walk_job_t                 job;
  logic        [CHUNK_W-1:0] current;
  logic        [CHUNK_W-1:0] previous;
  seg_frame_t                previous_record;
  logic                      beyond;
  // Frames read by the present walk, for the checker
  logic        [ FRAMES_W:0] frames_read;

  assign job = jobs[head];
  // The hold starts inside the run, so both are offsets from its start
  assign beyond = frame_offset(job.run_base, record.seq) > job.hold_offset;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      state <= WALK_IDLE;
    end else begin
      case (state)
        WALK_IDLE: begin
          if (job_valid[head]) begin
            state <= WALK_READ;
          end
        end
        WALK_READ: begin
          if (read_grant) begin
            state <= WALK_LOOK;
          end
        end
        WALK_LOOK: begin
          if (!beyond) begin
            state <= WALK_READ;
          end else if (previous_record.next_valid) begin
            state <= WALK_RELINK;
          end else begin
            state <= job.joins ? WALK_JOIN : WALK_BACK;
          end
        end
        WALK_RELINK: begin
          if (write_free) begin
            state <= job.joins ? WALK_JOIN : WALK_BACK;
          end
        end
        WALK_JOIN: begin
          if (write_free) begin
            state <= WALK_BACK;
          end
        end
        default: begin
          if (op_ready) begin
            state <= WALK_IDLE;
          end
        end
      endcase
    end
  end

  // The frame after the one looked at is registered before it is read, to
  // keep the record RAM's output off the address of the same RAM
  always_ff @(posedge clk) begin
    if (state == WALK_IDLE) begin
      current     <= job.first;
      frames_read <= '0;
    end
    if (state == WALK_READ && read_grant) begin
      frames_read <= frames_read + 1'b1;
    end
    if (state == WALK_LOOK && !beyond) begin
      previous        <= current;
      previous_record <= record;
      current         <= record.next_valid ? record.next : next_frame;
    end
  end

  assign read         = state == WALK_READ;
  assign read_chunk   = current;

  // A predecessor whose record names its successor has that link moved to
  // the next-frame RAM, where the hold's S4 can replace it
  assign write_wait   = state == WALK_RELINK || state == WALK_JOIN;
  assign record_write = state == WALK_RELINK && write_free;
  assign record_chunk = previous;

  always_comb begin
    record_data = previous_record;
    record_data.next_valid = 1'b0;
  end

  assign next_write = write_wait && write_free;
  assign next_chunk = (state == WALK_RELINK) ? previous : job.join_from;
  assign next_target = (state == WALK_RELINK) ? current : job.join_to;

  assign finish = state == WALK_BACK && op_ready;
  assign op_valid = state == WALK_BACK;

  always_comb begin
    op             = job.op;
    op.walked      = 1'b1;
    op.walk_after  = previous;
    op.walk_before = current;
  end

endmodule
