// =============================================================================
// hd_cmgr_wbq.sv: pending write-back commands, one per cell
// =============================================================================

// A cell has at most one write-back in progress, so one pending bit per cell
// holds every command that the binder has not yet taken. The lowest pending
// cell is picked into a register, and from there into the output register
// with its generation of that cycle, which `taken` reports to the directory.
module hd_cmgr_wbq
  import hd_pkg::*;
#(
    parameter  int ENGINE_COUNT = ENGINES,
    parameter  int CELL_COUNT   = CELLS,
    localparam int ENTRY_COUNT  = ENGINE_COUNT * CELL_COUNT,
    localparam int CELL_BITS    = $clog2(CELL_COUNT),
    localparam int INDEX_W = $clog2(ENTRY_COUNT)
) (
    input  logic                                    clk,
    input  logic                                    rst_n,
    input  logic       [ENTRY_COUNT-1:0]            request,
    input  logic       [ENTRY_COUNT-1:0][GEN_W-1:0] gen,
    output logic       [ENTRY_COUNT-1:0]            pending,
    output logic       [ENTRY_COUNT-1:0]            taken,
    output logic                                    cmd_valid,
    input  logic                                    cmd_ready,
    output hd_wb_cmd_t                              cmd
);

  logic [    INDEX_W-1:0] pick_index;
  logic                   pick_found;
  logic                   pick;
  logic [ENTRY_COUNT-1:0] picked;
  logic                   held_valid;
  logic [    INDEX_W-1:0] held_index;
  logic                   advance;
  logic [      GEN_W-1:0] held_gen;

  // -----------------------------------------------------------------------------
  // Pick
  // -----------------------------------------------------------------------------
  hd_prio_enc #(
      .N(ENTRY_COUNT)
  ) u_pick (
      .request(pending),
      .index  (pick_index),
      .found  (pick_found)
  );

  assign advance = held_valid && (!cmd_valid || cmd_ready);
  assign pick = pick_found && (!held_valid || advance);

  always_comb begin
    picked   = '0;
    taken    = '0;
    held_gen = '0;
    for (int entry = 0; entry < ENTRY_COUNT; entry++) begin
      picked[entry] = pick && (pick_index == INDEX_W'(entry));
      taken[entry]  = advance && (held_index == INDEX_W'(entry));
      held_gen |= (held_index == INDEX_W'(entry)) ? gen[entry] : '0;
    end
  end

  // -----------------------------------------------------------------------------
  // Pending bits, pick register and output register
  // -----------------------------------------------------------------------------
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      pending    <= '0;
      held_valid <= 1'b0;
      cmd_valid  <= 1'b0;
    end else begin
      pending    <= (pending & ~picked) | request;
      held_valid <= pick || (held_valid && !advance);
      if (!cmd_valid || cmd_ready) begin
        cmd_valid <= held_valid;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (pick) begin
      held_index <= pick_index;
    end
    if (advance) begin
      cmd.engine     <= held_index[INDEX_W-1:CELL_BITS];
      cmd.cell_index <= held_index[CELL_BITS-1:0];
      cmd.gen        <= held_gen;
    end
  end

endmodule
