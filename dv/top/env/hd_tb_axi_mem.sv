// =============================================================================
// hd_tb_axi_mem.sv: sparse AXI4 slave memory with random latency
// =============================================================================

`timescale 1ns / 1ps

module hd_tb_axi_mem #(
    parameter int ADDR_W = 40,
    parameter int DATA_W = 512,
    parameter int ID_W   = 8
) (
    input  logic                clk,
    input  logic                rst_n,
    input  int                  min_ns,
    input  int                  max_ns,
    input  int                  ready_pct,
    input  logic                awvalid,
    output logic                awready,
    input  logic [    ID_W-1:0] awid,
    input  logic [  ADDR_W-1:0] awaddr,
    input  logic [         7:0] awlen,
    /* verilator lint_off UNUSEDSIGNAL */
    // Size and burst type are fixed by the port and checked by its checker
    input  logic [         2:0] awsize,
    input  logic [         1:0] awburst,
    /* verilator lint_on UNUSEDSIGNAL */
    input  logic                wvalid,
    output logic                wready,
    input  logic [  DATA_W-1:0] wdata,
    input  logic [DATA_W/8-1:0] wstrb,
    input  logic                wlast,
    output logic                bvalid,
    input  logic                bready,
    output logic [    ID_W-1:0] bid,
    output logic [         1:0] bresp,
    input  logic                arvalid,
    output logic                arready,
    input  logic [    ID_W-1:0] arid,
    input  logic [  ADDR_W-1:0] araddr,
    input  logic [         7:0] arlen,
    /* verilator lint_off UNUSEDSIGNAL */
    input  logic [         2:0] arsize,
    input  logic [         1:0] arburst,
    /* verilator lint_on UNUSEDSIGNAL */
    output logic                rvalid,
    input  logic                rready,
    output logic [    ID_W-1:0] rid,
    output logic [  DATA_W-1:0] rdata,
    output logic [         1:0] rresp,
    output logic                rlast
);
  import hd_tb_pkg::*;

  localparam int BYTES = DATA_W / 8;
  localparam int OFFSET_W = $clog2(BYTES);
  localparam int IDS = 1 << ID_W;

  // ---------------------------------------------------------------------------
  // Storage and error injection
  // ---------------------------------------------------------------------------

  // Keyed by word address (byte address without the offset bits)
  bit           [DATA_W-1:0] store       [bit [63:0]];
  int                        read_errors [bit [63:0]];
  int                        write_errors[bit [63:0]];
  int                        any_errors  [bit [63:0]];
  hd_tb_backing              backing;

  function automatic bit [63:0] word_of(bit [63:0] addr);
    return addr >> OFFSET_W;
  endfunction

  function automatic void write_word(bit [63:0] addr, bit [DATA_W-1:0] word,
                                     bit [BYTES-1:0] strobes = '1);
    bit [DATA_W-1:0] old;
    if (&strobes) begin
      store[word_of(addr)] = word;
      return;
    end
    old = read_word(addr);
    for (int i = 0; i < BYTES; i++) begin
      if (strobes[i]) begin
        old[8*i+:8] = word[8*i+:8];
      end
    end
    store[word_of(addr)] = old;
  endfunction

  function automatic bit [DATA_W-1:0] read_word(bit [63:0] addr);
    bit [63:0] word = word_of(addr);
    bit [AXI_MAX_DATA_W-1:0] line;
    if (store.exists(word)) return store[word];
    if (backing != null && backing.line(word << OFFSET_W, line)) return DATA_W'(line);
    return '0;
  endfunction

  // The next count bursts that touch the word at addr get SLVERR. kind is 0
  // for reads, 1 for writes and 2 for either.
  function automatic void inject_error(bit [63:0] addr, int kind, int count);
    bit [63:0] word = word_of(addr);
    case (kind)
      0:       read_errors[word] = count;
      1:       write_errors[word] = count;
      default: any_errors[word] = count;
    endcase
  endfunction

  // The first word of the burst with a count left answers SLVERR, and the
  // burst uses up one count of it
  function automatic int take_error(hd_axi_burst burst);
    for (int beat = 0; beat < burst.beats; beat++) begin
      bit [63:0] word = word_of(burst.addr) + 64'(beat);
      if (burst.is_write && write_errors.exists(word) && write_errors[word] > 0) begin
        write_errors[word]--;
        return beat;
      end
      if (!burst.is_write && read_errors.exists(word) && read_errors[word] > 0) begin
        read_errors[word]--;
        return beat;
      end
      if (any_errors.exists(word) && any_errors[word] > 0) begin
        any_errors[word]--;
        return beat;
      end
    end
    return -1;
  endfunction

  // ---------------------------------------------------------------------------
  // Queues
  // ---------------------------------------------------------------------------

  hd_axi_burst read_queue      [IDS] [$];
  hd_axi_burst write_queue     [IDS] [$];
  hd_axi_burst aw_pending      [  $];
  hd_axi_burst w_pending       [  $];
  hd_axi_burst w_partial;
  hd_axi_burst r_current;
  int          r_beat;
  hd_axi_burst r_new;
  int          r_pick;
  int          r_error;
  hd_axi_burst w_new;
  hd_axi_burst w_data;
  int          b_pick;
  bit          b_failed;
  longint      reads_accepted;
  longint      writes_accepted;

  initial begin
    awready = 1'b0;
    wready  = 1'b0;
    bvalid  = 1'b0;
    arready = 1'b0;
    rvalid  = 1'b0;
    rlast   = 1'b0;
  end

  // INCR beats step by one word from the aligned start address
  function automatic bit [63:0] beat_address(hd_axi_burst burst, int beat);
    return ((burst.addr >> OFFSET_W) + 64'(beat)) << OFFSET_W;
  endfunction

  function automatic bit [AXI_MAX_DATA_W-1:0] random_word();
    bit [AXI_MAX_DATA_W-1:0] word;
    for (int i = 0; i < AXI_MAX_DATA_W / 32; i++) begin
      word[32*i+:32] = $urandom;
    end
    return word;
  endfunction

  function automatic longint due_time();
    int low = (min_ns < 0) ? 0 : min_ns;
    int high = (max_ns < low) ? low : max_ns;
    return now_ps() + 1000 * longint'($urandom_range(high, low));
  endfunction

  // A random ID whose oldest burst is due; responses with one ID stay in order
  function automatic int pick_due(bit is_write);
    int choices[$];
    longint now = now_ps();
    for (int id = 0; id < IDS; id++) begin
      if (is_write && write_queue[id].size() > 0 && write_queue[id][0].due_ps <= now) begin
        choices.push_back(id);
      end
      if (!is_write && read_queue[id].size() > 0 && read_queue[id][0].due_ps <= now) begin
        choices.push_back(id);
      end
    end
    if (choices.size() == 0) begin
      return -1;
    end
    return choices[$urandom_range(choices.size()-1)];
  endfunction

  // ---------------------------------------------------------------------------
  // Read channel
  // ---------------------------------------------------------------------------

  // Model state is updated in place, and port outputs take nonblocking assignments
  /* verilator lint_off BLKSEQ */
  always @(posedge clk) begin
    if (!rst_n) begin
      arready <= 1'b0;
      rvalid  <= 1'b0;
      rlast   <= 1'b0;
      for (int id = 0; id < IDS; id++) begin
        read_queue[id].delete();
      end
      r_current = null;
    end else begin
      if (arvalid && arready) begin
        r_new          = new();
        r_new.id       = int'(arid);
        r_new.addr     = 64'(araddr);
        r_new.beats    = int'(arlen) + 1;
        r_new.is_write = 1'b0;
        r_new.issue_ps = now_ps();
        r_new.due_ps   = due_time();
        read_queue[r_new.id].push_back(r_new);
        reads_accepted++;
      end
      arready <= ($urandom_range(99) < ready_pct);

      if (rvalid && rready) begin
        rvalid <= 1'b0;
        r_beat++;
        if (r_beat == r_current.beats) begin
          r_current = null;
        end
      end

      if (!rvalid || rready) begin
        if (r_current == null) begin
          r_pick = pick_due(1'b0);
          if (r_pick >= 0) begin
            r_current = read_queue[r_pick].pop_front();
            r_beat    = 0;
            r_error   = take_error(r_current);
            for (int beat = 0; beat < r_current.beats; beat++) begin
              if (beat == r_error) begin
                r_current.data.push_back(random_word());
                r_current.resp.push_back(AXI_SLVERR);
              end else begin
                r_current.data.push_back(AXI_MAX_DATA_W'(read_word(beat_address(r_current, beat))));
                r_current.resp.push_back(AXI_OKAY);
              end
            end
          end
        end
        if (r_current != null) begin
          rvalid <= 1'b1;
          rid    <= ID_W'(r_current.id);
          rdata  <= DATA_W'(r_current.data[r_beat]);
          rresp  <= r_current.resp[r_beat];
          rlast  <= (r_beat == r_current.beats - 1);
        end
      end
    end
  end
  /* verilator lint_on BLKSEQ */

  // ---------------------------------------------------------------------------
  // Write channels
  // ---------------------------------------------------------------------------

  // Write data may arrive before its address. Bursts complete in AW order, and
  // the data reaches the store when the response is sent.
  // Model state is updated in place, and port outputs take nonblocking assignments
  /* verilator lint_off BLKSEQ */
  always @(posedge clk) begin
    if (!rst_n) begin
      awready <= 1'b0;
      wready  <= 1'b0;
      bvalid  <= 1'b0;
      for (int id = 0; id < IDS; id++) begin
        write_queue[id].delete();
      end
      aw_pending.delete();
      w_pending.delete();
      w_partial = null;
    end else begin
      if (awvalid && awready) begin
        w_new          = new();
        w_new.id       = int'(awid);
        w_new.addr     = 64'(awaddr);
        w_new.beats    = int'(awlen) + 1;
        w_new.is_write = 1'b1;
        w_new.issue_ps = now_ps();
        aw_pending.push_back(w_new);
        writes_accepted++;
      end
      if (wvalid && wready) begin
        if (w_partial == null) begin
          w_partial = new();
        end
        w_partial.data.push_back(AXI_MAX_DATA_W'(wdata));
        w_partial.strb.push_back(AXI_MAX_STRB_W'(wstrb));
        if (wlast) begin
          w_pending.push_back(w_partial);
          w_partial = null;
        end
      end
      awready <= ($urandom_range(99) < ready_pct);
      wready  <= ($urandom_range(99) < ready_pct);

      while (aw_pending.size() > 0 && w_pending.size() > 0) begin
        w_new  = aw_pending.pop_front();
        w_data = w_pending.pop_front();
        if (w_data.data.size() != w_new.beats) begin
          $error("AXI slave: write burst of %0d beats carried %0d beats of data", w_new.beats,
                 w_data.data.size());
        end
        w_new.data   = w_data.data;
        w_new.strb   = w_data.strb;
        w_new.due_ps = due_time();
        write_queue[w_new.id].push_back(w_new);
      end

      if (bvalid && bready) begin
        bvalid <= 1'b0;
      end
      if (!bvalid || bready) begin
        b_pick = pick_due(1'b1);
        if (b_pick >= 0) begin
          w_new    = write_queue[b_pick].pop_front();
          b_failed = (take_error(w_new) >= 0);
          if (!b_failed) begin
            for (int beat = 0; beat < w_new.data.size(); beat++) begin
              write_word(beat_address(w_new, beat), DATA_W'(w_new.data[beat]),
                         BYTES'(w_new.strb[beat]));
            end
          end
          bvalid <= 1'b1;
          bid    <= ID_W'(b_pick);
          bresp  <= b_failed ? AXI_SLVERR : AXI_OKAY;
        end
      end
    end
  end
  /* verilator lint_on BLKSEQ */

  // ---------------------------------------------------------------------------
  // Restart and occupancy
  // ---------------------------------------------------------------------------

  // Contents, planted errors, backing and counts, for a harness restart
  // while the port is in reset
  function automatic void clear();
    store.delete();
    read_errors.delete();
    write_errors.delete();
    any_errors.delete();
    backing         = null;
    reads_accepted  = 0;
    writes_accepted = 0;
  endfunction

  // Bursts accepted and not yet answered, with any write data held
  function automatic int occupancy();
    int count = aw_pending.size() + w_pending.size() + ((w_partial != null) ? 1 : 0) +
        ((r_current != null) ? 1 : 0) + (bvalid ? 1 : 0);
    for (int id = 0; id < IDS; id++) begin
      count += read_queue[id].size() + write_queue[id].size();
    end
    return count;
  endfunction

endmodule
