// =============================================================================
// tb_env_selftest.sv: top testbench environment against its loopback
// =============================================================================

`timescale 1ns / 1ps

module tb_env_selftest;
  import hd_tb_pkg::*;

  localparam bit [39:0] HBM_BASE = 40'h12_3400_0000;
  localparam bit [63:0] HOST_BASE = 64'h0000_7F00_1234_0000;
  localparam int HBM_LINES = 64;
  localparam int SCRATCH_WORDS = 16;
  localparam int IRQ_WORD = 5;

  hd_tb_harness #(
      .LOOPBACK  (1'b1),
      .MAX_CYCLES(400000)
  ) h ();

  int      errors = 0;
  int      next_id = 0;
  hd_frame sent              [$];
  logic    first_rx_valid;
  logic    first_aw_valid;
  logic    rst_n_last;
  longint  reset_fall_ps;
  int      early_hbm_cycles;
  int      early_host_cycles;

  function automatic void check(bit ok, string what);
    if (!ok) begin
      errors++;
      $display("ERROR env_selftest: %s", what);
    end
  endfunction

  // What was offered in the block's first cycle out of reset
  always @(posedge h.clk) begin
    if (h.rst_n && !rst_n_last) begin
      first_rx_valid <= h.s_axis_rx_tvalid;
      first_aw_valid <= h.s_axil_csr_awvalid;
    end
    rst_n_last <= h.rst_n;
  end

  always @(negedge h.rst_n) begin
    reset_fall_ps <= now_ps();
  end

  // Cycles in which write data was ahead of its address
  always @(posedge h.clk) begin
    if (h.u_hbm_chk.early_count != 0) begin
      early_hbm_cycles <= early_hbm_cycles + 1;
    end
    if (h.u_host_chk.early_count != 0) begin
      early_host_cycles <= early_host_cycles + 1;
    end
  end

  // ---------------------------------------------------------------------------
  // Stream helpers
  // ---------------------------------------------------------------------------

  function automatic hd_frame new_frame(int length);
    hd_frame frame = make_frame(random_bytes(length), next_id);
    next_id++;
    sent.push_back(frame);
    return frame;
  endfunction

  // Every egress frame from first on must be the ingress frame of the same
  // index, unchanged, with its timestamp and the loopback's mirror bit
  task automatic check_loopback(int first, string phase);
    check(h.tx_frames.size() == sent.size(), $sformatf(
          "%s: %0d frames out, %0d sent", phase, h.tx_frames.size(), sent.size()));
    check(h.rx_frames.size() == sent.size(), $sformatf(
          "%s: %0d frames accepted, %0d sent", phase, h.rx_frames.size(), sent.size()));
    for (int i = first; i < sent.size() && i < h.tx_frames.size(); i++) begin
      hd_frame out = h.tx_frames[i];
      int diff = first_difference(sent[i].data, out.data);
      check(diff < 0, $sformatf(
            "%s: frame %0d differs at byte %0d (%0d and %0d bytes)",
            phase,
            i,
            diff,
            sent[i].data.size(),
            out.data.size()
            ));
      check(out.ts == sent[i].ts && out.id == sent[i].id && h.rx_frames[i] == sent[i], $sformatf(
            "%s: frame %0d has ts %0d id %0d, sent ts %0d id %0d",
            phase,
            i,
            out.ts,
            out.id,
            sent[i].ts,
            sent[i].id
            ));
      check(out.mirror == sent[i].data[0][0], $sformatf("%s: frame %0d mirror bit", phase, i));
      if (i > 0) begin
        check(sent[i].ts > sent[i-1].ts, $sformatf(
              "%s: frame %0d timestamp not increasing", phase, i));
      end
    end
  endtask

  function automatic longint beats_of(int first);
    longint beats = 0;
    for (int i = first; i < sent.size(); i++) begin
      int frame_beats = (sent[i].data.size() + STREAM_BYTES - 1) / STREAM_BYTES;
      beats += longint'(frame_beats);
    end
    return beats;
  endfunction

  // ---------------------------------------------------------------------------
  // Memory helpers
  // ---------------------------------------------------------------------------

  function automatic bit [511:0] pattern_line(bit [39:0] addr);
    bit [511:0] line;
    for (int i = 0; i < 16; i++) begin
      line[32*i+:32] = 32'(addr >> 6) * 32'h9E37_79B9 + 32'(i);
    end
    return line;
  endfunction

  task automatic hbm_read(int id, bit [39:0] addr, int beats, output hd_axi_burst burst);
    h.g_loopback.u_dut.u_hbm_master.read(id, 64'(addr), beats, burst);
  endtask

  task automatic hbm_write(int id, bit [39:0] addr, bit [511:0] line, bit [63:0] strobes,
                           output hd_axi_burst burst);
    bit [AXI_MAX_DATA_W-1:0] data[$];
    bit [AXI_MAX_STRB_W-1:0] strb[$];
    data.push_back(line);
    strb.push_back(strobes);
    h.g_loopback.u_dut.u_hbm_master.write(id, 64'(addr), data, strb, burst);
  endtask

  // One read of random ID and length over the pattern lines, checked
  task automatic random_hbm_read(int index);
    hd_axi_burst burst;
    int beats = $urandom_range(4, 1);
    int line = $urandom_range(HBM_LINES - beats);
    bit [39:0] addr = HBM_BASE + 40'(line * 64);
    hbm_read($urandom_range(15), addr, beats, burst);
    check(burst.data.size() == beats && !burst.any_error(), $sformatf(
          "read %0d: %0d beats, error %0b", index, burst.data.size(), burst.any_error()));
    for (int beat = 0; beat < burst.data.size(); beat++) begin
      check(burst.data[beat] == pattern_line(addr + 40'(64 * beat)), $sformatf(
            "read %0d beat %0d data", index, beat));
    end
    check(burst.done_ps - burst.issue_ps >= 1000 * longint'(h.hbm_min_ns), $sformatf(
          "read %0d answered after %0d ps", index, burst.done_ps - burst.issue_ps));
  endtask

  // ---------------------------------------------------------------------------
  // Phases
  // ---------------------------------------------------------------------------

  task automatic phase_reset_exit();
    hd_frame frame;
    early_hbm_cycles  = 0;
    early_host_cycles = 0;
    h.csr_delay_max   = 0;
    h.reset_dut(8);
    for (int i = 0; i < 4; i++) begin
      frame = new_frame(100);
      h.send(frame);
    end
    h.csr_write(12'h004, 32'h0102_0304);
    h.csr_delay_max = 3;
    h.wait_rx_idle();
    h.wait_cycles(4);
    check(first_rx_valid === 1'b1, "no ingress beat offered in the first cycle after reset");
    check(first_aw_valid === 1'b1, "no register write offered in the first cycle after reset");
    check_loopback(0, "reset exit");
  endtask

  task automatic phase_backpressure();
    int first = sent.size();
    longint beats_before = h.rx_beats;
    longint stalls_before = h.rx_stall_cycles;
    hd_frame frame;
    h.tx_ready_pct = 60;
    h.rx_gap_pct   = 20;
    for (int i = 0; i < 300; i++) begin
      case ($urandom_range(
          9
      ))
        0:       frame = new_frame($urandom_range(9000, 1600));
        1, 2, 3: frame = new_frame($urandom_range(63, 1));
        default: frame = new_frame($urandom_range(1518, 60));
      endcase
      h.send(frame);
    end
    h.wait_rx_idle();
    h.wait_cycles(4);
    check_loopback(first, "backpressure");
    check(h.rx_beats - beats_before == beats_of(first), "ingress beat count");
    check(h.tx_beats == h.rx_beats, "egress beat count");
    check(h.rx_stall_cycles > stalls_before, "no ingress stall under backpressure");
    h.tx_ready_pct = 100;
    h.rx_gap_pct   = 0;
  endtask

  // Frames are offered at 100 Gb/s with 24 bytes of overhead each, so the
  // first beats of n frames of L bytes are (n - 1) (L + 24) 0.08 ns apart
  task automatic phase_line_rate(int length, int count);
    int first = sent.size();
    longint stalls_before = h.rx_stall_cycles;
    real expected_ns = real'(count - 1) * real'(length + 24) * 0.08;
    real span_ns;
    hd_frame frame;
    h.rx_line_rate = 1'b1;
    for (int i = 0; i < count; i++) begin
      frame = new_frame(length);
      h.send(frame);
    end
    h.wait_rx_idle();
    h.wait_cycles(4);
    h.rx_line_rate = 1'b0;
    span_ns = real'(sent[sent.size()-1].ts - sent[first].ts);
    $display("env_selftest: %0d frames of %0d B offered over %.1f ns, %.1f ns expected", count,
             length, span_ns, expected_ns);
    check(span_ns > 0.98 * expected_ns && span_ns < 1.02 * expected_ns, $sformatf(
          "line rate at %0d B: %0d frames took %.1f ns, expected %.1f ns",
          length,
          count,
          span_ns,
          expected_ns
          ));
    check(h.rx_stall_cycles == stalls_before, "ingress stalled without backpressure");
    check_loopback(first, "line rate");
  endtask

  task automatic phase_hbm();
    hd_axi_burst burst;
    bit [511:0] line;
    bit [511:0] expected;
    bit [63:0] strobes;
    int reordered_before;

    for (int i = 0; i < HBM_LINES; i++) begin
      h.hbm_write_line(HBM_BASE + 40'(64 * i), pattern_line(HBM_BASE + 40'(64 * i)));
    end

    // Back door against the bus, strobes and unwritten lines
    hbm_read(3, HBM_BASE + 40'(64 * 5), 4, burst);
    for (int beat = 0; beat < 4; beat++) begin
      automatic int line_index = 5 + beat;
      check(burst.data[beat] == pattern_line(HBM_BASE + 40'(64 * line_index)), $sformatf(
            "HBM burst beat %0d", beat));
    end
    strobes = {$urandom, $urandom};
    line = {16{$urandom}};
    hbm_write(7, HBM_BASE + 40'(64 * 9), line, strobes, burst);
    check(!burst.any_error(), "HBM write answered an error");
    expected = pattern_line(HBM_BASE + 40'(64 * 9));
    for (int b = 0; b < 64; b++) begin
      if (strobes[b]) begin
        expected[8*b+:8] = line[8*b+:8];
      end
    end
    h.hbm_read_line(HBM_BASE + 40'(64 * 9), line);
    check(line == expected, "HBM write strobes");
    h.hbm_write_line(HBM_BASE + 40'(64 * 9), pattern_line(HBM_BASE + 40'(64 * 9)));
    hbm_read(200, 40'hFF_FFFF_FFC0, 1, burst);
    check(burst.data[0] == '0 && !burst.any_error(), "unwritten HBM line is not zero");

    // Many reads at once under random ready on every channel
    h.hbm_ready_pct = 60;
    h.g_loopback.u_dut.master_ready_pct = 60;
    reordered_before = h.g_loopback.u_dut.u_hbm_master.reordered;
    h.hbm_peak_outstanding_reads = 0;
    for (int i = 0; i < 64; i++) begin
      automatic int index = i;
      fork
        random_hbm_read(index);
      join_none
    end
    wait fork;
    $display("env_selftest: peak of %0d HBM reads outstanding, %0d answered out of order",
             h.hbm_peak_outstanding_reads,
             h.g_loopback.u_dut.u_hbm_master.reordered - reordered_before);
    check(h.hbm_peak_outstanding_reads >= 40, $sformatf(
          "peak outstanding reads %0d", h.hbm_peak_outstanding_reads));
    check(h.hbm_outstanding_reads == 0, "reads still counted outstanding");
    check(h.g_loopback.u_dut.u_hbm_master.reordered > reordered_before,
          "no read answered out of order");
    check(h.g_loopback.u_dut.u_hbm_master.stray_responses == 0, "HBM response with no request");
    h.hbm_ready_pct = 100;
    h.g_loopback.u_dut.master_ready_pct = 100;

    // Error injection: two reads fail, the third passes; a failed write is lost
    h.hbm_inject_error(HBM_BASE + 40'(64 * 20), 1'b0, 2);
    for (int i = 0; i < 3; i++) begin
      hbm_read(1, HBM_BASE + 40'(64 * 19), 2, burst);
      check(burst.resp[0] == AXI_OKAY && burst.resp[1] == ((i < 2) ? AXI_SLVERR : AXI_OKAY),
            $sformatf("read error injection, read %0d", i));
    end
    h.hbm_inject_error(HBM_BASE + 40'(64 * 21), 1'b1, 1);
    hbm_write(2, HBM_BASE + 40'(64 * 21), '1, '1, burst);
    check(burst.resp[0] == AXI_SLVERR, "write error not answered");
    h.hbm_read_line(HBM_BASE + 40'(64 * 21), line);
    check(line == pattern_line(HBM_BASE + 40'(64 * 21)), "failed write changed the line");
    hbm_write(2, HBM_BASE + 40'(64 * 21), '1, '1, burst);
    h.hbm_read_line(HBM_BASE + 40'(64 * 21), line);
    check(burst.resp[0] == AXI_OKAY && line == '1, "write after the injected error");
    h.hbm_write_line(HBM_BASE + 40'(64 * 21), pattern_line(HBM_BASE + 40'(64 * 21)));
  endtask

  task automatic phase_host();
    hd_axi_burst burst;
    bit [AXI_MAX_DATA_W-1:0] data[$];
    bit [AXI_MAX_STRB_W-1:0] strb[$];
    bytes_t expected;
    bytes_t actual;
    bytes_t written;
    bit [63:0] addr = HOST_BASE + 64'h0F00;

    // A 16-beat burst up to the end of a 4 KB page
    for (int beat = 0; beat < 16; beat++) begin
      bytes_t chunk = random_bytes(16);
      foreach (chunk[i]) begin
        expected.push_back(chunk[i]);
      end
      data.push_back(bytes_to_word(chunk));
      strb.push_back(AXI_MAX_STRB_W'(16'hFFFF));
    end
    h.g_loopback.u_dut.u_host_master.write(1, addr, data, strb, burst);
    check(!burst.any_error(), "host write burst answered an error");
    h.host_read(addr, 256, actual);
    check(first_difference(expected, actual) < 0, "host burst against the back door");

    // Unaligned back-door write read over the bus
    written = random_bytes(100);
    h.host_write(HOST_BASE + 64'h2007, written);
    h.g_loopback.u_dut.u_host_master.read(5, HOST_BASE + 64'h2000, 8, burst);
    actual.delete();
    foreach (burst.data[beat]) begin
      bytes_t chunk = word_to_bytes(burst.data[beat], 16);
      foreach (chunk[i]) begin
        actual.push_back(chunk[i]);
      end
    end
    expected = actual[7:106];
    check(first_difference(written, expected) < 0, "host back door against the bus");
    for (int i = 0; i < 7; i++) begin
      check(actual[i] == 8'h00, $sformatf("unwritten host byte %0d is not zero", i));
    end

    // One injected error, then normal answers
    h.host_inject_error(HOST_BASE + 64'h2010);
    h.g_loopback.u_dut.u_host_master.read(2, HOST_BASE + 64'h2000, 4, burst);
    check(burst.resp[1] == AXI_SLVERR && burst.resp[0] == AXI_OKAY, "host read error missing");
    h.g_loopback.u_dut.u_host_master.read(2, HOST_BASE + 64'h2000, 4, burst);
    check(!burst.any_error(), "host error answered twice");
  endtask

  // Concurrent writes of random ID and length with random gaps and ready on
  // every channel, so that write data often runs ahead of its address
  task automatic random_host_write(int index);
    hd_axi_burst burst;
    bit [AXI_MAX_DATA_W-1:0] data[$];
    bit [AXI_MAX_STRB_W-1:0] strb[$];
    int beats = $urandom_range(16, 1);
    bit [63:0] addr = HOST_BASE + 64'h10000 + 64'(index * 256);
    bytes_t expected;
    bytes_t actual;
    for (int beat = 0; beat < beats; beat++) begin
      bytes_t chunk = random_bytes(16);
      foreach (chunk[i]) begin
        expected.push_back(chunk[i]);
      end
      data.push_back(bytes_to_word(chunk));
      strb.push_back(AXI_MAX_STRB_W'(16'hFFFF));
    end
    h.g_loopback.u_dut.u_host_master.write($urandom_range(15), addr, data, strb, burst);
    h.host_read(addr, 16 * beats, actual);
    check(!burst.any_error() && first_difference(expected, actual) < 0, $sformatf(
          "host write %0d of %0d beats", index, beats));
  endtask

  task automatic random_hbm_write(int index);
    hd_axi_burst burst;
    bit [39:0] addr = HBM_BASE + 40'h10_0000 + 40'(64 * index);
    bit [511:0] line = {16{$urandom}};
    bit [511:0] stored;
    hbm_write($urandom_range(255), addr, line, '1, burst);
    h.hbm_read_line(addr, stored);
    check(!burst.any_error() && stored == line, $sformatf("HBM write %0d", index));
  endtask

  task automatic phase_writes();
    int reordered_before = h.g_loopback.u_dut.u_hbm_master.reordered;
    h.hbm_ready_pct = 50;
    h.host_ready_pct = 50;
    h.g_loopback.u_dut.master_gap_pct = 40;
    h.g_loopback.u_dut.master_ready_pct = 60;
    h.g_loopback.u_dut.u_host_master.data_first = 1'b1;
    for (int i = 0; i < 48; i++) begin
      automatic int index = i;
      fork
        random_hbm_write(index);
        random_host_write(index);
      join_none
    end
    wait fork;
    check(
        early_hbm_cycles > 0 && early_host_cycles > 0, $sformatf(
        "write data ahead of its address in %0d and %0d cycles", early_hbm_cycles, early_host_cycles
        ));
    check(h.g_loopback.u_dut.u_hbm_master.reordered > reordered_before,
          "no write answered out of order");
    h.hbm_ready_pct = 100;
    h.host_ready_pct = 100;
    h.g_loopback.u_dut.master_gap_pct = 0;
    h.g_loopback.u_dut.master_ready_pct = 100;
    h.g_loopback.u_dut.u_host_master.data_first = 1'b0;
  endtask

  task automatic phase_registers();
    bit [31:0] shadow[SCRATCH_WORDS];
    bit [31:0] value;
    int irq_before;
    for (int i = 0; i < SCRATCH_WORDS; i++) begin
      h.csr_read(12'(4 * i), shadow[i]);
    end
    for (int i = 0; i < 40; i++) begin
      int word = $urandom_range(SCRATCH_WORDS - 1);
      bit [31:0] data = $urandom;
      bit [3:0] strobes = 4'($urandom);
      if (word == IRQ_WORD) begin
        data[0] = 1'b0;
      end
      h.csr_write_strobes(12'(4 * word), data, strobes);
      for (int b = 0; b < 4; b++) begin
        if (strobes[b]) begin
          shadow[word][8*b+:8] = data[8*b+:8];
        end
      end
      word = $urandom_range(SCRATCH_WORDS - 1);
      h.csr_read(12'(4 * word), value);
      check(value == shadow[word], $sformatf(
            "register %0d read %h, expected %h", word, value, shadow[word]));
    end
    h.csr_read(12'h400, value);
    check(value == 32'h0, "unmapped register is not zero");

    irq_before = h.irq_count;
    h.csr_write(12'(4 * IRQ_WORD), 32'h1);
    h.csr_write(12'(4 * IRQ_WORD), 32'h0);
    h.csr_write(12'(4 * IRQ_WORD), 32'h1);
    h.wait_cycles(2);
    check(h.irq_count == irq_before + 2, $sformatf(
          "irq rising edges %0d, expected 2", h.irq_count - irq_before));
    h.csr_write(12'(4 * IRQ_WORD), 32'h0);
  endtask

  task automatic phase_reset_in_traffic();
    int first = sent.size();
    hd_axi_burst bursts[$];
    int aborted = 0;
    bit [511:0] line;
    hd_frame frame;
    h.tx_ready_pct = 50;
    for (int i = 0; i < 50; i++) begin
      frame = new_frame(1500);
      h.send(frame);
    end
    for (int i = 0; i < 16; i++) begin
      automatic int index = i;
      fork
        begin
          hd_axi_burst burst;
          hbm_read(index, HBM_BASE + 40'(64 * index), 1, burst);
          bursts.push_back(burst);
        end
      join_none
    end
    h.wait_cycles(100);
    check(h.hbm_outstanding_reads > 0, "no HBM read outstanding before the reset");
    h.reset_dut(6);
    wait fork;
    h.wait_cycles(2);
    foreach (bursts[i]) begin
      check(bursts[i].aborted || bursts[i].done_ps <= reset_fall_ps, $sformatf(
            "HBM read %0d completed after the reset", i));
      aborted += int'(bursts[i].aborted);
    end
    check(aborted > 0, "no HBM read was dropped by the reset");
    check(h.hbm_outstanding_reads == 0 && h.u_hbm.occupancy() == 0,
          "HBM model kept transactions over the reset");
    check(h.u_source.idle() && h.u_source.dropped > 0, "ingress queue kept over the reset");
    h.hbm_read_line(HBM_BASE + 40'(64 * 3), line);
    check(line == pattern_line(HBM_BASE + 40'(64 * 3)), "HBM contents lost in reset");

    // Frames not accepted before the reset are gone from the expected list
    while (sent.size() > h.rx_frames.size()) begin
      void'(sent.pop_back());
    end
    check(sent.size() > first && sent.size() < first + 50, $sformatf(
          "%0d of 50 frames accepted before the reset", sent.size() - first));
    h.tx_ready_pct = 100;
    for (int i = 0; i < 10; i++) begin
      frame = new_frame($urandom_range(300, 1));
      h.send(frame);
    end
    h.wait_rx_idle();
    h.wait_cycles(4);
    check_loopback(first, "reset in traffic");
  endtask

  initial begin
    phase_reset_exit();
    phase_backpressure();
    phase_line_rate(64, 400);
    phase_line_rate(1500, 60);
    phase_hbm();
    phase_host();
    phase_writes();
    phase_registers();
    phase_reset_in_traffic();
    h.wait_quiet(50);
    if (errors == 0) begin
      $display("RESULT: PASS env_selftest");
    end else begin
      $display("RESULT: FAIL env_selftest %0d errors", errors);
    end
    $finish;
  end

endmodule
