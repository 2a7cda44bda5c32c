// =============================================================================
// hd_tb_preload_pkg.sv: fingerprint rows shared by the preload and its tiles
// =============================================================================

package hd_tb_preload_pkg;

  localparam int ROW_BITS = 64;
  localparam int TILE_WORDS = 128;

  // Marked rows by bank and row, and the zero fill below filled_rows
  logic [ROW_BITS-1:0] rows[2][int];
  int filled_rows;

  // Every tile of the fingerprint banks registers at time 0 and answers each
  // load request
  event load_request;
  int tiles_found;
  int tiles_done;
  longint rows_written;

endpackage
