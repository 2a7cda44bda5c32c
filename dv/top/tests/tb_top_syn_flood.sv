// =============================================================================
// tb_top_syn_flood.sv: 120 Mpps of SYNs beside established flows
// =============================================================================

`timescale 1ns / 1ps

bind hd_tb_harness hd_tb_preload u_preload (.clk(clk));

module tb_top_syn_flood;
  hd_tb_harness #(
      .MAX_CYCLES(40_000_000)
  ) h ();

  `include "dv/top/tests/hd_ref_test.svh"
  `include "dv/top/tests/hd_hbm_monitor.svh"
  `include "dv/top/tests/hd_table_test.svh"

  // The table is cleared at 2^10 buckets and then sized, and the preload
  // writes every fingerprint row of that size. Twelve rounds over
  // every half-open set are the three turnovers of four ways that the use
  // case asks for, so the flood keeps its full length.
  localparam int CLEAR_BUCKET_BITS = 10;
  localparam int TABLE_BUCKET_BITS = 18;
  localparam int ESTABLISHED = 100_000;
  localparam int ACTIVE = 1000;
  localparam int ROUNDS = 12;
  localparam real LINE_MPPS = 1.0e5 / (84.0 * 8.0);
  localparam real SYN_MPPS = 120.0;
  localparam real CLOCK_NS = 2.353;

  // Set of the four answered handshakes, kept out of the random flood
  localparam int ANSWERED_SET = 4321;

  typedef enum int {
    LOST_BEFORE_SYN_ACK,
    LOST_BEFORE_SYN_ACK_NO_SCALE,
    ANSWERED_LONG,
    ANSWERED_SET_OLDEST,
    ANSWERED_SET_OTHER
  } case_e;

  typedef struct {
    bytes_t frame;
    bit     flood;
  } timed_t;

  hd_ref_set_aim aim;
  hd_ref_conn    active_conns[int];
  int            active      [$];
  hd_ref_conn    reals       [$];
  case_e         real_case   [$];
  int            real_set    [$];
  hd_ref_desc    real_desc   [$];
  timed_t        directed    [int][$];
  bit            allowed     [bit [39:0]];
  int            flood_syns;
  int            table_writes;
  int            other_writes;
  int            bad_writes;

  // ---------------------------------------------------------------------------
  // Frames
  // ---------------------------------------------------------------------------

  // A SYN from a random source below 172.16.0.0, so the source is the low
  // endpoint, with its port chosen to land in set
  function automatic bytes_t flood_syn(int set);
    hd_ref_pkt pkt = new();
    int port = -1;
    bit [31:0] src;
    bit [31:0] dst;
    while (port < 0) begin
      src  = 32'h0C00_0000 + 32'($urandom_range(0, 32'h9EFF_FFFF));
      dst  = {16'hAC10, 16'($urandom)};
      port = aim.port(src, dst, 16'd443, 8'd6, set);
    end
    pkt.src   = 128'(src);
    pkt.dst   = 128'(dst);
    pkt.sport = 16'(port);
    pkt.dport = 16'd443;
    pkt.proto = 8'd6;
    pkt.flags = 8'h02;
    pkt.seq   = $urandom;
    return pkt.build();
  endfunction

  // Payload of 6 bytes, sometimes a literal
  function automatic bytes_t payload6(int pick);
    if (pick < 10) return str_bytes("attack");
    if (pick < 12) return str_bytes("EVIL!x");
    return ref_filler(6);
  endfunction

  function automatic bytes_t established_frame();
    int n = active[$urandom_range(0, active.size() - 1)];
    bytes_t frame = active_conns[n].data($urandom_range(0, 1), payload6($urandom_range(0, 99)));
    return frame;
  endfunction

  function automatic void at(int slot, bytes_t frame, bit flood = 1'b0);
    timed_t entry;
    entry.frame = frame;
    entry.flood = flood;
    directed[slot].push_back(entry);
  endfunction

  // ---------------------------------------------------------------------------
  // Real connections during the flood
  // ---------------------------------------------------------------------------

  function automatic int new_real(case_e kind, int set, int scale);
    hd_ref_pkt ends = new();
    bit [31:0] src = 32'h0B00_0000 + 32'(reals.size() + 1);
    bit [31:0] dst = 32'hAC14_0001;
    hd_ref_conn conn;
    ends.src = 128'(src);
    ends.dst = 128'(dst);
    ends.dport = 16'd443;
    ends.proto = 8'd6;
    ends.sport = 16'(aim.port(src, dst, 16'd443, 8'd6, set));
    conn = new(ends, $urandom, $urandom);
    conn.client.wscale = scale;
    conn.server.wscale = (scale < 0) ? -1 : scale + 1;
    reals.push_back(conn);
    real_case.push_back(kind);
    real_set.push_back(set);
    real_desc.push_back(ref_parse(conn.syn(), cfg));
    conn.client_seq = conn.client_isn;
    return reals.size() - 1;
  endfunction

  // Ten data frames, both ways, with a hit in each direction and a mirror
  // literal from the server
  function automatic void real_data(int index, int slot);
    hd_ref_conn conn = reals[index];
    for (int k = 0; k < 10; k++) begin
      bytes_t payload = (k == 2 || k == 5) ? str_bytes("attack") :
          (k == 7) ? str_bytes("EVIL!x") : ref_filler(6);
      at(slot + 40 * k, conn.data(k % 2, payload));
    end
  endfunction

  // The scale option goes on the SYN and the SYN-ACK only
  function automatic void handshake_sent(int index);
    reals[index].client.wscale = -1;
    reals[index].server.wscale = -1;
  endfunction

  function automatic void aimed_syns(int set, int first, int count, int spacing);
    for (int k = 0; k < count; k++) at(first + spacing * k, flood_syn(set), 1'b1);
  endfunction

  // DR-19: an entry replaced before the SYN-ACK, with and without the scale
  // option, is rebuilt from the SYN-ACK and survives later turnover of its
  // set while answered; an answered entry outlives twelve SYNs in its set;
  // a set of four answered handshakes gives up its oldest to a new SYN, and
  // that connection's ACK finds no context and is untracked
  function automatic void plan_reals(int start);
    int sets[$];
    int index;
    while (sets.size() < 3) begin
      int set = $urandom_range(0, HALF_OPEN_SETS - 1);
      bit taken = (set == ANSWERED_SET);
      foreach (sets[k]) if (sets[k] == set) taken = 1'b1;
      if (!taken) sets.push_back(set);
    end

    for (int v = 0; v < 2; v++) begin
      int base = start + 100 * v;
      index = new_real(v == 0 ? LOST_BEFORE_SYN_ACK : LOST_BEFORE_SYN_ACK_NO_SCALE, sets[v],
                       v == 0 ? 7 : -1);
      at(base, reals[index].syn());
      aimed_syns(sets[v], base + 800, 8, 100);
      at(base + 3000, reals[index].syn_ack());
      handshake_sent(index);
      aimed_syns(sets[v], base + 3500, 8, 250);
      at(base + 6000, reals[index].ack(0));
      real_data(index, base + 6300);
    end

    index = new_real(ANSWERED_LONG, sets[2], 7);
    at(start + 200, reals[index].syn());
    at(start + 500, reals[index].syn_ack());
    handshake_sent(index);
    aimed_syns(sets[2], start + 1000, 12, 400);
    at(start + 6200, reals[index].ack(0));
    real_data(index, start + 6500);

    for (int r = 0; r < 4; r++) begin
      index = new_real(r == 0 ? ANSWERED_SET_OLDEST : ANSWERED_SET_OTHER, ANSWERED_SET, 7);
      at(start + 400 + 20 * r, reals[index].syn());
      at(start + 1400 + 20 * r, reals[index].syn_ack());
      handshake_sent(index);
      at(start + 6400 + 20 * r, reals[index].ack(0));
      real_data(index, start + 6800 + 10 * r);
    end
    aimed_syns(ANSWERED_SET, start + 3000, 4, 200);
  endfunction

  // ---------------------------------------------------------------------------
  // HBM write watch
  // ---------------------------------------------------------------------------

  // Table writes may go only to the state lines of the established flows
  // with traffic and to the candidate slots of the real connections that
  // complete their handshakes
  /* verilator lint_off BLKSEQ */
  always @(posedge h.clk) begin
    if (h.rst_n && h.m_axi_hbm_awvalid && h.m_axi_hbm_awready && cfg != null && cfg.enable) begin
      bit [39:0] addr;
      addr = h.m_axi_hbm_awaddr;
      if (addr >= TABLE_BASE && addr < SEGMENT_BASE) begin
        table_writes++;
        if (!allowed.exists({addr[39:6], 6'd0})) begin
          bad_writes++;
          if (bad_writes <= 10) begin
            sb.error($sformatf("HBM write to %010h, slot %0d line %0d, which no flow with traffic owns",
                               addr, (addr - TABLE_BASE) >> 7, addr[6]));
          end
        end
      end else begin
        other_writes++;
      end
    end
  end
  /* verilator lint_on BLKSEQ */

  function automatic void allow_slots(hd_ref_desc desc);
    int slots[4] = '{
        2 * desc.bucket1,
        2 * desc.bucket1 + 1,
        2 * desc.bucket2,
        2 * desc.bucket2 + 1
    };
    foreach (slots[s]) begin
      allowed[40'(slot_addr(slots[s]))] = 1'b1;
      allowed[40'(slot_addr(slots[s]) + 64)] = 1'b1;
    end
  endfunction

  // ---------------------------------------------------------------------------
  // Test
  // ---------------------------------------------------------------------------

  task automatic run();
    int sets[$];
    int slots;
    int start;
    real credit = 0.0;
    real span_ns;
    real syn_mpps;
    string lost[$];
    hd_ref_half_open half_open = new();
    int writes_min;
    longint writes_total = 0;
    int unchanged = 0;
    bit active_flag[int];

    h.reset_dut();
    cfg = new();
    cfg.window_check = 1'b1;
    ref_start(CLEAR_BUCKET_BITS, 1'b0);
    resize_table(TABLE_BUCKET_BITS);
    preload_records(ESTABLISHED, 1'b1, 8, 16);
    aim = new();

    // Established flows with traffic
    while (active.size() < ACTIVE) begin
      int n = preload.placed[$urandom_range(0, preload.placed.size() - 1)];
      hd_ref_flow flow;
      if (active_flag.exists(n)) continue;
      active_flag[n] = 1'b1;
      active.push_back(n);
      flow = preload.context_of(n);
      active_conns[n] = new(preload.endpoints(n), flow.dirs[0].isn, flow.dirs[1].isn);
      active_conns[n].client_seq = flow.dirs[0].next_seq;
      active_conns[n].server_seq = flow.dirs[1].next_seq;
      allowed[40'(slot_addr(preload.slot_of[n]) + 64)] = 1'b1;
    end

    // Flood order: every set but one in a new random order each round
    for (int r = 0; r < ROUNDS; r++) begin
      int order[$];
      for (int s = 0; s < HALF_OPEN_SETS; s++) if (s != ANSWERED_SET) order.push_back(s);
      order.shuffle();
      sets = {sets, order};
    end
    slots = int'(real'(sets.size()) * LINE_MPPS / SYN_MPPS) + 1;
    start = slots / 3;
    plan_reals(start);
    foreach (reals[i]) if (real_case[i] != ANSWERED_SET_OLDEST) allow_slots(real_desc[i]);

    // Frames are queued in zero time once the block is enabled. Line-rate
    // schedule: SYNs at 120 Mpps of the 148.8 Mpps of 64 B frames,
    // established traffic in the rest, real connections at their slots.
    h.csr_write(CSR_CTRL, 32'd1);
    cfg.enable = 1'b1;
    h.rx_line_rate = 1'b1;
    for (int k = 0; k < slots; k++) begin
      if (directed.exists(k)) begin
        foreach (directed[k][i]) begin
          put(directed[k][i].frame);
          if (directed[k][i].flood) flood_syns++;
        end
      end
      credit += SYN_MPPS / LINE_MPPS;
      if (credit >= 1.0 && sets.size() > 0) begin
        credit -= 1.0;
        put(flood_syn(sets.pop_front()));
        flood_syns++;
      end else begin
        put(established_frame());
      end
    end
    sb.note($sformatf("%0d frames queued, %0d flood SYNs", h.u_source.pending.size(), flood_syns));

    wait_rx(4_000_000);
    settle(1000);
    h.rx_line_rate = 1'b0;

    span_ns = real'(h.rx_frames[$].ts - h.rx_frames[0].ts) + 84.0 * 8.0 / 100.0;
    syn_mpps = 1.0e3 * real'(flood_syns) / span_ns;
    $display("%s: %0d frames over %0.1f us, flood SYNs at %0.1f Mpps, stall cycles %0d",
             h.test, h.rx_frames.size(), span_ns / 1000.0, syn_mpps, h.rx_stall_cycles);
    $display("%s: HBM writes: %0d to the table, %0d elsewhere", h.test, table_writes,
             other_writes);
    if (h.rx_stall_cycles != 0) sb.error($sformatf("ingress stalled %0d cycles",
                                                   h.rx_stall_cycles));
    if (syn_mpps < SYN_MPPS * (1.0 - 2.0 * CLOCK_NS / span_ns) - 0.5) begin
      sb.error($sformatf("flood SYNs at %0.1f Mpps, below %0.0f Mpps", syn_mpps, SYN_MPPS));
    end

    // Model with the half-open table
    model_preloaded(active);
    foreach (h.rx_frames[i]) void'(ref_process_half_open(model, half_open, h.rx_frames[i], lost));
    writes_min = half_open.writes[0];
    foreach (half_open.writes[s]) begin
      writes_total += half_open.writes[s];
      if (s != ANSWERED_SET && half_open.writes[s] < writes_min) writes_min = half_open.writes[s];
    end
    $display("%s: half-open writes per set: at least %0d, mean %0.1f, %0d entries replaced",
             h.test, writes_min, real'(writes_total) / real'(HALF_OPEN_SETS), half_open.replaced);
    if (writes_min < 3 * HALF_OPEN_WAYS) begin
      sb.error($sformatf("a half-open set took only %0d writes", writes_min));
    end
    foreach (reals[i]) begin
      string key = real_desc[i].key_text;
      bit was_lost = 1'b0;
      bit want_lost = real_case[i] inside {LOST_BEFORE_SYN_ACK, LOST_BEFORE_SYN_ACK_NO_SCALE,
                                           ANSWERED_SET_OLDEST};
      hd_ref_flow flow = model.flows[key];
      foreach (lost[l]) if (lost[l] == key) was_lost = 1'b1;
      sb.note($sformatf("real connection %0d (%s): set %0d, entry lost %0b, %s", i,
                        real_case[i].name(), real_set[i], was_lost, flow.state.name()));
      if (was_lost != want_lost) begin
        sb.error($sformatf("real connection %0d (%s): entry lost %0b in the model, planned %0b",
                           i, real_case[i].name(), was_lost, want_lost));
      end
    end

    ref_compare();
    if (counters[CNT_DELETES] != 0 || counters[CNT_EVICTIONS] != 0) begin
      sb.error($sformatf("DELETES %0d, EVICTIONS %0d", counters[CNT_DELETES],
                         counters[CNT_EVICTIONS]));
    end

    // Records without traffic are as they were preloaded
    foreach (preload.placed[i]) begin
      int n = preload.placed[i];
      hd_ref_flow flow;
      bit [511:0] key_line;
      bit [511:0] state_line;
      if (active_flag.exists(n)) continue;
      flow = preload.context_of(n);
      h.hbm_read_line(40'(slot_addr(preload.slot_of[n])), key_line);
      h.hbm_read_line(40'(slot_addr(preload.slot_of[n]) + 64), state_line);
      if (key_line != flow.key_line() || state_line != flow.state_line()) begin
        sb.error($sformatf("established flow %0d (slot %0d) changed without traffic", n,
                           preload.slot_of[n]));
      end else begin
        unchanged++;
      end
    end
    sb.note($sformatf("%0d records without traffic unchanged", unchanged));
    ref_finish();
  endtask

  initial run();
endmodule
