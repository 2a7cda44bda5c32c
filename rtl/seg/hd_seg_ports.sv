// =============================================================================
// hd_seg_ports.sv: segment store shared port arbitration
// =============================================================================

// Every request is held until accepted, so each port's choice is kept while
// its peer stalls.
module hd_seg_ports
  import hd_pkg::*;
(
    input  logic                       clk,
    input  logic                       rst_n,
    // Memory
    input  logic                       read_mem_valid,
    output logic                       read_mem_ready,
    input  hd_mem_req_t                read_mem_req,
    input  logic                       copy_mem_valid,
    output logic                       copy_mem_ready,
    input  hd_mem_req_t                copy_mem_req,
    output logic                       mem_valid,
    input  logic                       mem_ready,
    output hd_mem_req_t                mem_req,
    output logic                       mem_rsp_ready,
    // Page free
    input  logic                       copy_free_valid,
    output logic                       copy_free_ready,
    input  logic        [HANDLE_W-1:0] copy_free_handle,
    input  logic                       read_free_valid,
    output logic                       read_free_ready,
    input  logic        [HANDLE_W-1:0] read_free_handle,
    input  logic                       compare_free_valid,
    output logic                       compare_free_ready,
    input  logic        [HANDLE_W-1:0] compare_free_handle,
    output logic                       free_valid,
    input  logic                       free_ready,
    output logic        [HANDLE_W-1:0] free_handle,
    // Frame reads
    input  logic                       copy_read_valid,
    output logic                       copy_read_ready,
    input  logic        [  PAGE_W-1:0] copy_read_page,
    input  logic        [  BEAT_W-1:0] copy_read_beat,
    input  logic                       compare_read_valid,
    output logic                       compare_read_ready,
    input  logic        [  PAGE_W-1:0] compare_read_page,
    input  logic        [  BEAT_W-1:0] compare_read_beat,
    output logic                       frame_valid,
    input  logic                       frame_ready,
    output logic        [  PAGE_W-1:0] frame_page,
    output logic        [  BEAT_W-1:0] frame_beat,
    input  logic                       frame_rsp_valid,
    output logic                       copy_rsp_valid,
    output logic                       compare_rsp_valid
);

  // ---------------------------------------------------------------------------
  // Memory
  // ---------------------------------------------------------------------------

  // Copy writes and read-back reads take turns, and a stalled request keeps
  // the port
  logic mem_locked;
  logic mem_held_read;
  logic mem_last_read;
  logic mem_read_now;

  assign mem_read_now = mem_locked ? mem_held_read :
      (read_mem_valid && (!copy_mem_valid || !mem_last_read));

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      mem_locked    <= 1'b0;
      mem_held_read <= 1'b0;
      mem_last_read <= 1'b0;
    end else begin
      mem_locked    <= mem_valid && !mem_ready;
      mem_held_read <= mem_read_now;
      if (mem_valid && mem_ready) begin
        mem_last_read <= mem_read_now;
      end
    end
  end

  assign mem_valid = mem_read_now ? read_mem_valid : copy_mem_valid;
  assign mem_req = mem_read_now ? read_mem_req : copy_mem_req;
  assign read_mem_ready = mem_read_now && mem_ready;
  assign copy_mem_ready = !mem_read_now && mem_ready;
  assign mem_rsp_ready = 1'b1;

  // ---------------------------------------------------------------------------
  // Page free
  // ---------------------------------------------------------------------------

  // The copy's frees first, then the writer's, then the comparison's
  logic [2:0] free_request;
  logic [2:0] free_grant;
  logic [2:0] free_held;
  logic       free_locked;

  assign free_request = {compare_free_valid, read_free_valid, copy_free_valid};

  always_comb begin
    if (free_locked) begin
      free_grant = free_held;
    end else if (copy_free_valid) begin
      free_grant = 3'b001;
    end else if (read_free_valid) begin
      free_grant = 3'b010;
    end else begin
      free_grant = {compare_free_valid, 2'b00};
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      free_locked <= 1'b0;
      free_held   <= '0;
    end else begin
      free_locked <= free_valid && !free_ready;
      free_held   <= free_grant;
    end
  end

  assign free_valid = (free_grant & free_request) != '0;
  assign free_handle = free_grant[0] ? copy_free_handle :
      (free_grant[1] ? read_free_handle : compare_free_handle);
  assign copy_free_ready = free_grant[0] && free_ready;
  assign read_free_ready = free_grant[1] && free_ready;
  assign compare_free_ready = free_grant[2] && free_ready;

  // ---------------------------------------------------------------------------
  // Frame reads
  // ---------------------------------------------------------------------------

  // The copy and the comparison take turns, a stalled request keeps the
  // port, and responses return in order to their source
  logic read_locked;
  logic read_held_compare;
  logic read_last_compare;
  logic read_compare_now;
  logic read_rsp_compare;

  assign read_compare_now = read_locked ? read_held_compare :
      (compare_read_valid && (!copy_read_valid || !read_last_compare));

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      read_locked       <= 1'b0;
      read_held_compare <= 1'b0;
      read_last_compare <= 1'b0;
    end else begin
      read_locked       <= frame_valid && !frame_ready;
      read_held_compare <= read_compare_now;
      if (frame_valid && frame_ready) begin
        read_last_compare <= read_compare_now;
      end
    end
  end

  assign frame_valid = read_compare_now ? compare_read_valid : copy_read_valid;
  assign frame_page = read_compare_now ? compare_read_page : copy_read_page;
  assign frame_beat = read_compare_now ? compare_read_beat : copy_read_beat;
  assign compare_read_ready = read_compare_now && frame_ready;
  assign copy_read_ready = !read_compare_now && frame_ready;

  // The copy keeps at most six reads in flight and the comparison one
  /* verilator lint_off PINCONNECTEMPTY */
  hd_fifo #(
      .WIDTH(1),
      .DEPTH(8)
  ) u_read_tags (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (frame_valid && frame_ready),
      .in_ready (),
      .in_data  (read_compare_now),
      .out_valid(),
      .out_ready(frame_rsp_valid),
      .out_data (read_rsp_compare),
      .count    ()
  );
  /* verilator lint_on PINCONNECTEMPTY */

  assign copy_rsp_valid = frame_rsp_valid && !read_rsp_compare;
  assign compare_rsp_valid = frame_rsp_valid && read_rsp_compare;

endmodule
