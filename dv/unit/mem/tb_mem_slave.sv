// =============================================================================
// tb_mem_slave.sv: AXI4 HBM model with random latency and reordering
// =============================================================================

// Every read and write completes after a random latency of MIN_LATENCY to
// MAX_LATENCY cycles. Read beats of different IDs interleave in random order,
// write responses return in random order. A write changes the memory when its
// response is sent, so a read issued between the two sees the old line. A
// failed write scrambles its strobed bytes. Lines never written hold a value
// that a function of the seed and the address gives.
module tb_mem_slave #(
    parameter int SEED        = 1,
    parameter int MIN_LATENCY = 64,
    parameter int MAX_LATENCY = 170
) (
    input logic           clk,
    input logic           rst_n,
          hd_axi_if.slave axi
);
  import hd_pkg::*;

  typedef logic [LINE_W-1:0] line_data_t;

  typedef struct {
    int     id;
    longint line;
    int     beats;
    int     beat;
    longint due;
    bit     error;
  } read_t;

  typedef struct {
    int     id;
    longint line;
  } aw_t;

  typedef struct {
    line_data_t            data;
    logic [LINE_BYTES-1:0] strobe;
  } w_t;

  typedef struct {
    int                    id;
    longint                line;
    line_data_t            data;
    logic [LINE_BYTES-1:0] strobe;
    longint                due;
  } write_t;

  line_data_t memory                    [longint];
  int         write_fail                [longint];
  int         read_fail                 [longint];
  bit         write_in_flight           [longint];
  int         writes_to                 [longint];

  read_t      reads                     [$];
  aw_t        aws                       [$];
  w_t         ws                        [$];
  write_t     writes                    [$];

  int         ready_percent = 85;
  int         valid_percent = 90;
  int         max_latency = MAX_LATENCY;
  int         min_latency = MIN_LATENCY;
  longint     cycle;
  int         outstanding_reads;
  int         peak_outstanding_reads;
  int         protocol_errors;
  int         write_count;
  int         read_count;

  int         r_current;
  int         b_current;

  // ---------------------------------------------------------------------------
  // Backdoor
  // ---------------------------------------------------------------------------

  function automatic line_data_t initial_line(longint line);
    line_data_t value;
    logic [63:0] state;
    state = 64'h9E37_79B9_7F4A_7C15 ^ (64'(line) * 64'hBF58_476D_1CE4_E5B9) ^ 64'(SEED);
    for (int k = 0; k < LINE_W / 64; k++) begin
      state = state ^ (state << 13);
      state = state ^ (state >> 7);
      state = state ^ (state << 17);
      value[64*k+:64] = state;
    end
    return value;
  endfunction

  function automatic line_data_t peek(longint line);
    if (memory.exists(line)) begin
      return memory[line];
    end
    return initial_line(line);
  endfunction

  function automatic void preload(longint line, line_data_t data);
    memory[line] = data;
  endfunction

  function automatic void fail_writes(longint line, int count);
    write_fail[line] = count;
  endfunction

  function automatic void fail_reads(longint line, int count);
    read_fail[line] = count;
  endfunction

  function automatic bit busy();
    return reads.size() != 0 || writes.size() != 0 || aws.size() != 0 || ws.size() != 0;
  endfunction

  function automatic int latency();
    return min_latency + int'($urandom_range(max_latency - min_latency));
  endfunction

  function automatic bit chance(int percent);
    return int'($urandom_range(99)) < percent;
  endfunction

  // ---------------------------------------------------------------------------
  // Channels
  // ---------------------------------------------------------------------------

  always @(posedge clk) begin
    if (!rst_n) begin
      reads.delete();
      aws.delete();
      ws.delete();
      writes.delete();
      write_in_flight.delete();
      outstanding_reads = 0;
      r_current = -1;
      b_current = -1;
      cycle = 0;
      axi.arready <= 1'b0;
      axi.awready <= 1'b0;
      axi.wready  <= 1'b0;
      axi.rvalid  <= 1'b0;
      axi.bvalid  <= 1'b0;
      axi.rid     <= '0;
      axi.rdata   <= '0;
      axi.rresp   <= '0;
      axi.rlast   <= 1'b0;
      axi.bid     <= '0;
      axi.bresp   <= '0;
    end else begin
      cycle++;

      // Address and data accepted in the cycle that ends here
      if (axi.arvalid && axi.arready) begin
        read_t read;
        read.id = int'(axi.arid);
        read.line = longint'(axi.araddr >> 6);
        read.beats = int'(axi.arlen) + 1;
        read.beat = 0;
        read.due = cycle + longint'(latency());
        read.error = 1'b0;
        if (axi.arsize != 3'd6 || axi.arburst != 2'b01 || axi.arlen > 8'd3 ||
            axi.araddr[5:0] != '0) begin
          $error("slave: AR of unexpected form");
          protocol_errors++;
        end
        for (int k = 0; k < read.beats; k++) begin
          if (read_fail.exists(read.line + k) && read_fail[read.line+k] > 0) begin
            read_fail[read.line+k]--;
            read.error = 1'b1;
          end
        end
        foreach (reads[i]) begin
          if (reads[i].id == read.id) begin
            $error("slave: read ID %0h reused while outstanding", read.id);
            protocol_errors++;
          end
        end
        reads.push_back(read);
        read_count++;
        outstanding_reads++;
        if (outstanding_reads > peak_outstanding_reads) begin
          peak_outstanding_reads = outstanding_reads;
        end
      end

      if (axi.awvalid && axi.awready) begin
        aw_t aw;
        aw.id   = int'(axi.awid);
        aw.line = longint'(axi.awaddr >> 6);
        if (axi.awlen != '0 || axi.awsize != 3'd6 || axi.awburst != 2'b01) begin
          $error("slave: AW of unexpected form");
          protocol_errors++;
        end
        aws.push_back(aw);
      end

      if (axi.wvalid && axi.wready) begin
        w_t w;
        w.data   = axi.wdata;
        w.strobe = axi.wstrb;
        if (!axi.wlast) begin
          $error("slave: W without WLAST");
          protocol_errors++;
        end
        ws.push_back(w);
      end

      while (aws.size() != 0 && ws.size() != 0) begin
        write_t write;
        aw_t aw;
        w_t w;
        aw = aws.pop_front();
        w = ws.pop_front();
        write.id = aw.id;
        write.line = aw.line;
        write.data = w.data;
        write.strobe = w.strobe;
        write.due = cycle + longint'(latency());
        if (write_in_flight.exists(write.line)) begin
          $error("slave: two writes to line %0h in flight", write.line);
          protocol_errors++;
        end
        foreach (writes[i]) begin
          if (writes[i].id == write.id) begin
            $error("slave: write ID %0h reused while outstanding", write.id);
            protocol_errors++;
          end
        end
        write_in_flight[write.line] = 1'b1;
        if (writes_to.exists(write.line)) begin
          writes_to[write.line]++;
        end else begin
          writes_to[write.line] = 1;
        end
        writes.push_back(write);
        write_count++;
      end

      // Read data: one beat of any read that is due
      if (axi.rvalid && axi.rready) begin
        reads[r_current].beat++;
        if (reads[r_current].beat == reads[r_current].beats) begin
          reads.delete(r_current);
          outstanding_reads--;
        end
        r_current = -1;
      end
      if (r_current < 0) begin
        int candidates[$];
        candidates.delete();
        axi.rvalid <= 1'b0;
        foreach (reads[i]) begin
          if (reads[i].due <= cycle) begin
            candidates.push_back(i);
          end
        end
        if (candidates.size() != 0 && chance(valid_percent)) begin
          line_data_t data;
          r_current = candidates[$urandom_range(candidates.size()-1)];
          data = peek(reads[r_current].line + reads[r_current].beat);
          axi.rvalid <= 1'b1;
          axi.rid    <= HBM_ID_W'(reads[r_current].id);
          axi.rdata  <= reads[r_current].error ? {LINE_W / 32{$urandom()}} : data;
          axi.rresp  <= reads[r_current].error ? 2'b10 : 2'b00;
          axi.rlast  <= reads[r_current].beat == reads[r_current].beats - 1;
        end
      end

      // Write responses: the memory changes when the response is sent
      if (axi.bvalid && axi.bready) begin
        write_in_flight.delete(writes[b_current].line);
        writes.delete(b_current);
        b_current = -1;
      end
      if (b_current < 0) begin
        int candidates[$];
        candidates.delete();
        axi.bvalid <= 1'b0;
        foreach (writes[i]) begin
          if (writes[i].due <= cycle) begin
            candidates.push_back(i);
          end
        end
        if (candidates.size() != 0 && chance(valid_percent)) begin
          line_data_t old;
          line_data_t scrambled;
          bit fail;
          b_current = candidates[$urandom_range(candidates.size()-1)];
          fail = write_fail.exists(writes[b_current].line) &&
              write_fail[writes[b_current].line] > 0;
          old = peek(writes[b_current].line);
          scrambled = {LINE_W / 32{$urandom()}};
          for (int b = 0; b < LINE_BYTES; b++) begin
            if (writes[b_current].strobe[b]) begin
              old[8*b+:8] = fail ? scrambled[8*b+:8] : writes[b_current].data[8*b+:8];
            end
          end
          memory[writes[b_current].line] = old;
          if (fail) begin
            write_fail[writes[b_current].line]--;
          end
          axi.bvalid <= 1'b1;
          axi.bid    <= HBM_ID_W'(writes[b_current].id);
          axi.bresp  <= fail ? 2'b10 : 2'b00;
        end
      end

      axi.arready <= chance(ready_percent);
      axi.awready <= chance(ready_percent);
      axi.wready  <= chance(ready_percent);
    end
  end

endmodule
