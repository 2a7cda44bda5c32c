// =============================================================================
// hd_tb_preload.sv: testbench preload of the slot fingerprints
// =============================================================================

module hd_tb_preload (
    input logic clk
);
  import hd_pkg::*;
  import hd_tb_preload_pkg::*;

  localparam int BANKS = 2;
  localparam int HALVES = 2;
  localparam int ROW_W = BUCKET_BITS - 4;
  localparam int TILES = BANKS * HALVES * ((1 << (ROW_W - 1)) / TILE_WORDS);

  // The fingerprint banks are tiled from this register-file model
  bind fakeregfile_128x64 hd_tb_preload_tile u_preload_tile ();

  // ---------------------------------------------------------------------------
  // Marking
  // ---------------------------------------------------------------------------

  // Slot s sits in bank s[1], row s[SLOT_W-1:5] and place {s[4:2], s[0]}
  function automatic void mark(logic [SLOT_W-1:0] slot, logic [FP_W-1:0] fp);
    int bank = int'(slot[1]);
    int row = int'(slot[SLOT_W-1:5]);
    int place = int'({slot[4:2], slot[0]});
    if (!rows[bank].exists(row)) begin
      rows[bank][row] = '0;
    end
    rows[bank][row][FP_W*place+:FP_W] = fp;
  endfunction

  function automatic void forget();
    rows[0].delete();
    rows[1].delete();
  endfunction

  function automatic int marked_rows();
    return rows[0].size() + rows[1].size();
  endfunction

  // ---------------------------------------------------------------------------
  // Loading
  // ---------------------------------------------------------------------------

  // Writes every marked row whole into the fingerprint tiles, all tiles at
  // once in 128 cycles, so slots of a written row that were not marked become
  // free. With bucket_bits above 0 every other row that a table of
  // 2^bucket_bits buckets uses is written with zeros, which leaves the banks
  // as a table clear of that size would. Call it while the flow table is idle.
  task automatic load(int bucket_bits = 0);
    @(negedge clk);
    if (tiles_found != TILES) begin
      $fatal(1, "hd_tb_preload: %0d fingerprint tiles found, %0d expected", tiles_found, TILES);
    end
    filled_rows  = (bucket_bits > 0) ? 1 << (bucket_bits - 4) : 0;
    tiles_done   = 0;
    rows_written = 0;
    ->load_request;
    wait (tiles_done == TILES);
  endtask

endmodule
