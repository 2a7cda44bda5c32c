// =============================================================================
// tb_top_ring_irq.sv: ring interrupt against the producer write's response
// =============================================================================

`timescale 1ns / 1ps

`include "dv/top/env/hd_tb_test.svh"

module tb_top_ring_irq;
  `HD_TOP_HARNESS(#(.MAX_CYCLES(1_000_000)))

  `include "dv/top/tests/hd_ref_test.svh"

  localparam int TRIALS = 40;
  localparam int TRIAL_CYCLES = 2000;

  // ---------------------------------------------------------------------------
  // Interrupt handler
  // ---------------------------------------------------------------------------

  // Runs on irq: clears both ring bits, waits for that write's response and
  // takes the records up to the producer offsets it then reads
  int taken_hit = 0;
  int taken_evt = 0;
  int handled = 0;

  task automatic handler();
    bytes_t data;
    forever begin
      @(posedge h.clk iff h.irq === 1'b1);
      h.csr_write(CSR_IRQ_STATUS, 32'h3);
      h.host_read(hit_prod(), 4, data);
      taken_hit = le32(data);
      h.host_read(evt_prod(), 4, data);
      taken_evt = le32(data);
      handled++;
    end
  endtask

  // ---------------------------------------------------------------------------
  // Records
  // ---------------------------------------------------------------------------

  int flows = 0;

  // A UDP frame with a literal gives a hit block
  task automatic hit_frame(int number);
    hd_ref_pkt pkt = new();
    bytes_t literal = automaton.patterns[number%4];
    pkt.src = 128'(32'h0AF0_0000 + number);
    pkt.dst = 128'(32'h0AF1_0001);
    pkt.sport = 16'(9000 + number);
    pkt.dport = 16'd53;
    pkt.payload = ref_filler(80);
    foreach (literal[k]) pkt.payload[20+k] = literal[k];
    put(pkt.build());
  endtask

  // A SYN with payload gives a SYN-data alert
  task automatic alert_frame(int number);
    hd_ref_pkt pkt = new();
    pkt.proto = 8'd6;
    pkt.src = 128'(32'h0AF2_0000 + number);
    pkt.dst = 128'(32'h0AF3_0001);
    pkt.sport = 16'(9500 + number);
    pkt.dport = 16'd443;
    pkt.flags = 8'h02;
    pkt.seq = 32'h0100_0000 * number;
    pkt.payload = ref_filler(20);
    put(pkt.build());
  endtask

  // ---------------------------------------------------------------------------
  // Test
  // ---------------------------------------------------------------------------

  task automatic run();
    bytes_t data;
    int missed = 0;
    h.reset_dut();
    ref_start(10);
    h.host_min_ns = 12;
    h.host_max_ns = 282;
    h.csr_write(CSR_IRQ_COUNT, 1);
    h.csr_write(CSR_IRQ_ENABLE, 32'h3);

    // Each trial ends quiet with irq low; a record published then and not
    // taken by the handler is missed
    fork
      handler();
    join_none
    for (int trial = 0; trial < TRIALS; trial++) begin
      int published_hit;
      int published_evt;
      if (trial % 3 != 1) hit_frame(trial);
      if (trial % 3 != 0) begin
        h.wait_cycles((7 * trial) % 200);
        alert_frame(trial);
      end
      h.wait_cycles(TRIAL_CYCLES);
      wait (h.irq === 1'b0);
      h.wait_cycles(200);
      h.host_read(hit_prod(), 4, data);
      published_hit = le32(data);
      h.host_read(evt_prod(), 4, data);
      published_evt = le32(data);
      if (h.irq === 1'b0 && (published_hit != taken_hit || published_evt != taken_evt)) begin
        missed++;
        sb.error($sformatf(
                 "trial %0d: irq low with hit producer %0d and event producer %0d published, handler took %0d and %0d",
                 trial, published_hit, published_evt, taken_hit, taken_evt));
        taken_hit = published_hit;
        taken_evt = published_evt;
      end
    end
    disable fork;
    if (handled == 0) sb.error("the handler never ran");
    sb.note($sformatf("%0d trials, %0d interrupts handled, %0d missed, ended at cycle %0d",
                      TRIALS, handled, missed, h.cycles));
    ref_finish();
  endtask

  `HD_TOP_RUN
endmodule
