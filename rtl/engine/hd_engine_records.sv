// =============================================================================
// hd_engine_records.sv: cell record RAM, its ports and the snapshot
// =============================================================================

module hd_engine_records
  import hd_pkg::*;
#(
    localparam int RECORD_INDEX_W = CELL_W + 1,
    localparam int RECORDS        = 2 * CELLS
) (
    input logic clk,
    input logic rst_n,
    input logic ready,

    // Context deliveries
    input logic                    dlv_take,
    input logic                    dlv_reread_none,
    input logic                    dlv_stash_write,
    input logic       [CELL_W-1:0] dlv_cell,
    input hd_record_t              dlv_record,

    // Lanes
    input  logic       [LANES-1:0][        CELL_W-1:0] lane_cell,
    input  logic       [LANES-1:0]                     record_read,
    input  logic       [LANES-1:0][RECORD_INDEX_W-1:0] record_read_index,
    output logic       [LANES-1:0]                     record_read_grant,
    output logic       [LANES-1:0]                     record_read_valid,
    output hd_record_t                                 record_read_data,
    input  logic       [LANES-1:0]                     record_write,
    input  hd_record_t [LANES-1:0]                     record_write_data,
    output logic       [LANES-1:0]                     record_write_grant,

    // Snapshot
    input  logic             [ CELLS-1:0]             cell_slot_valid,
    input  logic             [ CELLS-1:0][SLOT_W-1:0] cell_slot,
    input  logic             [ CELLS-1:0]             cell_created_stale,
    input  logic             [ LANES-1:0]             lane_hold,
    output logic                                      snap_take,
    output logic             [CELL_W-1:0]             snap_cell,
    output logic                                      snap_ended,
    output logic             [CELL_W-1:0]             snap_ended_cell,
           hd_snap_if.engine                          snap
);

  // Closed by an expiry rather than by FIN or RST, as the sequencer tells it
  /* verilator lint_off UNUSEDSIGNAL */
  function automatic logic closed_by_expiry(hd_state_line_t line);
    return line.state == FLOW_CLOSED && !line.dir0.flags.rst_seen &&
        !line.dir1.flags.rst_seen && !(line.dir0.flags.fin_acked && line.dir1.flags.fin_acked);
  endfunction
  /* verilator lint_on UNUSEDSIGNAL */

  // ---------------------------------------------------------------------------
  // Cell records
  // ---------------------------------------------------------------------------

  // Entries 0 to 15 hold the cells, 16 to 31 the record that a reread found
  // in the table, until its task decides which context wins
  logic                            record_write_enable;
  logic       [RECORD_INDEX_W-1:0] record_write_address;
  hd_record_t                      record_write_value;
  logic                            record_read_enable;
  logic       [RECORD_INDEX_W-1:0] record_read_address;
  logic                            snap_read_q;
  logic       [         LANES-1:0] lane_read_q;

  always_comb begin
    record_write_grant   = '0;
    record_write_enable  = 1'b0;
    record_write_address = {1'b0, dlv_cell};
    record_write_value   = dlv_record;
    if (dlv_take && !(dlv_reread_none)) begin
      record_write_enable  = 1'b1;
      record_write_address = {dlv_stash_write, dlv_cell};
    end else if (record_write[0]) begin
      record_write_enable   = 1'b1;
      record_write_grant[0] = 1'b1;
      record_write_address  = {1'b0, lane_cell[0]};
      record_write_value    = record_write_data[0];
    end else if (record_write[1]) begin
      record_write_enable   = 1'b1;
      record_write_grant[1] = 1'b1;
      record_write_address  = {1'b0, lane_cell[1]};
      record_write_value    = record_write_data[1];
    end
  end

  // A snapshot waits while a lane holds an expired context between its read
  // and its write, because a frame counted there after the snapshot would be
  // in neither the flow-end record nor a new flow. Any held lane stops the
  // port, so its ready never depends on the requested cell.
  logic snap_held;

  assign snap_held = lane_hold != '0;
  assign snap_take = snap.req_valid && ready && !snap_held;
  assign snap_cell = snap.req_cell;
  assign snap.req_ready = ready && !snap_held;

  always_comb begin
    record_read_grant   = '0;
    record_read_enable  = 1'b1;
    record_read_address = {1'b0, snap_cell};
    if (snap_take) begin
      record_read_address = {1'b0, snap_cell};
    end else if (record_read[0]) begin
      record_read_grant[0] = 1'b1;
      record_read_address  = record_read_index[0];
    end else if (record_read[1]) begin
      record_read_grant[1] = 1'b1;
      record_read_address  = record_read_index[1];
    end else begin
      record_read_enable = 1'b0;
    end
  end

  hd_ram_1r1w #(
      .WIDTH(RECORD_W),
      .DEPTH(RECORDS)
  ) u_records (
      .clk          (clk),
      .write_enable (record_write_enable),
      .write_address(record_write_address),
      .write_data   (record_write_value),
      .read_enable  (record_read_enable),
      .read_address (record_read_address),
      .read_data    (record_read_data)
  );

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      snap_read_q <= 1'b0;
      lane_read_q <= '0;
    end else begin
      snap_read_q <= snap_take;
      lane_read_q <= record_read_grant;
    end
  end

  assign record_read_valid = lane_read_q;

  // ---------------------------------------------------------------------------
  // Snapshot
  // ---------------------------------------------------------------------------

  // The write-back rewrites created in the key line of a snapshot that
  // carries this flag; the flag is never written to HBM
  localparam int KEY_LINE_CREATED = 1;

  logic                        snap_slot_valid_q;
  logic           [SLOT_W-1:0] snap_slot_q;
  logic                        snap_created_q;
  hd_snapshot_t                snap_value;
  hd_state_line_t              snap_line;

  always_comb begin
    snap_value = '{
        slot_valid: snap_slot_valid_q,
        slot: snap_slot_q,
        holding: record_read_data.state_line.holder_valid,
        record: record_read_data
    };
    snap_value.record.key_line.flags[KEY_LINE_CREATED] = snap_created_q;
  end

  always_ff @(posedge clk) begin
    if (snap_take) begin
      snap_slot_valid_q <= cell_slot_valid[snap_cell];
      snap_slot_q       <= cell_slot[snap_cell];
      snap_created_q    <= cell_created_stale[snap_cell];
      snap_ended_cell   <= snap_cell;
    end
    if (snap_read_q) begin
      snap.rsp <= snap_value;
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      snap.rsp_valid <= 1'b0;
    end else begin
      snap.rsp_valid <= snap_read_q;
    end
  end

  // A snapshot of a context closed by expiry starts its teardown
  assign snap_line  = record_read_data.state_line;
  assign snap_ended = snap_read_q && closed_by_expiry(snap_line);

endmodule
