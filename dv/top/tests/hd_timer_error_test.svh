// =============================================================================
// hd_timer_error_test.svh: UDP flows that expire past a timer region error
// =============================================================================

// Included in a test module after hd_ref_test.svh

localparam int TIMER_FLOWS = 24;
localparam int TIMER_TICK_NS = 500;
localparam int TIMER_UDP_UNITS = 6;
localparam int TIMER_IDLE_CYCLES = 40_000;

// -----------------------------------------------------------------------------
// Timer region errors
// -----------------------------------------------------------------------------

// Armed, the next timer block read is answered SLVERR read_failures times,
// or the next timer region write once
int timer_read_failures = 0;
bit timer_arm_write = 1'b0;
bit [39:0] timer_failed_addr = '0;

function automatic bit in_timer_region(bit [39:0] addr);
  return addr >= TIMER_BASE && addr < RETAIN_BASE;
endfunction

always @(posedge h.clk) begin
  if (timer_read_failures > 0 && h.m_axi_hbm_arvalid && h.m_axi_hbm_arready &&
      in_timer_region(h.m_axi_hbm_araddr)) begin
    h.hbm_inject_error(h.m_axi_hbm_araddr, 1'b0, timer_read_failures);
    timer_failed_addr = h.m_axi_hbm_araddr;
    timer_read_failures = 0;
  end
  if (timer_arm_write && h.m_axi_hbm_awvalid && h.m_axi_hbm_awready &&
      in_timer_region(h.m_axi_hbm_awaddr)) begin
    h.hbm_inject_error(h.m_axi_hbm_awaddr, 1'b1, 1);
    timer_failed_addr = h.m_axi_hbm_awaddr;
    timer_arm_write = 1'b0;
  end
end

// -----------------------------------------------------------------------------
// Flows and checks
// -----------------------------------------------------------------------------

task automatic timer_start();
  h.reset_dut();
  ref_start(10);
  h.csr_write(CSR_TIMEOUT_UDP, TIMER_UDP_UNITS);
  h.csr_write(CSR_TICK_NS, TIMER_TICK_NS);
endtask

task automatic timer_flow(int number);
  hd_ref_pkt pkt = new();
  pkt.src = 128'(32'h0A30_0000 + number);
  pkt.dst = 128'(32'h0A31_0001);
  pkt.sport = 16'(5100 + number);
  pkt.dport = 16'd53;
  pkt.payload = ref_filler(40);
  put(pkt.build());
endtask

// Every flow either ends by expiry or is counted lost in an error record of
// reason 5 or 6
task automatic timer_check(int want_reason);
  int flow_ends = 0;
  int lost = 0;
  int records[int];
  drain_rings();
  foreach (sb.got_events[e]) begin
    hd_event_hdr_t hdr = sb.got_events[e].hdr;
    if (hdr.kind == EVENT_FLOW_END && hdr.reason == END_EXPIRY) flow_ends++;
    if (hdr.kind == EVENT_ERROR) begin
      records[int'(hdr.reason)]++;
      if (hdr.reason inside {MEMERR_NO_BLOCK, MEMERR_TIMER_LOST}) lost += int'(hdr.count);
    end
    sb.note(hd_ref_scoreboard::event_text(sb.got_events[e]));
  end
  if (want_reason > 0 && !records.exists(want_reason)) begin
    sb.error($sformatf("no error record of reason %0d", want_reason));
  end
  if (flow_ends + lost != TIMER_FLOWS) begin
    sb.error($sformatf("%0d flows expired and %0d counted lost, %0d flows", flow_ends, lost,
                       TIMER_FLOWS));
  end
  sb.note($sformatf("timer line %010x failed; %0d expired, %0d lost, ended at cycle %0d",
                    timer_failed_addr, flow_ends, lost, h.cycles));
endtask
