// =============================================================================
// hd_host_env.sv: host unit testbench, bus models and ring reader
// =============================================================================

// The environment drives the register slave, plays host memory on the host
// master, feeds hit blocks and event records, and reads the rings back as
// software would. Expected values come from the interface specification.
module hd_host_env #(
    parameter string       TEST = "host_regs",
    parameter int unsigned SEED = 1
);
  import hd_pkg::*;

  localparam int EVENT_SOURCES = 3;
  localparam longint WATCHDOG_CYCLES = 600000;
  localparam logic [63:0] TIME_BASE = 64'h10_0000_0000;

  // ---------------------------------------------------------------------------
  // Clock, reset and the unit
  // ---------------------------------------------------------------------------

  logic                      clk = 1'b0;
  logic                      rst_n;
  longint                    cycle = 0;
  longint                    time_skip = 0;
  logic         [TIME_W-1:0] time_ns;
  hd_cfg_t                   cfg;
  logic                      drained = 1'b1;
  logic                      clear_busy = 1'b0;
  logic                      clear_start;
  logic         [      15:0] pages_in_use = '0;
  hd_stat_t                  stat = '0;
  hd_seg_stat_t              seg_stat = '0;
  logic                      err_hbm_read = 1'b0;
  logic                      err_hbm_write = 1'b0;
  logic                      err_poisoned = 1'b0;
  logic                      irq;
  logic         [LOAD_W-1:0] load_number;
  logic         [LOAD_W-1:0] load_floor = '0;
  int                        errors = 0;

  always #1 clk = ~clk;

  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (cycle > WATCHDOG_CYCLES) begin
      $display("RESULT: FAIL %s watchdog", TEST);
      $finish;
    end
  end

  // Two ns per cycle, plus jumps the test asks for
  assign time_ns = TIME_BASE + 64'(cycle) * 2 + 64'(time_skip);

  hd_axil_if csr_bus ();
  hd_axi_if #(
      .ADDR_W(HOST_ADDR_W),
      .DATA_W(HOST_DATA_W),
      .ID_W  (HOST_ID_W)
  ) host_bus ();
  hd_load_if load_bus ();
  hd_hit_if hit_bus[ENGINES] ();
  hd_event_if event_bus[EVENT_SOURCES] ();

  hd_host #(
      .EVENT_SOURCES(EVENT_SOURCES)
  ) u_dut (
      .clk          (clk),
      .rst_n        (rst_n),
      .time_ns      (time_ns),
      .csr          (csr_bus),
      .host         (host_bus),
      .cfg          (cfg),
      .drained      (drained),
      .clear_busy   (clear_busy),
      .clear_start  (clear_start),
      .pages_in_use (pages_in_use),
      .stat         (stat),
      .seg_stat     (seg_stat),
      .err_hbm_read (err_hbm_read),
      .err_hbm_write(err_hbm_write),
      .err_poisoned (err_poisoned),
      .load_out     (load_bus),
      .load_number  (load_number),
      .load_floor   (load_floor),
      .hit          (hit_bus),
      .events       (event_bus),
      .irq          (irq)
  );

  task automatic fail(string message);
    errors++;
    $display("ERROR %s: %s (cycle %0d)", TEST, message, cycle);
  endtask

  // ---------------------------------------------------------------------------
  // Register master
  // ---------------------------------------------------------------------------

  // Signals change between edges; handshakes are sampled at the edge. The
  // address and data channels run on their own, each after its own delay.
  task automatic csr_aw(logic [11:0] address, int delay = 0);
    repeat (delay + 1) @(negedge clk);
    csr_bus.awvalid = 1'b1;
    csr_bus.awaddr  = address;
    @(posedge clk);
    while (!csr_bus.awready) @(posedge clk);
    @(negedge clk);
    csr_bus.awvalid = 1'b0;
  endtask

  task automatic csr_w(logic [31:0] data, logic [3:0] strobe = 4'hF, int delay = 0);
    repeat (delay + 1) @(negedge clk);
    csr_bus.wvalid = 1'b1;
    csr_bus.wdata  = data;
    csr_bus.wstrb  = strobe;
    @(posedge clk);
    while (!csr_bus.wready) @(posedge clk);
    @(negedge clk);
    csr_bus.wvalid = 1'b0;
  endtask

  task automatic csr_write(logic [11:0] address, logic [31:0] data, logic [3:0] strobe = 4'hF,
                           int aw_delay = 0, int w_delay = 0);
    fork
      csr_aw(address, aw_delay);
      csr_w(data, strobe, w_delay);
    join
    while (!csr_bus.bvalid) @(negedge clk);
    if (csr_bus.bresp != 2'b00) fail("write response not OKAY");
    @(negedge clk);
  endtask

  task automatic csr_read(logic [11:0] address, output logic [31:0] data);
    @(negedge clk);
    csr_bus.arvalid = 1'b1;
    csr_bus.araddr  = address;
    @(posedge clk);
    while (!csr_bus.arready) @(posedge clk);
    @(negedge clk);
    csr_bus.arvalid = 1'b0;
    while (!csr_bus.rvalid) @(negedge clk);
    data = csr_bus.rdata;
    if (csr_bus.rresp != 2'b00) fail("read response not OKAY");
    @(negedge clk);
  endtask

  task automatic csr_expect(logic [11:0] address, logic [31:0] expected, string what);
    logic [31:0] data;
    csr_read(address, data);
    if (data !== expected) begin
      fail($sformatf("%s at %h reads %h, expected %h", what, address, data, expected));
    end
  endtask

  task automatic counter_read(int index, output logic [63:0] value);
    logic [31:0] low;
    logic [31:0] high;
    csr_read(CSR_COUNTERS + 12'(8 * index), low);
    csr_read(CSR_COUNTERS + 12'(8 * index + 4), high);
    value = {high, low};
  endtask

  // ---------------------------------------------------------------------------
  // Host memory
  // ---------------------------------------------------------------------------

  byte unsigned memory               [logic [63:0]];
  bit           read_error           [logic [63:0]];
  bit           write_error          [logic [63:0]];
  int           host_ready_pct = 100;
  int           read_gap_pct = 0;
  int           reads_seen = 0;

  typedef struct {
    logic [63:0] address;
    int          length;
  } burst_t;

  typedef struct {
    logic [HOST_DATA_W-1:0]   data;
    logic [HOST_DATA_W/8-1:0] strobe;
    logic                     last;
  } beat_t;

  burst_t       write_bursts         [$];
  beat_t        write_beats          [$];
  int           write_beat_index = 0;
  logic   [1:0] write_responses      [$];
  // Write responses wait b_delay_min to b_delay_max cycles after the data,
  // and each carries its burst's address and first word
  int           b_delay_min = 0;
  int           b_delay_max = 0;
  longint       response_due         [$];
  logic  [63:0] response_address     [$];
  logic  [31:0] response_value       [$];
  logic  [63:0] b_address;
  logic  [31:0] b_value;
  burst_t       read_bursts          [$];
  int           read_beat_index = 0;

  function automatic byte unsigned peek(logic [63:0] address);
    return memory.exists(address) ? memory[address] : 8'h00;
  endfunction

  function automatic logic [31:0] peek32(logic [63:0] address);
    return {peek(address + 3), peek(address + 2), peek(address + 1), peek(address)};
  endfunction

  task automatic poke(logic [63:0] address, byte unsigned value);
    memory[address] = value;
  endtask

  always @(posedge clk) begin
    if (!rst_n) begin
      host_bus.awready <= 1'b0;
      host_bus.wready  <= 1'b0;
      host_bus.arready <= 1'b0;
      host_bus.bvalid  <= 1'b0;
      host_bus.rvalid  <= 1'b0;
      write_bursts.delete();
      write_beats.delete();
      write_responses.delete();
      response_due.delete();
      response_address.delete();
      response_value.delete();
      read_bursts.delete();
      write_beat_index = 0;
      read_beat_index  = 0;
    end else begin
      // Requests
      if (host_bus.awvalid && host_bus.awready) begin
        write_bursts.push_back('{host_bus.awaddr, int'(host_bus.awlen) + 1});
        if (host_bus.awsize != 3'd4 || host_bus.awburst != 2'b01) fail("write burst not INCR 16 B");
      end
      if (host_bus.wvalid && host_bus.wready) begin
        write_beats.push_back('{host_bus.wdata, host_bus.wstrb, host_bus.wlast});
      end
      if (host_bus.arvalid && host_bus.arready) begin
        read_bursts.push_back('{host_bus.araddr, int'(host_bus.arlen) + 1});
        reads_seen++;
        if (host_bus.arsize != 3'd4 || host_bus.arburst != 2'b01) fail("read burst not INCR 16 B");
      end

      // Write data joins its burst
      while (write_bursts.size() > 0 && write_beats.size() > 0) begin
        burst_t burst;
        beat_t beat;
        logic [63:0] line;
        burst = write_bursts[0];
        beat  = write_beats.pop_front();
        line  = {burst.address[63:4], 4'b0000} + 64'(16 * write_beat_index);
        for (int lane = 0; lane < 16; lane++) begin
          if (beat.strobe[lane]) memory[line+64'(lane)] = beat.data[8*lane+:8];
        end
        if (beat.last != (write_beat_index == burst.length - 1)) fail("WLAST misplaced");
        if (write_beat_index == burst.length - 1) begin
          write_responses.push_back(write_error.exists({burst.address[63:4], 4'b0000}
                                    ) ? 2'b10 : 2'b00);
          response_due.push_back(cycle + longint'($urandom_range(b_delay_max, b_delay_min)));
          response_address.push_back(burst.address);
          response_value.push_back(peek32(burst.address));
          void'(write_bursts.pop_front());
          write_beat_index = 0;
        end else begin
          write_beat_index++;
        end
      end

      // Write responses
      if (host_bus.bvalid && host_bus.bready) host_bus.bvalid <= 1'b0;
      if ((!host_bus.bvalid || host_bus.bready) && write_responses.size() > 0 &&
          response_due[0] <= cycle) begin
        host_bus.bvalid  <= 1'b1;
        host_bus.bresp   <= write_responses.pop_front();
        host_bus.bid     <= '0;
        void'(response_due.pop_front());
        b_address <= response_address.pop_front();
        b_value   <= response_value.pop_front();
      end

      // Read data
      if (host_bus.rvalid && host_bus.rready) host_bus.rvalid <= 1'b0;
      if ((!host_bus.rvalid || host_bus.rready) && read_bursts.size() > 0 && $urandom_range(
              99
          ) >= read_gap_pct) begin
        logic [63:0] line;
        logic [HOST_DATA_W-1:0] data;
        line = {read_bursts[0].address[63:4], 4'b0000} + 64'(16 * read_beat_index);
        for (int lane = 0; lane < 16; lane++) data[8*lane+:8] = peek(line + 64'(lane));
        host_bus.rvalid <= 1'b1;
        host_bus.rdata  <= data;
        host_bus.rresp  <= read_error.exists(line) ? 2'b10 : 2'b00;
        host_bus.rid    <= '0;
        host_bus.rlast  <= read_beat_index == read_bursts[0].length - 1;
        if (read_beat_index == read_bursts[0].length - 1) begin
          void'(read_bursts.pop_front());
          read_beat_index = 0;
        end else begin
          read_beat_index++;
        end
      end

      host_bus.awready <= $urandom_range(99) < host_ready_pct;
      host_bus.wready  <= $urandom_range(99) < host_ready_pct;
      host_bus.arready <= $urandom_range(99) < host_ready_pct;
    end
  end

  // ---------------------------------------------------------------------------
  // Record sources
  // ---------------------------------------------------------------------------

  typedef logic [HOST_DATA_W-1:0] hit_beat_t[$];

  hit_beat_t hit_queue        [      ENGINES][$];
  hd_event_t event_queue      [EVENT_SOURCES][$];
  int        source_pct = 100;

  for (genvar engine = 0; engine < ENGINES; engine++) begin : g_hit
    logic                        valid;
    logic      [HOST_DATA_W-1:0] data;
    logic                        last;
    hit_beat_t                   block;
    int                          index;

    assign hit_bus[engine].valid = valid;
    assign hit_bus[engine].data  = data;
    assign hit_bus[engine].last  = last;

    always @(posedge clk) begin
      if (!rst_n) begin
        valid <= 1'b0;
        index = 0;
        block.delete();
      end else begin
        if (valid && hit_bus[engine].ready) begin
          valid <= 1'b0;
          index++;
          if (index == block.size()) begin
            block.delete();
            index = 0;
          end
        end
        if (block.size() == 0 && hit_queue[engine].size() > 0) begin
          block = hit_queue[engine].pop_front();
          index = 0;
        end
        if ((!valid || hit_bus[engine].ready) && block.size() > 0 && index < block.size() &&
            $urandom_range(
                99
            ) < source_pct) begin
          valid <= 1'b1;
          data  <= block[index];
          last  <= index == block.size() - 1;
        end
      end
    end
  end

  for (genvar source = 0; source < EVENT_SOURCES; source++) begin : g_event
    logic valid;
    hd_event_t data;

    assign event_bus[source].valid = valid;
    assign event_bus[source].event_rec = data;

    always @(posedge clk) begin
      if (!rst_n) begin
        valid <= 1'b0;
      end else begin
        if (valid && event_bus[source].ready) valid <= 1'b0;
        if ((!valid || event_bus[source].ready) && event_queue[source].size() > 0 && $urandom_range(
                99
            ) < source_pct) begin
          valid <= 1'b1;
          data  <= event_queue[source].pop_front();
        end
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Loader writes
  // ---------------------------------------------------------------------------

  hd_load_t load_log[$];

  always @(posedge clk) begin
    if (rst_n && load_bus.valid) load_log.push_back(load_bus.load);
  end

  // ---------------------------------------------------------------------------
  // Programs
  // ---------------------------------------------------------------------------

  task automatic reset_dut();
    rst_n = 1'b0;
    csr_bus.awvalid = 1'b0;
    csr_bus.wvalid = 1'b0;
    csr_bus.arvalid = 1'b0;
    csr_bus.bready = 1'b1;
    csr_bus.rready = 1'b1;
    repeat (6) @(posedge clk);
    rst_n <= 1'b1;
    @(posedge clk);
  endtask

  task automatic wait_cycles(int count);
    repeat (count) @(posedge clk);
  endtask

  `include "dv/unit/host/hd_host_tests.svh"

  initial begin
    void'($urandom(SEED));
    reset_dut();
    case (TEST)
      "host_regs": run_regs();
      "host_counters": run_counters();
      "host_irq": run_irq();
      "host_irq_answer": run_irq_answer();
      "host_loader": run_loader();
      "host_rings": run_rings();
      "host_limiter": run_limiter();
      "host_segment": run_segment();
      "host_retain": run_retain();
      default: fail("unknown test");
    endcase
    repeat (20) @(posedge clk);
    if (errors == 0) begin
      $display("RESULT: PASS %s", TEST);
    end else begin
      $display("RESULT: FAIL %s %0d errors", TEST, errors);
    end
    $finish;
  end

endmodule
