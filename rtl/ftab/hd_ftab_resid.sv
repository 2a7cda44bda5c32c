// =============================================================================
// hd_ftab_resid.sv: last known slot of every engine cell
// =============================================================================

// A cell's slot is taken from its delivery and from its insert or delete
// result. A freed cell keeps its slot until its next delivery, which only
// makes the residency answer more cautious. The answer comes two cycles after
// the query.
module hd_ftab_resid (
    input  logic                        clk,
    input  logic                        rst_n,
    input  logic                        dlv_update,
    input  logic [hd_pkg::ENGINE_W-1:0] dlv_engine,
    input  logic [  hd_pkg::CELL_W-1:0] dlv_cell,
    input  logic                        dlv_slot_valid,
    input  logic [  hd_pkg::SLOT_W-1:0] dlv_slot,
    input  logic                        wb_update,
    input  logic [hd_pkg::ENGINE_W-1:0] wb_engine,
    input  logic [  hd_pkg::CELL_W-1:0] wb_cell,
    input  logic                        wb_slot_valid,
    input  logic [  hd_pkg::SLOT_W-1:0] wb_slot,
    input  logic [  hd_pkg::SLOT_W-1:0] query_slot,
    output logic                        query_resident
);
  import hd_pkg::*;

  logic [ENGINES-1:0][CELLS-1:0]             cell_valid;
  logic [ENGINES-1:0][CELLS-1:0][SLOT_W-1:0] cell_slot;
  logic [ENGINES-1:0][CELLS-1:0]             cell_hit;
  logic [ SLOT_W-1:0]                        query_slot_q;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      cell_valid <= '0;
    end else begin
      if (dlv_update) begin
        cell_valid[dlv_engine][dlv_cell] <= dlv_slot_valid;
      end
      if (wb_update) begin
        cell_valid[wb_engine][wb_cell] <= wb_slot_valid;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (dlv_update) begin
      cell_slot[dlv_engine][dlv_cell] <= dlv_slot;
    end
    if (wb_update) begin
      cell_slot[wb_engine][wb_cell] <= wb_slot;
    end
  end

  // Compare, then reduce
  always_ff @(posedge clk) begin
    query_slot_q <= query_slot;
    for (int engine = 0; engine < ENGINES; engine++) begin
      for (int index = 0; index < CELLS; index++) begin
        cell_hit[engine][index] <= cell_valid[engine][index] &&
            (cell_slot[engine][index] == query_slot_q);
      end
    end
    query_resident <= |cell_hit;
  end

endmodule
