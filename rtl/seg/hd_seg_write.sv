// =============================================================================
// hd_seg_write.sv: read-back ring and frame store writer
// =============================================================================

// Read data lands in a ring of 32 chunks under the ring position as tag,
// and the writer drains the ring in order into the frame store, one frame
// at a time. A chunk is freed when its data has arrived, never earlier, so
// a later copy can't take it while its read is in flight. A compared
// frame's chunks stay held, and the frame goes to the comparison instead of
// the lane. Every other frame goes on to hd_seg_pair.
module hd_seg_write
  import hd_pkg::*;
  import hd_seg_pkg::*;
(
    input  logic                             clk,
    input  logic                             rst_n,
    input  logic           [     TIME_W-1:0] time_ns,
    // Reads issued by the walker
    output logic                             ring_room,
    output logic           [READ_RING_W-1:0] ring_tail,
    input  logic                             issue,
    input  seg_ring_meta_t                   issue_meta,
    input  logic                             frame_queued,
    input  seg_queued_t                      queue_entry,
    // Memory read data; only read responses come here
    input  logic                             rsp_valid,
    /* verilator lint_off UNUSEDSIGNAL */
    input  hd_mem_rsp_t                      rsp,
    /* verilator lint_on UNUSEDSIGNAL */
    output logic                             ring_free_valid,
    output logic           [    CHUNK_W-1:0] ring_free_chunk,
    input  logic                             ring_free_pop,
    // Frame store
    output logic                             write_valid,
    input  logic                             write_ready,
    output logic           [     DATA_W-1:0] write_data,
    output logic                             write_first,
    output logic                             write_last,
    output logic           [            6:0] write_bytes,
    output hd_desc_t                         write_desc,
    input  logic           [   HANDLE_W-1:0] write_handle,
    output logic                             page_free_valid,
    input  logic                             page_free_ready,
    output logic           [   HANDLE_W-1:0] page_free_handle,
    // Frames written
    output logic                             pair_valid,
    input  logic                             pair_room,
    output seg_pair_t                        pair_entry,
    output logic                             compared_written,
    output logic                             compared_skip,
    output logic           [READ_SLOT_W-1:0] compared_slot,
    // Comparisons
    output logic                             compare_valid,
    input  logic                             compare_ready,
    output seg_cmp_t                         compare_job,
    output logic                             read_error
);

  localparam int RING = READ_RING;
  localparam int RING_W = READ_RING_W;
  localparam int LINE_SEL_W = $clog2(CHUNK_LINES);
  localparam int FRAME_QUEUE = RING;

  // ---------------------------------------------------------------------------
  // Ring
  // ---------------------------------------------------------------------------

  logic           [       RING-1:0]                  ring_busy;
  logic           [     RING_W-1:0]                  ring_head;
  seg_ring_meta_t [       RING-1:0]                  ring_meta;
  logic           [       RING-1:0][CHUNK_LINES-1:0] arrived;
  logic           [       RING-1:0]                  ring_error;
  logic           [     RING_W-1:0]                  rsp_entry;
  logic           [CHUNK_LINES-1:0]                  arrived_after;
  logic                                              entry_complete;

  assign ring_room = !ring_busy[ring_tail];

  assign rsp_entry = rsp.tag[RING_W-1:0];
  always_comb begin
    arrived_after = arrived[rsp_entry];
    arrived_after[rsp.index] = 1'b1;
  end
  assign entry_complete = rsp_valid && (32'(ring_meta[rsp_entry].lines) == 32'($countones(
      arrived_after
  )));

  logic ring_pop;
  logic [LINE_SEL_W-1:0] ring_line;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      ring_tail <= '0;
      ring_busy <= '0;
    end else begin
      if (issue) begin
        ring_tail <= ring_tail + 1'b1;
        ring_busy[ring_tail] <= 1'b1;
      end
      if (ring_pop) begin
        ring_busy[ring_head] <= 1'b0;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (issue) begin
      ring_meta[ring_tail] <= issue_meta;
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
      .in_valid (entry_complete && !ring_meta[rsp_entry].keep),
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

  logic        queue_valid;
  logic        queue_pop;
  seg_queued_t queue_head;

  /* verilator lint_off PINCONNECTEMPTY */
  hd_fifo_ram #(
      .WIDTH($bits(seg_queued_t)),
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
  logic [         6:0] tail_bytes;

  assign tail_bytes = (queue_head.record.frame_len[5:0] == '0) ? 7'd64 :
      {1'b0, queue_head.record.frame_len[5:0]};
  assign write_valid = out_valid && queue_valid && !(out_flags.last && page_free_valid &&
      !page_free_ready) && !(out_flags.last && !queue_head.compare && !pair_room);
  assign write_data = out_data;
  assign write_first = out_flags.first;
  assign write_last = out_flags.last;
  assign write_bytes = out_flags.last ? tail_bytes : 7'd64;
  assign out_pop = write_valid && write_ready;
  assign frame_handle = out_flags.first ? write_handle : handle;

  // The arrival time is rebuilt from the present time, so a frame held
  // longer than 2^40 ns comes back with a time a multiple of that too late
  logic [TIME_W-1:0] arrival_time;

  always_comb begin
    arrival_time = {time_ns[TIME_W-1:ARRIVAL_W], queue_head.record.arrival};
    if (queue_head.record.arrival > time_ns[ARRIVAL_W-1:0]) begin
      arrival_time = arrival_time - (TIME_W'(1) << ARRIVAL_W);
    end
  end

  always_comb begin
    write_desc = '0;
    write_desc.is_tcp = 1'b1;
    write_desc.dir = queue_head.dir;
    write_desc.tcp.seq = queue_head.seq;
    write_desc.tcp.flags = queue_head.record.tcp_flags;
    write_desc.payload_offset = queue_head.record.payload_offset;
    write_desc.payload_len = queue_head.record.length;
    write_desc.frame_len = queue_head.record.frame_len;
    write_desc.timestamp = arrival_time;
  end

  always_ff @(posedge clk) begin
    if (out_pop && out_flags.first) begin
      handle <= write_handle;
    end
  end

  logic frame_written;
  logic frame_skip;

  assign frame_written = out_pop && out_flags.last;
  assign frame_skip = out_flags.error;
  assign queue_pop = frame_written;

  assign compared_written = frame_written && queue_head.compare;
  assign compared_skip = frame_skip;
  assign compared_slot = queue_head.slot;

  // A compared frame that came back whole goes to the comparison, which
  // frees its pages; one frame a slot, so the queue never fills
  seg_cmp_t compare_entry;
  assign compare_entry = '{
          keep: 1'b0,
          slot: queue_head.slot,
          segment_handle: queue_head.segment_handle,
          segment_offset: queue_head.segment_offset,
          segment_seq: queue_head.segment_seq,
          segment_end: queue_head.segment_end,
          held_handle: frame_handle,
          held_offset: queue_head.record.payload_offset,
          held_seq: queue_head.seq,
          held_length: queue_head.record.length
      };

  /* verilator lint_off PINCONNECTEMPTY */
  hd_fifo #(
      .WIDTH($bits(seg_cmp_t)),
      .DEPTH(READBACKS)
  ) u_compares (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (frame_written && !frame_skip && queue_head.compare),
      .in_ready (),
      .in_data  (compare_entry),
      .out_valid(compare_valid),
      .out_ready(compare_ready),
      .out_data (compare_job),
      .count    ()
  );
  /* verilator lint_on PINCONNECTEMPTY */

  // A frame that met a read error is announced as a skipped range, and its
  // pages are freed here since no lane will see it
  /* verilator lint_off PINCONNECTEMPTY */
  hd_fifo #(
      .WIDTH(HANDLE_W),
      .DEPTH(2)
  ) u_page_free (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (frame_written && frame_skip),
      .in_ready (),
      .in_data  (frame_handle),
      .out_valid(page_free_valid),
      .out_ready(page_free_ready),
      .out_data (page_free_handle),
      .count    ()
  );
  /* verilator lint_on PINCONNECTEMPTY */

  // ---------------------------------------------------------------------------
  // Frames for the lane
  // ---------------------------------------------------------------------------

  assign pair_valid = frame_written && !queue_head.compare;
  assign pair_entry = '{
          slot: queue_head.slot,
          engine: queue_head.engine,
          cell_index: queue_head.cell_index,
          dir: queue_head.dir,
          handle: frame_handle,
          seq: queue_head.seq,
          length: queue_head.record.length,
          fin: queue_head.record.fin,
          payload_offset: queue_head.record.payload_offset,
          rank: queue_head.record.rank,
          error: frame_skip,
          first: queue_head.first,
          last: queue_head.last,
          point: queue_head.point
      };

endmodule
