// =============================================================================
// hd_ftab_fp.sv: routed fingerprint netlist behind the RTL ports
// =============================================================================

// The fingerprint store is laid out with 2^16 buckets (2^22 in the block) and
// the unit's read ID. Its netlist, renamed hd_ftab_fp_routed for these runs,
// takes the RTL's place through this shell, which stops a build at any other
// size.
module hd_ftab_fp #(
    parameter  int ID_W           = 8,
    parameter  int FP_BUCKET_BITS = hd_pkg::BUCKET_BITS,
    localparam int BUCKET_W       = hd_pkg::BUCKET_BITS,
    localparam int ROW_W          = BUCKET_W - 4,
    localparam int SLOT_USED_W    = BUCKET_W + 1
) (
    input  logic                    clk,
    input  logic                    rst_n,
    input  logic                    read_valid,
    output logic                    read_ready,
    input  logic [    BUCKET_W-1:0] read_bucket_a,
    input  logic [    BUCKET_W-1:0] read_bucket_b,
    input  logic [        ID_W-1:0] read_id,
    output logic                    result_valid,
    output logic [             7:0] result_fp_a,
    output logic [             7:0] result_fp_b,
    output logic [        ID_W-1:0] result_id,
    input  logic                    write_valid,
    input  logic [ SLOT_USED_W-1:0] write_slot,
    input  logic [hd_pkg::FP_W-1:0] write_fp,
    input  logic                    clear_valid,
    input  logic [       ROW_W-1:0] clear_row
);
  import hd_pkg::*;
  import hd_ftab_pkg::*;

  localparam int ROUTED_ID_W = 82;
  localparam int ROUTED_FP_BUCKET_BITS = 16;

  if (ID_W != ROUTED_ID_W) begin : g_id_w
    $fatal(1, "hd_ftab_fp was routed with ID_W = %0d, not %0d", ROUTED_ID_W, ID_W);
  end

  if (FP_BUCKET_BITS != ROUTED_FP_BUCKET_BITS) begin : g_fp_bucket_bits
    $fatal(
        1,
        "hd_ftab_fp was routed with FP_BUCKET_BITS = %0d, not %0d",
        ROUTED_FP_BUCKET_BITS,
        FP_BUCKET_BITS
    );
  end

  hd_ftab_fp_routed u_routed (
      .clk          (clk),
      .rst_n        (rst_n),
      .read_valid   (read_valid),
      .read_ready   (read_ready),
      .read_bucket_a(read_bucket_a),
      .read_bucket_b(read_bucket_b),
      .read_id      (read_id),
      .result_valid (result_valid),
      .result_fp_a  (result_fp_a),
      .result_fp_b  (result_fp_b),
      .result_id    (result_id),
      .write_valid  (write_valid),
      .write_slot   (write_slot),
      .write_fp     (write_fp),
      .clear_valid  (clear_valid),
      .clear_row    (clear_row)
  );

endmodule
