// =============================================================================
// hd_tb_axis_source.sv: MAC-side ingress stream source
// =============================================================================

`timescale 1ns / 1ps

module hd_tb_axis_source (
    input  logic         clk,
    input  logic         rst_n,
    input  logic [ 63:0] time_ns,
    input  int           gap_pct,
    input  bit           line_rate,
    output logic         tvalid,
    input  logic         tready,
    output logic [511:0] tdata,
    output logic [ 63:0] tkeep,
    output logic         tlast,
    output logic [ 63:0] tuser
);
  import hd_tb_pkg::*;

  // One byte at 100 Gb/s, and the FCS, preamble and gap charged to every
  // frame, because frames arrive without their FCS
  localparam longint BYTE_PS = 80;
  localparam int OVERHEAD_BYTES = 24;

  hd_frame         pending [$];
  hd_frame         accepted[$];
  hd_frame         current;
  int              offset;
  longint          next_ps;
  longint unsigned dropped;

  initial begin
    tvalid = 1'b0;
    tlast  = 1'b0;
  end

  function automatic void push(hd_frame frame);
    if (frame.data.size() == 0) begin
      $error("ingress frame %0d has no bytes and cannot be sent", frame.id);
      return;
    end
    pending.push_back(frame);
  endfunction

  function automatic bit idle();
    return pending.size() == 0 && current == null;
  endfunction

  // ---------------------------------------------------------------------------
  // Beat builder
  // ---------------------------------------------------------------------------

  // Bytes past the end of the frame and TUSER of later beats carry random
  // values, because the receiver must ignore them.
  task automatic present_beat();
    int count = current.data.size() - offset;
    int charged;
    logic [511:0] data;
    logic [63:0] keep;
    if (count > STREAM_BYTES) begin
      count = STREAM_BYTES;
    end
    for (int i = 0; i < STREAM_BYTES; i++) begin
      data[8*i+:8] = (i < count) ? current.data[offset+i] : 8'($urandom);
    end
    keep = (count == STREAM_BYTES) ? '1 : (64'd1 << count) - 64'd1;
    if (offset == 0) begin
      current.ts = time_ns;
      tuser <= time_ns;
    end else begin
      tuser <= {$urandom, $urandom};
    end
    tdata  <= data;
    tkeep  <= keep;
    tlast  <= (offset + count == current.data.size());
    tvalid <= 1'b1;
    if (line_rate) begin
      charged = count + ((offset == 0) ? OVERHEAD_BYTES : 0);
      next_ps += BYTE_PS * longint'(charged);
    end
    offset += count;
  endtask

  // ---------------------------------------------------------------------------
  // Stream driver
  // ---------------------------------------------------------------------------

  // Model state is updated in place, and port outputs take nonblocking assignments
  /* verilator lint_off BLKSEQ */
  always @(posedge clk) begin
    if (!rst_n) begin
      tvalid <= 1'b0;
      tlast  <= 1'b0;
      if (current != null) begin
        dropped++;
      end
      dropped += longint'(pending.size());
      pending.delete();
      current = null;
      offset  = 0;
      next_ps = now_ps();
    end else begin
      if (tvalid && tready) begin
        tvalid <= 1'b0;
        if (offset == current.data.size()) begin
          accepted.push_back(current);
          current = null;
        end
      end

      // The pacing clock does not run ahead while there is nothing to send
      if (current == null && pending.size() == 0 && next_ps < now_ps()) begin
        next_ps = now_ps();
      end

      if (!tvalid || tready) begin
        if (current == null && pending.size() > 0 && (!line_rate || next_ps <= now_ps())) begin
          current = pending.pop_front();
          offset  = 0;
        end
        if (current != null && offset < current.data.size() &&
            (!line_rate || next_ps <= now_ps()) && $urandom_range(
                99
            ) >= gap_pct) begin
          present_beat();
        end
      end
    end
  end
  /* verilator lint_on BLKSEQ */

endmodule
