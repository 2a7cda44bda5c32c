// =============================================================================
// hd_parse_delay.sv: fixed delay of a valid and its data
// =============================================================================

module hd_parse_delay #(
    parameter int WIDTH  = 32,
    parameter int STAGES = 1
) (
    input  logic             clk,
    input  logic             rst_n,
    input  logic             in_valid,
    input  logic [WIDTH-1:0] in_data,
    output logic             out_valid,
    output logic [WIDTH-1:0] out_data
);

  logic [STAGES-1:0]            valid_line;
  logic [STAGES-1:0][WIDTH-1:0] data_line;

  if (STAGES < 1) begin : g_bad_stages
    $error("hd_parse_delay: STAGES must be at least 1");
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      valid_line <= '0;
    end else begin
      valid_line[0] <= in_valid;
      for (int stage = 1; stage < STAGES; stage++) begin
        valid_line[stage] <= valid_line[stage-1];
      end
    end
  end

  always_ff @(posedge clk) begin
    data_line[0] <= in_data;
    for (int stage = 1; stage < STAGES; stage++) begin
      data_line[stage] <= data_line[stage-1];
    end
  end

  assign out_valid = valid_line[STAGES-1];
  assign out_data  = data_line[STAGES-1];

endmodule
