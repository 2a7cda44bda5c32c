// =============================================================================
// hd_ret.sv: routed retained-store netlist behind the RTL ports
// =============================================================================

// The retained store is laid out at the block's sizes. Its netlist, renamed
// hd_ret_routed for these runs, takes the RTL's place through this shell,
// which holds the request ports of engines that a test leaves out idle and
// stops a build at any other size. The macro tells the testbench to leave
// out its probes into the store's RTL.
`define HD_ROUTED_RET

module hd_ret
  import hd_pkg::*;
  import hd_ret_pkg::*;
#(
    parameter int ENGINE_COUNT = ENGINES,
    parameter int PAGE_BITS    = RET_PAGE_BITS,
    parameter int POOL         = 16,
    parameter int WRITE_JOBS   = 4,
    parameter int READ_JOBS    = 32
) (
    input  logic                                    clk,
    input  logic                                    rst_n,
    input  logic                                    clear,
           hd_ret_req_if.store                      req          [ENGINE_COUNT],
           hd_ret_age_if.store                      age,
           hd_frame_rd_if.client                    frame_rd,
           hd_mem_if.client                         mem,
           hd_event_if.src                          events,
    input  logic                 [  HBM_ADDR_W-1:0] retain_base,
    input  logic                 [    RET_PAGE_W:0] retain_pages,
    input  logic                 [RET_WINDOW_W-1:0] retain_window,
    input  logic                 [      TIME_W-1:0] time_ns,
    output logic                                    ready,
    output hd_ret_stat_t                            stats
);

  localparam int ROUTED_ENGINES = ENGINES;
  localparam int ROUTED_PAGE_BITS = RET_PAGE_BITS;
  localparam int ROUTED_POOL = 16;
  localparam int ROUTED_WRITE_JOBS = 4;
  localparam int ROUTED_READ_JOBS = 32;

  if (ENGINE_COUNT > ROUTED_ENGINES || PAGE_BITS != ROUTED_PAGE_BITS || POOL != ROUTED_POOL ||
      WRITE_JOBS != ROUTED_WRITE_JOBS || READ_JOBS != ROUTED_READ_JOBS) begin : g_size
    $fatal(1, "the routed hd_ret has %0d engines and %0d page bits", ROUTED_ENGINES,
           ROUTED_PAGE_BITS);
  end

  // Engine requests
  logic        [ROUTED_ENGINES-1:0] req_valid;
  hd_ret_req_t [ROUTED_ENGINES-1:0] req_data;
  logic        [ROUTED_ENGINES-1:0] req_ready;
  logic        [ROUTED_ENGINES-1:0] rsp_valid;
  hd_ret_rsp_t [ROUTED_ENGINES-1:0] rsp_data;

  for (genvar engine = 0; engine < ROUTED_ENGINES; engine++) begin : g_engine
    if (engine < ENGINE_COUNT) begin : g_used
      assign req_valid[engine] = req[engine].req_valid;
      assign req_data[engine] = req[engine].req;
      assign req[engine].req_ready = req_ready[engine];
      assign req[engine].rsp_valid = rsp_valid[engine];
      assign req[engine].rsp = rsp_data[engine];
    end else begin : g_idle
      assign req_valid[engine] = 1'b0;
      assign req_data[engine] = '0;
    end
  end

  hd_ret_routed u_routed (
      .clk                     (clk),
      .rst_n                   (rst_n),
      .clear                   (clear),
      .retain_base             (retain_base),
      .retain_pages            (retain_pages),
      .retain_window           (retain_window),
      .time_ns                 (time_ns),
      .ready                   (ready),
      .stats                   (stats),
      .\req[0].req_valid       (req_valid[0]),
      .\req[0].req             (req_data[0]),
      .\req[0].req_ready       (req_ready[0]),
      .\req[0].rsp_valid       (rsp_valid[0]),
      .\req[0].rsp             (rsp_data[0]),
      .\req[1].req_valid       (req_valid[1]),
      .\req[1].req             (req_data[1]),
      .\req[1].req_ready       (req_ready[1]),
      .\req[1].rsp_valid       (rsp_valid[1]),
      .\req[1].rsp             (rsp_data[1]),
      .\req[2].req_valid       (req_valid[2]),
      .\req[2].req             (req_data[2]),
      .\req[2].req_ready       (req_ready[2]),
      .\req[2].rsp_valid       (rsp_valid[2]),
      .\req[2].rsp             (rsp_data[2]),
      .\req[3].req_valid       (req_valid[3]),
      .\req[3].req             (req_data[3]),
      .\req[3].req_ready       (req_ready[3]),
      .\req[3].rsp_valid       (rsp_valid[3]),
      .\req[3].rsp             (rsp_data[3]),
      .\req[4].req_valid       (req_valid[4]),
      .\req[4].req             (req_data[4]),
      .\req[4].req_ready       (req_ready[4]),
      .\req[4].rsp_valid       (rsp_valid[4]),
      .\req[4].rsp             (rsp_data[4]),
      .\req[5].req_valid       (req_valid[5]),
      .\req[5].req             (req_data[5]),
      .\req[5].req_ready       (req_ready[5]),
      .\req[5].rsp_valid       (rsp_valid[5]),
      .\req[5].rsp             (rsp_data[5]),
      .\req[6].req_valid       (req_valid[6]),
      .\req[6].req             (req_data[6]),
      .\req[6].req_ready       (req_ready[6]),
      .\req[6].rsp_valid       (rsp_valid[6]),
      .\req[6].rsp             (rsp_data[6]),
      .\req[7].req_valid       (req_valid[7]),
      .\req[7].req             (req_data[7]),
      .\req[7].req_ready       (req_ready[7]),
      .\req[7].rsp_valid       (rsp_valid[7]),
      .\req[7].rsp             (rsp_data[7]),
      .\req[8].req_valid       (req_valid[8]),
      .\req[8].req             (req_data[8]),
      .\req[8].req_ready       (req_ready[8]),
      .\req[8].rsp_valid       (rsp_valid[8]),
      .\req[8].rsp             (rsp_data[8]),
      .\req[9].req_valid       (req_valid[9]),
      .\req[9].req             (req_data[9]),
      .\req[9].req_ready       (req_ready[9]),
      .\req[9].rsp_valid       (rsp_valid[9]),
      .\req[9].rsp             (rsp_data[9]),
      .\req[10].req_valid      (req_valid[10]),
      .\req[10].req            (req_data[10]),
      .\req[10].req_ready      (req_ready[10]),
      .\req[10].rsp_valid      (rsp_valid[10]),
      .\req[10].rsp            (rsp_data[10]),
      .\req[11].req_valid      (req_valid[11]),
      .\req[11].req            (req_data[11]),
      .\req[11].req_ready      (req_ready[11]),
      .\req[11].rsp_valid      (rsp_valid[11]),
      .\req[11].rsp            (rsp_data[11]),
      .\req[12].req_valid      (req_valid[12]),
      .\req[12].req            (req_data[12]),
      .\req[12].req_ready      (req_ready[12]),
      .\req[12].rsp_valid      (rsp_valid[12]),
      .\req[12].rsp            (rsp_data[12]),
      .\req[13].req_valid      (req_valid[13]),
      .\req[13].req            (req_data[13]),
      .\req[13].req_ready      (req_ready[13]),
      .\req[13].rsp_valid      (rsp_valid[13]),
      .\req[13].rsp            (rsp_data[13]),
      .\req[14].req_valid      (req_valid[14]),
      .\req[14].req            (req_data[14]),
      .\req[14].req_ready      (req_ready[14]),
      .\req[14].rsp_valid      (rsp_valid[14]),
      .\req[14].rsp            (rsp_data[14]),
      .\req[15].req_valid      (req_valid[15]),
      .\req[15].req            (req_data[15]),
      .\req[15].req_ready      (req_ready[15]),
      .\req[15].rsp_valid      (rsp_valid[15]),
      .\req[15].rsp            (rsp_data[15]),
      .\req[16].req_valid      (req_valid[16]),
      .\req[16].req            (req_data[16]),
      .\req[16].req_ready      (req_ready[16]),
      .\req[16].rsp_valid      (rsp_valid[16]),
      .\req[16].rsp            (rsp_data[16]),
      .\req[17].req_valid      (req_valid[17]),
      .\req[17].req            (req_data[17]),
      .\req[17].req_ready      (req_ready[17]),
      .\req[17].rsp_valid      (rsp_valid[17]),
      .\req[17].rsp            (rsp_data[17]),
      .\req[18].req_valid      (req_valid[18]),
      .\req[18].req            (req_data[18]),
      .\req[18].req_ready      (req_ready[18]),
      .\req[18].rsp_valid      (rsp_valid[18]),
      .\req[18].rsp            (rsp_data[18]),
      .\req[19].req_valid      (req_valid[19]),
      .\req[19].req            (req_data[19]),
      .\req[19].req_ready      (req_ready[19]),
      .\req[19].rsp_valid      (rsp_valid[19]),
      .\req[19].rsp            (rsp_data[19]),
      .\age.valid              (age.valid),
      .\age.rel                (age.rel),
      .\age.ready              (age.ready),
      .\frame_rd.req_valid     (frame_rd.req_valid),
      .\frame_rd.req_page      (frame_rd.req_page),
      .\frame_rd.req_beat      (frame_rd.req_beat),
      .\frame_rd.req_ready     (frame_rd.req_ready),
      .\frame_rd.rsp_valid     (frame_rd.rsp_valid),
      .\frame_rd.rsp_data      (frame_rd.rsp_data),
      .\frame_rd.rsp_next_page (frame_rd.rsp_next_page),
      .\mem.req_valid          (mem.req_valid),
      .\mem.req                (mem.req),
      .\mem.req_ready          (mem.req_ready),
      .\mem.rsp_valid          (mem.rsp_valid),
      .\mem.rsp                (mem.rsp),
      .\mem.rsp_ready          (mem.rsp_ready),
      .\events.valid           (events.valid),
      .\events.event_rec       (events.event_rec),
      .\events.ready           (events.ready)
  );

endmodule
