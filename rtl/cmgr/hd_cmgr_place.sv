// =============================================================================
// hd_cmgr_place.sv: least-loaded engine and its lowest free cell
// =============================================================================

// Every pair of engines is compared at once, so the choice is one compare and
// one wide AND deep. Ties go to the lower engine index.
module hd_cmgr_place
  import hd_pkg::*;
#(
    localparam int INDEX_W = $clog2(DIR_ENTRIES),
    localparam int ENGINE_LOAD_W = $clog2(CELLS * REF_CAP + 1)
) (
    input  logic [    ENGINES-1:0][ENGINE_LOAD_W-1:0] load,
    input  logic [DIR_ENTRIES-1:0]                    free,
    output logic                                      found,
    output logic [    INDEX_W-1:0]                    index,
    output logic [DIR_ENTRIES-1:0]                    cell_onehot
);

  logic [ ENGINES-1:0]            eligible;
  logic [ ENGINES-1:0]            best;
  logic [ ENGINES-1:0][CELLS-1:0] engine_free;
  logic [   CELLS-1:0]            best_free;
  logic [ENGINE_W-1:0]            engine_index;
  logic [  CELL_W-1:0]            cell_index;
  logic                           cell_found;

  assign engine_free = free;

  for (genvar engine = 0; engine < ENGINES; engine++) begin : g_eligible
    assign eligible[engine] = |engine_free[engine];
  end

  // -----------------------------------------------------------------------------
  // Engine: beats or ties every other eligible engine
  // -----------------------------------------------------------------------------
  always_comb begin
    for (int engine = 0; engine < ENGINES; engine++) begin
      best[engine] = eligible[engine];
      for (int other = 0; other < ENGINES; other++) begin
        if (other < engine) begin
          best[engine] &= !eligible[other] || (load[engine] < load[other]);
        end else if (other > engine) begin
          best[engine] &= !eligible[other] || (load[engine] <= load[other]);
        end
      end
    end
  end

  always_comb begin
    best_free = '0;
    for (int engine = 0; engine < ENGINES; engine++) begin
      best_free |= best[engine] ? engine_free[engine] : '0;
    end
  end

  hd_prio_enc #(
      .N(ENGINES)
  ) u_engine (
      .request(best),
      .index  (engine_index),
      .found  (found)
  );

  hd_prio_enc #(
      .N(CELLS)
  ) u_cell (
      .request(best_free),
      .index  (cell_index),
      .found  (cell_found)
  );

  assign index = {engine_index, cell_index};

  always_comb begin
    cell_onehot = '0;
    for (int engine = 0; engine < ENGINES; engine++) begin
      for (int entry = 0; entry < CELLS; entry++) begin
        cell_onehot[engine*CELLS+entry] = best[engine] && cell_found
            && (cell_index == CELL_W'(entry));
      end
    end
  end

endmodule
