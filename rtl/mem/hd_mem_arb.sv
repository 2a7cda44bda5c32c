// =============================================================================
// hd_mem_arb.sv: client arbiter with a guaranteed share
// =============================================================================

// Context clients win over the segment store and the timer, except that a
// waiting non-context client is granted after SHARE_PERIOD - 1 context grants
// in a row. Each group is round robin.
module hd_mem_arb
  import hd_mem_pkg::*;
(
    input  logic               clk,
    input  logic               rst_n,
    input  logic [CLIENTS-1:0] request,
    output logic [CLIENTS-1:0] grant,
    output logic               grant_valid
);

  localparam int SHARE_W = $clog2(SHARE_PERIOD);
  localparam int INDEX_W = $clog2(CLIENTS);

  logic [CLIENTS-1:0] urgent_request;
  logic [CLIENTS-1:0] other_request;
  logic [CLIENTS-1:0] urgent_grant;
  logic [CLIENTS-1:0] other_grant;
  logic               urgent_found;
  logic               other_found;
  logic               pick_other;
  logic [SHARE_W-1:0] share_count;

  // Indices are not needed, the grant vectors are
  /* verilator lint_off UNUSEDSIGNAL */
  logic [INDEX_W-1:0] urgent_index;
  logic [INDEX_W-1:0] other_index;
  /* verilator lint_on UNUSEDSIGNAL */

  assign urgent_request = request & CLIENT_URGENT;
  assign other_request  = request & ~CLIENT_URGENT;

  hd_arb_rr #(
      .N(CLIENTS)
  ) u_urgent (
      .clk        (clk),
      .rst_n      (rst_n),
      .request    (urgent_request),
      .advance    (urgent_found && !pick_other),
      .grant      (urgent_grant),
      .grant_index(urgent_index),
      .grant_valid(urgent_found)
  );

  hd_arb_rr #(
      .N(CLIENTS)
  ) u_other (
      .clk        (clk),
      .rst_n      (rst_n),
      .request    (other_request),
      .advance    (pick_other),
      .grant      (other_grant),
      .grant_index(other_index),
      .grant_valid(other_found)
  );

  assign pick_other  = other_found && (!urgent_found || share_count == SHARE_W'(SHARE_PERIOD - 1));
  assign grant       = pick_other ? other_grant : urgent_grant;
  assign grant_valid = urgent_found || other_found;

  // Context grants while others wait
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      share_count <= '0;
    end else if (pick_other) begin
      share_count <= '0;
    end else if (urgent_found && other_found) begin
      share_count <= share_count + 1'b1;
    end
  end

endmodule
