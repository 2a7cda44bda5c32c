// =============================================================================
// hd_host.sv: registers, counters, loader and host rings
// =============================================================================

module hd_host
  import hd_pkg::*;
#(
    parameter int EVENT_SOURCES = 4
) (
    input logic              clk,
    input logic              rst_n,
    input logic [TIME_W-1:0] time_ns,

    // Register slave and host master
    hd_axil_if.slave csr,
    hd_axi_if.master host,

    // Configuration and control
    output hd_cfg_t        cfg,
    input  logic           drained,
    input  logic           clear_busy,
    output logic           clear_start,
    input  logic    [15:0] pages_in_use,

    // Counters and errors
    input hd_stat_t     stat,
    input hd_seg_stat_t seg_stat,
    input logic         err_hbm_read,
    input logic         err_hbm_write,
    input logic         err_poisoned,

    // Automaton load
           hd_load_if.src              load_out,
    output logic          [LOAD_W-1:0] load_number,
    input  logic          [LOAD_W-1:0] load_floor,

    // Records
    hd_hit_if.dst   hit   [      ENGINES],
    hd_event_if.dst events[EVENT_SOURCES],

    output logic irq
);

  localparam int COUNTER_INDEX_W = $clog2(COUNTERS);
  localparam int MASTER_ADDR_W = host.ADDR_W;
  localparam int MASTER_DATA_W = host.DATA_W;
  localparam logic [2:0] SIZE_16_BYTES = 3'd4;
  localparam logic [1:0] BURST_INCR = 2'b01;

  // ---------------------------------------------------------------------------
  // Interface arrays as vectors
  // ---------------------------------------------------------------------------

  logic      [      ENGINES-1:0]                  hit_valid;
  logic      [      ENGINES-1:0]                  hit_ready;
  logic      [      ENGINES-1:0][HOST_DATA_W-1:0] hit_data;
  logic      [      ENGINES-1:0]                  hit_last;
  logic      [EVENT_SOURCES-1:0]                  event_valid;
  logic      [EVENT_SOURCES-1:0]                  event_ready;
  hd_event_t [EVENT_SOURCES-1:0]                  event_rec;

  for (genvar engine = 0; engine < ENGINES; engine++) begin : g_hit
    assign hit_valid[engine] = hit[engine].valid;
    assign hit_data[engine]  = hit[engine].data;
    assign hit_last[engine]  = hit[engine].last;
    assign hit[engine].ready = hit_ready[engine];
  end

  for (genvar source = 0; source < EVENT_SOURCES; source++) begin : g_event
    assign event_valid[source] = events[source].valid;
    assign event_rec[source] = events[source].event_rec;
    assign events[source].ready = event_ready[source];
  end

  // ---------------------------------------------------------------------------
  // Registers
  // ---------------------------------------------------------------------------

  logic [                1:0][HOST_ADDR_W-1:0] ring_base;
  logic [                1:0][            4:0] ring_size_log2;
  logic [                1:0][HOST_ADDR_W-1:0] ring_prod_address;
  logic [                1:0][           31:0] ring_cons;
  logic [                1:0][            3:0] ring_records;
  logic [                1:0]                  ring_stall;
  logic [COUNTER_INDEX_W-1:0]                  counter_index;
  logic [               63:0]                  counter_value;
  logic                                        load_start;
  logic [    HOST_ADDR_W-1:0]                  load_address;
  logic                                        load_busy;
  logic                                        load_done;
  logic                                        load_error;
  logic                                        load_host_error;
  logic                                        ring_host_error;
  logic                                        host_error;

  assign host_error = load_host_error || ring_host_error;

  hd_host_csr u_csr (
      .clk              (clk),
      .rst_n            (rst_n),
      .time_bit_10      (time_ns[10]),
      .csr              (csr),
      .cfg              (cfg),
      .drained          (drained),
      .clear_busy       (clear_busy),
      .clear_start      (clear_start),
      .pages_in_use     (pages_in_use),
      .load_start       (load_start),
      .load_address     (load_address),
      .load_busy        (load_busy),
      .load_done        (load_done),
      .load_error       (load_error),
      .load_number      (load_number),
      .load_floor       (load_floor),
      .err_hbm_read     (err_hbm_read),
      .err_hbm_write    (err_hbm_write),
      .err_poisoned     (err_poisoned),
      .err_host         (host_error),
      .err_table_full   (stat.table_full),
      .ring_base        (ring_base),
      .ring_size_log2   (ring_size_log2),
      .ring_prod_address(ring_prod_address),
      .ring_cons        (ring_cons),
      .ring_records     (ring_records),
      .counter_index    (counter_index),
      .counter_value    (counter_value),
      .irq              (irq)
  );

  // ---------------------------------------------------------------------------
  // Counters
  // ---------------------------------------------------------------------------

  logic stat_alert;
  logic stat_alert_dropped;
  logic stat_eviction;

  hd_host_count u_count (
      .clk          (clk),
      .rst_n        (rst_n),
      .stat         (stat),
      .seg_stat     (seg_stat),
      .alert        (stat_alert),
      .alert_dropped(stat_alert_dropped),
      .eviction     (stat_eviction),
      .hit_stall    (ring_stall[0]),
      .event_stall  (ring_stall[1]),
      .host_error   (host_error),
      .read_index   (counter_index),
      .read_value   (counter_value)
  );

  // ---------------------------------------------------------------------------
  // Host master widths
  // ---------------------------------------------------------------------------

  // The master is built with 64-bit addresses and 128-bit data. The casts
  // and the waiver only matter when a lint run of the unit alone gives the
  // interface its default widths.
  /* verilator lint_off UNUSEDSIGNAL */
  logic [  HOST_ADDR_W-1:0] read_address;
  logic [  HOST_ADDR_W-1:0] write_address;
  /* verilator lint_on UNUSEDSIGNAL */
  logic [  HOST_DATA_W-1:0] read_data;
  logic [  HOST_DATA_W-1:0] write_data;
  logic [HOST_DATA_W/8-1:0] write_strobe;

  assign host.araddr = MASTER_ADDR_W'(read_address);
  assign read_data   = HOST_DATA_W'(host.rdata);
  assign host.awaddr = MASTER_ADDR_W'(write_address);
  assign host.wdata  = MASTER_DATA_W'(write_data);
  assign host.wstrb  = (MASTER_DATA_W / 8)'(write_strobe);

  // ---------------------------------------------------------------------------
  // Loader
  // ---------------------------------------------------------------------------

  hd_host_load u_load (
      .clk          (clk),
      .rst_n        (rst_n),
      .start        (load_start),
      .image_address(load_address),
      .busy         (load_busy),
      .done         (load_done),
      .error        (load_error),
      .host_error   (load_host_error),
      .arvalid      (host.arvalid),
      .arready      (host.arready),
      .araddr       (read_address),
      .arlen        (host.arlen),
      .rvalid       (host.rvalid),
      .rready       (host.rready),
      .rdata        (read_data),
      .rresp        (host.rresp),
      .load_valid   (load_out.valid),
      .load         (load_out.load)
  );

  assign host.arid    = '0;
  assign host.arsize  = SIZE_16_BYTES;
  assign host.arburst = BURST_INCR;

  // ---------------------------------------------------------------------------
  // Records
  // ---------------------------------------------------------------------------

  logic                        merged_hit_valid;
  logic                        merged_hit_ready;
  logic      [HOST_DATA_W-1:0] merged_hit_data;
  logic                        merged_hit_last;
  logic                        merged_hit_first;
  logic                        ring_event_valid;
  logic                        ring_event_ready;
  hd_event_t                   ring_event;
  logic                        ring_event_more;

  hd_host_hit u_hit (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (hit_valid),
      .in_ready (hit_ready),
      .in_data  (hit_data),
      .in_last  (hit_last),
      .out_valid(merged_hit_valid),
      .out_ready(merged_hit_ready),
      .out_data (merged_hit_data),
      .out_last (merged_hit_last),
      .out_first(merged_hit_first)
  );

  hd_host_evt #(
      .EVENT_SOURCES(EVENT_SOURCES)
  ) u_evt (
      .clk               (clk),
      .rst_n             (rst_n),
      .time_ns           (time_ns),
      .alert_rate        (cfg.alert_rate),
      .source_valid      (event_valid),
      .source_ready      (event_ready),
      .source_rec        (event_rec),
      .err_hbm_read      (err_hbm_read),
      .err_hbm_write     (err_hbm_write),
      .err_poisoned      (err_poisoned),
      .err_host          (host_error),
      .out_valid         (ring_event_valid),
      .out_ready         (ring_event_ready),
      .out_rec           (ring_event),
      .out_more          (ring_event_more),
      .stat_alert        (stat_alert),
      .stat_alert_dropped(stat_alert_dropped),
      .stat_eviction     (stat_eviction)
  );

  hd_host_ring u_ring (
      .clk              (clk),
      .rst_n            (rst_n),
      .ring_base        (ring_base),
      .ring_size_log2   (ring_size_log2),
      .ring_prod_address(ring_prod_address),
      .ring_cons        (ring_cons),
      .hit_valid        (merged_hit_valid),
      .hit_ready        (merged_hit_ready),
      .hit_data         (merged_hit_data),
      .hit_last         (merged_hit_last),
      .hit_first        (merged_hit_first),
      .event_valid      (ring_event_valid),
      .event_ready      (ring_event_ready),
      .event_rec        (ring_event),
      .event_more       (ring_event_more),
      .awvalid          (host.awvalid),
      .awready          (host.awready),
      .awaddr           (write_address),
      .awlen            (host.awlen),
      .wvalid           (host.wvalid),
      .wready           (host.wready),
      .wdata            (write_data),
      .wstrb            (write_strobe),
      .wlast            (host.wlast),
      .bvalid           (host.bvalid),
      .bresp            (host.bresp),
      .bready           (host.bready),
      .stall            (ring_stall),
      .records          (ring_records),
      .host_error       (ring_host_error)
  );

  assign host.awid    = '0;
  assign host.awsize  = SIZE_16_BYTES;
  assign host.awburst = BURST_INCR;

endmodule
