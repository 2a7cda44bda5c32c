// =============================================================================
// hd_host_tests.svh: host unit test programs
// =============================================================================

// ---------------------------------------------------------------------------
// Register map
// ---------------------------------------------------------------------------

typedef struct {
  logic [11:0] address;
  logic [31:0] reset_value;
  logic [31:0] writable;
} rw_register_t;

task automatic run_regs();
  rw_register_t        rw         [$];
  logic         [31:0] data;
  int                  clears = 0;
  logic         [11:0] unmapped   [$];

  // Read-write registers with the bits their fields define
  rw.push_back('{CSR_IRQ_ENABLE, 32'h0, 32'h7});
  rw.push_back('{CSR_IRQ_COUNT, 32'h1, 32'hFFFF_FFFF});
  rw.push_back('{CSR_IRQ_TIMER, 32'h0, 32'hFFFF_FFFF});
  rw.push_back('{CSR_FIELD_MASK, 32'h1F, 32'h1F});
  rw.push_back('{CSR_MIN_TTL, 32'h0, 32'hFF});
  rw.push_back('{CSR_ERR_DROP, 32'h0, 32'h1FFE});
  rw.push_back('{CSR_POLICY, 32'h1, 32'h7F});
  for (int word = 0; word < 12; word++) begin
    rw.push_back('{CSR_TOEPLITZ_KEY + 12'(4 * word), 32'h0, 32'hFFFF_FFFF});
  end
  rw.push_back('{CSR_TIMEOUT_EST, 32'h0, 32'hFFFF_FFFF});
  rw.push_back('{CSR_TIMEOUT_CLOSING, 32'h0, 32'hFFFF_FFFF});
  rw.push_back('{CSR_TIMEOUT_CLOSED, 32'h0, 32'hFFFF_FFFF});
  rw.push_back('{CSR_TIMEOUT_UDP, 32'h0, 32'hFFFF_FFFF});
  rw.push_back('{CSR_TICK_NS, 32'h0, 32'hFFFF_FFFF});
  rw.push_back('{CSR_ALERT_RATE, 32'hFFFF, 32'hFFFF});
  rw.push_back('{CSR_TABLE_BASE_LO, 32'h0, 32'hFFFF_FFFF});
  rw.push_back('{CSR_TABLE_BASE_HI, 32'h0, 32'hFF});
  rw.push_back('{CSR_SEGMENT_BASE_LO, 32'h0, 32'hFFFF_FFFF});
  rw.push_back('{CSR_SEGMENT_BASE_HI, 32'h0, 32'hFF});
  rw.push_back('{CSR_TIMER_BASE_LO, 32'h0, 32'hFFFF_FFFF});
  rw.push_back('{CSR_TIMER_BASE_HI, 32'h0, 32'hFF});
  rw.push_back('{CSR_HIT_BASE_LO, 32'h0, 32'hFFFF_FFFF});
  rw.push_back('{CSR_HIT_BASE_HI, 32'h0, 32'hFFFF_FFFF});
  rw.push_back('{CSR_HIT_SIZE, 32'h0, 32'h1F});
  rw.push_back('{CSR_HIT_PROD_LO, 32'h0, 32'hFFFF_FFFF});
  rw.push_back('{CSR_HIT_PROD_HI, 32'h0, 32'hFFFF_FFFF});
  rw.push_back('{CSR_HIT_CONS, 32'h0, 32'hFFFF_FFFF});
  rw.push_back('{CSR_EVT_BASE_LO, 32'h0, 32'hFFFF_FFFF});
  rw.push_back('{CSR_EVT_BASE_HI, 32'h0, 32'hFFFF_FFFF});
  rw.push_back('{CSR_EVT_SIZE, 32'h0, 32'h1F});
  rw.push_back('{CSR_EVT_PROD_LO, 32'h0, 32'hFFFF_FFFF});
  rw.push_back('{CSR_EVT_PROD_HI, 32'h0, 32'hFFFF_FFFF});
  rw.push_back('{CSR_EVT_CONS, 32'h0, 32'hFFFF_FFFF});
  rw.push_back('{CSR_LOAD_ADDR_LO, 32'h0, 32'hFFFF_FFFF});
  rw.push_back('{CSR_LOAD_ADDR_HI, 32'h0, 32'hFFFF_FFFF});

  // Reset values
  csr_expect(CSR_ID, 32'h4844_5049, "ID");
  csr_expect(CSR_VERSION, 32'h0001_0000, "VERSION");
  csr_expect(CSR_CTRL, 32'h0, "CTRL reset");
  csr_expect(CSR_STATUS, 32'h1, "STATUS reset");
  csr_expect(CSR_ERR_STATUS, 32'h0, "ERR_STATUS reset");
  csr_expect(CSR_IRQ_STATUS, 32'h0, "IRQ_STATUS reset");
  csr_expect(CSR_PAGES, 32'h0, "PAGES reset");
  foreach (rw[index]) csr_expect(rw[index].address, rw[index].reset_value, "reset value");
  for (int index = 0; index < COUNTERS; index++) begin
    csr_expect(CSR_COUNTERS + 12'(8 * index), 32'h0, "counter low reset");
    csr_expect(CSR_COUNTERS + 12'(8 * index + 4), 32'h0, "counter high reset");
  end

  // Read-write bits
  foreach (rw[index]) begin
    logic [31:0] pattern;
    pattern = $urandom();
    csr_write(rw[index].address, 32'hFFFF_FFFF);
    csr_expect(rw[index].address, rw[index].writable, "all ones");
    csr_write(rw[index].address, pattern);
    csr_expect(rw[index].address, pattern & rw[index].writable, "pattern");
  end

  // Byte strobes
  csr_write(CSR_TIMEOUT_EST, 32'h0);
  csr_write(CSR_TIMEOUT_EST, 32'h1122_3344, 4'b0010);
  csr_expect(CSR_TIMEOUT_EST, 32'h0000_3300, "strobe of byte 1");
  csr_write(CSR_TIMEOUT_EST, 32'hAABB_CCDD, 4'b1001);
  csr_expect(CSR_TIMEOUT_EST, 32'hAA00_33DD, "strobes of bytes 0 and 3");

  // Read-only registers ignore writes
  csr_write(CSR_ID, 32'h0);
  csr_write(CSR_VERSION, 32'h0);
  csr_write(CSR_STATUS, 32'hFFFF_FFFF);
  csr_write(CSR_PAGES, 32'hFFFF_FFFF);
  csr_write(CSR_COUNTERS + 12'd8, 32'hFFFF_FFFF);
  csr_expect(CSR_ID, 32'h4844_5049, "ID after write");
  csr_expect(CSR_VERSION, 32'h0001_0000, "VERSION after write");
  csr_expect(CSR_STATUS, 32'h1, "STATUS after write");
  csr_expect(CSR_COUNTERS + 12'd8, 32'h0, "counter after write");

  // Unmapped addresses read zero and take writes silently
  unmapped = '{12'h024, 12'h02C, 12'h0AC, 12'h0C8, 12'h108, 12'h3FC, 12'h5F8, 12'hFFC};
  foreach (unmapped[index]) begin
    csr_write(unmapped[index], 32'hFFFF_FFFF);
    csr_expect(unmapped[index], 32'h0, "unmapped");
  end

  // TABLE_BUCKETS saturates to its range
  csr_expect(CSR_TABLE_BUCKETS, 32'(BUCKET_BITS), "TABLE_BUCKETS reset");
  csr_write(CSR_TABLE_BUCKETS, 32'd12);
  csr_expect(CSR_TABLE_BUCKETS, 32'd12, "TABLE_BUCKETS in range");
  csr_write(CSR_TABLE_BUCKETS, 32'd3);
  csr_expect(CSR_TABLE_BUCKETS, 32'(TABLE_BUCKET_BITS_MIN), "TABLE_BUCKETS below range");
  csr_write(CSR_TABLE_BUCKETS, 32'hFFFF_FFFF);
  csr_expect(CSR_TABLE_BUCKETS, 32'(BUCKET_BITS), "TABLE_BUCKETS above range");

  // Control: ENABLE and PAUSE hold, TABLE_CLEAR pulses and reads zero
  fork
    begin
      repeat (40) begin
        @(posedge clk);
        if (clear_start) clears++;
      end
    end
    csr_write(CSR_CTRL, 32'h7);
  join
  csr_expect(CSR_CTRL, 32'h3, "CTRL after TABLE_CLEAR");
  if (clears != 1) fail($sformatf("TABLE_CLEAR gave %0d pulses", clears));
  if (!cfg.enable || !cfg.pause) fail("ENABLE or PAUSE not in the configuration");
  csr_write(CSR_CTRL, 32'h0);

  // Status inputs
  clear_busy = 1'b1;
  drained = 1'b0;
  csr_expect(CSR_STATUS, 32'h2, "STATUS with CLEAR_BUSY");
  clear_busy = 1'b0;
  drained = 1'b1;

  // Pages and their peak
  pages_in_use = 16'd100;
  wait_cycles(3);
  pages_in_use = 16'd300;
  wait_cycles(3);
  pages_in_use = 16'd50;
  wait_cycles(3);
  csr_expect(CSR_PAGES, {16'd300, 16'd50}, "PAGES");

  // Configuration fields
  for (int word = 0; word < 12; word++) csr_write(CSR_TOEPLITZ_KEY + 12'(4 * word), 32'(word + 1));
  csr_write(CSR_POLICY, 32'h66);
  csr_write(CSR_TABLE_BASE_LO, 32'h8765_4300);
  csr_write(CSR_TABLE_BASE_HI, 32'h12);
  csr_write(CSR_ERR_DROP, 32'h0000_1FFF);
  wait_cycles(2);
  for (int word = 0; word < 12; word++) begin
    if (cfg.toeplitz_key[383-32*word-:32] != 32'(word + 1)) begin
      fail($sformatf("secret word %0d is not at its place", word));
    end
  end
  if (cfg.untracked_verdict != VERDICT_DROP || cfg.syn_data_verdict != VERDICT_MIRROR ||
      cfg.skip_forward != 1'b0 || cfg.window_check != 1'b1 || cfg.disabled_drop != 1'b1) begin
    fail("POLICY fields not in the configuration");
  end
  if (cfg.table_base != 40'h12_8765_4300) fail("TABLE_BASE not in the configuration");
  if (cfg.err_drop != 13'h1FFE) fail("ERR_DROP bit 0 reached the configuration");

  // Write-one-to-clear error status, with the rings unconfigured so the error
  // records wait
  csr_write(CSR_HIT_SIZE, 0);
  csr_write(CSR_EVT_SIZE, 0);
  @(negedge clk);
  err_hbm_read = 1'b1;
  err_hbm_write = 1'b1;
  stat.table_full = 1'b1;
  @(negedge clk);
  err_hbm_read = 1'b0;
  err_hbm_write = 1'b0;
  stat.table_full = 1'b0;
  csr_expect(CSR_ERR_STATUS, 32'hB, "ERR_STATUS after errors");
  csr_write(CSR_ERR_STATUS, 32'h1);
  csr_expect(CSR_ERR_STATUS, 32'hA, "ERR_STATUS after clearing bit 0");
  csr_write(CSR_ERR_STATUS, 32'hFFFF_FFFF);
  csr_expect(CSR_ERR_STATUS, 32'h0, "ERR_STATUS cleared");
  csr_expect(CSR_IRQ_STATUS, 32'h4, "IRQ error bit");
  csr_write(CSR_IRQ_STATUS, 32'h4);
  csr_expect(CSR_IRQ_STATUS, 32'h0, "IRQ_STATUS cleared");

  regs_split_channels();
  regs_reset_access();
endtask

// Address and data of a write arrive apart, in either order, and a second
// address waits while the first write still lacks its data
task automatic regs_split_channels();
  int responses = 0;
  csr_write(CSR_TIMEOUT_EST, 32'h1357_9BDF, 4'hF, 0, 4);
  csr_expect(CSR_TIMEOUT_EST, 32'h1357_9BDF, "data after the address");
  csr_write(CSR_TIMEOUT_EST, 32'h2468_ACE0, 4'hF, 5, 0);
  csr_expect(CSR_TIMEOUT_EST, 32'h2468_ACE0, "address after the data");
  fork
    begin
      csr_aw(CSR_TIMEOUT_CLOSING);
      csr_aw(CSR_TIMEOUT_CLOSED);
    end
    begin
      csr_w(32'hCAFE_0001, 4'hF, 6);
      csr_w(32'hCAFE_0002);
    end
    while (responses < 2) begin
      @(posedge clk);
      if (csr_bus.bvalid && csr_bus.bready) responses++;
    end
  join
  @(negedge clk);
  csr_expect(CSR_TIMEOUT_CLOSING, 32'hCAFE_0001, "first of two queued writes");
  csr_expect(CSR_TIMEOUT_CLOSED, 32'hCAFE_0002, "second of two queued writes");
endtask

// No port takes a transfer during reset. The register slave's readies are
// registers, so a write and a read offered in the first cycle after reset
// are held by the master and taken at the second edge.
task automatic regs_reset_access();
  logic [31:0] data;
  @(negedge clk);
  rst_n = 1'b0;
  csr_bus.awvalid = 1'b1;
  csr_bus.awaddr = CSR_TIMEOUT_UDP;
  csr_bus.wvalid = 1'b1;
  csr_bus.wdata = 32'h0BAD_F00D;
  csr_bus.wstrb = 4'hF;
  csr_bus.arvalid = 1'b1;
  csr_bus.araddr = CSR_ID;
  repeat (5) begin
    @(negedge clk);
    if (csr_bus.awready || csr_bus.wready || csr_bus.arready) fail("register slave ready in reset");
    if (host_bus.awvalid || host_bus.wvalid || host_bus.arvalid) fail("host master valid in reset");
    if (csr_bus.bvalid || csr_bus.rvalid) fail("register response in reset");
  end

  // The next edge is the first one with reset released
  rst_n = 1'b1;
  @(posedge clk);
  if (csr_bus.awready || csr_bus.wready || csr_bus.arready) begin
    fail("register slave ready in the first cycle after reset, not from a register");
  end
  if (!host_bus.rready || !host_bus.bready) begin
    fail("host master not ready in the first cycle after reset");
  end
  @(negedge clk);
  if (!csr_bus.awready || !csr_bus.wready || !csr_bus.arready) begin
    fail("register slave not ready in the second cycle after reset");
  end
  @(negedge clk);
  if (csr_bus.awready || csr_bus.wready || csr_bus.arready) begin
    fail("first-cycle transfers not taken at the second edge");
  end
  csr_bus.awvalid = 1'b0;
  csr_bus.wvalid  = 1'b0;
  csr_bus.arvalid = 1'b0;
  while (!csr_bus.rvalid) @(negedge clk);
  if (csr_bus.rdata !== HD_ID_VALUE) fail($sformatf("first-cycle read gives %h", csr_bus.rdata));
  while (!csr_bus.bvalid) @(negedge clk);
  @(negedge clk);
  csr_expect(CSR_TIMEOUT_UDP, 32'h0BAD_F00D, "first-cycle write");
endtask

// ---------------------------------------------------------------------------
// Counters
// ---------------------------------------------------------------------------

task automatic run_counters();
  longint unsigned expected[COUNTERS];
  logic [63:0] value;

  foreach (expected[index]) expected[index] = 0;
  for (int step = 0; step < 3000; step++) begin
    hd_stat_t next;
    next = '0;
    next.rx_frame = $urandom_range(1);
    next.rx_bytes = LEN_W'($urandom_range(16383));
    next.tx_frame = $urandom_range(1);
    next.tx_bytes = LEN_W'($urandom_range(16383));
    next.drop_frame = $urandom_range(1);
    next.mirror_frame = $urandom_range(1);
    next.bypass_frame = $urandom_range(1);
    next.lookup = $urandom_range(1);
    next.cell_hit = $urandom_range(1);
    next.cell_miss = $urandom_range(1);
    next.ref_cap_drop = $urandom_range(1);
    next.page_limit_drop = $urandom_range(1);
    next.untracked = 5'($urandom_range(ENGINES));
    next.out_of_window = 5'($urandom_range(ENGINES));
    next.retransmit = 5'($urandom_range(ENGINES));
    next.held_drop = 5'($urandom_range(ENGINES));
    next.insert = $urandom_range(1);
    next.remove = $urandom_range(1);
    next.table_full = $urandom_range(1);
    next.refused_insert = $urandom_range(1);
    next.half_open_hit = $urandom_range(1);
    next.hbm_read = $urandom_range(1);
    next.hbm_write = $urandom_range(1);
    next.hits = 8'($urandom_range(255));
    next.flow_end = $urandom_range(1);
    next.mem_error = $urandom_range(1);
    next.err_class = ERR_CLASSES'($urandom());
    @(negedge clk);
    stat = next;
    expected[0] += next.rx_frame;
    expected[1] += next.rx_bytes;
    expected[2] += next.tx_frame;
    expected[3] += next.tx_bytes;
    expected[4] += next.drop_frame;
    expected[5] += next.mirror_frame;
    expected[6] += next.bypass_frame;
    expected[7] += next.lookup;
    expected[8] += next.cell_hit;
    expected[9] += next.cell_miss;
    expected[10] += next.ref_cap_drop;
    expected[11] += next.untracked;
    expected[12] += next.out_of_window;
    expected[13] += next.retransmit;
    expected[14] += next.held_drop;
    expected[15] += next.insert;
    expected[16] += next.remove;
    expected[17] += next.table_full;
    expected[CNT_REFUSED_INSERTS] += next.refused_insert;
    expected[18] += next.half_open_hit;
    expected[19] += next.hbm_read;
    expected[20] += next.hbm_write;
    expected[21] += next.hits;
    expected[25] += next.flow_end;
    expected[28] += next.mem_error;
    expected[29] += next.page_limit_drop;
    for (int class_index = 1; class_index < ERR_CLASSES; class_index++) begin
      expected[32+class_index] += next.err_class[class_index];
    end
  end
  @(negedge clk);
  stat = '0;
  wait_cycles(200);
  for (int index = 0; index < COUNTERS; index++) begin
    counter_read(index, value);
    if (value != expected[index]) begin
      fail($sformatf("counter %0d is %0d, expected %0d", index, value, expected[index]));
    end
  end

  // A low-word read latches the high word for the next high-word read
  counter_read(1, value);
  if (value[63:32] != 32'(expected[1] >> 32)) fail("latched high word differs");
endtask

// ---------------------------------------------------------------------------
// Rings: configuration, reader and records
// ---------------------------------------------------------------------------

localparam logic [63:0] HIT_BASE = 64'h0000_0002_2000_0000;
localparam logic [63:0] EVENT_BASE = 64'h0000_0003_3000_0800;
localparam logic [63:0] HIT_PROD_ADDRESS = 64'h0000_0004_0000_0000;
localparam logic [63:0] EVENT_PROD_ADDRESS = 64'h0000_0004_0000_0104;
localparam int RING_LOG2 = 12;

typedef byte unsigned bytes_t[$];

bytes_t hit_expected[ENGINES][$];
bytes_t event_expected[$];
int ring_cons[2];
int hit_pads = 0;
int ring_records[2];
int max_used[2];

task automatic rings_setup();
  csr_write(CSR_HIT_BASE_LO, HIT_BASE[31:0]);
  csr_write(CSR_HIT_BASE_HI, HIT_BASE[63:32]);
  csr_write(CSR_HIT_SIZE, RING_LOG2);
  csr_write(CSR_HIT_PROD_LO, HIT_PROD_ADDRESS[31:0]);
  csr_write(CSR_HIT_PROD_HI, HIT_PROD_ADDRESS[63:32]);
  csr_write(CSR_HIT_CONS, 0);
  csr_write(CSR_EVT_BASE_LO, EVENT_BASE[31:0]);
  csr_write(CSR_EVT_BASE_HI, EVENT_BASE[63:32]);
  csr_write(CSR_EVT_SIZE, RING_LOG2);
  csr_write(CSR_EVT_PROD_LO, EVENT_PROD_ADDRESS[31:0]);
  csr_write(CSR_EVT_PROD_HI, EVENT_PROD_ADDRESS[63:32]);
  csr_write(CSR_EVT_CONS, 0);
  ring_cons[0] = 0;
  ring_cons[1] = 0;
  ring_records[0] = 0;
  ring_records[1] = 0;
  max_used[0] = 0;
  max_used[1] = 0;
endtask

function automatic bytes_t beats_to_bytes(hit_beat_t beats);
  bytes_t data;
  foreach (beats[index]) begin
    for (int lane = 0; lane < 16; lane++) data.push_back(beats[index][8*lane+:8]);
  end
  return data;
endfunction

// A hit block as the engines send it, with its expected bytes
task automatic send_hit_block(int engine, int entries);
  hd_hit_hdr_t header;
  hit_beat_t beats;
  logic [HOST_DATA_W-1:0] word;
  header = '0;
  header.marker = HIT_MARKER;
  header.entries = 16'(entries);
  header.dir = 8'($urandom_range(1));
  header.flags = 8'($urandom_range(1));
  header.engine = 16'(engine);
  header.slot = $urandom();
  header.flow_id = $urandom();
  header.base_offset = {$urandom(), $urandom()};
  header.timestamp = {$urandom(), $urandom()};
  beats.push_back(header[127:0]);
  beats.push_back(header[255:128]);
  word = '0;
  for (int index = 0; index < entries; index++) begin
    word[32*(index%4)+:32] = $urandom();
    if (index % 4 == 3 || index == entries - 1) begin
      beats.push_back(word);
      word = '0;
    end
  end
  hit_expected[engine].push_back(beats_to_bytes(beats));
  hit_queue[engine].push_back(beats);
endtask

// An event record and its bytes in the ring layout of the specification
task automatic send_event(int source, hd_event_type_e kind);
  hd_event_t record;
  bytes_t data;
  for (int word = 0; word < EVENT_W / 32; word++) record[32*word+:32] = $urandom();
  record.hdr.kind = kind;
  event_queue[source].push_back(record);
  data.push_back(record.hdr.kind);
  data.push_back(record.hdr.reason);
  for (int index = 0; index < 2; index++) data.push_back(record.hdr.flags[8*index+:8]);
  for (int index = 0; index < 4; index++) data.push_back(record.hdr.count[8*index+:8]);
  for (int index = 0; index < 4; index++) data.push_back(record.hdr.slot[8*index+:8]);
  for (int index = 0; index < 4; index++) data.push_back(record.hdr.flow_id[8*index+:8]);
  for (int index = 0; index < 8; index++) data.push_back(record.hdr.time_ns[8*index+:8]);
  for (int index = 0; index < EVENT_BODY_W / 8; index++) data.push_back(record.body[8*index+:8]);
  if (kind != EVENT_ALERT) event_expected.push_back(data);
endtask

// Read what the producer offset shows, as software would, and move CONS
task automatic ring_read(int ring, output bytes_t records[$]);
  logic [63:0] prod_address;
  prod_address = (ring == 0) ? HIT_PROD_ADDRESS : EVENT_PROD_ADDRESS;
  ring_read_to(ring, int'(peek32(prod_address)), records);
endtask

// Software that learns a producer offset only from answered writes
int acked_prod[2] = '{0, 0};

always @(posedge clk) begin
  if (rst_n && host_bus.bvalid && host_bus.bready) begin
    if (b_address == HIT_PROD_ADDRESS) acked_prod[0] = int'(b_value);
    if (b_address == EVENT_PROD_ADDRESS) acked_prod[1] = int'(b_value);
  end
end

task automatic ring_read_to(int ring, int prod, output bytes_t records[$]);
  logic [63:0] base;
  int size;
  int used;
  base = (ring == 0) ? HIT_BASE : EVENT_BASE;
  size = 1 << RING_LOG2;
  records.delete();
  if (prod >= size || prod % 16 != 0) begin
    fail($sformatf("ring %0d producer offset %0d out of range", ring, prod));
    return;
  end
  used = (prod - ring_cons[ring] + size) % size;
  if (used > max_used[ring]) max_used[ring] = used;
  while (ring_cons[ring] != prod) begin
    bytes_t data;
    int length;
    logic [63:0] start;
    start = base + 64'(ring_cons[ring]);
    if (ring == 0) begin
      logic [15:0] marker;
      marker = {peek(start + 1), peek(start)};
      if (marker == 16'h4850) begin
        hit_pads++;
        ring_cons[ring] = 0;
        continue;
      end
      if (marker != HIT_MARKER) begin
        fail($sformatf("hit ring offset %0d holds marker %h", ring_cons[ring], marker));
        return;
      end
      length = 32 + 16 * ((int'({peek(start + 3), peek(start + 2)}) + 3) / 4);
    end else begin
      if (peek(start) == 8'd0) begin
        ring_cons[ring] = 0;
        continue;
      end
      length = 128;
    end
    if (ring_cons[ring] + length > size) begin
      fail($sformatf("ring %0d record at %0d runs past the end", ring, ring_cons[ring]));
      return;
    end
    for (int index = 0; index < length; index++) data.push_back(peek(start + 64'(index)));
    records.push_back(data);
    ring_records[ring]++;
    ring_cons[ring] = (ring_cons[ring] + length) % size;
  end
  csr_write((ring == 0) ? CSR_HIT_CONS : CSR_EVT_CONS, 32'(ring_cons[ring]));
endtask

task automatic check_hits(bytes_t records[$]);
  foreach (records[index]) begin
    int engine;
    engine = int'({records[index][7], records[index][6]});
    if (engine >= ENGINES || hit_expected[engine].size() == 0) begin
      fail($sformatf("hit block from unexpected engine %0d", engine));
      continue;
    end
    if (records[index] != hit_expected[engine][0]) begin
      fail($sformatf("hit block of engine %0d differs from the one sent", engine));
    end
    void'(hit_expected[engine].pop_front());
  end
endtask

task automatic check_events(bytes_t records[$]);
  foreach (records[index]) begin
    int found = -1;
    // Sources interleave, so match on the whole record
    foreach (event_expected[candidate]) begin
      if (found < 0 && records[index] == event_expected[candidate]) found = candidate;
    end
    if (found < 0) begin
      fail($sformatf("event record of kind %0d not sent", records[index][0]));
    end else begin
      event_expected.delete(found);
    end
  end
endtask

function automatic int hits_left();
  int left = 0;
  for (int engine = 0; engine < ENGINES; engine++) left += hit_expected[engine].size();
  return left;
endfunction

task automatic run_rings();
  bytes_t records[$];
  logic [63:0] value;
  int waited = 0;

  host_ready_pct = 70;
  source_pct = 60;
  rings_setup();
  for (int index = 0; index < 160; index++) begin
    send_hit_block($urandom_range(ENGINES - 1), $urandom_range(64));
  end
  for (int index = 0; index < 70; index++) begin
    send_event($urandom_range(EVENT_SOURCES - 1), ($urandom_range(1
               ) == 0) ? EVENT_EVICTION : EVENT_FLOW_END);
  end

  // Software sleeps first, so both rings fill and stall their sources
  wait_cycles(4000);
  ring_read(0, records);
  check_hits(records);
  ring_read(1, records);
  check_events(records);
  while ((hits_left() > 0 || event_expected.size() > 0) && waited < 200) begin
    wait_cycles($urandom_range(50, 400));
    ring_read(0, records);
    check_hits(records);
    ring_read(1, records);
    check_events(records);
    waited++;
  end
  if (hits_left() != 0) fail($sformatf("%0d hit blocks never reached the ring", hits_left()));
  if (event_expected.size() != 0) begin
    fail($sformatf("%0d event records never reached the ring", event_expected.size()));
  end
  if (hit_pads == 0) fail("no pad record was written");
  if (max_used[0] > (1 << RING_LOG2) - 32) fail("hit ring filled past its last record");
  if (max_used[1] > (1 << RING_LOG2) - 128) fail("event ring filled past its last record");
  counter_read(CNT_HIT_RING_STALL, value);
  if (value == 0) fail("hit ring stall counter did not move");
  counter_read(CNT_EVT_RING_STALL, value);
  if (value == 0) fail("event ring stall counter did not move");
  counter_read(CNT_EVICTIONS, value);
  if (value == 0) fail("eviction counter did not move");
  $display("%s: %0d hit blocks, %0d events, %0d pads, peak use %0d and %0d bytes", TEST,
           ring_records[0], ring_records[1], hit_pads, max_used[0], max_used[1]);
endtask

// ---------------------------------------------------------------------------
// Interrupt
// ---------------------------------------------------------------------------

task automatic run_irq();
  bytes_t records[$];
  logic [31:0] data;
  longint start;

  rings_setup();
  csr_write(CSR_IRQ_ENABLE, 32'h7);
  csr_write(CSR_IRQ_COUNT, 3);

  // Coalescing count: the event bit rises with the third record
  for (int index = 0; index < 2; index++) begin
    send_event(0, EVENT_FLOW_END);
    wait_cycles(200);
  end
  csr_expect(CSR_IRQ_STATUS, 32'h0, "event bit before the count");
  if (irq) fail("irq before the count");
  send_event(0, EVENT_FLOW_END);
  wait_cycles(200);
  csr_expect(CSR_IRQ_STATUS, 32'h2, "event bit at the count");
  if (!irq) fail("irq low with an enabled status bit");
  csr_write(CSR_IRQ_STATUS, 32'h2);
  csr_expect(CSR_IRQ_STATUS, 32'h0, "event bit cleared");
  wait_cycles(3);
  if (irq) fail("irq high after clear");

  // Coalescing timer: one record, IRQ_TIMER of 3 units of 1,024 ns
  csr_write(CSR_IRQ_COUNT, 100);
  csr_write(CSR_IRQ_TIMER, 3);
  send_event(1, EVENT_EVICTION);
  start = cycle;
  while (!irq && cycle - start < 5000) @(posedge clk);
  if (!irq) begin
    fail("timer never raised the event bit");
  end else if ((cycle - start) * 2 < 2 * 1024 || (cycle - start) * 2 > 5 * 1024) begin
    fail($sformatf("timer raised the bit after %0d ns", (cycle - start) * 2));
  end
  csr_write(CSR_IRQ_STATUS, 32'h3);

  // Hit ring bit
  csr_write(CSR_IRQ_COUNT, 1);
  send_hit_block(5, 9);
  wait_cycles(200);
  csr_expect(CSR_IRQ_STATUS, 32'h1, "hit bit");
  csr_write(CSR_IRQ_STATUS, 32'h1);

  ring_read(0, records);
  check_hits(records);
  ring_read(1, records);
  check_events(records);

  // Error bit and its error record, with enable masking
  csr_write(CSR_IRQ_ENABLE, 32'h3);
  @(negedge clk);
  err_hbm_write = 1'b1;
  @(negedge clk);
  err_hbm_write = 1'b0;
  wait_cycles(200);
  csr_read(CSR_IRQ_STATUS, data);
  if (!data[IRQ_ERROR]) fail("error bit not set");
  csr_expect(CSR_ERR_STATUS, 32'h2, "HBM write error bit");
  csr_write(CSR_IRQ_STATUS, 32'h3);
  wait_cycles(3);
  if (irq) fail("irq from a disabled bit");
  csr_write(CSR_IRQ_ENABLE, 32'h4);
  wait_cycles(3);
  if (!irq) fail("irq low with the error bit enabled");

  // The error record has the header only: kind, reason and no slot
  ring_read(1, records);
  if (records.size() != 1 || records[0][0] != EVENT_ERROR || records[0][1] != MEMERR_HBM_WRITE ||
      {records[0][11], records[0][10], records[0][9], records[0][8]} != 32'hFFFF_FFFF) begin
    fail("HBM write error record missing or wrong");
  end

  // A poisoned read is an HBM read error, and its two pulses give one record
  csr_write(CSR_ERR_STATUS, 32'h1F);
  @(negedge clk);
  err_poisoned = 1'b1;
  @(negedge clk);
  err_poisoned = 1'b0;
  wait_cycles(20);
  @(negedge clk);
  err_hbm_read = 1'b1;
  err_poisoned = 1'b1;
  @(negedge clk);
  err_hbm_read = 1'b0;
  err_poisoned = 1'b0;
  wait_cycles(200);
  csr_expect(CSR_ERR_STATUS, 32'h1, "HBM read error bit after poisoned reads");
  ring_read(1, records);
  if (records.size() != 2) fail($sformatf("%0d records for two poisoned reads", records.size()));
  foreach (records[index]) begin
    if (records[index][0] != EVENT_ERROR || records[index][1] != MEMERR_HBM_READ) begin
      fail($sformatf("poisoned read gives kind %0d reason %0d", records[index][0], records[index][1]
           ));
    end
  end
  if (event_expected.size() != 0 || hits_left() != 0) fail("records missing");
endtask

// An interrupt handler with IRQ_COUNT 1 and slow write responses. On irq it
// clears IRQ_STATUS, then takes the records up to the producer offsets
// whose writes have been answered. A ring bit set before the producer write
// that publishes its record is answered leaves that record untaken with irq
// low, which the end of the test finds.
task automatic run_irq_answer();
  bytes_t records[$];
  bit     sending = 1'b1;
  int     handled = 0;
  int     taken = 0;
  int     hit_blocks = 0;
  int     events = 0;

  b_delay_min = 5;
  b_delay_max = 120;
  rings_setup();
  csr_write(CSR_IRQ_COUNT, 1);
  csr_write(CSR_IRQ_ENABLE, 32'h3);
  fork
    begin
      for (int index = 0; index < 300; index++) begin
        if ($urandom_range(1)) begin
          send_hit_block($urandom_range(ENGINES - 1), $urandom_range(12, 1));
          hit_blocks++;
        end else begin
          send_event($urandom_range(EVENT_SOURCES - 1), EVENT_FLOW_END);
          events++;
        end
        wait_cycles($urandom_range(150));
      end
      sending = 1'b0;
    end
    begin
      longint quiet_since;
      quiet_since = cycle;
      while (sending || cycle - quiet_since < 3000) begin
        @(posedge clk);
        if (irq) begin
          csr_write(CSR_IRQ_STATUS, 32'h3);
          for (int ring = 0; ring < 2; ring++) begin
            ring_read_to(ring, acked_prod[ring], records);
            if (ring == 0) check_hits(records);
            else check_events(records);
            taken += records.size();
          end
          handled++;
          quiet_since = cycle;
        end
      end
    end
  join
  $display("IRQ %0d interrupts handled, %0d of %0d records taken", handled, taken,
           hit_blocks + events);
  for (int ring = 0; ring < 2; ring++) begin
    if (acked_prod[ring] != ring_cons[ring]) begin
      fail($sformatf("ring %0d: records published up to %0d and taken up to %0d with irq low",
                     ring, acked_prod[ring], ring_cons[ring]));
    end
  end
  if (taken != hit_blocks + events) fail("records left untaken");
endtask

// ---------------------------------------------------------------------------
// Alert limiter
// ---------------------------------------------------------------------------

localparam int ALERT_BURST = 16;
localparam int LIMIT_RATE = 1000;
localparam int LIMIT_NS_PER_TOKEN = 1_000_000 / LIMIT_RATE;

function automatic logic [31:0] alert_count(bytes_t record);
  return {record[7], record[6], record[5], record[4]};
endfunction

// Read the event ring and add up its alerts and their suppressed counts
task automatic limiter_read(inout int passed, inout longint counted);
  bytes_t records[$];
  ring_read(1, records);
  foreach (records[index]) begin
    if (records[index][0] != 8'(EVENT_ALERT)) begin
      fail($sformatf("record of kind %0d among the alerts", records[index][0]));
    end
    passed++;
    counted += longint'(alert_count(records[index]));
  end
endtask

task automatic run_limiter();
  bytes_t records[$];
  logic [63:0] value;
  int passed = 0;
  int sent = 0;
  longint counted = 0;
  longint start;
  longint cycles;

  rings_setup();
  csr_write(CSR_ALERT_RATE, LIMIT_RATE);

  // A burst from a full bucket while the host port is slow. The burst passes
  // whole and the rest is suppressed, all at one alert a cycle.
  host_ready_pct = 5;
  start = cycle;
  for (int index = 0; index < 60; index++) send_event(index % EVENT_SOURCES, EVENT_ALERT);
  sent += 60;
  while ((event_queue[0].size() + event_queue[1].size() + event_queue[2].size() != 0 ||
          event_bus[0].valid || event_bus[1].valid || event_bus[2].valid) && cycle - start < 2000) begin
    @(posedge clk);
  end
  cycles = cycle - start;
  $display("LIMITER burst of 60 alerts taken in %0d cycles", cycles);
  if (cycles > 70) fail($sformatf("a burst of 60 alerts took %0d cycles", cycles));
  host_ready_pct = 100;
  wait_cycles(300);
  limiter_read(passed, counted);
  if (passed < ALERT_BURST || passed > ALERT_BURST + 1) begin
    fail($sformatf("%0d alerts of a burst passed, expected %0d or %0d", passed, ALERT_BURST,
                   ALERT_BURST + 1));
  end

  // A steady stream of one alert each 20 cycles passes at the rate
  begin
    int stream_start = passed;
    int expected;
    start = cycle;
    for (int part = 0; part < 4; part++) begin
      for (int index = 0; index < 250; index++) begin
        send_event(index % EVENT_SOURCES, EVENT_ALERT);
        wait_cycles(20);
      end
      limiter_read(passed, counted);
    end
    sent += 1000;
    expected = int'((cycle - start) * 2 / LIMIT_NS_PER_TOKEN);
    $display("LIMITER %0d of 1000 alerts passed in %0d cycles, %0d tokens gained", passed - stream_start,
             cycle - start, expected);
    if (passed - stream_start < expected - 1 || passed - stream_start > expected + 2) begin
      fail($sformatf("%0d alerts of the stream passed, expected %0d", passed - stream_start, expected));
    end
  end

  // A later alert carries the count of the stream's last suppressed ones
  wait_cycles(2 * LIMIT_NS_PER_TOKEN);
  send_event(0, EVENT_ALERT);
  sent++;
  wait_cycles(300);
  limiter_read(passed, counted);
  counter_read(CNT_ALERTS, value);
  if (value != sent) fail($sformatf("ALERTS %0d, expected %0d", value, sent));
  counter_read(CNT_ALERTS_DROPPED, value);
  if (value != sent - passed) fail($sformatf("ALERTS_DROPPED %0d, expected %0d", value, sent - passed));
  if (value != counted) fail($sformatf("suppressed counts add up to %0d, ALERTS_DROPPED %0d", counted, value));

  // With no rate left, two records of a third source wait for a slow host
  // port while 600 alerts arrive from the other two. The suppressed alerts
  // must be taken at one a cycle, not behind the waiting records.
  csr_write(CSR_ALERT_RATE, 32'h0);
  for (int index = 0; index < ALERT_BURST + 4; index++) send_event(index % 2, EVENT_ALERT);
  wait_cycles(300);
  ring_read(1, records);
  host_ready_pct = 1;
  send_event(2, EVENT_EVICTION);
  send_event(2, EVENT_EVICTION);
  wait_cycles(4);
  start = cycle;
  for (int index = 0; index < 600; index++) send_event(index % 2, EVENT_ALERT);
  while (event_queue[0].size() + event_queue[1].size() != 0 || event_bus[0].valid ||
         event_bus[1].valid) begin
    @(posedge clk);
  end
  cycles = cycle - start;
  $display("LIMITER 600 suppressed alerts taken in %0d cycles", cycles);
  if (cycles > 660) fail($sformatf("600 suppressed alerts took %0d cycles", cycles));
  host_ready_pct = 100;
  wait_cycles(600);
  ring_read(1, records);
  if (records.size() != 2) fail($sformatf("%0d records after the flood, expected 2", records.size()));
  check_events(records);
endtask

// ---------------------------------------------------------------------------
// Loader
// ---------------------------------------------------------------------------

typedef logic [31:0] load_key_t;

// Build an image in host memory and the table writes it must produce
task automatic build_image(logic [63:0] address, int states, int entries,
                           output logic [31:0] expected[load_key_t]);
  int classes[256];
  int index_start[];
  int index_count[];
  int next_free = 0;
  expected.delete();
  index_start = new[states];
  index_count = new[states];
  for (int offset = 0; offset < 32768 + 64 * states; offset++) poke(address + 64'(offset), 8'h00);
  for (int index = 0; index < 4; index++) begin
    poke(address + 64'(index), 8'(32'h4341_4448 >> (8 * index)));
    poke(address + 64'(4 + index), 8'(states >> (8 * index)));
    poke(address + 64'(8 + index), 8'(entries >> (8 * index)));
  end
  for (int value = 0; value < 256; value++) begin
    classes[value] = $urandom_range(31);
    poke(address + 64'(64 + value), 8'(classes[value]));
    expected[{LOAD_CLASS_MAP, 30'(value)}] = 32'(classes[value]);
  end
  for (int pattern = 0; pattern < PATTERNS; pattern++) begin
    int action;
    action = $urandom_range(2);
    poke(address + 64'(320 + pattern), 8'(action));
    expected[{LOAD_ACTION, 30'(pattern)}] = 32'(action);
  end
  for (int state = 0; state < states; state++) begin
    int count;
    count = $urandom_range(3);
    if (next_free + count > entries) count = entries - next_free;
    index_start[state] = next_free;
    index_count[state] = count;
    next_free += count;
    for (int index = 0; index < 4; index++) begin
      poke(address + 64'(1024 + 4 * state + index),
           8'(((count << 16) | index_start[state]) >> (8 * index)));
    end
    expected[{LOAD_OUTPUT_LIST, 30'(state)}] = 32'((count << 16) | index_start[state]);
  end
  for (int entry = 0; entry < entries; entry++) begin
    int pattern;
    pattern = $urandom_range(PATTERNS - 1);
    poke(address + 64'(17408 + 2 * entry), 8'(pattern));
    poke(address + 64'(17408 + 2 * entry + 1), 8'(pattern >> 8));
    expected[{LOAD_OUTPUT_LIST, 30'((1<<16)|entry)}] = 32'(pattern);
  end
  for (int state = 0; state < states; state++) begin
    for (int class_index = 0; class_index < 32; class_index++) begin
      int next;
      next = $urandom_range(states - 1);
      poke(address + 64'(32768 + 64 * state + 2 * class_index), 8'(next));
      poke(address + 64'(32768 + 64 * state + 2 * class_index + 1), 8'(next >> 8));
      // The engine's transition entry carries a flag that the next state has outputs
      expected[{
        LOAD_TRANSITION, 30'(32*state+class_index)
      }] = 32'(next) | ((index_count[next] != 0) ? 32'h1000 : 32'h0);
    end
  end
endtask

task automatic wait_load(int limit);
  logic [31:0] data;
  int waited = 0;
  csr_read(CSR_STATUS, data);
  while (data[STATUS_LOAD_BUSY] && waited < limit) begin
    wait_cycles(500);
    csr_read(CSR_STATUS, data);
    waited++;
  end
  if (data[STATUS_LOAD_BUSY]) fail("load never finished");
endtask

task automatic check_load(logic [31:0] expected[load_key_t]);
  logic [31:0] seen[load_key_t];
  foreach (load_log[index]) begin
    load_key_t key;
    key = {load_log[index].target, 13'b0, load_log[index].address};
    if (seen.exists(key)) fail($sformatf("table entry %h written twice", key));
    seen[key] = load_log[index].data;
  end
  foreach (expected[key]) begin
    load_key_t written;
    written = {key[31:30], 13'b0, key[16:0]};
    if (!seen.exists(written)) begin
      fail($sformatf("table entry %h never written", key));
    end else if (seen[written] != expected[key]) begin
      fail($sformatf("table entry %h written %h, expected %h", key, seen[written], expected[key]));
    end
  end
  if (seen.size() != expected.size()) begin
    fail($sformatf("%0d table writes, expected %0d", seen.size(), expected.size()));
  end
endtask

task automatic run_loader();
  localparam logic [63:0] IMAGE = 64'h0000_0005_4000_0FF0;
  logic [31:0] expected[load_key_t];
  logic [31:0] data;
  int reads_before;

  host_ready_pct = 60;
  read_gap_pct   = 30;
  build_image(IMAGE, 37, 50, expected);
  csr_write(CSR_LOAD_ADDR_LO, IMAGE[31:0]);
  csr_write(CSR_LOAD_ADDR_HI, IMAGE[63:32]);

  // Refused while not drained
  drained = 1'b0;
  reads_before = reads_seen;
  csr_write(CSR_CTRL, 32'h8);
  wait_cycles(100);
  csr_expect(CSR_STATUS, 32'h10, "STATUS after a refused load");
  if (reads_seen != reads_before || load_log.size() != 0) fail("refused load touched memory");

  // Drained: the whole image
  if (load_number != '0) fail("load number not zero after reset");
  drained = 1'b1;
  csr_write(CSR_CTRL, 32'h8);
  wait_load(200);
  csr_expect(CSR_STATUS, 32'h109, "STATUS after the load");
  if (load_number != 8'd1) fail($sformatf("load number %0d after the first load", load_number));
  csr_expect(CSR_ERR_STATUS, 32'h0, "ERR_STATUS after the load");
  check_load(expected);

  // Admission stops from the accepted LOAD_START until the load ends. A
  // frame taken in the cycle of the write shows as DRAINED low from the
  // second cycle after it, and the tables must wait until it drains.
  load_log.delete();
  begin
    int open_writes = 0;
    int open_cycles = 0;
    int early_writes = 0;
    bit watching = 1'b1;
    fork
      csr_write(CSR_CTRL, 32'h8);
      begin
        @(posedge clk iff csr_bus.bvalid);
        drained = 1'b0;
        repeat (100) begin
          @(posedge clk);
          if (!cfg.pause) open_cycles++;
          if (load_bus.valid) early_writes++;
        end
        drained = 1'b1;
      end
      while (watching) begin
        @(posedge clk);
        if (load_bus.valid && !cfg.pause) open_writes++;
      end
      begin
        wait_cycles(150);
        wait_load(200);
        watching = 1'b0;
      end
    join
    if (open_cycles != 0) fail($sformatf("admission open for %0d cycles of a load", open_cycles));
    if (early_writes != 0) fail($sformatf("%0d table writes before the block drained", early_writes));
    if (open_writes != 0) fail($sformatf("%0d table writes with admission open", open_writes));
  end
  wait_cycles(2);
  if (cfg.pause) fail("admission still stopped after the load");
  csr_expect(CSR_STATUS, 32'h209, "STATUS after the second load");
  check_load(expected);

  // A host read error ends the load with the loader and host error bits
  load_log.delete();
  read_error[IMAGE+64'd32768+64'd1024] = 1'b1;
  csr_write(CSR_CTRL, 32'h8);
  wait_load(200);
  csr_read(CSR_STATUS, data);
  if (data[STATUS_LOAD_DONE]) fail("LOAD_DONE after a read error");
  csr_read(CSR_ERR_STATUS, data);
  if (!data[ERRST_LOADER] || !data[ERRST_HOST]) fail("read error not in ERR_STATUS");
  read_error.delete();
  csr_write(CSR_ERR_STATUS, 32'h1F);

  // A bad magic number is a loader error
  poke(IMAGE, 8'h00);
  csr_write(CSR_CTRL, 32'h8);
  wait_load(20);
  csr_read(CSR_ERR_STATUS, data);
  if (!data[ERRST_LOADER]) fail("bad magic not refused");
  csr_read(CSR_STATUS, data);
  if (data[STATUS_LOAD_DONE]) fail("LOAD_DONE with a bad image");
  if (data[STATUS_LOAD_NUMBER+:LOAD_W] != 8'd2 || load_number != 8'd2) begin
    fail($sformatf("failed loads moved the load number to %0d", load_number));
  end
  csr_write(CSR_ERR_STATUS, 32'h1F);

  // Small images until the load number wraps
  host_ready_pct = 100;
  read_gap_pct   = 0;
  build_image(IMAGE, 1, 0, expected);
  // The floor is kept one ahead of the new number, as the sweep would move it
  for (int load = 3; load <= 258; load++) begin
    load_floor = 8'(load + 1);
    csr_write(CSR_CTRL, 32'h8);
    wait_load(20);
    csr_read(CSR_STATUS, data);
    if (!data[STATUS_LOAD_DONE] || data[STATUS_LOAD_NUMBER+:LOAD_W] != 8'(load) ||
        load_number != 8'(load)) begin
      fail($sformatf("STATUS %h and load number %0d after load %0d", data, load_number, load));
      break;
    end
  end
  csr_expect(CSR_ERR_STATUS, 32'h0, "ERR_STATUS after the small loads");

  // A load whose new number would equal the floor is refused
  load_floor = load_number + 8'd1;
  csr_write(CSR_CTRL, 32'h8);
  repeat (20) @(posedge clk);
  csr_read(CSR_STATUS, data);
  if (!data[STATUS_LOAD_REFUSED] || data[STATUS_LOAD_BUSY] || load_number != 8'd2 ||
      data[23:16] != load_floor) begin
    fail($sformatf("STATUS %h and load number %0d with the floor next", data, load_number));
  end
endtask

// ---------------------------------------------------------------------------
// Segment store counters and eviction records
// ---------------------------------------------------------------------------

// An eviction record as the segment store raises it: reason, freed chunks,
// slot and up to eight skipped ranges
task automatic send_eviction(int source, int ranges, output hd_event_t record);
  hd_evict_body_t body;
  bytes_t data;
  int reasons[3] = '{2, 3, 5};
  record = '0;
  record.hdr.kind = EVENT_EVICTION;
  record.hdr.reason = 8'(reasons[$urandom_range(2)]);
  record.hdr.count = $urandom_range(4096);
  record.hdr.slot = ($urandom_range(3) == 0) ? 32'hFFFF_FFFF : 32'($urandom_range(1 << 23));
  record.hdr.flow_id = $urandom();
  record.hdr.time_ns = {$urandom(), $urandom()};
  body = '0;
  for (int index = 0; index < ranges; index++) begin
    body.ranges[index].valid = 1'b1;
    body.ranges[index].dir = 1'($urandom_range(1));
    body.ranges[index].length = 24'($urandom_range(1 << 20, 1));
    body.ranges[index].start_seq = $urandom();
  end
  record.body = body;
  event_queue[source].push_back(record);

  // Bytes as software reads them: the header, then from byte 24 eight
  // ranges of start sequence (4), length (3) and a byte with the direction
  // in bit 6 and the valid mark in bit 7, then zeros to 128 bytes
  data.push_back(8'(EVENT_EVICTION));
  data.push_back(record.hdr.reason);
  for (int index = 0; index < 2; index++) data.push_back(record.hdr.flags[8*index+:8]);
  for (int index = 0; index < 4; index++) data.push_back(record.hdr.count[8*index+:8]);
  for (int index = 0; index < 4; index++) data.push_back(record.hdr.slot[8*index+:8]);
  for (int index = 0; index < 4; index++) data.push_back(record.hdr.flow_id[8*index+:8]);
  for (int index = 0; index < 8; index++) data.push_back(record.hdr.time_ns[8*index+:8]);
  for (int index = 0; index < HOLDER_RUNS; index++) begin
    logic [31:0] start;
    logic [23:0] length;
    bit valid;
    bit dir;
    valid  = index < ranges;
    start  = valid ? body.ranges[index].start_seq : '0;
    length = valid ? body.ranges[index].length : '0;
    dir    = valid && body.ranges[index].dir;
    for (int lane = 0; lane < 4; lane++) data.push_back(start[8*lane+:8]);
    for (int lane = 0; lane < 3; lane++) data.push_back(length[8*lane+:8]);
    data.push_back({valid, dir, 6'd0});
  end
  while (data.size() < 128) data.push_back(8'd0);
  event_expected.push_back(data);
endtask

task automatic run_segment();
  longint unsigned held = 0;
  longint unsigned held_drops = 0;
  longint unsigned unchecked = 0;
  longint unsigned conflicts = 0;
  longint unsigned seg_errors = 0;
  int evictions = 0;
  int waited = 0;
  bytes_t records[$];
  logic [63:0] value;
  hd_event_t record;

  // Counters: the store's pulses beside the engines' held drops. The store's
  // own held-drop and eviction pulses count nowhere, because the engines and
  // the event records count the same events.
  for (int step = 0; step < 2000; step++) begin
    hd_stat_t next;
    hd_seg_stat_t next_seg;
    next = '0;
    next.held_drop = 5'($urandom_range(ENGINES));
    next_seg = '0;
    next_seg.held = $urandom_range(1);
    next_seg.held_drop = $urandom_range(1);
    next_seg.unchecked = $urandom_range(3) == 0;
    next_seg.conflict = $urandom_range(3) == 0;
    next_seg.eviction = $urandom_range(1);
    next_seg.copy_error = $urandom_range(7) == 0;
    @(negedge clk);
    stat = next;
    seg_stat = next_seg;
    held += next_seg.held;
    held_drops += next.held_drop;
    unchecked += next_seg.unchecked;
    conflicts += next_seg.conflict;
    seg_errors += next_seg.copy_error;
  end
  @(negedge clk);
  stat = '0;
  seg_stat = '0;
  wait_cycles(200);
  counter_read(CNT_HELD_SEGMENTS, value);
  if (value != held) fail($sformatf("HELD_SEGMENTS %0d, expected %0d", value, held));
  counter_read(CNT_HELD_DROPS, value);
  if (value != held_drops) fail($sformatf("HELD_DROPS %0d, expected %0d", value, held_drops));
  counter_read(CNT_UNCHECKED, value);
  if (value != unchecked) fail($sformatf("UNCHECKED %0d, expected %0d", value, unchecked));
  counter_read(CNT_CONFLICTS, value);
  if (value != conflicts) fail($sformatf("CONFLICTS %0d, expected %0d", value, conflicts));
  counter_read(CNT_SEGMENT_ERRORS, value);
  if (value != seg_errors) fail($sformatf("SEGMENT_ERRORS %0d, expected %0d", value, seg_errors));
  // The store's eviction pulses alone move no counter, the records do
  counter_read(CNT_EVICTIONS, value);
  if (value != 0) fail($sformatf("EVICTIONS %0d before any eviction record", value));

  // Eviction records from the last source, beside flow-end records from the
  // others, through a ring that fills and stalls every source
  host_ready_pct = 60;
  source_pct = 70;
  rings_setup();
  for (int index = 0; index < 60; index++) begin
    if ($urandom_range(1) == 0) begin
      send_eviction(EVENT_SOURCES - 1, $urandom_range(HOLDER_RUNS), record);
      evictions++;
    end else begin
      send_event($urandom_range(EVENT_SOURCES - 2), EVENT_FLOW_END);
    end
  end
  wait_cycles(3000);
  ring_read(1, records);
  check_events(records);
  while (event_expected.size() > 0 && waited < 200) begin
    wait_cycles($urandom_range(50, 400));
    ring_read(1, records);
    check_events(records);
    waited++;
  end
  if (event_expected.size() != 0) begin
    fail($sformatf("%0d event records never reached the ring", event_expected.size()));
  end
  wait_cycles(200);
  counter_read(CNT_EVICTIONS, value);
  if (value != longint'(evictions)) begin
    fail($sformatf("EVICTIONS %0d, expected %0d", value, evictions));
  end
  counter_read(CNT_EVT_RING_STALL, value);
  if (value == 0) fail("the event ring never stalled its sources");
  $display("%s: %0d eviction records among %0d events, counters checked", TEST, evictions,
           ring_records[1]);
endtask

// ---------------------------------------------------------------------------
// Retained copy
// ---------------------------------------------------------------------------

// A release record of kind 6 as the retained store writes it, and its bytes
// as software reads them: ack point (4), scan point (4) and pages freed (2)
// from byte 24, then zeros
task automatic send_release(int source);
  hd_event_t record;
  bytes_t data;
  logic [31:0] ack_point;
  logic [31:0] scan_point;
  logic [15:0] pages;
  ack_point = $urandom();
  scan_point = ack_point + $urandom_range(1 << 20, 1);
  pages = 16'($urandom_range(256));
  record = '0;
  record.hdr.kind = EVENT_RELEASE;
  record.hdr.reason = 8'(RET_EVENT_REASON_AGE);
  record.hdr.flags = 16'($urandom_range(1));
  record.hdr.slot = 32'($urandom_range(1 << 23));
  record.hdr.flow_id = $urandom();
  record.hdr.time_ns = {$urandom(), $urandom()};
  record.body = EVENT_BODY_W'({pages, scan_point, ack_point});
  event_queue[source].push_back(record);

  data.push_back(8'd6);
  data.push_back(8'd1);
  for (int index = 0; index < 2; index++) data.push_back(record.hdr.flags[8*index+:8]);
  for (int index = 0; index < 4; index++) data.push_back(8'd0);
  for (int index = 0; index < 4; index++) data.push_back(record.hdr.slot[8*index+:8]);
  for (int index = 0; index < 4; index++) data.push_back(record.hdr.flow_id[8*index+:8]);
  for (int index = 0; index < 8; index++) data.push_back(record.hdr.time_ns[8*index+:8]);
  for (int index = 0; index < 4; index++) data.push_back(ack_point[8*index+:8]);
  for (int index = 0; index < 4; index++) data.push_back(scan_point[8*index+:8]);
  for (int index = 0; index < 2; index++) data.push_back(pages[8*index+:8]);
  while (data.size() < 128) data.push_back(8'd0);
  event_expected.push_back(data);
endtask

typedef bytes_t bytes_list_t[$];

// Alerts pass at rate 0 while tokens are left from before
function automatic bytes_list_t without_alerts(bytes_t records[$]);
  bytes_list_t kept;
  foreach (records[index]) begin
    if (records[index][0] != 8'(EVENT_ALERT)) kept.push_back(records[index]);
  end
  return kept;
endfunction

task automatic run_retain();
  rw_register_t rw[$];
  logic [63:0] value;
  longint unsigned expected[8];
  bytes_t records[$];
  int releases = 0;
  int waited = 0;

  // Registers at 0x110 to 0x120, their reset values and writable bits
  rw.push_back('{CSR_RETAIN_BASE_LO, 32'h0, 32'hFFFF_F000});
  rw.push_back('{CSR_RETAIN_BASE_HI, 32'h0, 32'hFF});
  rw.push_back('{CSR_RETAIN_WINDOW, 32'hFF, 32'hFF});
  rw.push_back('{CSR_RETAIN_AGE, 32'h0, 32'hFF});
  foreach (rw[index]) csr_expect(rw[index].address, rw[index].reset_value, "reset value");
  csr_expect(CSR_RETAIN_PAGES, 32'h0010_0000, "RETAIN_PAGES reset");
  if (cfg.retain_pages != 21'h10_0000 || cfg.retain_window != 8'hFF || cfg.retain_age != 0 ||
      cfg.retain_base != 0) begin
    fail("retained-store reset values not in the configuration");
  end
  foreach (rw[index]) begin
    logic [31:0] pattern;
    pattern = $urandom();
    csr_write(rw[index].address, 32'hFFFF_FFFF);
    csr_expect(rw[index].address, rw[index].writable, "all ones");
    csr_write(rw[index].address, pattern);
    csr_expect(rw[index].address, pattern & rw[index].writable, "pattern");
  end
  csr_write(CSR_RETAIN_BASE_LO, 32'h2345_6ABC);
  csr_write(CSR_RETAIN_BASE_HI, 32'h0000_0001);
  csr_write(CSR_RETAIN_WINDOW, 32'h0000_0004);
  csr_write(CSR_RETAIN_AGE, 32'h0000_0008);
  csr_write(CSR_RETAIN_PAGES, 32'd300);
  csr_expect(CSR_RETAIN_PAGES, 32'd300, "RETAIN_PAGES in range");
  wait_cycles(2);
  if (cfg.retain_base != 40'h01_2345_6000 || cfg.retain_window != 8'd4 ||
      cfg.retain_age != 8'd8 || cfg.retain_pages != 21'd300) begin
    fail("RETAIN_* registers not in the configuration");
  end

  // RETAIN_PAGES saturates to 256 to 2^20
  csr_write(CSR_RETAIN_PAGES, 32'd5);
  csr_expect(CSR_RETAIN_PAGES, 32'd256, "RETAIN_PAGES below range");
  csr_write(CSR_RETAIN_PAGES, 32'hFFFF_FFFF);
  csr_expect(CSR_RETAIN_PAGES, 32'h0010_0000, "RETAIN_PAGES above range");
  csr_write(CSR_RETAIN_PAGES, 32'h000F_FFFF);
  csr_expect(CSR_RETAIN_PAGES, 32'h000F_FFFF, "RETAIN_PAGES at 2^20 - 1");
  csr_write(CSR_RETAIN_PAGES, 32'h0000_1000, 4'b0010);
  csr_expect(CSR_RETAIN_PAGES, 32'h000F_10FF, "RETAIN_PAGES byte 1 alone");

  // The next word is WHEEL_HORIZON, twelve bits with reset value 4,095
  csr_expect(CSR_WHEEL_HORIZON, 32'h0000_0FFF, "WHEEL_HORIZON reset");
  csr_write(CSR_WHEEL_HORIZON, 32'hFFFF_F123);
  csr_expect(CSR_WHEEL_HORIZON, 32'h0000_0123, "WHEEL_HORIZON pattern");
  wait_cycles(2);
  if (cfg.wheel_horizon != 12'h123) fail("WHEEL_HORIZON not in the configuration");
  csr_write(CSR_WHEEL_HORIZON, 32'h0000_0FFF);

  // Counters 48 to 55: sums over the engines beside the store's pulses
  for (int step = 0; step < 3000; step++) begin
    hd_stat_t next;
    next = '0;
    next.retain_window_drop = 5'($urandom_range(ENGINES));
    next.retain_full_drop = 5'($urandom_range(3));
    next.retain_busy_drop = $urandom_range(1);
    next.ack_ahead_drop = 5'($urandom_range(ENGINES));
    next.stripped = 5'($urandom_range(ENGINES));
    next.retain_conflict = $urandom_range(3) == 0;
    next.retain_release = $urandom_range(1);
    next.retain_slide = 5'($urandom_range(2));
    @(negedge clk);
    stat = next;
    expected[0] += next.retain_window_drop;
    expected[1] += next.retain_full_drop;
    expected[2] += next.retain_busy_drop;
    expected[3] += next.ack_ahead_drop;
    expected[4] += next.stripped;
    expected[5] += next.retain_conflict;
    expected[6] += next.retain_release;
    expected[7] += next.retain_slide;
  end
  @(negedge clk);
  stat = '0;
  wait_cycles(200);
  for (int index = 0; index < 8; index++) begin
    counter_read(48 + index, value);
    if (value != expected[index]) begin
      fail($sformatf("counter %0d is %0d, expected %0d", 48 + index, value, expected[index]));
    end
  end
  counter_read(CNT_REFUSED_INSERTS, value);
  if (value != 0) fail($sformatf("REFUSED_INSERTS %0d moved with the retained counters", value));

  // Release records from the last source beside flow-end records and alerts
  // from the others. The limiter passes no alert, and every release still
  // reaches the ring through a ring that stalls its sources.
  csr_write(CSR_ALERT_RATE, 32'h0);
  host_ready_pct = 60;
  source_pct = 70;
  rings_setup();
  for (int index = 0; index < 80; index++) begin
    case ($urandom_range(2))
      0: begin
        send_release(EVENT_SOURCES - 1);
        releases++;
      end
      1: send_event($urandom_range(EVENT_SOURCES - 2), EVENT_FLOW_END);
      default: send_event($urandom_range(EVENT_SOURCES - 2), EVENT_ALERT);
    endcase
  end
  wait_cycles(3000);
  ring_read(1, records);
  check_events(without_alerts(records));
  while (event_expected.size() > 0 && waited < 200) begin
    wait_cycles($urandom_range(50, 400));
    ring_read(1, records);
    check_events(without_alerts(records));
    waited++;
  end
  if (event_expected.size() != 0) begin
    fail($sformatf("%0d event records never reached the ring", event_expected.size()));
  end
  counter_read(CNT_EVICTIONS, value);
  if (value != 0) fail($sformatf("EVICTIONS %0d after release records only", value));
  counter_read(CNT_EVT_RING_STALL, value);
  if (value == 0) fail("the event ring never stalled its sources");
  $display("%s: %0d release records among %0d events, counters 48 to 55 checked", TEST,
           releases, ring_records[1]);
endtask
