// =============================================================================
// tb_top_reuse_created.sv: creation time of a connection that reuses a slot
// =============================================================================

`timescale 1ns / 1ps

`include "dv/top/env/hd_tb_test.svh"

module tb_top_reuse_created;
  `HD_TOP_HARNESS(#(
      .MAX_CYCLES(1_000_000)
  ))

  `include "dv/top/tests/hd_ref_test.svh"

  localparam int CONNS = 4;

  function automatic hd_ref_pkt ends_of(int number);
    hd_ref_pkt pkt = new();
    pkt.ipv6 = (number == CONNS - 1);
    pkt.src = pkt.ipv6 ? {96'h2001_0DB8_0000_0000_0000_0070, 32'(number)} :
        128'(32'h0A7E_0000 + number);
    pkt.dst = pkt.ipv6 ? {96'h2001_0DB8_0000_0000_0000_0071, 32'h1} : 128'(32'h0A7F_0001);
    pkt.sport = 16'(43000 + number);
    pkt.dport = 16'd443;
    return pkt;
  endfunction

  function automatic longint unsigned ts_of(int id);
    foreach (h.rx_frames[i]) if (h.rx_frames[i].id == id) return h.rx_frames[i].ts;
    return 0;
  endfunction

  // Created field of the record that holds the key of frame, or 0
  task automatic created_of(bytes_t frame, output longint unsigned created, output int slot);
    hd_ref_desc desc = ref_parse(frame, cfg);
    int slots[4] = '{
        2 * desc.bucket1, 2 * desc.bucket1 + 1, 2 * desc.bucket2, 2 * desc.bucket2 + 1
    };
    created = 0;
    slot = -1;
    foreach (slots[s]) begin
      bit [511:0] line;
      bit same = 1'b1;
      h.hbm_read_line(40'(slot_addr(slots[s])), line);
      foreach (desc.key[j]) if (line[8*(KEY_LAST_BYTE-j)+:8] != desc.key[j]) same = 1'b0;
      if (line[8*KEY_VALID] && same) begin
        created = line[8*KEY_CREATED+:64];
        slot = slots[s];
      end
    end
  endtask

  task automatic run();
    hd_ref_conn old_conns[CONNS];
    hd_ref_conn new_conns[CONNS];
    int old_syn[CONNS];
    int new_syn[CONNS];
    int old_slot[CONNS];
    bit [31:0] flow_ids[CONNS];
    int sent[int];

    h.reset_dut();
    ref_start(10);

    // Connections with data both ways, written back
    foreach (old_conns[c]) begin
      old_conns[c] = new(ends_of(c), 32'h7200_0000 + 32'(c), 32'h7300_0000 + 32'(c));
      flow_ids[c] = ref_parse(old_conns[c].syn(), cfg).flow_id;
      old_syn[c] = next_id;
      put(old_conns[c].syn());
      put(old_conns[c].syn_ack());
      put(old_conns[c].ack());
      put(old_conns[c].data(0, {ref_filler(30), automaton.patterns[0]}));
      put(old_conns[c].data(1, ref_filler(44)));
    end
    settle(1000);
    foreach (old_conns[c]) begin
      longint unsigned created;
      created_of(old_conns[c].segment(0, 8'h02, '{}, old_conns[c].client_isn, 0), created, old_slot[c]);
      if (created != ts_of(old_syn[c])) begin
        sb.error($sformatf("connection %0d: created %0d, first SYN at %0d", c, created,
                           ts_of(old_syn[c])));
      end
    end
    h.wait_cycles(2000);

    // The same four-tuples with new ISNs, the handshake in one cell
    foreach (new_conns[c]) begin
      new_conns[c] = new(ends_of(c), 32'h9400_0000 + 32'(c), 32'h9500_0000 + 32'(c));
      new_syn[c] = next_id;
      put(new_conns[c].syn());
      put(new_conns[c].syn_ack());
      put(new_conns[c].ack());
    end
    foreach (new_conns[c]) begin
      put(new_conns[c].data(0, {ref_filler(12), automaton.patterns[1]}));
      put(new_conns[c].data(1, ref_filler(21)));
    end
    settle(1000);

    // The slot's key line carries the new connection's SYN time
    foreach (new_conns[c]) begin
      longint unsigned created;
      int slot;
      created_of(new_conns[c].segment(0, 8'h02, '{}, new_conns[c].client_isn, 0), created, slot);
      if (slot != old_slot[c]) begin
        sb.note($sformatf("connection %0d: slot %0d, old record's %0d", c, slot, old_slot[c]));
      end
      if (created != ts_of(new_syn[c])) begin
        sb.error($sformatf("connection %0d reused: created %0d, new SYN at %0d, old SYN at %0d",
                           c, created, ts_of(new_syn[c]), ts_of(old_syn[c])));
      end
    end

    // Teardown
    foreach (new_conns[c]) begin
      put(new_conns[c].fin(0));
      put(new_conns[c].fin(1));
      put(new_conns[c].ack(0));
    end
    settle(1000);
    drain_rings();

    // One reuse record with the old first time, one FIN record with the new
    foreach (flow_ids[c]) begin
      int reuse = 0;
      int fin = 0;
      foreach (sb.got_events[e]) begin
        hd_end_body_t body;
        if (sb.got_events[e].hdr.kind != EVENT_FLOW_END || sb.got_events[e].hdr.flow_id != flow_ids[c]) begin
          continue;
        end
        body = hd_end_body_t'(sb.got_events[e].body);
        case (sb.got_events[e].hdr.reason)
          8'd4: begin
            reuse++;
            if (body.first_time != 64'(ts_of(old_syn[c]))) begin
              sb.error($sformatf("connection %0d: reuse record's first time %0d, old SYN at %0d", c,
                                 body.first_time, ts_of(old_syn[c])));
            end
          end
          8'd1: begin
            fin++;
            if (body.first_time != 64'(ts_of(new_syn[c]))) begin
              sb.error($sformatf("connection %0d: FIN record's first time %0d, new SYN at %0d, old SYN at %0d",
                                 c, body.first_time, ts_of(new_syn[c]), ts_of(old_syn[c])));
            end
          end
          default: begin
            sb.error($sformatf("connection %0d: flow-end record of reason %0d", c,
                               sb.got_events[e].hdr.reason));
          end
        endcase
      end
      if (reuse != 1 || fin != 1) begin
        sb.error($sformatf("connection %0d: %0d reuse and %0d FIN records, expected one each", c,
                           reuse, fin));
      end
    end

    // Every frame leaves
    foreach (h.tx_frames[i]) sent[h.tx_frames[i].id] = 1;
    foreach (h.rx_frames[i]) begin
      if (!sent.exists(h.rx_frames[i].id)) sb.error($sformatf("frame %0d never left", h.rx_frames[i].id));
    end
    ref_finish();
  endtask

  `HD_TOP_RUN
endmodule
