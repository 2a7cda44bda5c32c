// =============================================================================
// hd_scan_automaton.sv: automaton tables shared by an engine's lanes
// =============================================================================

// Each table has one read port per lane. The transition table entry holds the
// next state and a flag that the next state has outputs, so a lane knows at
// once whether to look up the output list. Loader writes never meet lane reads
// because the loader runs only while scanning is drained.
module hd_scan_automaton
  import hd_pkg::*;
#(
    localparam int LIST_INDEX_W = $clog2(OUTPUT_LIST_ENTRIES),
    localparam int LIST_COUNT_W = $clog2(PATTERNS + 1),
    localparam int TRANS_W      = STATE_W + 1,
    localparam int TRANS_ADDR_W = STATE_W + CLASS_W,
    localparam int INFO_W       = LIST_INDEX_W + LIST_COUNT_W
) (
    input logic clk,
    input logic rst_n,

    // Loader
    input  logic     load_valid,
    input  hd_load_t load,
    output logic     loaded,

    // Class map
    input  logic [LANES-1:0]              class_read,
    input  logic [LANES-1:0][        7:0] class_byte,
    output logic [LANES-1:0][CLASS_W-1:0] class_data,

    // Transitions
    input  logic [LANES-1:0]                   trans_read,
    input  logic [LANES-1:0][TRANS_ADDR_W-1:0] trans_address,
    output logic [LANES-1:0][     TRANS_W-1:0] trans_data,

    // Output list of a state: first entry and count
    input  logic [LANES-1:0]              info_read,
    input  logic [LANES-1:0][STATE_W-1:0] info_state,
    output logic [LANES-1:0][ INFO_W-1:0] info_data,

    // Output list entries
    input  logic [LANES-1:0]                   list_read,
    input  logic [LANES-1:0][LIST_INDEX_W-1:0] list_index,
    output logic [LANES-1:0][   PATTERN_W-1:0] list_data,

    // Action class of a pattern
    input  logic        [LANES-1:0]                action_read,
    input  logic        [LANES-1:0][PATTERN_W-1:0] action_pattern,
    output hd_verdict_e [LANES-1:0]                action_data
);

  // ---------------------------------------------------------------------------
  // Load staging
  // ---------------------------------------------------------------------------

  // Output list writes: address bit 16 clear writes a state's list descriptor,
  // set writes one list entry
  localparam int LIST_SELECT_BIT = 16;
  localparam int COUNT_LSB = 16;

  // The transition table is split into banks, each written through registers
  // of its own, so that no net of the load reaches the write pins of the
  // whole table. Every table is written one cycle after its load word
  // arrives, far ahead of the first frame admitted after the load.
  localparam int TRANS_BANKS = 8;
  localparam int BANK_W = $clog2(TRANS_BANKS);
  localparam int BANK_DEPTH = STATES * CLASSES / TRANS_BANKS;
  localparam int BANK_ADDR_W = TRANS_ADDR_W - BANK_W;

  logic                                        load_valid_q;
  hd_load_t                                    load_q;
  logic                                        write_class;
  logic                                        write_info;
  logic                                        write_list;
  logic                                        write_action;
  logic     [     INFO_W-1:0]                  info_write_data;
  logic     [      LANES-1:0][            1:0] action_raw;
  logic     [TRANS_BANKS-1:0]                  bank_write;
  logic     [TRANS_BANKS-1:0]                  bank_write_q;
  logic     [TRANS_BANKS-1:0][BANK_ADDR_W-1:0] bank_address_q;
  logic     [TRANS_BANKS-1:0][    TRANS_W-1:0] bank_data_q;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      load_valid_q <= 1'b0;
    end else begin
      load_valid_q <= load_valid && (load.target != LOAD_TRANSITION);
    end
  end

  always_ff @(posedge clk) begin
    if (load_valid && (load.target != LOAD_TRANSITION)) begin
      load_q <= load;
    end
  end

  for (genvar bank = 0; bank < TRANS_BANKS; bank++) begin : g_bank_load
    assign bank_write[bank] = load_valid && (load.target == LOAD_TRANSITION) &&
        (load.address[TRANS_ADDR_W-1-:BANK_W] == BANK_W'(bank));

    always_ff @(posedge clk) begin
      if (!rst_n) begin
        bank_write_q[bank] <= 1'b0;
      end else begin
        bank_write_q[bank] <= bank_write[bank];
      end
    end

    always_ff @(posedge clk) begin
      if (bank_write[bank]) begin
        bank_address_q[bank] <= load.address[BANK_ADDR_W-1:0];
        bank_data_q[bank] <= load.data[TRANS_W-1:0];
      end
    end
  end

  // Load decode
  assign write_class = load_valid_q && (load_q.target == LOAD_CLASS_MAP);
  assign write_info = load_valid_q && (load_q.target == LOAD_OUTPUT_LIST) &&
      !load_q.address[LIST_SELECT_BIT];
  assign write_list = load_valid_q && (load_q.target == LOAD_OUTPUT_LIST) &&
      load_q.address[LIST_SELECT_BIT];
  assign write_action = load_valid_q && (load_q.target == LOAD_ACTION);

  assign info_write_data = {load_q.data[COUNT_LSB+:LIST_COUNT_W], load_q.data[LIST_INDEX_W-1:0]};

  // Unloaded until the first write after reset
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      loaded <= 1'b0;
    end else if (load_valid) begin
      loaded <= 1'b1;
    end
  end

  // ---------------------------------------------------------------------------
  // Tables
  // ---------------------------------------------------------------------------

  // Transition banks
  logic [TRANS_BANKS-1:0][ LANES-1:0]              bank_read;
  logic [TRANS_BANKS-1:0][ LANES-1:0][TRANS_W-1:0] bank_read_data;
  logic [      LANES-1:0][BANK_W-1:0]              read_bank;
  logic [      LANES-1:0][BANK_W-1:0]              read_bank_q;

  for (genvar lane = 0; lane < LANES; lane++) begin : g_read_bank
    assign read_bank[lane] = trans_address[lane][TRANS_ADDR_W-1-:BANK_W];

    always_ff @(posedge clk) begin
      if (!rst_n) begin
        read_bank_q[lane] <= '0;
      end else if (trans_read[lane]) begin
        read_bank_q[lane] <= read_bank[lane];
      end
    end

    assign trans_data[lane] = bank_read_data[read_bank_q[lane]][lane];
  end

  for (genvar bank = 0; bank < TRANS_BANKS; bank++) begin : g_bank
    for (genvar lane = 0; lane < LANES; lane++) begin : g_lane
      assign bank_read[bank][lane] = trans_read[lane] && (read_bank[lane] == BANK_W'(bank));
    end

    hd_ram_2r1w #(
        .WIDTH(TRANS_W),
        .DEPTH(BANK_DEPTH)
    ) u_transitions (
        .clk           (clk),
        .write_enable  (bank_write_q[bank]),
        .write_address (bank_address_q[bank]),
        .write_data    (bank_data_q[bank]),
        .read_enable_a (bank_read[bank][0]),
        .read_address_a(trans_address[0][BANK_ADDR_W-1:0]),
        .read_data_a   (bank_read_data[bank][0]),
        .read_enable_b (bank_read[bank][1]),
        .read_address_b(trans_address[1][BANK_ADDR_W-1:0]),
        .read_data_b   (bank_read_data[bank][1])
    );
  end

  hd_ram_2r1w #(
      .WIDTH(CLASS_W),
      .DEPTH(256)
  ) u_class_map (
      .clk           (clk),
      .write_enable  (write_class),
      .write_address (load_q.address[7:0]),
      .write_data    (load_q.data[CLASS_W-1:0]),
      .read_enable_a (class_read[0]),
      .read_address_a(class_byte[0]),
      .read_data_a   (class_data[0]),
      .read_enable_b (class_read[1]),
      .read_address_b(class_byte[1]),
      .read_data_b   (class_data[1])
  );

  hd_ram_2r1w #(
      .WIDTH(INFO_W),
      .DEPTH(STATES)
  ) u_state_info (
      .clk           (clk),
      .write_enable  (write_info),
      .write_address (load_q.address[STATE_W-1:0]),
      .write_data    (info_write_data),
      .read_enable_a (info_read[0]),
      .read_address_a(info_state[0]),
      .read_data_a   (info_data[0]),
      .read_enable_b (info_read[1]),
      .read_address_b(info_state[1]),
      .read_data_b   (info_data[1])
  );

  hd_ram_2r1w #(
      .WIDTH(PATTERN_W),
      .DEPTH(OUTPUT_LIST_ENTRIES)
  ) u_list (
      .clk           (clk),
      .write_enable  (write_list),
      .write_address (load_q.address[LIST_INDEX_W-1:0]),
      .write_data    (load_q.data[PATTERN_W-1:0]),
      .read_enable_a (list_read[0]),
      .read_address_a(list_index[0]),
      .read_data_a   (list_data[0]),
      .read_enable_b (list_read[1]),
      .read_address_b(list_index[1]),
      .read_data_b   (list_data[1])
  );

  hd_ram_2r1w #(
      .WIDTH(2),
      .DEPTH(PATTERNS)
  ) u_actions (
      .clk           (clk),
      .write_enable  (write_action),
      .write_address (load_q.address[PATTERN_W-1:0]),
      .write_data    (load_q.data[1:0]),
      .read_enable_a (action_read[0]),
      .read_address_a(action_pattern[0]),
      .read_data_a   (action_raw[0]),
      .read_enable_b (action_read[1]),
      .read_address_b(action_pattern[1]),
      .read_data_b   (action_raw[1])
  );

  // An unused code reads as drop, the safe side
  for (genvar lane = 0; lane < LANES; lane++) begin : g_action
    assign action_data[lane] = (action_raw[lane] == 2'd3) ? VERDICT_DROP :
        hd_verdict_e'(action_raw[lane]);
  end

endmodule
