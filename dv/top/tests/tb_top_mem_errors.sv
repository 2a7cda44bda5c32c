// =============================================================================
// tb_top_mem_errors.sv: HBM write and read error responses
// =============================================================================

`timescale 1ns / 1ps

`include "dv/top/env/hd_tb_test.svh"

module tb_top_mem_errors;
  `HD_TOP_HARNESS(#(.MAX_CYCLES(4_000_000)))

  `include "dv/top/tests/hd_ref_test.svh"

  function automatic hd_ref_pkt udp_flow(int number);
    hd_ref_pkt pkt = new();
    pkt.src = 128'(32'h0A40_0000 + number);
    pkt.dst = 128'(32'h0A41_0001);
    pkt.sport = 16'(4000 + number);
    pkt.dport = 16'd4001;
    pkt.payload = ref_filler(40);
    return pkt;
  endfunction

  // Arms an error on the given line of each of the flow's candidate slots
  task automatic arm(hd_ref_pkt pkt, int line, bit is_write);
    hd_ref_desc desc = ref_parse(pkt.build(), cfg);
    int slots[4] = '{
        2 * desc.bucket1,
        2 * desc.bucket1 + 1,
        2 * desc.bucket2,
        2 * desc.bucket2 + 1
    };
    foreach (slots[s]) h.hbm_inject_error(40'(slot_addr(slots[s]) + 64 * line), is_write, 1);
  endtask

  task automatic quiet();
    settle(1000);
  endtask

  task automatic run();
    hd_ref_pkt poisoned = udp_flow(1);
    hd_ref_pkt failed = udp_flow(2);
    hd_ref_pkt bystander = udp_flow(3);
    int untracked_ids[int];
    int by_reason[int];
    bit [31:0] err_status;
    h.reset_dut();
    ref_start(10);

    // State-line write of the first flow's insert fails: its line is
    // poisoned, and its next two frames (separate residencies) read poison
    arm(poisoned, 1, 1'b1);
    put(poisoned.build());
    put(bystander.build());
    quiet();
    for (int n = 0; n < 2; n++) begin
      untracked_ids[next_id] = 1;
      put(poisoned.build());
      quiet();
    end

    // Record read of the second flow fails once; the frame after it finds
    // the record as the first frame left it
    put(failed.build());
    quiet();
    arm(failed, 0, 1'b0);
    untracked_ids[next_id] = 1;
    put(failed.build());
    quiet();
    put(failed.build());
    put(bystander.build());
    quiet();

    foreach (h.rx_frames[i]) begin
      if (untracked_ids.exists(h.rx_frames[i].id)) begin
        void'(model.process_untracked(h.rx_frames[i]));
      end else begin
        void'(model.process(h.rx_frames[i]));
      end
    end
    model.flows[ref_parse(poisoned.build(), cfg).key_text].unchecked = 1'b1;
    drain_rings();
    sb.check_egress(model, h.tx_frames);
    sb.check_hits(model);
    sb.check_events(model, 1'b1);
    read_counters();
    sb.check_counters(model, counters);
    check_table();

    // Error records and status
    foreach (sb.got_events[i]) begin
      if (sb.got_events[i].hdr.kind == EVENT_ERROR) by_reason[int'(sb.got_events[i].hdr.reason)]++;
    end
    if (!by_reason.exists(MEMERR_HBM_WRITE) || by_reason[MEMERR_HBM_WRITE] != 1) begin
      sb.error($sformatf("%0d write-error records, expected 1",
                         by_reason.exists(MEMERR_HBM_WRITE) ? by_reason[MEMERR_HBM_WRITE] : 0));
    end
    // A read of a poisoned line is reported as a read error, so the two
    // poisoned reads and the failed read give three records of reason 1
    if (!by_reason.exists(MEMERR_HBM_READ) || by_reason[MEMERR_HBM_READ] != 3) begin
      sb.error($sformatf("%0d read-error records, expected 3",
                         by_reason.exists(MEMERR_HBM_READ) ? by_reason[MEMERR_HBM_READ] : 0));
    end
    foreach (by_reason[reason]) begin
      if (!(reason inside {MEMERR_HBM_READ, MEMERR_HBM_WRITE})) begin
        sb.error($sformatf("%0d error records of reason %0d", by_reason[reason], reason));
      end
    end
    if (counters[CNT_MEM_ERRORS] != 2) begin
      sb.error($sformatf("MEM_ERRORS %0d, expected 2", counters[CNT_MEM_ERRORS]));
    end
    h.csr_read(CSR_ERR_STATUS, err_status);
    if (!err_status[ERRST_HBM_READ] || !err_status[ERRST_HBM_WRITE]) begin
      sb.error($sformatf("ERR_STATUS %08x", err_status));
    end
    ref_finish();
  endtask

  `HD_TOP_RUN
endmodule
