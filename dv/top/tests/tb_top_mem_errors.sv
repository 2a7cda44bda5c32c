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

  // Arms count errors on the given line of each of the flow's candidate slots
  task automatic arm(hd_ref_pkt pkt, int line, bit is_write, int count = 1);
    hd_ref_desc desc = ref_parse(pkt.build(), cfg);
    int slots[4] = '{
        2 * desc.bucket1,
        2 * desc.bucket1 + 1,
        2 * desc.bucket2,
        2 * desc.bucket2 + 1
    };
    foreach (slots[s]) h.hbm_inject_error(40'(slot_addr(slots[s]) + 64 * line), is_write, count);
  endtask

  task automatic quiet();
    settle(1000);
  endtask

  task automatic run();
    hd_ref_pkt poisoned = udp_flow(1);
    hd_ref_pkt failed = udp_flow(2);
    hd_ref_pkt bystander = udp_flow(3);
    hd_ref_pkt unreadable = udp_flow(4);
    int deleted_ids[int];
    int kept_ids[int];
    int by_reason[int];
    bit [31:0] err_status;
    h.reset_dut();
    ref_start(10);

    // Inserts whose state-line write and key-line write fail. The errors
    // left armed on the other candidate slots are cleared so that the
    // later insert of the first flow meets none.
    arm(poisoned, 1, 1'b1);
    arm(unreadable, 0, 1'b1);
    put(poisoned.build());
    put(unreadable.build());
    put(bystander.build());
    quiet();
    arm(poisoned, 1, 1'b1, 0);
    arm(unreadable, 0, 1'b1, 0);

    // Poisoned state line: the failed read of both lines is followed by a
    // read of the key line, which finds the record, and of the state line,
    // which fails again. The record is deleted and the next frame starts the
    // flow again.
    deleted_ids[next_id] = 1;
    put(poisoned.build());
    quiet();
    put(poisoned.build());
    quiet();

    // Poisoned key line: two passes per lookup, and the record stays
    for (int n = 0; n < 2; n++) begin
      kept_ids[next_id] = 1;
      put(unreadable.build());
      quiet();
    end

    // Key-line read fails once: the second pass reads it, the record is
    // deleted and the frame after it starts the flow again
    put(failed.build());
    quiet();
    arm(failed, 0, 1'b0);
    deleted_ids[next_id] = 1;
    put(failed.build());
    quiet();
    put(failed.build());
    put(bystander.build());
    quiet();

    foreach (h.rx_frames[i]) begin
      if (deleted_ids.exists(h.rx_frames[i].id)) begin
        void'(model.process_untracked(h.rx_frames[i], 1'b1));
      end else if (kept_ids.exists(h.rx_frames[i].id)) begin
        void'(model.process_untracked(h.rx_frames[i]));
      end else begin
        void'(model.process(h.rx_frames[i]));
      end
    end
    model.flows[ref_parse(unreadable.build(), cfg).key_text].unchecked = 1'b1;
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
    if (!by_reason.exists(MEMERR_HBM_WRITE) || by_reason[MEMERR_HBM_WRITE] != 2) begin
      sb.error($sformatf("%0d write-error records, expected 2",
                         by_reason.exists(MEMERR_HBM_WRITE) ? by_reason[MEMERR_HBM_WRITE] : 0));
    end
    // Every failed read is reported as a read error: two for the lookup of
    // the poisoned state line, two for each of the two lookups of the
    // poisoned key line and one for the failed read
    if (!by_reason.exists(MEMERR_HBM_READ) || by_reason[MEMERR_HBM_READ] != 7) begin
      sb.error($sformatf("%0d read-error records, expected 7",
                         by_reason.exists(MEMERR_HBM_READ) ? by_reason[MEMERR_HBM_READ] : 0));
    end
    foreach (by_reason[reason]) begin
      if (!(reason inside {MEMERR_HBM_READ, MEMERR_HBM_WRITE})) begin
        sb.error($sformatf("%0d error records of reason %0d", by_reason[reason], reason));
      end
    end
    if (counters[CNT_MEM_ERRORS] != 3) begin
      sb.error($sformatf("MEM_ERRORS %0d, expected 3", counters[CNT_MEM_ERRORS]));
    end
    h.csr_read(CSR_ERR_STATUS, err_status);
    if (!err_status[ERRST_HBM_READ] || !err_status[ERRST_HBM_WRITE]) begin
      sb.error($sformatf("ERR_STATUS %08x", err_status));
    end
    ref_finish();
  endtask

  `HD_TOP_RUN
endmodule
