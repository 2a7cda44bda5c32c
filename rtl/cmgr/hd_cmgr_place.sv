// =============================================================================
// hd_cmgr_place.sv: least-loaded engine and its lowest free cell
// =============================================================================

// Every pair of engines is compared at once, so the choice is one compare and
// one wide AND deep. Ties go to the lower engine index. Each engine's lowest
// free cell is found beside the compares, so only the engine choice selects.
module hd_cmgr_place
  import hd_pkg::*;
#(
    parameter  int ENGINE_COUNT = ENGINES,
    parameter  int CELL_COUNT   = CELLS,
    localparam int ENTRY_COUNT  = ENGINE_COUNT * CELL_COUNT,
    localparam int ENGINE_BITS  = $clog2(ENGINE_COUNT),
    localparam int CELL_BITS    = $clog2(CELL_COUNT),
    localparam int INDEX_W = $clog2(ENTRY_COUNT),
    localparam int ENGINE_LOAD_W = $clog2(CELL_COUNT * REF_CAP + 1)
) (
    input  logic [ENGINE_COUNT-1:0][ENGINE_LOAD_W-1:0] load,
    input  logic [ ENTRY_COUNT-1:0]                    free,
    output logic                                       found,
    output logic [     INDEX_W-1:0]                    index,
    output logic [ ENTRY_COUNT-1:0]                    cell_onehot
);

  logic [ENGINE_COUNT-1:0]                 eligible;
  logic [ENGINE_COUNT-1:0]                 best;
  logic [ENGINE_COUNT-1:0][CELL_COUNT-1:0] engine_free;
  logic [ENGINE_COUNT-1:0][ CELL_BITS-1:0] lowest_index;
  logic [ENGINE_COUNT-1:0][CELL_COUNT-1:0] lowest_cell;
  logic [ ENGINE_BITS-1:0]                 engine_index;
  logic [   CELL_BITS-1:0]                 cell_index;

  assign engine_free = free;

  // -----------------------------------------------------------------------------
  // Lowest free cell of each engine
  // -----------------------------------------------------------------------------
  for (genvar engine = 0; engine < ENGINE_COUNT; engine++) begin : g_lowest
    hd_prio_enc #(
        .N(CELL_COUNT)
    ) u_cell (
        .request(engine_free[engine]),
        .index  (lowest_index[engine]),
        .found  (eligible[engine])
    );

    for (genvar entry = 0; entry < CELL_COUNT; entry++) begin : g_cell
      assign lowest_cell[engine][entry] = engine_free[engine][entry]
          && (lowest_index[engine] == CELL_BITS'(entry));
    end
  end

  // -----------------------------------------------------------------------------
  // Engine: beats or ties every other eligible engine
  // -----------------------------------------------------------------------------
  always_comb begin
    for (int engine = 0; engine < ENGINE_COUNT; engine++) begin
      best[engine] = eligible[engine];
      for (int other = 0; other < ENGINE_COUNT; other++) begin
        if (other < engine) begin
          best[engine] &= !eligible[other] || (load[engine] < load[other]);
        end else if (other > engine) begin
          best[engine] &= !eligible[other] || (load[engine] <= load[other]);
        end
      end
    end
  end

  // -----------------------------------------------------------------------------
  // Chosen cell
  // -----------------------------------------------------------------------------
  // At most one engine is best, so its cell index is the OR of all
  hd_prio_enc #(
      .N(ENGINE_COUNT)
  ) u_engine (
      .request(best),
      .index  (engine_index),
      .found  (found)
  );

  always_comb begin
    cell_index = '0;
    for (int engine = 0; engine < ENGINE_COUNT; engine++) begin
      cell_index |= best[engine] ? lowest_index[engine] : '0;
    end
  end

  assign index = {engine_index, cell_index};

  always_comb begin
    for (int engine = 0; engine < ENGINE_COUNT; engine++) begin
      for (int entry = 0; entry < CELL_COUNT; entry++) begin
        cell_onehot[engine*CELL_COUNT+entry] = best[engine] && lowest_cell[engine][entry];
      end
    end
  end

endmodule
