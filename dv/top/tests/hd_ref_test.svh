// =============================================================================
// hd_ref_test.svh: set-up, ring walking and checks shared by top tests
// =============================================================================

// Included in a test module after its harness instance h. In a suite the
// test returns from ref_finish() to the suite, which starts the next test.

import hd_pkg::*;
import hd_tb_pkg::*;
import hd_ref_pkg::*;

// -----------------------------------------------------------------------------
// Memory map of the tests
// -----------------------------------------------------------------------------

localparam bit [39:0] TABLE_BASE = 40'h00_4000_0000;
localparam bit [39:0] SEGMENT_BASE = 40'h00_8000_0000;
localparam bit [39:0] TIMER_BASE = 40'h00_9000_0000;
localparam bit [39:0] RETAIN_BASE = 40'h00_A000_0000;
localparam bit [63:0] HOST_AREA = 64'h0000_0001_0000_0000;
localparam int RING_LOG2 = 20;

// Registers of the wheel horizon and the segment region
localparam bit [11:0] REG_WHEEL_HORIZON     = 12'h124;
localparam bit [11:0] REG_SEGMENT_CHUNKS    = 12'h128;
localparam bit [11:0] REG_SEGMENT_WATERMARK = 12'h12C;
localparam string PATTERN_FILE = "dv/tests/cases/top_patterns.txt";

hd_ref_cfg cfg;
hd_ref_automaton automaton;
hd_ref_model model;
hd_ref_scoreboard sb;
int next_id = 0;
int phase = 0;
int hit_cons;
int evt_cons;
longint unsigned counters[REF_COUNTERS];

// Every phase (after a reset) gets rings of its own, so stale records and
// producer offsets of an earlier phase are never read
function automatic bit [63:0] hit_base();
  return HOST_AREA + 64'(phase) * 64'h0400_0000;
endfunction

function automatic bit [63:0] evt_base();
  return hit_base() + 64'h0100_0000;
endfunction

function automatic bit [63:0] hit_prod();
  return hit_base() + 64'h0200_0000;
endfunction

function automatic bit [63:0] evt_prod();
  return hit_prod() + 64'h40;
endfunction

function automatic bit [63:0] load_addr();
  return hit_base() + 64'h0300_0000;
endfunction

// -----------------------------------------------------------------------------
// Set-up
// -----------------------------------------------------------------------------

task automatic csr_write64(bit [11:0] addr, bit [63:0] value);
  h.csr_write(addr, value[31:0]);
  h.csr_write(addr + 12'd4, value[63:32]);
endtask

task automatic wait_status(int bit_index, bit value, int max_cycles, string what);
  bit [31:0] status;
  int waited = 0;
  do begin
    h.csr_read(CSR_STATUS, status);
    waited += 20;
    if (status[bit_index] != value) h.wait_cycles(20);
  end while (status[bit_index] != value && waited < max_cycles);
  if (status[bit_index] != value) begin
    sb.error($sformatf("%s: STATUS %08x after %0d cycles", what, status, waited));
  end
endtask

// Registers, table clear, automaton load and enable, in the order of the
// specification's start-up sequence
task automatic ref_start(int table_bucket_bits, bit enable = 1'b1);
  bytes_t zeros = '{0, 0, 0, 0};
  // The first access after reset has a test of its own
  h.wait_cycles(4);
  if (cfg == null) cfg = new();
  if (automaton == null) automaton = ref_case_automaton(PATTERN_FILE);
  if (sb == null) sb = new(h.test);
  sb.name = h.test;
  cfg.table_bucket_bits = table_bucket_bits;
  cfg.table_base = TABLE_BASE;
  model = new(cfg, automaton);
  hit_cons = 0;
  evt_cons = 0;
  h.host_write(hit_prod(), zeros);
  h.host_write(evt_prod(), zeros);

  csr_write64(CSR_TABLE_BASE_LO, 64'(TABLE_BASE));
  csr_write64(CSR_SEGMENT_BASE_LO, 64'(SEGMENT_BASE));
  csr_write64(CSR_TIMER_BASE_LO, 64'(TIMER_BASE));
  csr_write64(CSR_RETAIN_BASE_LO, 64'(RETAIN_BASE));
  csr_write64(CSR_HIT_BASE_LO, hit_base());
  h.csr_write(CSR_HIT_SIZE, RING_LOG2);
  csr_write64(CSR_HIT_PROD_LO, hit_prod());
  csr_write64(CSR_EVT_BASE_LO, evt_base());
  h.csr_write(CSR_EVT_SIZE, RING_LOG2);
  csr_write64(CSR_EVT_PROD_LO, evt_prod());
  for (int w = 0; w < 12; w++) h.csr_write(CSR_TOEPLITZ_KEY + 12'(4 * w), cfg.secret[w]);
  h.csr_write(CSR_FIELD_MASK, 32'(cfg.field_mask));
  h.csr_write(CSR_MIN_TTL, 32'(cfg.min_ttl));
  h.csr_write(CSR_ERR_DROP, {19'd0, cfg.err_drop});
  h.csr_write(CSR_POLICY, cfg.policy());

  // Table size, read back so that the model and the block agree
  if (h.table_bucket_bits != 0 && h.table_bucket_bits != table_bucket_bits) begin
    sb.error($sformatf("table of 2^%0d buckets started, harness parameter gives 2^%0d",
                       table_bucket_bits, h.table_bucket_bits));
  end
  h.csr_write(CSR_TABLE_BUCKETS, 32'(table_bucket_bits));
  begin
    bit [31:0] buckets;
    h.csr_read(CSR_TABLE_BUCKETS, buckets);
    if (buckets != 32'(table_bucket_bits)) begin
      sb.error($sformatf("TABLE_BUCKETS reads %0d after a write of %0d", buckets, table_bucket_bits));
    end
  end

  h.csr_write(CSR_CTRL, 32'(1 << CTRL_TABLE_CLEAR));
  wait_status(STATUS_CLEAR_BUSY, 1'b0, 40_000_000, "table clear");
  sb.note($sformatf("table cleared at cycle %0d", h.cycles));

  h.host_write(load_addr(), automaton.image());
  csr_write64(CSR_LOAD_ADDR_LO, load_addr());
  h.csr_write(CSR_CTRL, 32'(1 << CTRL_LOAD_START));
  wait_status(STATUS_LOAD_DONE, 1'b1, 2_000_000, "automaton load");
  sb.note($sformatf("automaton of %0d states loaded at cycle %0d", automaton.states, h.cycles));
  begin
    bit [31:0] status;
    h.csr_read(CSR_STATUS, status);
    if (int'(status[STATUS_LOAD_NUMBER+:8]) != model.load_number) begin
      sb.error($sformatf("STATUS.LOAD_NUMBER %0d after the load, expected %0d",
                         status[STATUS_LOAD_NUMBER+:8], model.load_number));
    end
  end

  cfg.enable = enable;
  h.csr_write(CSR_CTRL, 32'(enable));
endtask

// -----------------------------------------------------------------------------
// Stimulus
// -----------------------------------------------------------------------------

function automatic hd_frame frame_of(bytes_t data);
  hd_frame frame = make_frame(data, next_id);
  next_id++;
  return frame;
endfunction

// Waits with a limit, so a block that stops taking frames or keeps its
// ports busy fails the test with a reason instead of hitting the watchdog
bit stuck = 1'b0;

task automatic wait_rx(int limit = 100_000);
  bit done = 1'b0;
  if (stuck) return;
  fork
    begin
      h.wait_rx_idle();
      done = 1'b1;
    end
    h.wait_cycles(limit);
  join_any
  disable fork;
  if (!done) begin
    sb.error($sformatf("ingress still busy after %0d cycles, later waits skipped", limit));
    stuck = 1'b1;
  end
endtask

// Quiet ports are not enough, because an engine scans a 9,000 B frame for
// thousands of cycles without a port transfer: wait for STATUS.DRAINED and no
// frame-store page in use, then for quiet ports again (ring writes)
task automatic settle(int quiet_cycles, int limit = 200_000);
  bit done = 1'b0;
  wait_rx(limit);
  if (stuck) return;
  fork
    begin
      bit [31:0] status;
      bit [31:0] pages;
      h.wait_quiet(quiet_cycles);
      do begin
        h.csr_read(CSR_STATUS, status);
        h.csr_read(CSR_PAGES, pages);
        if (!status[STATUS_DRAINED] || pages[15:0] != 0) h.wait_cycles(200);
      end while (!status[STATUS_DRAINED] || pages[15:0] != 0);
      h.wait_quiet(quiet_cycles);
      done = 1'b1;
    end
    h.wait_cycles(limit);
  join_any
  disable fork;
  if (!done) begin
    sb.error($sformatf("not drained after %0d cycles, later waits skipped", limit));
    stuck = 1'b1;
  end
endtask

task automatic put(bytes_t data);
  h.send(frame_of(data));
endtask

// -----------------------------------------------------------------------------
// Rings
// -----------------------------------------------------------------------------

function automatic int le32(bytes_t data, int at = 0);
  return int'({data[at+3], data[at+2], data[at+1], data[at]});
endfunction

// Walks both rings from the consumer offsets to the producer offsets the
// block wrote, hands every record to the scoreboard and advances CONS
task automatic drain_rings();
  bytes_t data;
  int produced;
  int guard;
  int ring_bytes = 1 << RING_LOG2;

  h.host_read(hit_prod(), 4, data);
  produced = le32(data);
  sb.note($sformatf("hit ring: consumer %0d, producer %0d", hit_cons, produced));
  guard = 0;
  while (hit_cons != produced && guard < ring_bytes / 32) begin
    int entries;
    int size;
    guard++;
    h.host_read(hit_base() + 64'(hit_cons), 32, data);
    if ({data[1], data[0]} == 16'h4850) begin
      hit_cons = 0;
      continue;
    end
    if ({data[1], data[0]} != HIT_MARKER) begin
      sb.error($sformatf(
               "hit ring offset %0d: marker %02x%02x, walk stopped", hit_cons, data[1], data[0]));
      break;
    end
    entries = int'({data[3], data[2]});
    size = 32 + 16 * ((entries + 3) / 4);
    h.host_read(hit_base() + 64'(hit_cons), size, data);
    sb.add_hit_block(data);
    hit_cons = (hit_cons + size) % ring_bytes;
  end
  if (hit_cons != produced)
    sb.error($sformatf("hit ring walk ended at %0d, producer %0d", hit_cons, produced));
  h.csr_write(CSR_HIT_CONS, 32'(hit_cons));

  h.host_read(evt_prod(), 4, data);
  produced = le32(data);
  sb.note($sformatf("event ring: consumer %0d, producer %0d", evt_cons, produced));
  guard = 0;
  while (evt_cons != produced && guard < ring_bytes / 128) begin
    guard++;
    h.host_read(evt_base() + 64'(evt_cons), 128, data);
    if (guard <= 4) sb.note($sformatf("event at %0d: %s", evt_cons, hex_bytes(data, 0, 32)));
    if (data[0] == 8'd0) begin
      evt_cons = 0;
      continue;
    end
    if (data[0] > 8'd6) begin
      sb.error($sformatf("event ring offset %0d: kind %0d, walk stopped", evt_cons, data[0]));
      break;
    end
    sb.add_event(data);
    evt_cons = (evt_cons + 128) % ring_bytes;
  end
  if (evt_cons != produced)
    sb.error($sformatf("event ring walk ended at %0d, producer %0d", evt_cons, produced));
  h.csr_write(CSR_EVT_CONS, 32'(evt_cons));
endtask

// -----------------------------------------------------------------------------
// Checks
// -----------------------------------------------------------------------------

task automatic read_counters();
  for (int n = 0; n < REF_COUNTERS; n++) begin
    bit [31:0] low;
    bit [31:0] high;
    h.csr_read(CSR_COUNTERS + 12'(8 * n), low);
    h.csr_read(CSR_COUNTERS + 12'(8 * n + 4), high);
    counters[n] = {high, low};
  end
endtask

function automatic void show_counters();
  string text = "";
  for (int n = 0; n < REF_COUNTERS; n++) begin
    if (counters[n] != 0 || model.counters[n] != 0) begin
      text = {text, $sformatf(" %0d:%0d/%0d", n, counters[n], model.counters[n])};
    end
  end
  sb.note({"counters (index:design/model)", text});
endfunction

function automatic longint unsigned slot_addr(int slot);
  return longint'(TABLE_BASE) + 128 * longint'(slot);
endfunction

// Each flow with a record must be in exactly one of its four candidate
// slots with the model's lines; a flow without one must be in none
task automatic check_table();
  int checked = 0;
  foreach (model.flow_order[i]) begin
    hd_ref_flow flow = model.flows[model.flow_order[i]];
    int slots[$] = '{
        2 * flow.desc.bucket1,
        2 * flow.desc.bucket1 + 1,
        2 * flow.desc.bucket2,
        2 * flow.desc.bucket2 + 1
    };
    int found = 0;
    if (flow.unchecked) continue;
    if (flow.desc.bucket1 == flow.desc.bucket2) slots = slots[0:1];
    foreach (slots[s]) begin
      bit [511:0] key_line;
      bit [511:0] state_line;
      bit same_key = 1'b1;
      h.hbm_read_line(40'(slot_addr(slots[s])), key_line);
      foreach (flow.desc.key[j]) begin
        if (key_line[8*(KEY_LAST_BYTE-j)+:8] != flow.desc.key[j]) same_key = 1'b0;
      end
      if (key_line[8*KEY_VALID] && same_key) begin
        found++;
        h.hbm_read_line(40'(slot_addr(slots[s]) + 64), state_line);
        if (flow.record) sb.check_record(flow, key_line, state_line, slots[s]);
      end
    end
    if (found != (flow.record ? 1 : 0)) begin
      sb.error($sformatf(
               "flow %08x (%s): %0d valid records, expected %0d",
               flow.desc.flow_id,
               flow.state.name(),
               found,
               flow.record ? 1 : 0
               ));
    end
    checked++;
  end
  sb.note($sformatf("%0d flows checked in the table", checked));
endtask

// Runs the model over every accepted frame and compares egress, rings,
// counters and the table
task automatic ref_run_model();
  foreach (h.rx_frames[i]) void'(model.process(h.rx_frames[i]));
endtask

task automatic ref_check(bit check_counts = 1'b1, bit check_hbm = 1'b1);
  ref_run_model();
  ref_compare(check_counts, check_hbm);
endtask

// A test that injects HBM errors passes skip_errors and counts the error
// records itself
task automatic ref_compare(bit check_counts = 1'b1, bit check_hbm = 1'b1,
                           bit skip_errors = 1'b0);
  drain_rings();
  sb.check_egress(model, h.tx_frames);
  sb.check_hits(model);
  sb.check_events(model, skip_errors);
  if (check_counts) begin
    read_counters();
    sb.check_counters(model, counters);
    if (sb.errors != 0) show_counters();
  end
  if (check_hbm) check_table();
  sb.note($sformatf(
          "%0d frames in, %0d out, %0d compared, %0d hits, %0d events",
          h.rx_frames.size(),
          h.tx_frames.size(),
          sb.compared_frames,
          sb.compared_hits,
          sb.got_events.size()
          ));
endtask

task automatic ref_finish();
  sb.name = h.test;
  if (sb.errors == 0) begin
    $display("RESULT: PASS %s", h.test);
  end else begin
    $display("RESULT: FAIL %s %0d errors", h.test, sb.errors);
  end
`ifndef HD_TOP_SUITE
  $finish;
`endif
endtask
