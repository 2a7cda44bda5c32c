// =============================================================================
// hd_tb_preload.sv: testbench preload of the slot fingerprints
// =============================================================================

// The fingerprint banks are reached by a name relative to the scope that
// instantiates this module, hd_tb_harness by default.
`ifndef HD_TB_PRELOAD_FP
`define HD_TB_PRELOAD_FP g_block.u_dut.u_ftab.u_fp
`endif

module hd_tb_preload (
    input logic clk
);
  import hd_pkg::*;

  localparam int ROW_SLOTS = 16;
  localparam int ROW_BITS = ROW_SLOTS * FP_W;
  localparam int ROW_W = BUCKET_BITS - 4;

  logic [ROW_BITS-1:0] rows[2][int];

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

  // A forced value follows its right-hand side, so the banks are forced to
  // these registers once and the registers change at each falling edge
  logic                enable[2];
  logic [   ROW_W-1:0] row_index[2];
  logic [ROW_BITS-1:0] row_data[2];

  // Every marked row is written whole, one row per bank and cycle, through
  // the banks' write inputs. Call it after the table clear and before
  // traffic, while the flow table is idle, because slots of a written row
  // that were not marked become free.
  task automatic load();
    int row_list[2][$];
    int count;
    foreach (rows[0][row]) row_list[0].push_back(row);
    foreach (rows[1][row]) row_list[1].push_back(row);
    count = (row_list[0].size() > row_list[1].size()) ? row_list[0].size() : row_list[1].size();
    @(negedge clk);
    enable = '{1'b0, 1'b0};
    force `HD_TB_PRELOAD_FP.g_bank[0].write_enable = enable[0];
    force `HD_TB_PRELOAD_FP.g_bank[0].write_row = row_index[0];
    force `HD_TB_PRELOAD_FP.g_bank[0].write_data = row_data[0];
    force `HD_TB_PRELOAD_FP.g_bank[0].write_mask = '1;
    force `HD_TB_PRELOAD_FP.g_bank[1].write_enable = enable[1];
    force `HD_TB_PRELOAD_FP.g_bank[1].write_row = row_index[1];
    force `HD_TB_PRELOAD_FP.g_bank[1].write_data = row_data[1];
    force `HD_TB_PRELOAD_FP.g_bank[1].write_mask = '1;
    for (int step = 0; step < count; step++) begin
      for (int bank = 0; bank < 2; bank++) begin
        enable[bank] = step < row_list[bank].size();
        if (enable[bank]) begin
          row_index[bank] = ROW_W'(row_list[bank][step]);
          row_data[bank]  = rows[bank][row_list[bank][step]];
        end
      end
      @(negedge clk);
    end
    release `HD_TB_PRELOAD_FP.g_bank[0].write_enable;
    release `HD_TB_PRELOAD_FP.g_bank[0].write_row;
    release `HD_TB_PRELOAD_FP.g_bank[0].write_data;
    release `HD_TB_PRELOAD_FP.g_bank[0].write_mask;
    release `HD_TB_PRELOAD_FP.g_bank[1].write_enable;
    release `HD_TB_PRELOAD_FP.g_bank[1].write_row;
    release `HD_TB_PRELOAD_FP.g_bank[1].write_data;
    release `HD_TB_PRELOAD_FP.g_bank[1].write_mask;
  endtask

endmodule
