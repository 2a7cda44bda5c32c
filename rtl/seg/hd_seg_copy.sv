// =============================================================================
// hd_seg_copy.sv: copy of held frames from the frame store to HBM
// =============================================================================

// The read side walks the frame's pages and reads only the beats its length
// uses. The next page comes with the response to beat 0 of a page, so a page
// change waits for it. The write side turns each beat into one line write,
// takes a new chunk every fourth beat and links it behind the last one. The
// frame's pages are freed once its last beat has been read.
module hd_seg_copy
  import hd_pkg::*;
  import hd_seg_pkg::*;
(
    input  logic                              clk,
    input  logic                              rst_n,
    input  logic        [HBM_LINE_ADDR_W-1:0] segment_line,
    // Jobs
    input  logic                              job_valid,
    output logic                              job_ready,
    input  seg_copy_t                         job,
    // Frame store
    output logic                              read_valid,
    input  logic                              read_ready,
    output logic        [         PAGE_W-1:0] read_page,
    output logic        [         BEAT_W-1:0] read_beat,
    input  logic                              read_rsp_valid,
    input  logic        [         DATA_W-1:0] read_rsp_data,
    input  logic        [         PAGE_W-1:0] read_rsp_next_page,
    output logic                              free_valid,
    input  logic                              free_ready,
    output logic        [       HANDLE_W-1:0] free_handle,
    // Chunks
    input  logic                              alloc_valid,
    input  logic        [        CHUNK_W-1:0] alloc_chunk,
    output logic                              alloc_take,
    output logic                              link_write,
    output logic        [        CHUNK_W-1:0] link_chunk,
    output logic        [        CHUNK_W-1:0] link_next,
    // Memory writes
    output logic                              mem_valid,
    input  logic                              mem_ready,
    output hd_mem_req_t                       mem_req,
    output logic                              frame_copied
);

  localparam int BEATS_W = LEN_W - $clog2(BEAT_BYTES) + 1;
  localparam int BUFFER_DEPTH = 6;
  localparam int COUNT_W = $clog2(BUFFER_DEPTH + 1);
  localparam int LINE_SEL_W = $clog2(CHUNK_LINES);

  function automatic logic [BEATS_W-1:0] beats_of(logic [LEN_W-1:0] frame_len);
    return BEATS_W'((frame_len + LEN_W'(BEAT_BYTES - 1)) >> $clog2(BEAT_BYTES));
  endfunction

  // ---------------------------------------------------------------------------
  // Read side
  // ---------------------------------------------------------------------------

  typedef struct packed {
    logic                link;
    logic                last;
    logic [HANDLE_W-1:0] handle;
  } beat_tag_t;

  logic                     read_active;
  logic      [  PAGE_W-1:0] cursor_page;
  logic      [  BEAT_W-1:0] cursor_beat;
  logic      [ BEATS_W-1:0] cursor_left;
  logic      [HANDLE_W-1:0] cursor_handle;
  logic                     page_known;
  logic                     link_valid;
  logic      [  PAGE_W-1:0] link_page;
  logic                     link_now;
  logic      [  PAGE_W-1:0] source_page;
  logic                     request_held;
  logic                     request_fire;
  logic                     load;
  logic                     start;
  logic      [ COUNT_W-1:0] inflight;
  logic      [ COUNT_W-1:0] buffer_count;
  logic                     credit;
  beat_tag_t                request_tag;
  beat_tag_t                tag_out;
  // Read by the checker
  /* verilator lint_off UNUSEDSIGNAL */
  logic                     tag_valid;
  /* verilator lint_on UNUSEDSIGNAL */
  logic                     writes_room;
  logic                     free_room;

  assign link_now = read_rsp_valid && tag_out.link;
  assign source_page = page_known ? cursor_page : (link_valid ? link_page : read_rsp_next_page);
  assign credit = (COUNT_W + 1)'(inflight) + (COUNT_W + 1)'(buffer_count) <
      (COUNT_W + 1)'(BUFFER_DEPTH);

  // A job starts when the write side and the free queue can take it
  assign start = !read_active && job_valid && writes_room && free_room;
  assign job_ready = start;

  assign read_valid = request_held;
  assign request_fire = read_valid && read_ready;
  assign load = read_active && (!request_held || request_fire) && credit &&
      (page_known || link_valid || link_now);

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      read_active  <= 1'b0;
      request_held <= 1'b0;
      link_valid   <= 1'b0;
      inflight     <= '0;
    end else begin
      if (start) begin
        read_active <= 1'b1;
      end else if (load && cursor_left == BEATS_W'(1)) begin
        read_active <= 1'b0;
      end
      if (load) begin
        request_held <= 1'b1;
      end else if (request_fire) begin
        request_held <= 1'b0;
      end
      if (load && !page_known) begin
        link_valid <= 1'b0;
      end else if (link_now) begin
        link_valid <= 1'b1;
      end
      inflight <= inflight + COUNT_W'(load) - COUNT_W'(read_rsp_valid);
    end
  end

  always_ff @(posedge clk) begin
    if (start) begin
      cursor_page   <= job.handle[PAGE_W-1:0];
      cursor_beat   <= '0;
      cursor_left   <= beats_of(job.frame_len);
      cursor_handle <= job.handle;
      page_known    <= 1'b1;
    end else if (load) begin
      cursor_page <= source_page;
      cursor_beat <= cursor_beat + 1'b1;
      cursor_left <= cursor_left - 1'b1;
      page_known  <= cursor_beat != BEAT_W'(BEATS_PER_PAGE - 1);
    end
    if (load) begin
      read_page <= source_page;
      read_beat <= cursor_beat;
      request_tag <= '{
          link: cursor_beat == '0 && cursor_left > BEATS_W'(BEATS_PER_PAGE),
          last: cursor_left == BEATS_W'(1),
          handle: cursor_handle
      };
    end
    if (link_now) begin
      link_page <= read_rsp_next_page;
    end
  end

  // Tags of the reads in flight, in order
  /* verilator lint_off PINCONNECTEMPTY */
  hd_fifo #(
      .WIDTH($bits(beat_tag_t)),
      .DEPTH(BUFFER_DEPTH)
  ) u_tags (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (request_fire),
      .in_ready (),
      .in_data  (request_tag),
      .out_valid(tag_valid),
      .out_ready(read_rsp_valid),
      .out_data (tag_out),
      .count    ()
  );
  /* verilator lint_on PINCONNECTEMPTY */

  // ---------------------------------------------------------------------------
  // Beats and page free
  // ---------------------------------------------------------------------------

  logic              beat_valid;
  logic              beat_pop;
  logic [DATA_W-1:0] beat_data;

  /* verilator lint_off PINCONNECTEMPTY */
  hd_fifo #(
      .WIDTH(DATA_W),
      .DEPTH(BUFFER_DEPTH)
  ) u_beats (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (read_rsp_valid),
      .in_ready (),
      .in_data  (read_rsp_data),
      .out_valid(beat_valid),
      .out_ready(beat_pop),
      .out_data (beat_data),
      .count    (buffer_count)
  );
  /* verilator lint_on PINCONNECTEMPTY */

  logic [2:0] free_count;

  /* verilator lint_off PINCONNECTEMPTY */
  hd_fifo #(
      .WIDTH(HANDLE_W),
      .DEPTH(4)
  ) u_free (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (read_rsp_valid && tag_out.last),
      .in_ready (),
      .in_data  (tag_out.handle),
      .out_valid(free_valid),
      .out_ready(free_ready),
      .out_data (free_handle),
      .count    (free_count)
  );
  /* verilator lint_on PINCONNECTEMPTY */

  // At most two frames are between start and free, so two entries suffice
  assign free_room = free_count < 3'd2;

  // ---------------------------------------------------------------------------
  // Write side
  // ---------------------------------------------------------------------------

  logic            frame_valid;
  logic            frame_pop;
  // The write side needs no handle
  /* verilator lint_off UNUSEDSIGNAL */
  seg_copy_t       frame;
  /* verilator lint_on UNUSEDSIGNAL */
  logic      [2:0] frames_queued;

  /* verilator lint_off PINCONNECTEMPTY */
  hd_fifo #(
      .WIDTH($bits(seg_copy_t)),
      .DEPTH(4)
  ) u_frames (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (start),
      .in_ready (),
      .in_data  (job),
      .out_valid(frame_valid),
      .out_ready(frame_pop),
      .out_data (frame),
      .count    (frames_queued)
  );
  /* verilator lint_on PINCONNECTEMPTY */

  assign writes_room = frames_queued < 3'd3;

  logic                  write_open;
  logic [   CHUNK_W-1:0] write_chunk;
  logic [LINE_SEL_W-1:0] write_line;
  logic [   BEATS_W-1:0] write_left;
  logic                  need_chunk;
  logic                  write_load;
  logic                  write_last;
  logic [   CHUNK_W-1:0] line_chunk;
  logic [           6:0] tail_bytes;
  logic [LINE_BYTES-1:0] tail_strobe;
  logic [   BEATS_W-1:0] left_now;
  logic                  mem_last;

  // A frame's first beat uses its first chunk, every fourth after it a new one
  assign need_chunk = write_open && write_line == '0;
  assign left_now = write_open ? write_left : beats_of(frame.frame_len);
  assign write_last = left_now == BEATS_W'(1);
  assign write_load = beat_valid && frame_valid && (!mem_valid || mem_ready) &&
      (!need_chunk || alloc_valid);
  assign beat_pop = write_load;
  assign frame_pop = write_load && write_last;
  assign alloc_take = write_load && need_chunk;
  assign line_chunk = need_chunk ? alloc_chunk : (write_open ? write_chunk : frame.first);

  assign link_write = alloc_take;
  assign link_chunk = write_chunk;
  assign link_next = alloc_chunk;

  assign tail_bytes = (frame.frame_len[5:0] == '0) ? 7'd64 : {1'b0, frame.frame_len[5:0]};
  assign tail_strobe = LINE_BYTES'((65'(1) << tail_bytes) - 65'(1));

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      write_open <= 1'b0;
      mem_valid  <= 1'b0;
    end else begin
      if (write_load) begin
        write_open <= !write_last;
      end
      if (write_load) begin
        mem_valid <= 1'b1;
      end else if (mem_ready) begin
        mem_valid <= 1'b0;
      end
    end
  end

  // A read-back may read the frame once its last write is in the queue
  assign frame_copied = mem_valid && mem_ready && mem_last;

  always_ff @(posedge clk) begin
    if (write_load) begin
      mem_last <= write_last;
      write_chunk <= line_chunk;
      write_line <= write_open ? write_line + 1'b1 : LINE_SEL_W'(1);
      write_left <= left_now - 1'b1;
      mem_req <= '{
          write: 1'b1,
          line: segment_line + HBM_LINE_ADDR_W'({line_chunk, (write_open ? write_line : '0)}),
          lines_minus_one: 2'd0,
          tag: '0,
          group_last: 1'b1,
          strobe: write_last ? tail_strobe : '1,
          data: beat_data
      };
    end
  end

endmodule
