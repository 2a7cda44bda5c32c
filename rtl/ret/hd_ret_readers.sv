// =============================================================================
// hd_ret_readers.sv: retained store read side
// =============================================================================

module hd_ret_readers
  import hd_pkg::*;
  import hd_ret_pkg::*;
#(
    parameter int PORT_W = 3
) (
    input  logic                                            clk,
    input  logic                                            rst_n,
    input  logic          [HBM_LINE_ADDR_W-1:0]             data_base_line,
    input  logic          [HBM_LINE_ADDR_W-1:0]             table_base_line,
    input  logic          [         TIME_W-1:0]             time_ns,
    // Jobs
    input  logic                                            job_valid,
    output logic                                            job_ready,
    input  ret_read_job_t                                   job,
    // Memory, one request port per reader
    output logic          [        READERS-1:0]             mem_request,
    input  logic          [        READERS-1:0]             mem_grant,
    output hd_mem_req_t   [        READERS-1:0]             mem_reqs,
    input  logic                                            mem_rsp_valid,
    input  hd_mem_rsp_t                                     mem_rsp,
    // Frame reads, one request port per reader; responses name their port
    output logic          [        READERS-1:0]             frame_request,
    input  logic          [        READERS-1:0]             frame_grant,
    output logic          [        READERS-1:0][PAGE_W-1:0] frame_pages,
    output logic          [        READERS-1:0][BEAT_W-1:0] frame_beats,
    input  logic                                            frame_rsp_valid,
    input  logic          [         PORT_W-1:0]             frame_owner,
    input  logic          [         DATA_W-1:0]             frame_rsp_data,
    input  logic          [         PAGE_W-1:0]             frame_rsp_next_page,
    // Results, frees and release records, one of each a cycle
    output logic                                            read_rsp_valid,
    output ret_response_t                                   read_rsp,
    output logic                                            free_valid,
    input  logic                                            free_ready,
    output logic                                            free_retainer,
    output logic          [     RET_PAGE_W-1:0]             free_index,
    output logic                                            event_valid,
    input  logic                                            event_ready,
    output hd_event_t                                       event_rec,
    output logic                                            idle
);

  localparam int READER_SLOT_W = $clog2(READER_RING);

  // Readers, each running one job at a time, so comparisons and frees of
  // different flows overlap their HBM reads
  logic          [ READERS-1:0]                 reader_ready;
  logic          [ READERS-1:0]                 reader_rsp_valid;
  logic          [ READERS-1:0]                 reader_rsp_ready;
  ret_response_t [ READERS-1:0]                 reader_rsp;
  logic          [ READERS-1:0]                 reader_free_valid;
  logic          [ READERS-1:0]                 reader_free_ready;
  logic          [ READERS-1:0]                 reader_free_retainer;
  logic          [ READERS-1:0][RET_PAGE_W-1:0] reader_free_index;
  logic          [ READERS-1:0]                 reader_event_valid;
  logic          [ READERS-1:0]                 reader_event_ready;
  hd_event_t     [ READERS-1:0]                 reader_event;
  logic          [READER_W-1:0]                 reader_pick;
  logic                                         reader_found;

  hd_prio_enc #(
      .N(READERS)
  ) u_dispatch (
      .request(reader_ready),
      .index  (reader_pick),
      .found  (reader_found)
  );

  assign job_ready = reader_found;
  assign idle = &reader_ready;

  for (genvar reader = 0; reader < READERS; reader++) begin : g_reader
    logic                     align_valid;
    logic                     align_ready;
    logic [     HANDLE_W-1:0] align_handle;
    logic [        LEN_W-1:0] align_offset;
    logic [        SEQ_W-1:0] align_seq;
    logic [        LEN_W-1:0] align_length;
    logic                     line_valid;
    logic                     line_ready;
    logic [       DATA_W-1:0] line_data;
    logic [   LINE_BYTES-1:0] line_mask;
    logic [LINE_NUMBER_W-1:0] line_number;
    logic                     line_last;
    logic                     reader_mem_valid;

    assign reader_mem_valid = mem_rsp_valid && !mem_rsp.write &&
        (mem_rsp.tag[READER_SLOT_W+:READER_W] == READER_W'(reader));

    hd_ret_align u_align (
        .clk             (clk),
        .rst_n           (rst_n),
        .start_valid     (align_valid),
        .start_ready     (align_ready),
        .start_handle    (align_handle),
        .start_offset    (align_offset),
        .start_seq       (align_seq),
        .start_length    (align_length),
        .rd_req_valid    (frame_request[reader]),
        .rd_req_ready    (frame_grant[reader]),
        .rd_req_page     (frame_pages[reader]),
        .rd_req_beat     (frame_beats[reader]),
        .rd_rsp_valid    (frame_rsp_valid && frame_owner == PORT_W'(reader + 1)),
        .rd_rsp_data     (frame_rsp_data),
        .rd_rsp_next_page(frame_rsp_next_page),
        .line_valid      (line_valid),
        .line_ready      (line_ready),
        .line_data       (line_data),
        .line_mask       (line_mask),
        .line_number     (line_number),
        .line_last       (line_last)
    );

    hd_ret_read #(
        .RING   (READER_RING),
        .INDEX_W(READER_W),
        .INDEX  (reader)
    ) u_read (
        .clk            (clk),
        .rst_n          (rst_n),
        .data_base_line (data_base_line),
        .table_base_line(table_base_line),
        .time_ns        (time_ns),
        .job_valid      (job_valid && reader_found && reader_pick == READER_W'(reader)),
        .job_ready      (reader_ready[reader]),
        .job            (job),
        .mem_valid      (mem_request[reader]),
        .mem_ready      (mem_grant[reader]),
        .mem_req        (mem_reqs[reader]),
        .mem_rsp_valid  (reader_mem_valid),
        .mem_rsp        (mem_rsp),
        .align_valid    (align_valid),
        .align_ready    (align_ready),
        .align_handle   (align_handle),
        .align_offset   (align_offset),
        .align_seq      (align_seq),
        .align_length   (align_length),
        .line_valid     (line_valid),
        .line_ready     (line_ready),
        .line_data      (line_data),
        .line_mask      (line_mask),
        .line_number    (line_number),
        .line_last      (line_last),
        .free_valid     (reader_free_valid[reader]),
        .free_ready     (reader_free_ready[reader]),
        .free_retainer  (reader_free_retainer[reader]),
        .free_index     (reader_free_index[reader]),
        .rsp_valid      (reader_rsp_valid[reader]),
        .rsp_ready      (reader_rsp_ready[reader]),
        .rsp            (reader_rsp[reader]),
        .event_valid    (reader_event_valid[reader]),
        .event_ready    (reader_event_ready[reader]),
        .event_rec      (reader_event[reader])
    );
  end

  // Reader responses, frees and events, one of each a cycle
  logic [READER_W-1:0] rsp_index;
  logic [READER_W-1:0] free_pick;
  logic [READER_W-1:0] event_pick;

  hd_ret_pick #(
      .N(READERS)
  ) u_rsp_pick (
      .clk    (clk),
      .rst_n  (rst_n),
      .request(reader_rsp_valid),
      .ready  (1'b1),
      .valid  (read_rsp_valid),
      .index  (rsp_index),
      .grant  (reader_rsp_ready)
  );

  assign read_rsp = reader_rsp[rsp_index];

  hd_ret_pick #(
      .N(READERS)
  ) u_free_pick (
      .clk    (clk),
      .rst_n  (rst_n),
      .request(reader_free_valid),
      .ready  (free_ready),
      .valid  (free_valid),
      .index  (free_pick),
      .grant  (reader_free_ready)
  );

  assign free_retainer = reader_free_retainer[free_pick];
  assign free_index = reader_free_index[free_pick];

  hd_ret_pick #(
      .N(READERS)
  ) u_event_pick (
      .clk    (clk),
      .rst_n  (rst_n),
      .request(reader_event_valid),
      .ready  (event_ready),
      .valid  (event_valid),
      .index  (event_pick),
      .grant  (reader_event_ready)
  );

  assign event_rec = reader_event[event_pick];

endmodule
