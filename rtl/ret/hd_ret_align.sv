// =============================================================================
// hd_ret_align.sv: frame bytes realigned to stream lines
// =============================================================================

// The frame is read from its first beat along its page chain. Beat 0 of a
// page returns the next page, and the next page's beats wait for it. The
// realigner walks a virtual beat list that starts with one zero beat, so a
// stream line that starts before the frame's first byte needs no signed
// shift, and each line is the two virtual beats under it shifted by r bytes.
module hd_ret_align
  import hd_pkg::*;
  import hd_ret_pkg::*;
#(
    parameter int BEAT_DEPTH = 8
) (
    input  logic                     clk,
    input  logic                     rst_n,
    // Job
    input  logic                     start_valid,
    output logic                     start_ready,
    input  logic [     HANDLE_W-1:0] start_handle,
    input  logic [        LEN_W-1:0] start_offset,
    input  logic [        SEQ_W-1:0] start_seq,
    input  logic [        LEN_W-1:0] start_length,
    // Frame reads
    output logic                     rd_req_valid,
    input  logic                     rd_req_ready,
    output logic [       PAGE_W-1:0] rd_req_page,
    output logic [       BEAT_W-1:0] rd_req_beat,
    input  logic                     rd_rsp_valid,
    input  logic [       DATA_W-1:0] rd_rsp_data,
    input  logic [       PAGE_W-1:0] rd_rsp_next_page,
    // Stream lines
    output logic                     line_valid,
    input  logic                     line_ready,
    output logic [       DATA_W-1:0] line_data,
    output logic [   LINE_BYTES-1:0] line_mask,
    output logic [LINE_NUMBER_W-1:0] line_number,
    output logic                     line_last
);

  localparam int BYTE_W = $clog2(BEAT_BYTES);
  localparam int BEATS_W = LEN_W - BYTE_W + 1;
  localparam int COUNT_W = $clog2(BEAT_DEPTH + 1);

  // ---------------------------------------------------------------------------
  // Job
  // ---------------------------------------------------------------------------

  logic                     busy;
  logic                     start;
  logic [      BEATS_W-1:0] real_beats;
  logic [      BEATS_W-1:0] virtual_start;
  logic [      BEATS_W-1:0] virtual_total;
  logic [       BYTE_W-1:0] shift;
  logic [       BYTE_W-1:0] first_byte;
  logic [       BYTE_W-1:0] last_byte;
  logic [LINE_NUMBER_W-1:0] first_line;
  logic [        LEN_W+1:0] shifted_start;
  logic [        SEQ_W-1:0] end_seq;
  logic [      BEATS_W-1:0] line_span;
  logic                     job_done;

  assign start_ready = rst_n && !busy;
  assign start = start_valid && start_ready;

  assign shifted_start = (LEN_W + 2)'(start_offset) + (LEN_W + 2)'(BEAT_BYTES) -
      (LEN_W + 2)'(start_seq[BYTE_W-1:0]);
  assign end_seq = start_seq + SEQ_W'(start_length) - 1'b1;
  assign line_span = BEATS_W'(end_seq[SEQ_W-1:BYTE_W] - start_seq[SEQ_W-1:BYTE_W]);

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      busy <= 1'b0;
    end else if (start) begin
      busy <= 1'b1;
    end else if (job_done) begin
      busy <= 1'b0;
    end
  end

  always_ff @(posedge clk) begin
    if (start) begin
      real_beats <= BEATS_W'((start_offset + start_length - 1'b1) >> BYTE_W) + 1'b1;
      virtual_start <= BEATS_W'(shifted_start >> BYTE_W);
      virtual_total <= BEATS_W'(shifted_start >> BYTE_W) + line_span + BEATS_W'(2);
      shift <= shifted_start[BYTE_W-1:0];
      first_byte <= start_seq[BYTE_W-1:0];
      last_byte <= end_seq[BYTE_W-1:0];
      first_line <= start_seq[SEQ_W-1:BYTE_W];
    end
  end

  // ---------------------------------------------------------------------------
  // Frame reads
  // ---------------------------------------------------------------------------

  logic [BEATS_W-1:0] issued;
  logic [ PAGE_W-1:0] issue_page;
  logic               issue_wait;
  logic               link_valid;
  logic [ PAGE_W-1:0] link_page;
  logic [COUNT_W-1:0] inflight;
  logic [COUNT_W-1:0] beat_count;
  logic               beat_credit;
  logic               issue;
  logic               tag_link;
  // The queues can't overflow, because reads wait for credit
  /* verilator lint_off UNUSEDSIGNAL */
  logic               tag_valid;
  logic               tag_room;
  logic [COUNT_W-1:0] tag_count;
  logic               beat_room;
  /* verilator lint_on UNUSEDSIGNAL */
  logic               beat_valid;
  logic               beat_pop;
  logic [ DATA_W-1:0] beat_data;

  assign beat_credit = (COUNT_W + 1)'(inflight) + (COUNT_W + 1)'(beat_count) <
      (COUNT_W + 1)'(BEAT_DEPTH);
  assign rd_req_valid = rst_n && busy && (issued < real_beats) && beat_credit &&
      (!issue_wait || link_valid);
  assign rd_req_page = issue_wait ? link_page : issue_page;
  assign rd_req_beat = BEAT_W'(issued);
  assign issue = rd_req_valid && rd_req_ready;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      issued     <= '0;
      issue_wait <= 1'b0;
      link_valid <= 1'b0;
      inflight   <= '0;
    end else begin
      if (start) begin
        issued     <= '0;
        issue_wait <= 1'b0;
      end else if (issue) begin
        issued     <= issued + 1'b1;
        issue_wait <= BEAT_W'(issued) == BEAT_W'(BEATS_PER_PAGE - 1);
      end
      if (start) begin
        link_valid <= 1'b0;
      end else if (issue && issue_wait) begin
        link_valid <= 1'b0;
      end else if (rd_rsp_valid && tag_link) begin
        link_valid <= 1'b1;
      end
      inflight <= inflight + COUNT_W'(issue) - COUNT_W'(rd_rsp_valid);
    end
  end

  always_ff @(posedge clk) begin
    if (start) begin
      issue_page <= PAGE_W'(start_handle);
    end else if (issue && issue_wait) begin
      issue_page <= link_page;
    end
    if (rd_rsp_valid && tag_link) begin
      link_page <= rd_rsp_next_page;
    end
  end

  hd_fifo #(
      .WIDTH(1),
      .DEPTH(BEAT_DEPTH)
  ) u_tags (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (issue),
      .in_ready (tag_room),
      .in_data  (BEAT_W'(issued) == '0),
      .out_valid(tag_valid),
      .out_ready(rd_rsp_valid),
      .out_data (tag_link),
      .count    (tag_count)
  );

  hd_fifo #(
      .WIDTH(DATA_W),
      .DEPTH(BEAT_DEPTH)
  ) u_beats (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (rd_rsp_valid),
      .in_ready (beat_room),
      .in_data  (rd_rsp_data),
      .out_valid(beat_valid),
      .out_ready(beat_pop),
      .out_data (beat_data),
      .count    (beat_count)
  );

  // ---------------------------------------------------------------------------
  // Realignment
  // ---------------------------------------------------------------------------

  logic [      BEATS_W-1:0] walked;
  logic                     walk_real;
  logic                     walk_ready;
  logic                     walk;
  logic                     walk_emit;
  logic [       DATA_W-1:0] walk_data;
  logic [       DATA_W-1:0] previous;
  logic [     2*DATA_W-1:0] pair;
  logic [      BEATS_W-1:0] emit_offset;
  logic [LINE_NUMBER_W-1:0] emit_line;
  logic                     emit_first;
  logic                     emit_last;
  logic                     out_open;

  assign walk_real = (walked != '0) && (walked <= real_beats);
  assign walk_data = walk_real ? beat_data : '0;
  assign walk_emit = walked > virtual_start;
  assign out_open = !line_valid || line_ready;
  assign walk_ready = busy && (walked < virtual_total) && (!walk_real || beat_valid) &&
      (!walk_emit || out_open);
  assign walk = walk_ready;
  assign beat_pop = walk && walk_real;
  assign job_done = busy && (walked == virtual_total) && out_open && !start;

  assign pair = {walk_data, previous};
  assign emit_offset = walked - virtual_start - 1'b1;
  assign emit_line = first_line + LINE_NUMBER_W'(emit_offset);
  assign emit_first = walked == virtual_start + 1'b1;
  assign emit_last = walked == virtual_total - 1'b1;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      walked <= '0;
    end else if (start) begin
      walked <= '0;
    end else if (walk) begin
      walked <= walked + 1'b1;
    end
  end

  always_ff @(posedge clk) begin
    if (walk) begin
      previous <= walk_data;
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      line_valid <= 1'b0;
    end else if (walk && walk_emit) begin
      line_valid <= 1'b1;
    end else if (line_ready) begin
      line_valid <= 1'b0;
    end
  end

  always_ff @(posedge clk) begin
    if (walk && walk_emit) begin
      line_data   <= DATA_W'(pair >> {shift, 3'b000});
      line_number <= emit_line;
      line_last   <= emit_last;
      for (int lane = 0; lane < LINE_BYTES; lane++) begin
        line_mask[lane] <= (!emit_first || BYTE_W'(lane) >= first_byte) &&
            (!emit_last || BYTE_W'(lane) <= last_byte);
      end
    end
  end

endmodule
