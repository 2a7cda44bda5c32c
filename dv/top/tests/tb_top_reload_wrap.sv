// =============================================================================
// tb_top_reload_wrap.sv: 257 loads beside a flow idle in HBM
// =============================================================================

`timescale 1ns / 1ps

`include "dv/top/env/hd_tb_test.svh"

module tb_top_reload_wrap;
  `HD_TOP_HARNESS(#(.MAX_CYCLES(6_000_000)))

  `include "dv/top/tests/hd_ref_test.svh"

  // A sweep takes 4,097 ticks of 16 ns. The idle flow's UDP timeout, about
  // 20 ms, outlasts the run.
  localparam int unsigned TICK = 16;
  localparam int unsigned UDP_UNITS = 20_000;
  localparam int LOADS = 257;

  task automatic read_status(output bit [31:0] status);
    h.csr_read(CSR_STATUS, status);
  endtask

  // One load while paused and drained; a load that leaves the load number
  // alone must have been refused
  task automatic load_once(output bit refused);
    bit [31:0] earlier;
    bit [31:0] later;
    read_status(earlier);
    h.csr_write(CSR_CTRL, 32'((1 << CTRL_ENABLE) | (1 << CTRL_PAUSE) | (1 << CTRL_LOAD_START)));
    h.wait_cycles(4);
    wait_status(STATUS_LOAD_BUSY, 1'b0, 2_000_000, "automaton load");
    read_status(later);
    refused = (later[STATUS_LOAD_NUMBER+:8] == earlier[STATUS_LOAD_NUMBER+:8]);
    if (refused && !later[STATUS_LOAD_REFUSED]) begin
      sb.error($sformatf("load number unchanged without LOAD_REFUSED, STATUS %08x", later));
    end
    if (!refused && (later[STATUS_LOAD_NUMBER+:8] != 8'(earlier[STATUS_LOAD_NUMBER+:8] + 8'd1) ||
                     !later[STATUS_LOAD_DONE] || later[STATUS_LOAD_REFUSED])) begin
      sb.error($sformatf("load from number %0d: STATUS %08x", earlier[STATUS_LOAD_NUMBER+:8],
                         later));
    end
  endtask

  task automatic pause_and_drain();
    h.csr_write(CSR_CTRL, 32'((1 << CTRL_ENABLE) | (1 << CTRL_PAUSE)));
    wait_status(STATUS_DRAINED, 1'b1, 400_000, "drain before a load");
  endtask

  // Floor equal to the load number: the sweep of the last load is complete
  task automatic wait_sweep(string what);
    bit [31:0] status;
    int waited = 0;
    do begin
      h.wait_cycles(500);
      waited += 500;
      read_status(status);
    end while (status[STATUS_LOAD_NUMBER+:8] != status[23:16] && waited < 200_000);
    if (status[STATUS_LOAD_NUMBER+:8] != status[23:16]) begin
      sb.error($sformatf("%s: load number %0d, floor %0d after %0d cycles", what,
                         status[STATUS_LOAD_NUMBER+:8], status[23:16], waited));
    end
  endtask

  task automatic run();
    hd_ref_pkt idle_flow = new();
    hd_ref_automaton image = new();
    int reload_ids[$];
    int loads_done = 0;
    int refusals = 0;
    int last_id;
    bit [31:0] status;

    // One literal keeps the image and each load short
    image.add(str_bytes("attack"), 0);
    image.build();
    automaton = image;
    h.reset_dut();
    ref_start(10);
    h.csr_write(CSR_TIMEOUT_EST, UDP_UNITS);
    h.csr_write(CSR_TIMEOUT_CLOSING, UDP_UNITS);
    h.csr_write(CSR_TIMEOUT_CLOSED, UDP_UNITS);
    h.csr_write(CSR_TIMEOUT_UDP, UDP_UNITS);
    h.csr_write(CSR_TICK_NS, TICK);
    model.age = new(TICK);
    model.age.timeout_est = UDP_UNITS;
    model.age.timeout_closing = UDP_UNITS;
    model.age.timeout_closed = UDP_UNITS;
    model.age.timeout_udp = UDP_UNITS;

    // A UDP flow that stays in HBM with four bytes of "attack" scanned
    idle_flow.src = 128'(32'h0A77_0001);
    idle_flow.dst = 128'(32'h0A78_0001);
    idle_flow.sport = 16'd9100;
    idle_flow.dport = 16'd9101;
    idle_flow.payload = {ref_filler(30), str_bytes("atta")};
    put(idle_flow.build());
    settle(2000);

    // 257 loads back to back: the floor holds until a sweep completes, so
    // one load is refused exactly when its number would reach the floor;
    // the wheel then runs unpaused until the sweep ends
    pause_and_drain();
    while (loads_done < LOADS) begin
      bit refused;
      bit [31:0] earlier;
      read_status(earlier);
      load_once(refused);
      if (refused) begin
        refusals++;
        if (8'(earlier[STATUS_LOAD_NUMBER+:8] + 8'd1) != earlier[23:16]) begin
          sb.error($sformatf("load refused at number %0d, floor %0d",
                             earlier[STATUS_LOAD_NUMBER+:8], earlier[23:16]));
        end
        if (refusals > 3) begin
          sb.error("loads still refused after three sweeps");
          break;
        end
        h.csr_write(CSR_CTRL, 32'(1 << CTRL_ENABLE));
        wait_sweep("sweep after a refused load");
        pause_and_drain();
      end else begin
        if (8'(earlier[STATUS_LOAD_NUMBER+:8] + 8'd1) == earlier[23:16]) begin
          sb.error($sformatf("load taken at number %0d with floor %0d",
                             earlier[STATUS_LOAD_NUMBER+:8], earlier[23:16]));
        end
        reload_ids.push_back(next_id);
        loads_done++;
      end
    end
    if (refusals == 0) sb.error("no load was refused by the floor");
    h.csr_write(CSR_CTRL, 32'(1 << CTRL_ENABLE));
    wait_sweep("sweep after the last load");
    read_status(status);
    sb.note($sformatf("%0d loads, %0d refused, load number %0d, floor %0d", loads_done, refusals,
                      status[STATUS_LOAD_NUMBER+:8], status[23:16]));

    // The idle flow's next bytes complete "attack" only from a stale state
    idle_flow.payload = {str_bytes("ck"), ref_filler(20)};
    last_id = next_id;
    put(idle_flow.build());
    settle(2000);

    // Model: every load falls before the last frame, and the sweep after the
    // last load renumbers the idle flow's record
    foreach (h.rx_frames[i]) begin
      foreach (reload_ids[r]) if (reload_ids[r] == h.rx_frames[i].id) model.reload(automaton);
      if (h.rx_frames[i].id == last_id) model.age.sweep(model);
      void'(model.process(h.rx_frames[i]));
    end
    model.age.finish(model, longint'($realtime));
    foreach (model.age.open_text[i]) sb.error({"outcome open: ", model.age.open_text[i]});
    ref_compare();
    ref_finish();
  endtask

  `HD_TOP_RUN
endmodule
