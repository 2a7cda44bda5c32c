// =============================================================================
// hd_host_csr.sv: register slave, configuration, status and interrupt
// =============================================================================

module hd_host_csr
  import hd_pkg::*;
#(
    localparam int COUNTER_INDEX_W = $clog2(COUNTERS)
) (
    input logic clk,
    input logic rst_n,
    // Bit 10 of the time in ns toggles every 1,024 ns
    input logic time_bit_10,

    hd_axil_if.slave csr,

    // Configuration
    output hd_cfg_t cfg,

    // Control and status
    input  logic        drained,
    input  logic        clear_busy,
    output logic        clear_start,
    input  logic [15:0] pages_in_use,

    // Loader
    output logic                   load_start,
    output logic [HOST_ADDR_W-1:0] load_address,
    input  logic                   load_busy,
    input  logic                   load_done,
    input  logic                   load_error,
    output logic [     LOAD_W-1:0] load_number,
    input  logic [     LOAD_W-1:0] load_floor,

    // Errors
    input logic err_hbm_read,
    input logic err_hbm_write,
    input logic err_poisoned,
    input logic err_host,
    input logic err_table_full,

    // Rings
    output logic [1:0][HOST_ADDR_W-1:0] ring_base,
    output logic [1:0][            4:0] ring_size_log2,
    output logic [1:0][HOST_ADDR_W-1:0] ring_prod_address,
    output logic [1:0][           31:0] ring_cons,
    input  logic [1:0][            3:0] ring_records,

    // Counters
    output logic [COUNTER_INDEX_W-1:0] counter_index,
    input  logic [               63:0] counter_value,

    output logic irq
);

  localparam int KEY_WORDS = TOEPLITZ_KEY_W / 32;
  localparam logic [RET_PAGE_W:0] RETAIN_PAGES_MIN = (RET_PAGE_W + 1)'(256);
  localparam logic [RET_PAGE_W:0] RETAIN_PAGES_MAX = (RET_PAGE_W + 1)'(1 << RET_PAGE_BITS);
  localparam logic [CHUNK_W:0] SEGMENT_CHUNKS_MIN = (CHUNK_W + 1)'(256);
  localparam logic [CHUNK_W:0] SEGMENT_CHUNKS_MAX = (CHUNK_W + 1)'(CHUNKS);
  localparam logic [CSR_ADDR_W-1:0] COUNTERS_END = CSR_COUNTERS + CSR_ADDR_W'(8 * COUNTERS);

  // ---------------------------------------------------------------------------
  // Registers
  // ---------------------------------------------------------------------------

  logic                          ctrl_enable;
  logic                          ctrl_pause;
  logic                          load_done_flag;
  logic                          load_refused;
  logic [             4:0]       err_status;
  logic [             2:0]       irq_status;
  logic [             2:0]       irq_enable;
  logic [            31:0]       irq_count;
  logic [            31:0]       irq_timer;
  logic [            15:0]       pages_peak;
  logic [FIELD_MASK_W-1:0]       field_mask;
  logic [             7:0]       min_ttl;
  logic [ ERR_CLASSES-1:0]       err_drop;
  logic [             6:0]       policy;
  logic [   KEY_WORDS-1:0][31:0] key;
  logic [            31:0]       timeout_est;
  logic [            31:0]       timeout_closing;
  logic [            31:0]       timeout_closed;
  logic [            31:0]       timeout_udp;
  logic [            31:0]       tick_ns;
  logic [            15:0]       alert_rate;
  logic [  HBM_ADDR_W-1:0]       table_base;
  logic [  HBM_ADDR_W-1:0]       segment_base;
  logic [  HBM_ADDR_W-1:0]       timer_base;
  logic [             4:0]       table_bucket_bits;
  logic [  HBM_ADDR_W-1:0]       retain_base;
  logic [    RET_PAGE_W:0]       retain_pages;
  logic [RET_WINDOW_W-1:0]       retain_window;
  logic [  RET_TICK_W-1:0]       retain_age;
  logic [       CHUNK_W:0]       segment_chunks;
  logic [       CHUNK_W:0]       segment_watermark;
  logic [      TICK_W-1:0]       wheel_horizon;

  // ---------------------------------------------------------------------------
  // Write channel
  // ---------------------------------------------------------------------------

  logic                          write;
  logic [  CSR_ADDR_W-1:0]       write_address;
  logic [            31:0]       write_data;
  logic [             3:0]       write_strobe;
  logic [            31:0]       write_mask;

  logic                          aw_full;
  logic                          w_full;
  logic                          aw_full_next;
  logic                          w_full_next;

  // Address and data are taken on their own. Each ready is a register that
  // is set while its holding register stays empty, so it is low in reset and
  // rises one cycle after reset ends; an access offered in the first cycle
  // out of reset is held by the master and taken at the next edge.
  assign write = aw_full && w_full && !csr.bvalid;
  assign aw_full_next = (aw_full && !write) || (csr.awvalid && csr.awready);
  assign w_full_next = (w_full && !write) || (csr.wvalid && csr.wready);

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      aw_full     <= 1'b0;
      w_full      <= 1'b0;
      csr.awready <= 1'b0;
      csr.wready  <= 1'b0;
    end else begin
      aw_full     <= aw_full_next;
      w_full      <= w_full_next;
      csr.awready <= !aw_full_next;
      csr.wready  <= !w_full_next;
    end
  end

  always_ff @(posedge clk) begin
    if (csr.awvalid && csr.awready) begin
      write_address <= {csr.awaddr[CSR_ADDR_W-1:2], 2'b00};
    end
    if (csr.wvalid && csr.wready) begin
      write_data   <= csr.wdata;
      write_strobe <= csr.wstrb;
    end
  end

  always_comb begin
    for (int lane = 0; lane < 4; lane++) begin
      write_mask[8*lane+:8] = {8{write_strobe[lane]}};
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      csr.bvalid <= 1'b0;
    end else if (write) begin
      csr.bvalid <= 1'b1;
    end else if (csr.bready) begin
      csr.bvalid <= 1'b0;
    end
  end

  assign csr.bresp = 2'b00;

  function automatic logic [31:0] merge(logic [31:0] old, logic [31:0] data, logic [31:0] mask);
    return (old & ~mask) | (data & mask);
  endfunction

  // Table size writes saturate to the supported range
  function automatic logic [4:0] bucket_bits_of(logic [31:0] data);
    if (data < 32'(TABLE_BUCKET_BITS_MIN)) return 5'(TABLE_BUCKET_BITS_MIN);
    if (data > 32'(BUCKET_BITS)) return 5'(BUCKET_BITS);
    return data[4:0];
  endfunction

  // Page counts outside 256 to 2^20 are clamped into it
  function automatic logic [RET_PAGE_W:0] retain_pages_of(logic [31:0] data);
    if (data < 32'(RETAIN_PAGES_MIN)) return RETAIN_PAGES_MIN;
    if (data > 32'(RETAIN_PAGES_MAX)) return RETAIN_PAGES_MAX;
    return data[RET_PAGE_W:0];
  endfunction

  // Whole words of 64 chunks, clamped to the region
  function automatic logic [CHUNK_W:0] segment_chunks_of(logic [31:0] data);
    if (data < 32'(SEGMENT_CHUNKS_MIN)) return SEGMENT_CHUNKS_MIN;
    if (data > 32'(SEGMENT_CHUNKS_MAX)) return SEGMENT_CHUNKS_MAX;
    return data[CHUNK_W:0] & ~(CHUNK_W + 1)'(63);
  endfunction

  function automatic logic [CHUNK_W:0] watermark_of(logic [31:0] data);
    return (data > 32'(SEGMENT_CHUNKS_MAX)) ? SEGMENT_CHUNKS_MAX : data[CHUNK_W:0];
  endfunction

  logic        write_ctrl;
  logic [31:0] ctrl_written;
  logic [ 4:0] clear_bits;

  assign write_ctrl   = write && (write_address == CSR_CTRL);
  assign ctrl_written = write_data & write_mask;
  assign clear_bits   = write_data[4:0] & write_mask[4:0];

  // Start pulses
  logic load_accept;
  logic load_hold;
  logic load_wait;
  logic hold_settled;
  logic load_begin;

  // A load whose number would equal the floor could make a stored number alias
  assign load_accept = write_ctrl && ctrl_written[CTRL_LOAD_START] && drained && !load_busy &&
      !load_hold && (load_number + 1'b1 != load_floor);

  // Admission stops from an accepted load until the loader is done. A frame
  // taken in the cycle of the write shows in DRAINED two cycles later, so
  // the loader starts only on a DRAINED that was sampled with admission
  // already stopped.
  assign load_begin = load_wait && hold_settled && drained;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      clear_start  <= 1'b0;
      load_start   <= 1'b0;
      load_hold    <= 1'b0;
      load_wait    <= 1'b0;
      hold_settled <= 1'b0;
    end else begin
      clear_start  <= write_ctrl && ctrl_written[CTRL_TABLE_CLEAR];
      load_start   <= load_begin;
      hold_settled <= load_hold;
      if (load_accept) begin
        load_hold <= 1'b1;
        load_wait <= 1'b1;
      end else begin
        if (load_begin) begin
          load_wait <= 1'b0;
        end
        if (!load_wait && !load_start && !load_busy) begin
          load_hold <= 1'b0;
        end
      end
    end
  end

  // Plain read-write registers
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      ctrl_enable       <= 1'b0;
      ctrl_pause        <= 1'b0;
      irq_enable        <= '0;
      irq_count         <= 32'd1;
      irq_timer         <= '0;
      field_mask        <= '1;
      min_ttl           <= '0;
      err_drop          <= '0;
      policy            <= 7'd1;
      key               <= '0;
      timeout_est       <= '0;
      timeout_closing   <= '0;
      timeout_closed    <= '0;
      timeout_udp       <= '0;
      tick_ns           <= '0;
      alert_rate        <= 16'hFFFF;
      table_base        <= '0;
      segment_base      <= '0;
      timer_base        <= '0;
      table_bucket_bits <= 5'(BUCKET_BITS);
      retain_base       <= '0;
      retain_pages      <= RETAIN_PAGES_MAX;
      retain_window     <= RET_WINDOW_W'(RET_WINDOW_MAX);
      retain_age        <= '0;
      segment_chunks    <= SEGMENT_CHUNKS_MAX;
      segment_watermark <= SEGMENT_CHUNKS_MAX >> 4;
      wheel_horizon     <= TICK_W'(WHEEL_TICKS - 1);
      ring_base         <= '0;
      ring_size_log2    <= '0;
      ring_prod_address <= '0;
      ring_cons         <= '0;
      load_address      <= '0;
    end else if (write) begin
      case (write_address)
        CSR_CTRL: begin
          if (write_strobe[0]) begin
            ctrl_enable <= write_data[CTRL_ENABLE];
            ctrl_pause  <= write_data[CTRL_PAUSE];
          end
        end
        CSR_IRQ_ENABLE: irq_enable <= 3'(merge(32'(irq_enable), write_data, write_mask));
        CSR_IRQ_COUNT: irq_count <= merge(irq_count, write_data, write_mask);
        CSR_IRQ_TIMER: irq_timer <= merge(irq_timer, write_data, write_mask);
        CSR_FIELD_MASK: field_mask <= FIELD_MASK_W'(merge(32'(field_mask), write_data, write_mask));
        CSR_MIN_TTL: min_ttl <= 8'(merge(32'(min_ttl), write_data, write_mask));
        // Class 0 is no error and has no drop bit
        CSR_ERR_DROP:
        err_drop <= ERR_CLASSES'(merge(32'(err_drop), write_data, write_mask)) & ~ERR_CLASSES'(1);
        CSR_POLICY: policy <= 7'(merge(32'(policy), write_data, write_mask));
        CSR_TIMEOUT_EST: timeout_est <= merge(timeout_est, write_data, write_mask);
        CSR_TIMEOUT_CLOSING: timeout_closing <= merge(timeout_closing, write_data, write_mask);
        CSR_TIMEOUT_CLOSED: timeout_closed <= merge(timeout_closed, write_data, write_mask);
        CSR_TIMEOUT_UDP: timeout_udp <= merge(timeout_udp, write_data, write_mask);
        CSR_TICK_NS: tick_ns <= merge(tick_ns, write_data, write_mask);
        CSR_ALERT_RATE: alert_rate <= 16'(merge(32'(alert_rate), write_data, write_mask));
        CSR_TABLE_BASE_LO: table_base[31:0] <= merge(table_base[31:0], write_data, write_mask);
        CSR_TABLE_BASE_HI:
        table_base[39:32] <= 8'(merge(32'(table_base[39:32]), write_data, write_mask));
        CSR_SEGMENT_BASE_LO:
        segment_base[31:0] <= merge(segment_base[31:0], write_data, write_mask);
        CSR_SEGMENT_BASE_HI:
        segment_base[39:32] <= 8'(merge(32'(segment_base[39:32]), write_data, write_mask));
        CSR_TIMER_BASE_LO: timer_base[31:0] <= merge(timer_base[31:0], write_data, write_mask);
        CSR_TIMER_BASE_HI:
        timer_base[39:32] <= 8'(merge(32'(timer_base[39:32]), write_data, write_mask));
        CSR_TABLE_BUCKETS:
        table_bucket_bits <= bucket_bits_of(merge(32'(table_bucket_bits), write_data, write_mask));
        CSR_HIT_BASE_LO: ring_base[0][31:0] <= merge(ring_base[0][31:0], write_data, write_mask);
        CSR_HIT_BASE_HI: ring_base[0][63:32] <= merge(ring_base[0][63:32], write_data, write_mask);
        CSR_HIT_SIZE:
        ring_size_log2[0] <= 5'(merge(32'(ring_size_log2[0]), write_data, write_mask));
        CSR_HIT_PROD_LO:
        ring_prod_address[0][31:0] <= merge(ring_prod_address[0][31:0], write_data, write_mask);
        CSR_HIT_PROD_HI:
        ring_prod_address[0][63:32] <= merge(ring_prod_address[0][63:32], write_data, write_mask);
        CSR_HIT_CONS: ring_cons[0] <= merge(ring_cons[0], write_data, write_mask);
        CSR_EVT_BASE_LO: ring_base[1][31:0] <= merge(ring_base[1][31:0], write_data, write_mask);
        CSR_EVT_BASE_HI: ring_base[1][63:32] <= merge(ring_base[1][63:32], write_data, write_mask);
        CSR_EVT_SIZE:
        ring_size_log2[1] <= 5'(merge(32'(ring_size_log2[1]), write_data, write_mask));
        CSR_EVT_PROD_LO:
        ring_prod_address[1][31:0] <= merge(ring_prod_address[1][31:0], write_data, write_mask);
        CSR_EVT_PROD_HI:
        ring_prod_address[1][63:32] <= merge(ring_prod_address[1][63:32], write_data, write_mask);
        CSR_EVT_CONS: ring_cons[1] <= merge(ring_cons[1], write_data, write_mask);
        CSR_LOAD_ADDR_LO: load_address[31:0] <= merge(load_address[31:0], write_data, write_mask);
        CSR_LOAD_ADDR_HI: load_address[63:32] <= merge(load_address[63:32], write_data, write_mask);
        // The base is 4 KB aligned, so its low 12 bits read as zero
        CSR_RETAIN_BASE_LO:
        retain_base[31:0] <= merge(retain_base[31:0], write_data, write_mask) & ~32'hFFF;
        CSR_RETAIN_BASE_HI:
        retain_base[39:32] <= 8'(merge(32'(retain_base[39:32]), write_data, write_mask));
        CSR_RETAIN_PAGES:
        retain_pages <= retain_pages_of(merge(32'(retain_pages), write_data, write_mask));
        CSR_RETAIN_WINDOW:
        retain_window <= RET_WINDOW_W'(merge(32'(retain_window), write_data, write_mask));
        CSR_RETAIN_AGE: retain_age <= RET_TICK_W'(merge(32'(retain_age), write_data, write_mask));
        CSR_SEGMENT_CHUNKS:
        segment_chunks <= segment_chunks_of(merge(32'(segment_chunks), write_data, write_mask));
        CSR_SEGMENT_WATERMARK:
        segment_watermark <= watermark_of(merge(32'(segment_watermark), write_data, write_mask));
        CSR_WHEEL_HORIZON:
        wheel_horizon <= TICK_W'(merge(32'(wheel_horizon), write_data, write_mask));
        default: begin
          for (int word = 0; word < KEY_WORDS; word++) begin
            if (write_address == CSR_TOEPLITZ_KEY + CSR_ADDR_W'(4 * word)) begin
              key[word] <= merge(key[word], write_data, write_mask);
            end
          end
        end
      endcase
    end
  end

  // ---------------------------------------------------------------------------
  // Status
  // ---------------------------------------------------------------------------

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      load_done_flag <= 1'b0;
      load_refused   <= 1'b0;
    end else begin
      if (load_accept) begin
        load_done_flag <= 1'b0;
        load_refused   <= 1'b0;
      end else if (write_ctrl && ctrl_written[CTRL_LOAD_START]) begin
        load_refused <= 1'b1;
      end
      if (load_done) begin
        load_done_flag <= 1'b1;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      load_number <= '0;
    end else if (load_done) begin
      load_number <= load_number + 1'b1;
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      pages_peak <= '0;
    end else if (pages_in_use > pages_peak) begin
      pages_peak <= pages_in_use;
    end
  end

  // Sticky errors; a new error wins over a clear in the same cycle
  logic [4:0] err_set;

  assign err_set = {
    load_error, err_table_full, err_host, err_hbm_write, err_hbm_read || err_poisoned
  };

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      err_status <= '0;
    end else begin
      err_status <= (err_status & ~((write && write_address == CSR_ERR_STATUS) ? 5'(clear_bits) : 5'd0))
          | err_set;
    end
  end

  // ---------------------------------------------------------------------------
  // Interrupt
  // ---------------------------------------------------------------------------

  // Ring bits count records and 1,024 ns ticks from the first record since the
  // bit was last cleared
  logic [1:0][31:0] ring_pending;
  logic [1:0][31:0] ring_ticks;
  logic [1:0]       ring_fire;
  logic [1:0][31:0] ring_total;
  logic             tick;
  logic             time_bit;
  logic [2:0]       irq_clear;

  always_ff @(posedge clk) begin
    time_bit <= time_bit_10;
  end

  assign tick = time_bit != time_bit_10;
  assign irq_clear = (write && write_address == CSR_IRQ_STATUS) ? 3'(clear_bits) : 3'd0;

  always_comb begin
    for (int ring = 0; ring < 2; ring++) begin
      ring_total[ring] = ring_pending[ring] + 32'(ring_records[ring]);
      ring_fire[ring] = ((ring_total[ring] != '0) && (ring_total[ring] >= irq_count)) ||
          ((ring_pending[ring] != '0) && (irq_timer != '0) && (ring_ticks[ring] >= irq_timer));
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      irq_status   <= '0;
      ring_pending <= '0;
      ring_ticks   <= '0;
      irq          <= 1'b0;
    end else begin
      for (int ring = 0; ring < 2; ring++) begin
        if (irq_clear[ring]) begin
          irq_status[ring]   <= 1'b0;
          ring_pending[ring] <= '0;
          ring_ticks[ring]   <= '0;
        end else if (!irq_status[ring]) begin
          ring_pending[ring] <= ring_total[ring];
          if (ring_pending[ring] != '0 && tick) begin
            ring_ticks[ring] <= ring_ticks[ring] + 1'b1;
          end
          if (ring_fire[ring]) begin
            irq_status[ring] <= 1'b1;
          end
        end
      end
      if (err_set != '0) begin
        irq_status[IRQ_ERROR] <= 1'b1;
      end else if (irq_clear[IRQ_ERROR]) begin
        irq_status[IRQ_ERROR] <= 1'b0;
      end
      irq <= (irq_status & irq_enable) != '0;
    end
  end

  // ---------------------------------------------------------------------------
  // Read channel
  // ---------------------------------------------------------------------------

  logic                       read_pending;
  logic [     CSR_ADDR_W-1:0] read_address;
  logic [               31:0] read_data;
  logic                       read_counter;
  logic                       read_counter_high;
  logic [               31:0] latch_high;
  logic [COUNTER_INDEX_W-1:0] latch_index;
  logic                       latch_valid;

  logic                       read_take;
  logic                       rvalid_next;

  // The read ready is a register like the write readies
  assign read_take   = csr.arvalid && csr.arready;
  assign rvalid_next = read_pending || (csr.rvalid && !csr.rready);

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      read_pending <= 1'b0;
      csr.arready  <= 1'b0;
    end else begin
      read_pending <= read_take;
      csr.arready  <= !read_take && !rvalid_next;
    end
  end

  always_ff @(posedge clk) begin
    if (read_take) begin
      read_address <= {csr.araddr[CSR_ADDR_W-1:2], 2'b00};
    end
  end

  assign read_counter = (read_address >= CSR_COUNTERS) && (read_address < COUNTERS_END);
  assign read_counter_high = read_address[2];
  assign counter_index = COUNTER_INDEX_W'((read_address - CSR_COUNTERS) >> 3);

  always_comb begin
    read_data = '0;
    case (read_address)
      CSR_ID: read_data = HD_ID_VALUE;
      CSR_VERSION: read_data = HD_VERSION_VALUE;
      CSR_CTRL: read_data = 32'({ctrl_pause, ctrl_enable});
      CSR_STATUS:
      read_data = 32'({
        load_floor,
        load_number,
        3'b000,
        load_refused,
        load_done_flag,
        load_hold,
        clear_busy,
        drained
      });
      CSR_ERR_STATUS: read_data = 32'(err_status);
      CSR_IRQ_STATUS: read_data = 32'(irq_status);
      CSR_IRQ_ENABLE: read_data = 32'(irq_enable);
      CSR_IRQ_COUNT: read_data = irq_count;
      CSR_IRQ_TIMER: read_data = irq_timer;
      CSR_PAGES: read_data = {pages_peak, pages_in_use};
      CSR_FIELD_MASK: read_data = 32'(field_mask);
      CSR_MIN_TTL: read_data = 32'(min_ttl);
      CSR_ERR_DROP: read_data = 32'(err_drop);
      CSR_POLICY: read_data = 32'(policy);
      CSR_TIMEOUT_EST: read_data = timeout_est;
      CSR_TIMEOUT_CLOSING: read_data = timeout_closing;
      CSR_TIMEOUT_CLOSED: read_data = timeout_closed;
      CSR_TIMEOUT_UDP: read_data = timeout_udp;
      CSR_TICK_NS: read_data = tick_ns;
      CSR_ALERT_RATE: read_data = 32'(alert_rate);
      CSR_TABLE_BASE_LO: read_data = table_base[31:0];
      CSR_TABLE_BASE_HI: read_data = 32'(table_base[39:32]);
      CSR_SEGMENT_BASE_LO: read_data = segment_base[31:0];
      CSR_SEGMENT_BASE_HI: read_data = 32'(segment_base[39:32]);
      CSR_TIMER_BASE_LO: read_data = timer_base[31:0];
      CSR_TIMER_BASE_HI: read_data = 32'(timer_base[39:32]);
      CSR_TABLE_BUCKETS: read_data = 32'(table_bucket_bits);
      CSR_HIT_BASE_LO: read_data = ring_base[0][31:0];
      CSR_HIT_BASE_HI: read_data = ring_base[0][63:32];
      CSR_HIT_SIZE: read_data = 32'(ring_size_log2[0]);
      CSR_HIT_PROD_LO: read_data = ring_prod_address[0][31:0];
      CSR_HIT_PROD_HI: read_data = ring_prod_address[0][63:32];
      CSR_HIT_CONS: read_data = ring_cons[0];
      CSR_EVT_BASE_LO: read_data = ring_base[1][31:0];
      CSR_EVT_BASE_HI: read_data = ring_base[1][63:32];
      CSR_EVT_SIZE: read_data = 32'(ring_size_log2[1]);
      CSR_EVT_PROD_LO: read_data = ring_prod_address[1][31:0];
      CSR_EVT_PROD_HI: read_data = ring_prod_address[1][63:32];
      CSR_EVT_CONS: read_data = ring_cons[1];
      CSR_LOAD_ADDR_LO: read_data = load_address[31:0];
      CSR_LOAD_ADDR_HI: read_data = load_address[63:32];
      CSR_RETAIN_BASE_LO: read_data = retain_base[31:0];
      CSR_RETAIN_BASE_HI: read_data = 32'(retain_base[39:32]);
      CSR_RETAIN_PAGES: read_data = 32'(retain_pages);
      CSR_RETAIN_WINDOW: read_data = 32'(retain_window);
      CSR_RETAIN_AGE: read_data = 32'(retain_age);
      CSR_SEGMENT_CHUNKS: read_data = 32'(segment_chunks);
      CSR_SEGMENT_WATERMARK: read_data = 32'(segment_watermark);
      CSR_WHEEL_HORIZON: read_data = 32'(wheel_horizon);
      default: begin
        for (int word = 0; word < KEY_WORDS; word++) begin
          if (read_address == CSR_TOEPLITZ_KEY + CSR_ADDR_W'(4 * word)) begin
            read_data = key[word];
          end
        end
        if (read_counter) begin
          if (!read_counter_high) begin
            read_data = counter_value[31:0];
          end else if (latch_valid && latch_index == counter_index) begin
            read_data = latch_high;
          end else begin
            read_data = counter_value[63:32];
          end
        end
      end
    endcase
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      csr.rvalid  <= 1'b0;
      latch_valid <= 1'b0;
    end else begin
      if (read_pending) begin
        csr.rvalid <= 1'b1;
      end else if (csr.rready) begin
        csr.rvalid <= 1'b0;
      end
      if (read_pending && read_counter && !read_counter_high) begin
        latch_valid <= 1'b1;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (read_pending) begin
      csr.rdata <= read_data;
    end
    if (read_pending && read_counter && !read_counter_high) begin
      latch_high  <= counter_value[63:32];
      latch_index <= counter_index;
    end
  end

  assign csr.rresp = 2'b00;

  // ---------------------------------------------------------------------------
  // Configuration
  // ---------------------------------------------------------------------------

  always_comb begin
    cfg            = '0;
    cfg.enable     = ctrl_enable;
    cfg.pause      = ctrl_pause || load_hold;
    cfg.field_mask = field_mask;
    for (int word = 0; word < KEY_WORDS; word++) begin
      cfg.toeplitz_key[TOEPLITZ_KEY_W-1-32*word-:32] = key[word];
    end
    cfg.min_ttl             = min_ttl;
    cfg.err_drop            = err_drop;
    cfg.untracked_verdict   = hd_verdict_e'(policy[1:0]);
    cfg.syn_data_verdict    = hd_verdict_e'(policy[3:2]);
    cfg.skip_forward        = policy[4];
    cfg.window_check        = policy[5];
    cfg.disabled_drop       = policy[6];
    cfg.timeout_established = timeout_est;
    cfg.timeout_closing     = timeout_closing;
    cfg.timeout_closed      = timeout_closed;
    cfg.timeout_udp         = timeout_udp;
    cfg.tick_ns             = tick_ns;
    cfg.alert_rate          = alert_rate;
    cfg.table_base          = table_base;
    cfg.segment_base        = segment_base;
    cfg.timer_base          = timer_base;
    cfg.table_bucket_bits   = table_bucket_bits;
    cfg.retain_base         = retain_base;
    cfg.retain_pages        = retain_pages;
    cfg.retain_window       = retain_window;
    cfg.retain_age          = retain_age;
    cfg.segment_chunks      = segment_chunks;
    cfg.segment_watermark   = segment_watermark;
    cfg.wheel_horizon       = wheel_horizon;
  end


endmodule
