// =============================================================================
// hd_parse_key.sv: field mask and endpoint ordering of the key
// =============================================================================

module hd_parse_key
  import hd_pkg::*;
(
    input  logic                       clk,
    input  logic    [FIELD_MASK_W-1:0] field_mask,
    input  logic                       is_ipv6,
    input  logic    [           127:0] source_address,
    input  logic    [           127:0] destination_address,
    input  logic    [            15:0] source_port,
    input  logic    [            15:0] destination_port,
    input  logic    [             7:0] protocol,
    input  logic    [            11:0] outer_vlan,
    input  logic    [            11:0] inner_vlan,
    output hd_key_t                    key,
    output logic                       dir,
    output logic                       land
);

  logic [143:0] source_endpoint;
  logic [143:0] destination_endpoint;
  logic         source_low;

  // Masked endpoints, address above port
  assign source_endpoint = {
    field_mask[MASK_ADDRESSES] ? source_address : 128'h0,
    field_mask[MASK_PORTS] ? source_port : 16'h0
  };
  assign destination_endpoint = {
    field_mask[MASK_ADDRESSES] ? destination_address : 128'h0,
    field_mask[MASK_PORTS] ? destination_port : 16'h0
  };

  // Equal endpoints keep the source low
  assign source_low = source_endpoint <= destination_endpoint;

  always_ff @(posedge clk) begin
    key.ip_version <= is_ipv6 ? 8'd6 : 8'd4;
    {key.addr_low, key.port_low} <= source_low ? source_endpoint : destination_endpoint;
    {key.addr_high, key.port_high} <= source_low ? destination_endpoint : source_endpoint;
    key.protocol <= field_mask[MASK_PROTOCOL] ? protocol : 8'h0;
    key.outer_vlan <= field_mask[MASK_OUTER_VLAN] ? outer_vlan : 12'h0;
    key.inner_vlan <= field_mask[MASK_INNER_VLAN] ? inner_vlan : 12'h0;
    dir <= !source_low;
    land <= (source_address == destination_address) && (source_port == destination_port);
  end

endmodule
