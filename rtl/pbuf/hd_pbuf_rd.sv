// =============================================================================
// hd_pbuf_rd.sv: fixed-latency frame store read pipeline
// =============================================================================

// An accepted request reads its bank in the next cycle and its response
// leaves two cycles after that. The chain entry is read at acceptance and
// travels beside the beat. An entry not yet in the table is forwarded from
// the chain pipeline by the caller at acceptance.
module hd_pbuf_rd
  import hd_pkg::*;
  import hd_pbuf_pkg::*;
(
    input  logic                          clk,
    input  logic                          rst_n,
    input  logic                          accept,
    input  logic [PAGE_W-1:0]             page,
    input  logic [BEAT_W-1:0]             beat,
    output logic                          read_valid,
    output logic [BANK_W-1:0]             read_bank,
    output logic [ ROW_W-1:0]             read_row,
    input  logic                          forward_valid,
    input  logic [PAGE_W-1:0]             forward_next,
    input  logic [PAGE_W-1:0]             link_next,
    input  logic [ BANKS-1:0][DATA_W-1:0] bank_data,
    output logic                          rsp_valid,
    output logic [DATA_W-1:0]             rsp_data,
    output logic [PAGE_W-1:0]             rsp_next_page
);

  logic              held_valid;
  logic [PAGE_W-1:0] held_next;
  logic              data_valid;
  logic [BANK_W-1:0] data_bank;
  logic [PAGE_W-1:0] data_next;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      read_valid <= 1'b0;
      data_valid <= 1'b0;
      rsp_valid  <= 1'b0;
    end else begin
      read_valid <= accept;
      data_valid <= read_valid;
      rsp_valid  <= data_valid;
    end
  end

  // Bank access, then bank data
  always_ff @(posedge clk) begin
    if (accept) begin
      read_bank  <= bank_of(page[BANK_W-1:0], beat);
      read_row   <= row_of(page[PAGE_W-1:BANK_W], beat);
      held_valid <= forward_valid;
      held_next  <= forward_next;
    end
    if (read_valid) begin
      data_bank <= read_bank;
      data_next <= held_valid ? held_next : link_next;
    end
    if (data_valid) begin
      rsp_data      <= bank_data[data_bank];
      rsp_next_page <= data_next;
    end
  end

endmodule
