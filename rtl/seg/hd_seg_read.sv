// =============================================================================
// hd_seg_read.sv: read-back of held runs into the frame store
// =============================================================================

// Up to 12 jobs run at once, each in its own slot. One walker serves the
// slots in turn: it reads a run, announces the gap in front of it, reads a
// frame's record, reserves its pages and issues one HBM read per chunk, two
// cycles a chunk. Read data lands in a ring of 32 chunks under the ring
// position as tag, and the writer drains the ring in order into the frame
// store, one frame at a time. A slot keeps at most two frames ahead of its
// lane. A chunk is freed when its data has arrived, never earlier, so a
// later copy can't take it while its read is in flight.
module hd_seg_read
  import hd_pkg::*;
  import hd_seg_pkg::*;
(
    input  logic                                              clk,
    input  logic                                              rst_n,
    input  logic        [    HBM_LINE_ADDR_W-1:0]             segment_line,
    // Jobs
    input  logic                                              job_valid,
    output logic                                              job_ready,
    input  seg_read_t                                         job,
    // Frame records and links
    output logic                                              record_read,
    output logic        [            CHUNK_W-1:0]             record_chunk,
    input  seg_frame_t                                        record,
    input  logic        [            CHUNK_W-1:0]             next_frame,
    output logic                                              link_read,
    output logic        [            CHUNK_W-1:0]             link_chunk,
    input  logic        [            CHUNK_W-1:0]             link_next,
    input  logic        [         COPY_SEQ_W-1:0]             copied,
    // Frame store
    output logic                                              reserve_valid,
    input  logic                                              reserve_ready,
    output logic        [               PAGE_W:0]             reserve_pages,
    output logic                                              write_valid,
    input  logic                                              write_ready,
    output logic        [             DATA_W-1:0]             write_data,
    output logic                                              write_first,
    output logic                                              write_last,
    output logic        [                    6:0]             write_bytes,
    output hd_desc_t                                          write_desc,
    input  logic        [           HANDLE_W-1:0]             write_handle,
    output logic                                              page_free_valid,
    input  logic                                              page_free_ready,
    output logic        [           HANDLE_W-1:0]             page_free_handle,
    // Memory reads
    output logic                                              mem_valid,
    input  logic                                              mem_ready,
    output hd_mem_req_t                                       mem_req,
    input  logic                                              rsp_valid,
    // Only read responses come here, and a chunk counts its own lines
    /* verilator lint_off UNUSEDSIGNAL */
    input  hd_mem_rsp_t                                       rsp,
    /* verilator lint_on UNUSEDSIGNAL */
    // Chunk free
    output logic                                              free_valid,
    input  logic                                              free_ready,
    output logic        [            CHUNK_W-1:0]             free_chunk,
    // Engines
    output logic        [            ENGINES-1:0]             dlv_valid,
    output hd_dlv_t                                           dlv,
    input  logic        [            ENGINES-1:0]             credit,
    input  logic        [            ENGINES-1:0][CELL_W-1:0] credit_cell,
    output logic                                              read_error,
    output logic        [$clog2(READBACKS+1)-1:0]             busy_slots
);

  localparam int READ_SLOTS = READBACKS;
  localparam int SLOT_INDEX_W = $clog2(READ_SLOTS);
  localparam int JOB_ROWS = 1 << SLOT_INDEX_W;
  localparam int RING = 32;
  localparam int RING_W = $clog2(RING);
  localparam int LINE_SEL_W = $clog2(CHUNK_LINES);
  localparam int FRAME_QUEUE = RING;

  // ---------------------------------------------------------------------------
  // Slots
  // ---------------------------------------------------------------------------

  typedef enum logic [1:0] {
    SLOT_RUN    = 2'd0,
    SLOT_FRAME  = 2'd1,
    SLOT_FINISH = 2'd2
  } slot_state_e;

  typedef struct packed {
    logic                active;
    slot_state_e         state;
    logic                deliver;
    logic                holding;
    logic [ENGINE_W-1:0] engine;
    logic [CELL_W-1:0]   cell_index;
    logic [SEQ_W-1:0]    point0;
    logic [SEQ_W-1:0]    point1;
    logic [RUN_W:0]      run_index;
    logic                dir;
    logic [CHUNK_W-1:0]  frame;
    logic [CHUNK_W-1:0]  last;
    logic [1:0]          ahead;
    logic [RING_W:0]     undelivered;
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
  logic                        job_row_read;
  logic     [SLOT_INDEX_W-1:0] job_row_address;
  seg_run_t [        RUNS-1:0] job_row;

  hd_ram_1r1w #(
      .WIDTH(RUNS * $bits(seg_run_t)),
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

  typedef enum logic [2:0] {
    WALK_PICK  = 3'd0,
    WALK_RUN   = 3'd1,
    WALK_SKIP  = 3'd2,
    WALK_REC   = 3'd3,
    WALK_RES   = 3'd4,
    WALK_CHUNK = 3'd5,
    WALK_LINK  = 3'd6,
    WALK_END   = 3'd7
  } walk_e;

  walk_e                           walk;
  logic       [    READ_SLOTS-1:0] runnable;
  logic       [  SLOT_INDEX_W-1:0] pick_index;
  logic                            pick_valid;
  logic       [  SLOT_INDEX_W-1:0] current;
  // The walker uses the grant index; a slot's state, its run and record
  // are read in part at each step
  /* verilator lint_off UNUSEDSIGNAL */
  logic       [    READ_SLOTS-1:0] pick;
  slot_t                           walked;
  seg_run_t                        run;
  seg_frame_t                      frame_record;
  /* verilator lint_on UNUSEDSIGNAL */
  logic       [       CHUNK_W-1:0] frame_next;
  logic       [       CHUNK_W-1:0] chunk;
  logic       [FRAME_CHUNKS_W-1:0] chunks_left;
  logic       [               2:0] tail_lines;
  logic                            frame_start;
  logic                            walk_free;
  logic                            chunk_fire;
  logic                            frame_done;
  logic                            skip_grant;
  logic                            end_grant;
  logic       [         SEQ_W-1:0] point;
  logic       [         SEQ_W-1:0] gap;
  logic                            copy_ready;

  for (genvar slot = 0; slot < READ_SLOTS; slot++) begin : g_runnable
    always_comb begin
      runnable[slot] = 1'b0;
      if (slots[slot].active) begin
        case (slots[slot].state)
          SLOT_RUN:   runnable[slot] = 1'b1;
          SLOT_FRAME: runnable[slot] = !slots[slot].deliver || slots[slot].ahead < 2'd2;
          default:    runnable[slot] = slots[slot].undelivered == '0;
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

  assign walked = slot_row[current];
  assign point = walked.dir ? walked.point1 : walked.point0;
  assign run = job_row[walked.run_index[RUN_W-1:0]];
  assign gap = run.start - (run.dir ? walked.point1 : walked.point0);

  assign job_row_read = walk == WALK_PICK && pick_valid && slot_row[pick_index].state == SLOT_RUN;
  assign job_row_address = pick_index;
  assign record_read = walk == WALK_PICK && pick_valid && slot_row[pick_index].state == SLOT_FRAME;
  assign record_chunk = slot_row[pick_index].frame;

  // A frame is read once all its writes are in the memory queue
  assign copy_ready = $signed(copied - record.copy_seq) > 0;

  assign frame_start = walk == WALK_REC && copy_ready;
  assign chunk_fire = walk == WALK_CHUNK && (walked.deliver ? (mem_valid && mem_ready) : walk_free);
  assign frame_done = chunk_fire && chunks_left == FRAME_CHUNKS_W'(1);

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      walk <= WALK_PICK;
    end else begin
      case (walk)
        WALK_PICK: begin
          if (pick_valid) begin
            case (slot_row[pick_index].state)
              SLOT_RUN:   walk <= WALK_RUN;
              SLOT_FRAME: walk <= WALK_REC;
              default:    walk <= WALK_END;
            endcase
          end
        end
        WALK_RUN: begin
          if (walked.run_index == (RUN_W + 1)'(RUNS) || !run.valid) begin
            walk <= WALK_PICK;
          end else if (walked.deliver && $signed(gap) > 0) begin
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
          if (!copy_ready) begin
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
          if (!walked.deliver || end_grant) begin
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
  logic [SEQ_W-1:0] behind;
  logic [SEQ_W-1:0] frame_span;
  logic [LEN_W-1:0] skip;
  logic             frame_queued;

  assign frame_queued = frame_start && walked.deliver;
  assign frame_span = SEQ_W'(record.length) + SEQ_W'(record.fin);
  assign frame_end = frame_record.seq + SEQ_W'(frame_record.length) + SEQ_W'(frame_record.fin);
  assign behind = point - record.seq;
  always_comb begin
    if (behind[SEQ_W-1]) begin
      skip = '0;
    end else if (behind >= frame_span) begin
      skip = LEN_W'(frame_span);
    end else begin
      skip = LEN_W'(behind);
    end
  end

  // ---------------------------------------------------------------------------
  // Slot updates
  // ---------------------------------------------------------------------------

  logic [READ_SLOTS-1:0] credited;
  logic [READ_SLOTS-1:0] delivered;
  logic                  writer_skip;

  for (genvar slot = 0; slot < READ_SLOTS; slot++) begin : g_credit
    assign credited[slot] = slots[slot].active && credit_row[slots[slot].engine] &&
        credit_cell_row[slots[slot].engine] == slots[slot].cell_index;
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      for (int slot = 0; slot < READ_SLOTS; slot++) begin
        slots[slot].active <= 1'b0;
      end
    end else begin
      for (int slot = 0; slot < READ_SLOTS; slot++) begin
        slots[slot].ahead <= slots[slot].ahead - 2'(credited[slot]) -
            2'(delivered[slot] && writer_skip) +
            2'(frame_queued && 32'(current) == slot);
        slots[slot].undelivered <= slots[slot].undelivered - (RING_W + 1)'(delivered[slot]) +
            (RING_W + 1)'(frame_queued && 32'(current) == slot);
      end

      if (job_valid && job_ready) begin
        slots[job_slot] <= '{
            active: 1'b1,
            state: SLOT_RUN,
            deliver: job.deliver,
            holding: job.holding,
            engine: job.engine,
            cell_index: job.cell_index,
            point0: job.point0,
            point1: job.point1,
            run_index: '0,
            dir: 1'b0,
            frame: '0,
            last: '0,
            ahead: '0,
            undelivered: '0
        };
      end

      case (walk)
        WALK_RUN: begin
          if (walked.run_index == (RUN_W + 1)'(RUNS) || !run.valid) begin
            slots[current].state <= SLOT_FINISH;
          end else if (!walked.deliver || $signed(gap) <= 0) begin
            slots[current].state <= SLOT_FRAME;
            slots[current].dir   <= run.dir;
            slots[current].frame <= run.first;
            slots[current].last  <= run.last;
          end
        end
        WALK_SKIP: begin
          if (skip_grant) begin
            slots[current].state <= SLOT_FRAME;
            slots[current].dir   <= run.dir;
            slots[current].frame <= run.first;
            slots[current].last  <= run.last;
            if (run.dir) begin
              slots[current].point1 <= run.start;
            end else begin
              slots[current].point0 <= run.start;
            end
          end
        end
        WALK_CHUNK: begin
          if (frame_done) begin
            if (walked.frame == walked.last) begin
              slots[current].state <= SLOT_RUN;
              slots[current].run_index <= walked.run_index + 1'b1;
            end else begin
              slots[current].frame <= frame_next;
            end
            if ($signed(frame_end - point) > 0) begin
              if (walked.dir) begin
                slots[current].point1 <= frame_end;
              end else begin
                slots[current].point0 <= frame_end;
              end
            end
          end
        end
        WALK_END: begin
          if (!walked.deliver || end_grant) begin
            slots[current].active <= 1'b0;
          end
        end
        default: begin
        end
      endcase
    end
  end

  // ---------------------------------------------------------------------------
  // Reservation, reads and clean-up frees
  // ---------------------------------------------------------------------------

  logic [RING_W-1:0] ring_tail;
  logic [RING_W-1:0] ring_head;
  logic [  RING-1:0] ring_busy;
  logic              ring_room;

  assign ring_room = !ring_busy[ring_tail];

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

  // Clean-up frees wait behind the ring's frees
  logic ring_free_valid;
  logic [CHUNK_W-1:0] ring_free_chunk;
  logic ring_free_pop;

  assign walk_free = !ring_free_valid && free_ready && walk == WALK_CHUNK && !walked.deliver;
  assign free_valid = ring_free_valid || (walk == WALK_CHUNK && !walked.deliver);
  assign free_chunk = ring_free_valid ? ring_free_chunk : chunk;
  assign ring_free_pop = ring_free_valid && free_ready;

  // ---------------------------------------------------------------------------
  // Ring
  // ---------------------------------------------------------------------------

  typedef struct packed {
    logic [CHUNK_W-1:0] chunk;
    logic [2:0]         lines;
    logic               first;
    logic               last;
  } ring_meta_t;

  ring_meta_t [       RING-1:0]                  ring_meta;
  logic       [       RING-1:0][CHUNK_LINES-1:0] arrived;
  logic       [       RING-1:0]                  ring_error;
  logic                                          chunk_first;
  logic       [     RING_W-1:0]                  rsp_entry;
  logic       [CHUNK_LINES-1:0]                  arrived_after;
  logic                                          entry_complete;

  assign rsp_entry = rsp.tag[RING_W-1:0];
  always_comb begin
    arrived_after = arrived[rsp_entry];
    arrived_after[rsp.index] = 1'b1;
  end
  assign entry_complete = rsp_valid && (32'(ring_meta[rsp_entry].lines) == 32'($countones(
      arrived_after
  )));

  always_ff @(posedge clk) begin
    if (frame_start) begin
      chunk_first <= 1'b1;
    end else if (chunk_fire) begin
      chunk_first <= 1'b0;
    end
  end

  logic ring_pop;
  logic [LINE_SEL_W-1:0] ring_line;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      ring_tail <= '0;
      ring_busy <= '0;
    end else begin
      if (mem_valid && mem_ready) begin
        ring_tail <= ring_tail + 1'b1;
        ring_busy[ring_tail] <= 1'b1;
      end
      if (ring_pop) begin
        ring_busy[ring_head] <= 1'b0;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (mem_valid && mem_ready) begin
      ring_meta[ring_tail] <= '{
          chunk: chunk,
          lines: (chunks_left == FRAME_CHUNKS_W'(1)) ? tail_lines : 3'd4,
          first: chunk_first,
          last: chunks_left == FRAME_CHUNKS_W'(1)
      };
      arrived[ring_tail] <= '0;
      ring_error[ring_tail] <= 1'b0;
    end
    if (rsp_valid) begin
      arrived[rsp_entry][rsp.index] <= 1'b1;
      if (rsp.error) begin
        ring_error[rsp_entry] <= 1'b1;
      end
    end
  end

  assign read_error = rsp_valid && rsp.error;

  /* verilator lint_off PINCONNECTEMPTY */
  hd_fifo #(
      .WIDTH(CHUNK_W),
      .DEPTH(RING)
  ) u_ring_free (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (entry_complete),
      .in_ready (),
      .in_data  (ring_meta[rsp_entry].chunk),
      .out_valid(ring_free_valid),
      .out_ready(ring_free_pop),
      .out_data (ring_free_chunk),
      .count    ()
  );
  /* verilator lint_on PINCONNECTEMPTY */

  logic                         data_write;
  logic [RING_W+LINE_SEL_W-1:0] data_write_address;
  logic                         data_read;
  logic [RING_W+LINE_SEL_W-1:0] data_read_address;
  logic [           DATA_W-1:0] data_read_data;

  assign data_write = rsp_valid;
  assign data_write_address = {rsp_entry, rsp.index[LINE_SEL_W-1:0]};

  hd_ram_1r1w #(
      .WIDTH(DATA_W),
      .DEPTH(RING * CHUNK_LINES)
  ) u_ring (
      .clk          (clk),
      .write_enable (data_write),
      .write_address(data_write_address),
      .write_data   (rsp.data),
      .read_enable  (data_read),
      .read_address (data_read_address),
      .read_data    (data_read_data)
  );

  // ---------------------------------------------------------------------------
  // Frame queue
  // ---------------------------------------------------------------------------

  typedef struct packed {
    logic [SLOT_INDEX_W-1:0] slot;
    logic [ENGINE_W-1:0]     engine;
    logic [CELL_W-1:0]       cell_index;
    logic [LEN_W-1:0]        skip;
    seg_frame_t              record;
  } frame_entry_t;

  logic         queue_valid;
  logic         queue_pop;
  frame_entry_t queue_head;
  frame_entry_t queue_entry;

  assign queue_entry = '{
          slot: current,
          engine: walked.engine,
          cell_index: walked.cell_index,
          skip: skip,
          record: record
      };

  /* verilator lint_off PINCONNECTEMPTY */
  hd_fifo_ram #(
      .WIDTH($bits(frame_entry_t)),
      .DEPTH(FRAME_QUEUE)
  ) u_frames (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (frame_queued),
      .in_ready (),
      .in_data  (queue_entry),
      .out_valid(queue_valid),
      .out_ready(queue_pop),
      .out_data (queue_head),
      .count    ()
  );
  /* verilator lint_on PINCONNECTEMPTY */

  // ---------------------------------------------------------------------------
  // Writer
  // ---------------------------------------------------------------------------

  typedef struct packed {
    logic first;
    logic last;
    logic error;
  } beat_flags_t;

  logic                     pending;
  beat_flags_t              pending_flags;
  logic        [       1:0] out_count;
  logic                     out_valid;
  logic        [DATA_W-1:0] out_data;
  beat_flags_t              out_flags;
  logic                     out_pop;
  logic                     frame_error;
  logic                     line_last;
  beat_flags_t              read_flags;

  assign line_last = 32'(ring_line) == 32'(ring_meta[ring_head].lines) - 1;
  assign data_read = ring_busy[ring_head] && arrived[ring_head][ring_line] &&
      (3'(out_count) + 3'(pending) < 3'd2);
  assign data_read_address = {ring_head, ring_line};
  assign ring_pop = data_read && line_last;
  assign read_flags = '{
          first: ring_meta[ring_head].first && ring_line == '0,
          last: ring_meta[ring_head].last && line_last,
          error: frame_error || ring_error[ring_head]
      };

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      ring_head   <= '0;
      ring_line   <= '0;
      pending     <= 1'b0;
      frame_error <= 1'b0;
    end else begin
      pending <= data_read;
      if (data_read) begin
        ring_line <= line_last ? '0 : ring_line + 1'b1;
        if (line_last) begin
          ring_head   <= ring_head + 1'b1;
          frame_error <= ring_meta[ring_head].last ? 1'b0 : (frame_error || ring_error[ring_head]);
        end
      end
    end
  end

  always_ff @(posedge clk) begin
    if (data_read) begin
      pending_flags <= read_flags;
    end
  end

  /* verilator lint_off PINCONNECTEMPTY */
  hd_fifo #(
      .WIDTH(DATA_W + $bits(beat_flags_t)),
      .DEPTH(2)
  ) u_out (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (pending),
      .in_ready (),
      .in_data  ({data_read_data, pending_flags}),
      .out_valid(out_valid),
      .out_ready(out_pop),
      .out_data ({out_data, out_flags}),
      .count    (out_count)
  );
  /* verilator lint_on PINCONNECTEMPTY */

  // The frame store write
  logic [HANDLE_W-1:0] handle;
  logic [HANDLE_W-1:0] frame_handle;
  logic                writer_deliver;
  logic [         6:0] tail_bytes;

  assign tail_bytes = (queue_head.record.frame_len[5:0] == '0) ? 7'd64 :
      {1'b0, queue_head.record.frame_len[5:0]};
  assign write_valid = out_valid && queue_valid && !(out_flags.last && page_free_valid &&
      !page_free_ready);
  assign write_data = out_data;
  assign write_first = out_flags.first;
  assign write_last = out_flags.last;
  assign write_bytes = out_flags.last ? tail_bytes : 7'd64;
  assign out_pop = write_valid && write_ready;
  assign frame_handle = out_flags.first ? write_handle : handle;

  always_comb begin
    write_desc = '0;
    write_desc.is_tcp = 1'b1;
    write_desc.dir = queue_head.record.dir;
    write_desc.tcp.seq = queue_head.record.seq;
    write_desc.tcp.flags = queue_head.record.tcp_flags;
    write_desc.payload_offset = queue_head.record.payload_offset;
    write_desc.payload_len = queue_head.record.length;
    write_desc.frame_len = queue_head.record.frame_len;
    write_desc.timestamp = queue_head.record.timestamp;
  end

  always_ff @(posedge clk) begin
    if (out_pop && out_flags.first) begin
      handle <= write_handle;
    end
  end

  assign writer_deliver = out_pop && out_flags.last;
  assign writer_skip = out_flags.error;
  assign queue_pop = writer_deliver;

  // A frame that met a read error is announced as a skipped range, and its
  // pages are freed here since no lane will see it
  /* verilator lint_off PINCONNECTEMPTY */
  hd_fifo #(
      .WIDTH(HANDLE_W),
      .DEPTH(2)
  ) u_page_free (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (writer_deliver && writer_skip),
      .in_ready (),
      .in_data  (frame_handle),
      .out_valid(page_free_valid),
      .out_ready(page_free_ready),
      .out_data (page_free_handle),
      .count    ()
  );
  /* verilator lint_on PINCONNECTEMPTY */

  // ---------------------------------------------------------------------------
  // Deliveries, the writer first
  // ---------------------------------------------------------------------------

  logic walker_wants;
  hd_dlv_t walker_dlv;

  assign walker_wants = (walk == WALK_SKIP) || (walk == WALK_END && walked.deliver);
  assign skip_grant = walk == WALK_SKIP && !writer_deliver;
  assign end_grant = walk == WALK_END && walked.deliver && !writer_deliver;

  always_comb begin
    walker_dlv = '0;
    walker_dlv.cell_index = walked.cell_index;
    walker_dlv.dir = run.dir;
    walker_dlv.holding = walked.holding;
    if (walk == WALK_SKIP) begin
      walker_dlv.kind = DLV_SKIP;
      walker_dlv.seq = run.dir ? walked.point1 : walked.point0;
      walker_dlv.length = gap;
    end else begin
      walker_dlv.kind = DLV_END;
    end
  end

  always_comb begin
    dlv_valid = '0;
    dlv = walker_dlv;
    if (writer_deliver) begin
      dlv_valid[queue_head.engine] = 1'b1;
      dlv.kind = writer_skip ? DLV_SKIP : DLV_FRAME;
      dlv.cell_index = queue_head.cell_index;
      dlv.dir = queue_head.record.dir;
      dlv.handle = frame_handle;
      dlv.seq = queue_head.record.seq;
      dlv.length = SEQ_W'(queue_head.record.length) + SEQ_W'(queue_head.record.fin);
      dlv.skip = queue_head.skip;
      dlv.drop = 1'b0;
      dlv.holding = 1'b1;
    end else if (walker_wants) begin
      dlv_valid[walked.engine] = 1'b1;
    end
  end

  for (genvar slot = 0; slot < READ_SLOTS; slot++) begin : g_delivered
    assign delivered[slot] = writer_deliver && 32'(queue_head.slot) == slot;
  end

endmodule
