// =============================================================================
// hd_seg_cmp.sv: comparison of overlapping bytes in the frame store
// =============================================================================

// Side 0 is the in-order segment's frame and side 1 the held frame read
// back. Each side walks its pages to the first overlapping byte, reading
// beat 0 of every page on the way because only that response carries the
// next page. The bytes are then compared 64 at a time, each side aligned
// by a window of two beats. Reads go out one at a time.
module hd_seg_cmp
  import hd_pkg::*;
  import hd_seg_pkg::*;
(
    input  logic                       clk,
    input  logic                       rst_n,
    // Jobs
    input  logic                       job_valid,
    output logic                       job_ready,
    input  seg_cmp_t                   job,
    // Frame store reads
    output logic                       read_valid,
    input  logic                       read_ready,
    output logic     [     PAGE_W-1:0] read_page,
    output logic     [     BEAT_W-1:0] read_beat,
    input  logic                       rsp_valid,
    input  logic     [     DATA_W-1:0] rsp_data,
    input  logic     [     PAGE_W-1:0] rsp_next_page,
    // Pages of the read-back
    output logic                       free_valid,
    input  logic                       free_ready,
    output logic     [   HANDLE_W-1:0] free_handle,
    // Outcome
    output logic                       done,
    output logic                       done_keep,
    output logic     [READ_SLOT_W-1:0] done_slot,
    output logic                       done_differs
);

  localparam int SIDES = 2;
  localparam int POSITION_W = LEN_W + 1;
  localparam int PAGE_INDEX_W = POSITION_W - $clog2(PAGE_BYTES);
  localparam int BYTE_W = $clog2(BEAT_BYTES);
  localparam int COUNT_W = LEN_W + 1;

  typedef enum logic [2:0] {
    CMP_IDLE   = 3'd0,
    CMP_SEEK   = 3'd1,
    CMP_STREAM = 3'd2,
    CMP_FREE   = 3'd3,
    CMP_LOAD   = 3'd4
  } cmp_state_e;

  function automatic logic [DATA_W-1:0] window(logic [DATA_W-1:0] high, logic [DATA_W-1:0] low,
                                               logic [BYTE_W-1:0] offset);
    logic [2*DATA_W-1:0] both;
    both = {high, low};
    return both[8*offset+:DATA_W];
  endfunction

  cmp_state_e                                     state;
  logic       [READ_SLOT_W-1:0]                   slot;
  logic                                           keep;
  logic       [   HANDLE_W-1:0]                   held_handle;
  logic       [      SIDES-1:0][      PAGE_W-1:0] page;
  logic       [      SIDES-1:0][      PAGE_W-1:0] next_page;
  logic       [      SIDES-1:0][PAGE_INDEX_W-1:0] page_index;
  logic       [      SIDES-1:0][PAGE_INDEX_W-1:0] target_page;
  logic       [      SIDES-1:0][      BEAT_W-1:0] beat;
  logic       [      SIDES-1:0][      BYTE_W-1:0] offset;
  logic       [      SIDES-1:0][      DATA_W-1:0] low;
  logic       [      SIDES-1:0][      DATA_W-1:0] high;
  logic       [      SIDES-1:0]                   low_valid;
  logic       [      SIDES-1:0]                   high_valid;
  logic                                           seek_side;
  logic       [    COUNT_W-1:0]                   remaining;
  logic                                           differs;

  // ---------------------------------------------------------------------------
  // Job start
  // ---------------------------------------------------------------------------

  /* verilator lint_off UNUSEDSIGNAL */
  logic       [      SEQ_W-1:0]                   distance;
  /* verilator lint_on UNUSEDSIGNAL */
  logic       [ POSITION_W-1:0]                   delta;
  logic       [      SEQ_W-1:0]                   reach;
  logic       [    COUNT_W-1:0]                   count;
  logic                                           count_zero;
  logic       [ POSITION_W-1:0]                   segment_position;
  logic       [ POSITION_W-1:0]                   held_position;

  // The job is registered before its positions and count are worked out,
  // because the job select and the segment's end in hd_seg_pair ran into
  // these subtractions within one cycle
  seg_cmp_t                                       job_held;

  assign job_ready = state == CMP_IDLE;

  always_ff @(posedge clk) begin
    if (state == CMP_IDLE && job_valid) begin
      job_held <= job;
    end
  end

  // The held frame starts inside the segment, so the distance fits a length
  assign distance = job_held.held_seq - job_held.segment_seq;
  assign delta = distance[POSITION_W-1:0];
  assign reach = job_held.segment_end - job_held.held_seq;
  assign count = (reach > SEQ_W'(job_held.held_length)) ? COUNT_W'(job_held.held_length) :
      COUNT_W'(reach);
  assign segment_position = POSITION_W'(job_held.segment_offset) + delta;
  assign held_position = POSITION_W'(job_held.held_offset);

  // The count is zero when the reach or the length is, which keeps the
  // subtraction and its comparison off the state
  assign count_zero = job_held.segment_end == job_held.held_seq || job_held.held_length == '0;

  // ---------------------------------------------------------------------------
  // Reads
  // ---------------------------------------------------------------------------

  logic [6:0] take;
  logic [SIDES-1:0] need_high;
  logic [SIDES-1:0] have;
  logic fetch_side;
  logic chunk_fire;
  logic request_held;
  logic outstanding;
  logic outstanding_side;
  logic outstanding_seek;
  logic issue;

  assign take = (remaining >= COUNT_W'(BEAT_BYTES)) ? 7'(BEAT_BYTES) : 7'(remaining);

  for (genvar side = 0; side < SIDES; side++) begin : g_have
    assign need_high[side] = 7'(offset[side]) + take > 7'(BEAT_BYTES);
    assign have[side] = low_valid[side] && (!need_high[side] || high_valid[side]);
  end

  assign fetch_side = have[0];
  assign chunk_fire = state == CMP_STREAM && have == '1 && !differs;
  assign issue = !request_held && !outstanding && ((state == CMP_SEEK) ||
      (state == CMP_STREAM && have != '1 && !differs));

  assign read_valid = request_held;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      request_held <= 1'b0;
      outstanding  <= 1'b0;
    end else begin
      if (issue) begin
        request_held <= 1'b1;
      end else if (read_valid && read_ready) begin
        request_held <= 1'b0;
      end
      if (read_valid && read_ready) begin
        outstanding <= 1'b1;
      end else if (rsp_valid) begin
        outstanding <= 1'b0;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (issue) begin
      if (state == CMP_SEEK) begin
        read_page        <= page[seek_side];
        read_beat        <= '0;
        outstanding_side <= seek_side;
        outstanding_seek <= 1'b1;
      end else begin
        read_page        <= page[fetch_side];
        read_beat        <= beat[fetch_side];
        outstanding_side <= fetch_side;
        outstanding_seek <= 1'b0;
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Sides
  // ---------------------------------------------------------------------------

  logic [DATA_W-1:0] compare_a;
  logic [DATA_W-1:0] compare_b;
  logic [BEAT_BYTES-1:0] compare_mask;
  logic compare_valid;
  logic mismatch;
  logic last_chunk;

  assign last_chunk = remaining == COUNT_W'(take);

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      state         <= CMP_IDLE;
      low_valid     <= '0;
      high_valid    <= '0;
      differs       <= 1'b0;
      compare_valid <= 1'b0;
    end else begin
      compare_valid <= chunk_fire;
      if (compare_valid && mismatch) begin
        differs <= 1'b1;
      end

      case (state)
        CMP_IDLE: begin
          if (job_valid) begin
            state <= CMP_LOAD;
          end
        end
        CMP_LOAD: begin
          state      <= count_zero ? CMP_FREE : CMP_SEEK;
          low_valid  <= '0;
          high_valid <= '0;
          differs    <= 1'b0;
        end
        CMP_SEEK: begin
          if (rsp_valid && page_index[outstanding_side] == target_page[outstanding_side] &&
              outstanding_side) begin
            state <= CMP_STREAM;
          end
        end
        CMP_STREAM: begin
          if ((chunk_fire && last_chunk) || differs) begin
            state <= CMP_FREE;
          end
          if (chunk_fire) begin
            low_valid  <= high_valid;
            high_valid <= '0;
          end else if (rsp_valid && !outstanding_seek) begin
            if (!low_valid[outstanding_side]) begin
              low_valid[outstanding_side] <= 1'b1;
            end else begin
              high_valid[outstanding_side] <= 1'b1;
            end
          end
        end
        default: begin
          if (done) begin
            state <= CMP_IDLE;
          end
        end
      endcase
    end
  end

  always_ff @(posedge clk) begin
    if (state == CMP_LOAD) begin
      slot           <= job_held.slot;
      keep           <= job_held.keep;
      held_handle    <= job_held.held_handle;
      remaining      <= count;
      seek_side      <= 1'b0;
      page[0]        <= job_held.segment_handle[PAGE_W-1:0];
      page[1]        <= job_held.held_handle[PAGE_W-1:0];
      page_index     <= '0;
      target_page[0] <= PAGE_INDEX_W'(segment_position >> $clog2(PAGE_BYTES));
      target_page[1] <= PAGE_INDEX_W'(held_position >> $clog2(PAGE_BYTES));
      beat[0]        <= segment_position[BYTE_W+:BEAT_W];
      beat[1]        <= held_position[BYTE_W+:BEAT_W];
      offset[0]      <= segment_position[BYTE_W-1:0];
      offset[1]      <= held_position[BYTE_W-1:0];
    end

    // Seek: every page up to the first overlapping byte gives its next page
    if (state == CMP_SEEK && rsp_valid) begin
      next_page[outstanding_side] <= rsp_next_page;
      if (page_index[outstanding_side] == target_page[outstanding_side]) begin
        seek_side <= 1'b1;
      end else begin
        page[outstanding_side] <= rsp_next_page;
        page_index[outstanding_side] <= page_index[outstanding_side] + 1'b1;
      end
    end

    // Stream: beats in order, the window's low beat first
    if (state == CMP_STREAM && rsp_valid && !outstanding_seek) begin
      if (!low_valid[outstanding_side] || chunk_fire) begin
        low[outstanding_side] <= rsp_data;
      end else begin
        high[outstanding_side] <= rsp_data;
      end
      if (beat[outstanding_side] == '0) begin
        next_page[outstanding_side] <= rsp_next_page;
      end
      if (beat[outstanding_side] == BEAT_W'(BEATS_PER_PAGE - 1)) begin
        page[outstanding_side] <= next_page[outstanding_side];
      end
      beat[outstanding_side] <= beat[outstanding_side] + 1'b1;
    end

    if (chunk_fire) begin
      remaining <= remaining - COUNT_W'(take);
      for (int side = 0; side < SIDES; side++) begin
        if (!(rsp_valid && !outstanding_seek && 32'(outstanding_side) == side)) begin
          low[side] <= high[side];
        end
      end
    end

    // Loaded every cycle and used only after a chunk, to keep the chunk's
    // fan-out off the 1,088 compare flops
    compare_a <= window(high[0], low[0], offset[0]);
    compare_b <= window(high[1], low[1], offset[1]);
    for (int index = 0; index < BEAT_BYTES; index++) begin
      compare_mask[index] <= index < 32'(take);
    end
  end

  always_comb begin
    mismatch = 1'b0;
    for (int index = 0; index < BEAT_BYTES; index++) begin
      if (compare_mask[index] && compare_a[8*index+:8] != compare_b[8*index+:8]) begin
        mismatch = 1'b1;
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Free and outcome
  // ---------------------------------------------------------------------------

  // A frame of a pair stays in the frame store for its lane
  logic settled;

  assign settled = state == CMP_FREE && !request_held && !outstanding && !compare_valid;
  assign free_valid = settled && !keep;
  assign free_handle = held_handle;
  assign done = settled && (keep || free_ready);
  assign done_keep = keep;
  assign done_slot = slot;
  assign done_differs = differs;

endmodule
