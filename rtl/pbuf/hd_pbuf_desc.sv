// =============================================================================
// hd_pbuf_desc.sv: descriptor store with egress and engine read ports
// =============================================================================

// Two copies share the write, so the egress and the engines each read one
// descriptor per cycle without conflict. The engines take turns round robin.
// A read returns in the next cycle and is never refused after the grant.
module hd_pbuf_desc
  import hd_pkg::*;
(
    input  logic                                  clk,
    input  logic                                  rst_n,
    // Write
    input  logic                                  write_valid,
    input  logic     [HANDLE_W-1:0]               write_handle,
    input  hd_desc_t                              write_desc,
    // Egress
    input  logic                                  egress_req_valid,
    input  logic     [HANDLE_W-1:0]               egress_req_handle,
    output logic                                  egress_req_ready,
    output logic                                  egress_rsp_valid,
    output logic     [HANDLE_W-1:0]               egress_rsp_handle,
    output hd_desc_t                              egress_rsp_desc,
    // Engines
    input  logic     [ ENGINES-1:0]               engine_req_valid,
    input  logic     [ ENGINES-1:0][HANDLE_W-1:0] engine_req_handle,
    output logic     [ ENGINES-1:0]               engine_req_ready,
    output logic     [ ENGINES-1:0]               engine_rsp_valid,
    output logic     [HANDLE_W-1:0]               engine_rsp_handle,
    output hd_desc_t                              engine_rsp_desc
);

  // ---------------------------------------------------------------------------
  // Engine arbitration
  // ---------------------------------------------------------------------------

  logic [ ENGINES-1:0] engine_grant;
  logic [ENGINE_W-1:0] engine_index;
  logic                engine_any;
  logic                engine_read;
  logic                egress_read;

  hd_arb_rr #(
      .N(ENGINES)
  ) u_engine_arb (
      .clk        (clk),
      .rst_n      (rst_n),
      .request    (engine_req_valid),
      .advance    (engine_read),
      .grant      (engine_grant),
      .grant_index(engine_index),
      .grant_valid(engine_any)
  );

  logic [HANDLE_W-1:0] engine_handle;

  // One-hot select, so no index passes the last engine
  always_comb begin
    engine_handle = '0;
    for (int engine = 0; engine < ENGINES; engine++) begin
      engine_handle |= engine_grant[engine] ? engine_req_handle[engine] : '0;
    end
  end

  assign engine_req_ready = rst_n ? engine_grant : '0;
  assign engine_read = rst_n && engine_any;
  assign egress_req_ready = rst_n;
  assign egress_read = egress_req_valid && egress_req_ready;

  // ---------------------------------------------------------------------------
  // Write stage
  // ---------------------------------------------------------------------------

  // A write reaches the macros a cycle after its ports, so the write ports of
  // the parser and the read-back drive registers only. A read of the handle
  // held in the stage takes its descriptor from the stage, so a read still
  // sees every write of an earlier cycle.
  logic                    stage_valid;
  logic     [HANDLE_W-1:0] stage_handle;
  hd_desc_t                stage_desc;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      stage_valid <= 1'b0;
    end else begin
      stage_valid <= write_valid;
    end
  end

  always_ff @(posedge clk) begin
    if (write_valid) begin
      stage_handle <= write_handle;
      stage_desc   <= write_desc;
    end
  end

  // ---------------------------------------------------------------------------
  // Storage
  // ---------------------------------------------------------------------------

  hd_desc_t store_egress_desc;
  hd_desc_t store_engine_desc;

  hd_ram_2r1w #(
      .WIDTH($bits(hd_desc_t)),
      .DEPTH(PAGES)
  ) u_store (
      .clk           (clk),
      .write_enable  (stage_valid),
      .write_address (stage_handle),
      .write_data    (stage_desc),
      .read_enable_a (egress_read),
      .read_address_a(egress_req_handle),
      .read_data_a   (store_egress_desc),
      .read_enable_b (engine_read),
      .read_address_b(engine_handle),
      .read_data_b   (store_engine_desc)
  );

  // ---------------------------------------------------------------------------
  // Forwarding from the write stage
  // ---------------------------------------------------------------------------

  logic     egress_forward;
  logic     engine_forward;
  hd_desc_t forward_desc;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      egress_forward <= 1'b0;
      engine_forward <= 1'b0;
    end else begin
      egress_forward <= egress_read && stage_valid && stage_handle == egress_req_handle;
      engine_forward <= engine_read && stage_valid && stage_handle == engine_handle;
    end
  end

  always_ff @(posedge clk) begin
    if (stage_valid) begin
      forward_desc <= stage_desc;
    end
  end

  assign egress_rsp_desc = egress_forward ? forward_desc : store_egress_desc;
  assign engine_rsp_desc = engine_forward ? forward_desc : store_engine_desc;

  // ---------------------------------------------------------------------------
  // Responses
  // ---------------------------------------------------------------------------

  logic                engine_rsp_any;
  logic [ENGINE_W-1:0] engine_rsp_index;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      egress_rsp_valid <= 1'b0;
      engine_rsp_any   <= 1'b0;
    end else begin
      egress_rsp_valid <= egress_read;
      engine_rsp_any   <= engine_read;
    end
  end

  always_ff @(posedge clk) begin
    if (egress_read) begin
      egress_rsp_handle <= egress_req_handle;
    end
    if (engine_read) begin
      engine_rsp_handle <= engine_handle;
      engine_rsp_index  <= engine_index;
    end
  end

  always_comb begin
    for (int engine = 0; engine < ENGINES; engine++) begin
      engine_rsp_valid[engine] = engine_rsp_any && engine_rsp_index == ENGINE_W'(engine);
    end
  end

endmodule
