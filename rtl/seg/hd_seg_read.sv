// =============================================================================
// hd_seg_read.sv: read-back of held runs into the frame store
// =============================================================================

// Up to 12 jobs run at once, each in its own slot. One walker serves the
// slots in turn: it reads a run, announces the gap in front of it, reads a
// frame's record, reserves its pages and issues one HBM read per chunk, two
// cycles a chunk. Read data lands in the ring of hd_seg_write under the
// ring position as tag. A slot keeps at most two frames ahead of its lane,
// or three once it is wide: a slot turns wide before it reads a frame that
// starts below the end of an earlier frame of its run, so that hd_seg_pair
// can keep two frames back for comparison, and at most WIDE_SLOTS are wide.
// A compare slot keeps one frame ahead of the comparison, keeps the chunks
// and stops at the first frame that starts at or above the segment's end.
module hd_seg_read
  import hd_pkg::*;
  import hd_seg_pkg::*;
(
    input  logic                                                 clk,
    input  logic                                                 rst_n,
    input  logic           [    HBM_LINE_ADDR_W-1:0]             segment_line,
    // Jobs
    input  logic                                                 job_valid,
    output logic                                                 job_ready,
    input  seg_read_t                                            job,
    // Frame records and links
    output logic                                                 record_read,
    output logic           [            CHUNK_W-1:0]             record_chunk,
    input  seg_frame_t                                           record,
    input  logic           [            CHUNK_W-1:0]             next_frame,
    output logic                                                 link_read,
    output logic           [            CHUNK_W-1:0]             link_chunk,
    input  logic           [            CHUNK_W-1:0]             link_next,
    input  logic                                                 copy_pending,
    // Frame store reservation
    output logic                                                 reserve_valid,
    input  logic                                                 reserve_ready,
    output logic           [               PAGE_W:0]             reserve_pages,
    // Memory reads
    output logic                                                 mem_valid,
    input  logic                                                 mem_ready,
    output hd_mem_req_t                                          mem_req,
    // Ring and writer
    input  logic                                                 ring_room,
    input  logic           [        READ_RING_W-1:0]             ring_tail,
    output logic                                                 issue,
    output seg_ring_meta_t                                       issue_meta,
    output logic                                                 frame_queued,
    output seg_queued_t                                          queue_entry,
    input  logic                                                 writer_deliver,
    input  logic                                                 writer_skip,
    input  logic           [        READ_SLOT_W-1:0]             writer_slot,
    input  logic                                                 deliver_busy,
    input  logic                                                 compared_written,
    input  logic                                                 compared_skip,
    input  logic           [        READ_SLOT_W-1:0]             compared_slot_written,
    // Scan point left by a frame dropped at the end of a run
    input  logic                                                 fix_valid,
    input  logic           [        READ_SLOT_W-1:0]             fix_slot,
    input  logic                                                 fix_dir,
    input  logic           [              SEQ_W-1:0]             fix_point,
    input  logic                                                 ring_free_valid,
    input  logic           [            CHUNK_W-1:0]             ring_free_chunk,
    output logic                                                 ring_free_pop,
    // Chunk free
    output logic                                                 free_valid,
    input  logic                                                 free_ready,
    output logic           [            CHUNK_W-1:0]             free_chunk,
    // Skips and ends, behind the writer's frames
    output logic                                                 walker_wants,
    output logic           [           ENGINE_W-1:0]             walker_engine,
    output hd_dlv_t                                              walker_dlv,
    input  logic           [            ENGINES-1:0]             credit,
    input  logic           [            ENGINES-1:0][CELL_W-1:0] credit_cell,
    // Comparisons
    input  logic                                                 compared,
    input  logic           [        READ_SLOT_W-1:0]             compared_slot,
    input  logic                                                 compared_differs,
    output logic                                                 result_valid,
    input  logic                                                 result_ready,
    output seg_op_t                                              result_op,
    output logic           [$clog2(READBACKS+1)-1:0]             busy_slots,
    // Flow of each slot, for the records of frames lost to HBM errors
    output logic           [          READBACKS-1:0][FLOW_ID_W-1:0] slot_flow_id,
    output logic           [          READBACKS-1:0]             slot_flow_slot_valid,
    output logic           [          READBACKS-1:0][   SLOT_W-1:0] slot_flow_slot
);

  localparam int READ_SLOTS = READBACKS;
  localparam int SLOT_INDEX_W = READ_SLOT_W;
  localparam int JOB_ROWS = 1 << SLOT_INDEX_W;
  localparam int RING_W = READ_RING_W;
  localparam int LINE_SEL_W = $clog2(CHUNK_LINES);

  // ---------------------------------------------------------------------------
  // Slots
  // ---------------------------------------------------------------------------

  typedef enum logic [1:0] {
    SLOT_RUN    = 2'd0,
    SLOT_FRAME  = 2'd1,
    SLOT_FINISH = 2'd2
  } slot_state_e;

  typedef struct packed {
    logic                 active;
    slot_state_e          state;
    logic                 deliver;
    logic                 compare;
    logic                 conflict;
    logic                 holding;
    logic [ENGINE_W-1:0]  engine;
    logic [CELL_W-1:0]    cell_index;
    logic [HOLDER_W-1:0]  holder;
    logic [FLOW_ID_W-1:0] flow_id;
    logic [HANDLE_W-1:0]  handle;
    logic [7:0]           payload_offset;
    logic [SEQ_W-1:0]     point0;
    logic [SEQ_W-1:0]     point1;
    logic [RUN_W:0]       run_index;
    logic                 dir;
    logic [SEQ_W-1:0]     run_start;
    logic                 fresh;
    logic                 wide;
    logic [CHUNK_W-1:0]   frame;
    logic [CHUNK_W-1:0]   last;
    logic [1:0]           ahead;
    logic [RING_W:0]      undelivered;
  } slot_t;

  localparam int ENGINE_CODES = 1 << ENGINE_W;

  slot_t [READ_SLOTS-1:0] slots;
  slot_t [JOB_ROWS-1:0] slot_row;
  logic [ENGINE_CODES-1:0] credit_row;
  logic [ENGINE_CODES-1:0][CELL_W-1:0] credit_cell_row;

  // Indexed by codes that can pass the arrays' ends, so padded
  assign slot_row = ($bits(slot_t) * JOB_ROWS)'(slots);
  assign credit_row = ENGINE_CODES'(credit);
  assign credit_cell_row = (CELL_W * ENGINE_CODES)'(credit_cell);
  logic [  READ_SLOTS-1:0] slot_free;
  logic [SLOT_INDEX_W-1:0] free_pick;
  logic                    free_found;

  for (genvar slot = 0; slot < READ_SLOTS; slot++) begin : g_free
    assign slot_free[slot] = !slots[slot].active;
  end

  hd_prio_enc #(
      .N(READ_SLOTS)
  ) u_free_slot (
      .request(slot_free),
      .index  (free_pick),
      .found  (free_found)
  );

  always_comb begin
    busy_slots = '0;
    for (int slot = 0; slot < READ_SLOTS; slot++) begin
      busy_slots = busy_slots + $bits(busy_slots)'(slots[slot].active);
    end
  end

  // The free slot is picked a cycle ahead, and not again in the cycle after
  // a job takes it, so the pick is off the job queue's pop path
  logic                    job_slot_valid;
  logic [SLOT_INDEX_W-1:0] job_slot;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      job_slot_valid <= 1'b0;
    end else begin
      job_slot_valid <= free_found && !(job_valid && job_ready);
    end
  end

  always_ff @(posedge clk) begin
    job_slot <= free_pick;
  end

  assign job_ready = job_slot_valid;

  // Runs of every job, read by the walker one row at a time
  logic                             job_row_read;
  logic          [SLOT_INDEX_W-1:0] job_row_address;
  seg_read_run_t [        RUNS-1:0] job_row;

  hd_ram_1r1w #(
      .WIDTH(RUNS * $bits(seg_read_run_t)),
      .DEPTH(JOB_ROWS)
  ) u_jobs (
      .clk          (clk),
      .write_enable (job_valid && job_ready),
      .write_address(job_slot),
      .write_data   (job.runs),
      .read_enable  (job_row_read),
      .read_address (job_row_address),
      .read_data    (job_row)
  );

  // ---------------------------------------------------------------------------
  // Walker
  // ---------------------------------------------------------------------------

  typedef enum logic [3:0] {
    WALK_PICK  = 4'd0,
    WALK_FETCH = 4'd1,
    WALK_RUN   = 4'd2,
    WALK_SKIP  = 4'd3,
    WALK_REC   = 4'd4,
    WALK_RES   = 4'd5,
    WALK_CHUNK = 4'd6,
    WALK_LINK  = 4'd7,
    WALK_END   = 4'd8,
    WALK_GAP   = 4'd9
  } walk_e;

  walk_e                              walk;
  logic          [    READ_SLOTS-1:0] runnable;
  logic          [  SLOT_INDEX_W-1:0] pick_index;
  logic                               pick_valid;
  logic          [  SLOT_INDEX_W-1:0] current;
  // The walker uses the grant index; a slot's state, its run and record
  // are read in part at each step
  /* verilator lint_off UNUSEDSIGNAL */
  logic          [    READ_SLOTS-1:0] pick;
  slot_t                              walked;
  seg_read_run_t                      run;
  seg_frame_t                         frame_record;
  /* verilator lint_on UNUSEDSIGNAL */
  logic          [       CHUNK_W-1:0] frame_next;
  logic          [       CHUNK_W-1:0] chunk;
  logic          [FRAME_CHUNKS_W-1:0] chunks_left;
  logic          [               2:0] tail_lines;
  logic                               frame_start;
  logic                               walk_free;
  logic                               chunk_fire;
  logic                               frame_done;
  logic                               skip_grant;
  logic                               end_grant;
  logic                               end_done;
  logic                               chunk_first;
  logic          [         SEQ_W-1:0] point;
  logic          [         SEQ_W-1:0] gap;
  logic                               copy_ready;

  for (genvar slot = 0; slot < READ_SLOTS; slot++) begin : g_runnable
    always_comb begin
      runnable[slot] = 1'b0;
      if (slots[slot].active) begin
        case (slots[slot].state)
          SLOT_RUN: runnable[slot] = 1'b1;
          SLOT_FRAME: begin
            runnable[slot] = !slots[slot].deliver ||
                slots[slot].ahead < (slots[slot].compare ? 2'd1 : (slots[slot].wide ? 2'd3 : 2'd2));
          end
          // END waits for the credits of the frames delivered. Credits
          // name only the engine and cell, so a credit that came after END
          // would count for that cell's next read-back.
          default: begin
            runnable[slot] = slots[slot].undelivered == '0 &&
                (!(slots[slot].compare || slots[slot].deliver) || slots[slot].ahead == '0);
          end
        endcase
      end
    end
  end

  hd_arb_rr #(
      .N(READ_SLOTS)
  ) u_pick (
      .clk        (clk),
      .rst_n      (rst_n),
      .request    (runnable),
      .advance    (walk == WALK_PICK && pick_valid),
      .grant      (pick),
      .grant_index(pick_index),
      .grant_valid(pick_valid)
  );

  seg_read_run_t             run_held;
  logic                      gap_ahead;
  logic          [RUN_W-1:0] fetch_index;
  logic          [SEQ_W-1:0] fetch_point0;
  logic          [SEQ_W-1:0] fetch_point1;
  logic          [SEQ_W-1:0] fetch_point;
  logic          [SEQ_W-1:0] fetch_run_start;
  logic          [SEQ_W-1:0] fetch_above1;
  logic          [SEQ_W-1:0] fetch_above;
  logic          [SEQ_W-1:0] record_offset;
  logic          [SEQ_W-1:0] record_seq;
  logic          [ RUNS-1:0] ahead_of_point;

  assign walked = slot_row[current];
  assign point = walked.dir ? walked.point1 : walked.point0;
  assign run = job_row[fetch_index];
  assign gap = run_held.start - (run_held.dir ? walked.point1 : walked.point0);

  // The slot's run index and points are registered while its row is read,
  // and every run of the row takes the sign of its gap before the select,
  // so only one bit passes the row mux. A fix that lands in between lowers
  // a point only under a run that starts above it either way.
  always_ff @(posedge clk) begin
    if (walk == WALK_FETCH) begin
      fetch_index     <= walked.run_index[RUN_W-1:0];
      fetch_point0    <= walked.point0;
      fetch_point1    <= walked.point1;
      fetch_point     <= point;
      fetch_run_start <= walked.run_start;
      fetch_above1    <= walked.run_start - walked.point1;
      fetch_above     <= walked.run_start - point;
    end
  end

  // Both directions' signs are formed, so the run's direction selects a bit
  // after the subtraction and not an operand before it
  for (genvar index = 0; index < RUNS; index++) begin : g_ahead
    logic ahead0;
    logic ahead1;
    assign ahead0 = $signed(job_row[index].start - fetch_point0) > 0;
    assign ahead1 = $signed(job_row[index].start - fetch_point1) > 0;
    assign ahead_of_point[index] = job_row[index].dir ? ahead1 : ahead0;
  end

  // The run and the sign of its gap are registered before the slot acts on
  // them. The gap itself is taken again when announced, after the slot's
  // last frame has set the point.
  always_ff @(posedge clk) begin
    if (walk == WALK_GAP) begin
      run_held  <= run;
      gap_ahead <= ahead_of_point[fetch_index];
    end
  end

  // The picked slot is registered before its run or record is read
  assign job_row_read = walk == WALK_FETCH && walked.state == SLOT_RUN;
  assign job_row_address = current;
  assign record_read = walk == WALK_FETCH && walked.state == SLOT_FRAME;
  assign record_chunk = walked.frame;

  // A frame is read once all its writes are in the memory queue
  assign copy_ready = !copy_pending;

  // The record keeps its start's offset from the run's start, and the run's
  // distances from the points are taken at the fetch, so each comparison is
  // one addition behind the record RAM
  assign record_offset = frame_offset(fetch_run_start[RUN_OFFSET_W-1:0], record.seq);
  assign record_seq = fetch_run_start + record_offset;

  // A compare slot passes over the rest of a run from its first frame at or
  // above the segment's end, and over every frame after a difference. Its
  // points never move, so the copies taken at the fetch serve.
  logic compare_pass;
  assign compare_pass = walk == WALK_REC && walked.compare && (walked.conflict || $signed(
      fetch_above1 + record_offset
  ) >= 0);

  // A delivering slot turns wide before a frame that starts below the end of
  // an earlier frame of its run, and waits while WIDE_SLOTS others are wide.
  // Until then no frame of its run overlaps another, so hd_seg_pair never
  // keeps more than one back.
  localparam int WIDE_W = $clog2(READBACKS + 1);

  logic              need_wide;
  logic              wide_wait;
  logic [WIDE_W-1:0] wide_count;

  assign need_wide = walked.deliver && !walked.compare && !walked.wide && !walked.fresh &&
      $signed(fetch_above + record_offset) < 0;
  assign wide_wait = need_wide && wide_count >= WIDE_W'(WIDE_SLOTS);

  assign frame_start = walk == WALK_REC && copy_ready && !compare_pass && !wide_wait;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      wide_count <= '0;
    end else begin
      wide_count <= wide_count + WIDE_W'(frame_start && need_wide) -
          WIDE_W'(walk == WALK_END && end_done && walked.wide);
    end
  end
  assign chunk_fire = walk == WALK_CHUNK && (walked.deliver ? (mem_valid && mem_ready) : walk_free);
  assign frame_done = chunk_fire && chunks_left == FRAME_CHUNKS_W'(1);

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      walk <= WALK_PICK;
    end else begin
      case (walk)
        WALK_PICK: begin
          if (pick_valid) begin
            walk <= (slot_row[pick_index].state == SLOT_FINISH) ? WALK_END : WALK_FETCH;
          end
        end
        WALK_FETCH: begin
          walk <= (walked.state == SLOT_RUN) ? WALK_GAP : WALK_REC;
        end
        WALK_GAP: begin
          walk <= WALK_RUN;
        end
        WALK_RUN: begin
          if (walked.run_index == (RUN_W + 1)'(RUNS) || !run_held.valid) begin
            walk <= WALK_PICK;
          end else if (walked.deliver && !walked.compare && gap_ahead) begin
            // A gap is announced only after the frames before it
            walk <= (walked.undelivered == '0) ? WALK_SKIP : WALK_PICK;
          end else begin
            walk <= WALK_PICK;
          end
        end
        WALK_SKIP: begin
          if (skip_grant) begin
            walk <= WALK_PICK;
          end
        end
        WALK_REC: begin
          if (!copy_ready || compare_pass || wide_wait) begin
            walk <= WALK_PICK;
          end else begin
            walk <= walked.deliver ? WALK_RES : WALK_CHUNK;
          end
        end
        WALK_RES: begin
          if (reserve_ready) begin
            walk <= WALK_CHUNK;
          end
        end
        WALK_CHUNK: begin
          if (chunk_fire) begin
            walk <= frame_done ? WALK_PICK : WALK_LINK;
          end
        end
        WALK_LINK: begin
          walk <= WALK_CHUNK;
        end
        default: begin
          if (end_done) begin
            walk <= WALK_PICK;
          end
        end
      endcase
    end
  end

  always_ff @(posedge clk) begin
    if (walk == WALK_PICK && pick_valid) begin
      current <= pick_index;
    end
    if (frame_start) begin
      frame_record <= record;
      frame_next <= record.next_valid ? record.next : next_frame;
      chunk <= walked.frame;
      chunks_left <= chunks_of(record.frame_len);
      tail_lines <= 3'(((record.frame_len + LEN_W'(BEAT_BYTES - 1)) >> $clog2(
          BEAT_BYTES
      )) - ((LEN_W'(chunks_of(
          record.frame_len
      )) - 1'b1) << LINE_SEL_W));
    end
    if (chunk_fire) begin
      chunks_left <= chunks_left - 1'b1;
    end
    if (walk == WALK_LINK) begin
      chunk <= link_next;
    end
  end

  assign link_read  = chunk_fire && !frame_done;
  assign link_chunk = chunk;

  // A frame joins the writer's queue when its record is read, before its
  // chunks are issued, so the writer never waits on a frame that the ring
  // can't hold whole
  logic [SEQ_W-1:0] frame_end;

  assign frame_queued = frame_start && walked.deliver;

  // The end is summed when the record is taken and the point at the fetch,
  // so the point update at the frame's last chunk stays off the slot select.
  // Only the walker moves the point of the frame's direction meanwhile.
  always_ff @(posedge clk) begin
    if (frame_start) begin
      frame_end <= record_seq + SEQ_W'(record.length) + SEQ_W'(record.fin);
    end
  end

  assign queue_entry = '{
          slot: current,
          engine: walked.engine,
          cell_index: walked.cell_index,
          first: walked.fresh,
          last: walked.frame == walked.last,
          point: point,
          compare: walked.compare,
          segment_handle: walked.handle,
          segment_offset: walked.payload_offset,
          segment_seq: walked.point0,
          segment_end: walked.point1,
          dir: walked.dir,
          seq: record_seq,
          record: record
      };

  // ---------------------------------------------------------------------------
  // Slot updates
  // ---------------------------------------------------------------------------

  logic [READ_SLOTS-1:0] credited;
  logic [READ_SLOTS-1:0] delivered;
  logic [READ_SLOTS-1:0] skipped;
  logic [READ_SLOTS-1:0] differs;

  // A compare slot's frames come back from the comparison, never the lane
  for (genvar slot = 0; slot < READ_SLOTS; slot++) begin : g_credit
    assign credited[slot] = slots[slot].active && (slots[slot].compare ?
        (compared && 32'(compared_slot) == slot) :
        (credit_row[slots[slot].engine] &&
         credit_cell_row[slots[slot].engine] == slots[slot].cell_index));
    assign differs[slot] = compared && compared_differs && 32'(compared_slot) == slot;
    // A compare slot's frames are counted when written, the others when
    // delivered; a slot is one or the other, so at most one port names it
    assign delivered[slot] = (writer_deliver && 32'(writer_slot) == slot) ||
        (compared_written && 32'(compared_slot_written) == slot);
    assign skipped[slot] = (writer_deliver && writer_skip && 32'(writer_slot) == slot) ||
        (compared_written && compared_skip && 32'(compared_slot_written) == slot);
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      for (int slot = 0; slot < READ_SLOTS; slot++) begin
        slots[slot].active <= 1'b0;
      end
    end else begin
      for (int slot = 0; slot < READ_SLOTS; slot++) begin
        slots[slot].ahead <= slots[slot].ahead - 2'(credited[slot]) - 2'(skipped[slot]) +
            2'(frame_queued && 32'(current) == slot);
        slots[slot].undelivered <= slots[slot].undelivered - (RING_W + 1)'(delivered[slot]) +
            (RING_W + 1)'(frame_queued && 32'(current) == slot);
        if (differs[slot]) begin
          slots[slot].conflict <= 1'b1;
        end
      end

      if (job_valid && job_ready) begin
        slots[job_slot] <= '{
            active: 1'b1,
            state: SLOT_RUN,
            deliver: job.deliver,
            compare: job.compare,
            conflict: 1'b0,
            holding: job.holding,
            engine: job.engine,
            cell_index: job.cell_index,
            holder: job.holder,
            flow_id: job.flow_id,
            handle: job.handle,
            payload_offset: job.payload_offset,
            point0: job.point0,
            point1: job.point1,
            run_index: '0,
            dir: 1'b0,
            run_start: '0,
            fresh: 1'b0,
            wide: 1'b0,
            frame: '0,
            last: '0,
            ahead: '0,
            undelivered: '0
        };
      end

      case (walk)
        WALK_RUN: begin
          if (walked.run_index == (RUN_W + 1)'(RUNS) || !run_held.valid) begin
            slots[current].state <= SLOT_FINISH;
          end else if (!walked.deliver || walked.compare || !gap_ahead) begin
            slots[current].state     <= SLOT_FRAME;
            slots[current].fresh     <= 1'b1;
            slots[current].dir       <= run_held.dir;
            slots[current].run_start <= run_held.start;
            slots[current].frame     <= run_held.first;
            slots[current].last      <= run_held.last;
          end
        end
        WALK_SKIP: begin
          if (skip_grant) begin
            slots[current].state     <= SLOT_FRAME;
            slots[current].fresh     <= 1'b1;
            slots[current].dir       <= run_held.dir;
            slots[current].run_start <= run_held.start;
            slots[current].frame     <= run_held.first;
            slots[current].last      <= run_held.last;
            if (run_held.dir) begin
              slots[current].point1 <= run_held.start;
            end else begin
              slots[current].point0 <= run_held.start;
            end
          end
        end
        WALK_REC: begin
          if (frame_start && need_wide) begin
            slots[current].wide <= 1'b1;
          end
          if (compare_pass) begin
            slots[current].state <= walked.conflict ? SLOT_FINISH : SLOT_RUN;
            slots[current].run_index <= walked.run_index + 1'b1;
          end
        end
        WALK_CHUNK: begin
          if (frame_done) begin
            slots[current].fresh <= 1'b0;
            if (walked.frame == walked.last) begin
              slots[current].state <= SLOT_RUN;
              slots[current].run_index <= walked.run_index + 1'b1;
            end else begin
              slots[current].frame <= frame_next;
            end
            if (!walked.compare && $signed(frame_end - fetch_point) > 0) begin
              if (walked.dir) begin
                slots[current].point1 <= frame_end;
              end else begin
                slots[current].point0 <= frame_end;
              end
            end
          end
        end
        WALK_END: begin
          if (end_done) begin
            slots[current].active <= 1'b0;
          end
        end
        default: begin
        end
      endcase

      // A fix comes only when the slot's next run of that direction starts
      // above the point, and the walker moves the point again only after
      // the slot's deliveries are done
      if (fix_valid) begin
        if (fix_dir) begin
          slots[fix_slot].point1 <= fix_point;
        end else begin
          slots[fix_slot].point0 <= fix_point;
        end
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Reservation, reads and clean-up frees
  // ---------------------------------------------------------------------------

  assign reserve_valid = walk == WALK_RES;
  assign reserve_pages = (PAGE_W + 1)'(chunks_of(frame_record.frame_len));

  assign mem_valid = walk == WALK_CHUNK && walked.deliver && ring_room;
  assign mem_req = '{
          write: 1'b0,
          line: segment_line + HBM_LINE_ADDR_W'({chunk, LINE_SEL_W'(0)}),
          lines_minus_one: (chunks_left == FRAME_CHUNKS_W'(1)) ? 2'(tail_lines - 1'b1) : 2'd3,
          tag: TAG_W'(ring_tail),
          group_last: 1'b1,
          strobe: '0,
          data: '0
      };

  always_ff @(posedge clk) begin
    if (frame_start) begin
      chunk_first <= 1'b1;
    end else if (chunk_fire) begin
      chunk_first <= 1'b0;
    end
  end

  assign issue = mem_valid && mem_ready;
  assign issue_meta = '{
          chunk: chunk,
          lines: (chunks_left == FRAME_CHUNKS_W'(1)) ? tail_lines : 3'd4,
          first: chunk_first,
          last: chunks_left == FRAME_CHUNKS_W'(1),
          keep: walked.compare
      };

  // Clean-up frees wait behind the ring's frees
  assign walk_free = !ring_free_valid && free_ready && walk == WALK_CHUNK && !walked.deliver;
  assign free_valid = ring_free_valid || (walk == WALK_CHUNK && !walked.deliver);
  assign free_chunk = ring_free_valid ? ring_free_chunk : chunk;
  assign ring_free_pop = ring_free_valid && free_ready;

  // ---------------------------------------------------------------------------
  // Skips, ends and outcomes
  // ---------------------------------------------------------------------------

  // The writer's frames go first
  assign walker_wants = (walk == WALK_SKIP) ||
      (walk == WALK_END && walked.deliver && !walked.compare);
  assign walker_engine = walked.engine;
  assign skip_grant = walk == WALK_SKIP && !deliver_busy;
  assign end_grant = walk == WALK_END && walked.deliver && !walked.compare && !deliver_busy;
  assign result_valid = walk == WALK_END && walked.compare;
  assign end_done = walk == WALK_END &&
      (walked.compare ? result_ready : (!walked.deliver || end_grant));

  always_comb begin
    walker_dlv = '0;
    walker_dlv.cell_index = walked.cell_index;
    walker_dlv.dir = run_held.dir;
    walker_dlv.holding = walked.holding;
    if (walk == WALK_SKIP) begin
      walker_dlv.kind = DLV_SKIP;
      walker_dlv.seq = run_held.dir ? walked.point1 : walked.point0;
      walker_dlv.length = gap;
    end else begin
      walker_dlv.kind = DLV_END;
    end
  end

  // The outcome goes back through the holder pipeline as the advance again
  always_comb begin
    result_op              = '0;
    result_op.op           = walked.conflict ? OP_REFUSE : OP_RESUME;
    result_op.engine       = walked.engine;
    result_op.cell_index   = walked.cell_index;
    result_op.holder_valid = 1'b1;
    result_op.holder       = walked.holder;
    result_op.flow_id      = walked.flow_id;
    result_op.dir          = walked.dir;
    result_op.handle       = walked.handle;
    result_op.scan_point   = walked.point0;
    result_op.other_point  = walked.point0;
    result_op.seq          = walked.point1;
  end

  // Flow slot of each job, kept apart from the slot rows that the walker
  // selects, so their select does not widen
  logic [READ_SLOTS-1:0]             flow_slot_valid;
  logic [READ_SLOTS-1:0][SLOT_W-1:0] flow_slot;

  always_ff @(posedge clk) begin
    if (job_valid && job_ready) begin
      flow_slot_valid[job_slot] <= job.slot_valid;
      flow_slot[job_slot]       <= job.slot;
    end
  end

  for (genvar index = 0; index < READ_SLOTS; index++) begin : g_job_flow
    assign slot_flow_id[index] = slots[index].flow_id;
    assign slot_flow_slot_valid[index] = flow_slot_valid[index];
    assign slot_flow_slot[index] = flow_slot[index];
  end

endmodule
