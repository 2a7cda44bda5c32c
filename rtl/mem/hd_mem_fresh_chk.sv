// =============================================================================
// hd_mem_fresh_chk.sv: reads return the latest write, in simulation
// =============================================================================

// The checker keeps every line's bytes as the accepted writes leave them. A
// read takes the bytes of its lines at its accept, and a byte written again
// before its answer is no longer checked, because the read may return either
// value. A byte never written is not checked. An answer with an error is not
// checked, since it carries no data.
module hd_mem_fresh_chk
  import hd_pkg::*;
  import hd_mem_pkg::*;
(
    // Client, tag and slot fields are not needed
    /* verilator lint_off UNUSEDSIGNAL */
    input logic                            clk,
    input logic                            rst_n,
    input logic                            write_valid,
    input hd_mem_write_t                   write_req,
    input logic                            read_valid,
    input hd_mem_read_t                    read_req,
    input logic                            d0_valid,
    input logic          [READ_SLOT_W-1:0] d0_slot,
    input logic                            push_valid,
    input hd_mem_rsp_t                     push_rsp
    /* verilator lint_on UNUSEDSIGNAL */
);

  typedef logic [HBM_LINE_ADDR_W-1:0] line_t;

  logic   [     LINE_W-1:0] line_data     [    line_t];
  logic   [ LINE_BYTES-1:0] line_written  [    line_t];
  logic   [ READ_SLOTS-1:0] line_slots    [    line_t];
  line_t                    slot_line     [READ_SLOTS] [MAX_LINES];
  logic   [            1:0] slot_lines    [READ_SLOTS];
  logic   [     LINE_W-1:0] slot_expect   [READ_SLOTS] [MAX_LINES];
  logic   [ LINE_BYTES-1:0] slot_checked  [READ_SLOTS] [MAX_LINES];
  logic   [READ_SLOT_W-1:0] d1_slot;
  logic                     stale;
  longint                   bytes_checked;

  always_ff @(posedge clk) begin
    if (d0_valid) begin
      d1_slot <= d0_slot;
    end
  end

  // The model updates its arrays in place, in order
  /* verilator lint_off BLKSEQ */
  always @(posedge clk) begin
    if (!rst_n) begin
      bytes_checked = 0;
      stale <= 1'b0;
      line_slots.delete();
      // The testbench may load another memory image while the block is in
      // reset, so only the writes since the last reset are known
      line_data.delete();
      line_written.delete();
    end else begin
      stale <= 1'b0;

      // An answer is checked before the slot can take a new read
      if (push_valid) begin
        if (!push_rsp.error) begin
          for (int lane = 0; lane < LINE_BYTES; lane++) begin
            if (slot_checked[d1_slot][push_rsp.index][lane]) begin
              bytes_checked++;
              if (push_rsp.data[8*lane+:8] != slot_expect[d1_slot][push_rsp.index][8*lane+:8]) begin
                stale <= 1'b1;
              end
            end
          end
        end
        if (push_rsp.last) begin
          for (int k = 0; k < MAX_LINES; k++) begin
            if (k <= int'(slot_lines[d1_slot])) begin
              line_slots[slot_line[d1_slot][k]][d1_slot] = 1'b0;
            end
          end
        end
      end

      // Then writes, so a read sees the writes accepted with it
      if (write_valid) begin
        logic [LINE_W-1:0] data;
        logic [LINE_BYTES-1:0] written;
        data    = line_data.exists(write_req.line) ? line_data[write_req.line] : '0;
        written = line_written.exists(write_req.line) ? line_written[write_req.line] : '0;
        for (int lane = 0; lane < LINE_BYTES; lane++) begin
          if (write_req.strobe[lane]) data[8*lane+:8] = write_req.data[8*lane+:8];
        end
        line_data[write_req.line]    = data;
        line_written[write_req.line] = written | write_req.strobe;
        if (line_slots.exists(write_req.line) && line_slots[write_req.line] != '0) begin
          for (int slot = 0; slot < READ_SLOTS; slot++) begin
            if (line_slots[write_req.line][slot]) begin
              for (int k = 0; k < MAX_LINES; k++) begin
                if (k <= int'(slot_lines[slot]) && slot_line[slot][k] == write_req.line) begin
                  slot_checked[slot][k] = slot_checked[slot][k] & ~write_req.strobe;
                end
              end
            end
          end
        end
      end

      if (read_valid) begin
        slot_lines[read_req.slot] = read_req.lines_minus_one;
        for (int k = 0; k < MAX_LINES; k++) begin
          line_t line;
          line = read_req.line + line_t'(k);
          slot_line[read_req.slot][k]    = line;
          if (k <= int'(read_req.lines_minus_one)) begin
            if (!line_slots.exists(line)) line_slots[line] = '0;
            line_slots[line][read_req.slot] = 1'b1;
          end
          slot_expect[read_req.slot][k]  = line_data.exists(line) ? line_data[line] : '0;
          slot_checked[read_req.slot][k] = line_written.exists(line) ? line_written[line] : '0;
        end
      end

    end
  end

  /* verilator lint_on BLKSEQ */

  a_read_latest :
  assert property (@(posedge clk) disable iff (!rst_n) !stale)
  else $error("a read returned a byte older than the latest write to its line");

  final
    $display("hd_mem_fresh_chk: %0d read bytes checked against the latest write", bytes_checked);

endmodule

bind hd_mem hd_mem_fresh_chk u_fresh_chk (
    .clk        (clk),
    .rst_n      (rst_n),
    .write_valid(write_valid),
    .write_req  (write_req),
    .read_valid (read_valid),
    .read_req   (read_req),
    .d0_valid   (u_rd.d0_valid),
    .d0_slot    (u_rd.d0_slot),
    .push_valid (read_push_valid),
    .push_rsp   (read_push_rsp)
);
