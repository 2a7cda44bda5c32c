// =============================================================================
// hd_tb_preload_tile.sv: preload writer of one fingerprint tile
// =============================================================================

// The instance paths and ports inside the RAM models are used in this file
// only. The fingerprint banks are hd_ram_array halves tiled from the 128 x 64
// register-file model, and hd_tb_preload binds this module into every
// instance of that model. An instance finds its bank, half and tile in its
// own path and stays idle when it is not a fingerprint tile.
module hd_tb_preload_tile;
  import hd_tb_preload_pkg::*;

  localparam string BANK_MARK = ".u_ftab.u_fp.g_bank[";
  localparam string HALF_MARK = "].g_half[";
  localparam string TILE_MARK = "].u_half.g_row[";

  // Index in brackets after the first occurrence of mark at or after from,
  // with the position after it; -1 when mark is absent
  function automatic int index_after(string path, string mark, inout int from);
    int value = 0;
    int at = -1;
    for (int i = from; i + mark.len() <= path.len(); i++) begin
      if (path.substr(i, i + mark.len() - 1) == mark) begin
        at = i + mark.len();
        break;
      end
    end
    if (at < 0) return -1;
    while (at < path.len() && path[at] >= "0" && path[at] <= "9") begin
      value = 10 * value + int'(path[at] - "0");
      at++;
    end
    from = at;
    return value;
  endfunction

  // The model's write port is forced, because its array belongs to its own
  // always_ff. Every tile writes the same word in the same cycle, so a
  // write address shared by the tiles of one half takes one value.
  logic        enable;
  logic [ 6:0] address;
  logic [63:0] data;

  initial begin
    string path;
    int from;
    int bank;
    int half;
    int tile;
    int row;
    path = $sformatf("%m");
    from = 0;
    bank = index_after(path, BANK_MARK, from);
    half = (bank < 0) ? -1 : index_after(path, HALF_MARK, from);
    tile = (half < 0) ? -1 : index_after(path, TILE_MARK, from);
    if (tile >= 0) begin
      tiles_found++;
      forever begin
        @(load_request);
        enable  = 1'b0;
        address = '0;
        data    = '0;
        force fakeregfile_128x64.wen_in = enable;
        force fakeregfile_128x64.waddr_in = address;
        force fakeregfile_128x64.wdata_in = data;
        force fakeregfile_128x64.wmask_in = '1;
        for (int word = 0; word < TILE_WORDS; word++) begin
          row     = 2 * (TILE_WORDS * tile + word) + half;
          enable  = rows[bank].exists(row) || (row < filled_rows);
          address = 7'(word);
          data    = rows[bank].exists(row) ? rows[bank][row] : '0;
          if (enable) rows_written++;
          @(negedge fakeregfile_128x64.wclk);
        end
        release fakeregfile_128x64.wen_in;
        release fakeregfile_128x64.waddr_in;
        release fakeregfile_128x64.wdata_in;
        release fakeregfile_128x64.wmask_in;
        tiles_done++;
      end
    end
  end

endmodule
