// =============================================================================
// hd_ftab_half.sv: half-open table, four ways per set
// =============================================================================

// Every operation reads its set, compares the four keys and, for a write,
// delete or clear, writes the whole set back three cycles later. An operation
// on a set that an older one is still going to write waits at the input, so
// each one sees the writes of those before it.
module hd_ftab_half #(
    parameter  int SET_BITS = 13,
    localparam int SETS     = 1 << SET_BITS
) (
    input  logic                                         clk,
    input  logic                                         rst_n,
    input  logic                                         op_valid,
    output logic                                         op_ready,
    input  hd_ftab_pkg::ftab_half_op_e                   op_kind,
    input  hd_ftab_pkg::ftab_half_req_e                  op_requester,
    input  logic                          [SET_BITS-1:0] op_set,
    input  hd_ftab_pkg::ftab_half_entry_t                op_entry,
    output logic                                         result_valid,
    output logic                                         result_hit,
    output hd_ftab_pkg::ftab_half_entry_t                result_entry,
    output logic                                         done_valid,
    output hd_ftab_pkg::ftab_half_req_e                  done_requester
);
  import hd_pkg::*;
  import hd_ftab_pkg::*;

  localparam int WAYS = HALF_OPEN_WAYS;
  localparam int ROW_W = WAYS * HALF_ENTRY_W;

  typedef ftab_half_entry_t [WAYS-1:0] half_row_t;

  typedef struct packed {
    ftab_half_op_e    kind;
    ftab_half_req_e   requester;
    logic [SET_BITS-1:0] set;
    ftab_half_entry_t entry;
  } half_op_t;

  // ---------------------------------------------------------------------------
  // Input and hazard check
  // ---------------------------------------------------------------------------

  logic     stage1_valid;
  logic     stage2_valid;
  logic     stage3_valid;
  half_op_t stage1_op;
  half_op_t stage2_op;
  half_op_t stage3_op;
  half_op_t input_op;
  logic     accept;
  logic     hazard;

  // Only the kind and set of an operation matter here
  /* verilator lint_off UNUSEDSIGNAL */
  function automatic logic writes_set(logic valid, half_op_t op, logic [SET_BITS-1:0] set);
    return valid && (op.kind != HALF_LOOKUP) && (op.set == set);
  endfunction
  /* verilator lint_on UNUSEDSIGNAL */

  assign input_op.kind = op_kind;
  assign input_op.requester = op_requester;
  assign input_op.set = op_set;
  assign input_op.entry = op_entry;

  assign hazard = writes_set(
      stage1_valid, stage1_op, op_set
  ) || writes_set(
      stage2_valid, stage2_op, op_set
  ) || writes_set(
      stage3_valid, stage3_op, op_set
  );
  assign op_ready = rst_n && !hazard;
  assign accept = op_valid && op_ready;

  // ---------------------------------------------------------------------------
  // Pipeline
  // ---------------------------------------------------------------------------

  half_row_t            read_row;
  half_row_t            stage2_row;
  half_row_t            stage3_row;
  logic      [WAYS-1:0] stage3_match;
  logic      [WAYS-1:0] match;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      stage1_valid <= 1'b0;
      stage2_valid <= 1'b0;
      stage3_valid <= 1'b0;
    end else begin
      stage1_valid <= accept;
      stage2_valid <= stage1_valid;
      stage3_valid <= stage2_valid;
    end
  end

  always_ff @(posedge clk) begin
    if (accept) begin
      stage1_op <= input_op;
    end
    stage2_op    <= stage1_op;
    stage2_row   <= read_row;
    stage3_op    <= stage2_op;
    stage3_row   <= stage2_row;
    stage3_match <= match;
  end

  // Key compare
  always_comb begin
    for (int way = 0; way < WAYS; way++) begin
      match[way] = stage2_row[way].valid && (stage2_row[way].key == stage2_op.entry.key);
    end
  end

  // ---------------------------------------------------------------------------
  // Way choice and new set
  // ---------------------------------------------------------------------------

  logic      [     1:0] hit_way;
  logic                 hit;
  logic      [WAYS-1:0] free_ways;
  logic      [     1:0] free_way;
  logic                 free_found;
  logic      [WAYS-1:0] oldest_ways;
  logic      [     1:0] oldest_way;
  logic                 oldest_found;
  logic      [WAYS-1:0] syn_only_ways;
  logic      [WAYS-1:0] victim_ways;
  logic      [     1:0] victim_way;
  logic                 victim_found;
  logic      [     1:0] target_way;
  half_row_t            new_row;
  logic                 write_enable;

  hd_prio_enc #(
      .N(WAYS)
  ) u_hit (
      .request(stage3_match),
      .index  (hit_way),
      .found  (hit)
  );

  always_comb begin
    for (int way = 0; way < WAYS; way++) begin
      free_ways[way]     = !stage3_row[way].valid;
      oldest_ways[way]   = stage3_row[way].rank == 2'd3;
      syn_only_ways[way] = stage3_row[way].state == FLOW_SYN_SENT;
    end
  end

  // A SYN flood fills sets with unanswered entries, so the oldest of those
  // goes first and an answered handshake stays until its ACK
  always_comb begin
    for (int way = 0; way < WAYS; way++) begin
      victim_ways[way] = syn_only_ways[way];
      for (int other = 0; other < WAYS; other++) begin
        if (other != way && syn_only_ways[other] &&
            stage3_row[other].rank > stage3_row[way].rank) begin
          victim_ways[way] = 1'b0;
        end
      end
    end
  end

  hd_prio_enc #(
      .N(WAYS)
  ) u_victim (
      .request(victim_ways),
      .index  (victim_way),
      .found  (victim_found)
  );

  hd_prio_enc #(
      .N(WAYS)
  ) u_free (
      .request(free_ways),
      .index  (free_way),
      .found  (free_found)
  );

  hd_prio_enc #(
      .N(WAYS)
  ) u_oldest (
      .request(oldest_ways),
      .index  (oldest_way),
      .found  (oldest_found)
  );

  always_comb begin
    if (hit) begin
      target_way = hit_way;
    end else if (free_found) begin
      target_way = free_way;
    end else if (victim_found) begin
      target_way = victim_way;
    end else if (oldest_found) begin
      target_way = oldest_way;
    end else begin
      target_way = '0;
    end
  end

  // A write makes its way the newest and ages the ways that were newer
  always_comb begin
    new_row      = stage3_row;
    write_enable = 1'b0;
    case (stage3_op.kind)
      HALF_WRITE: begin
        write_enable = stage3_valid;
        for (int way = 0; way < WAYS; way++) begin
          if (2'(way) == target_way) begin
            new_row[way]       = stage3_op.entry;
            new_row[way].valid = 1'b1;
            new_row[way].rank  = 2'd0;
          end else if (stage3_row[way].rank < stage3_row[target_way].rank) begin
            new_row[way].rank = stage3_row[way].rank + 2'd1;
          end
        end
      end
      HALF_DELETE: begin
        write_enable = stage3_valid && hit;
        new_row[hit_way].valid = 1'b0;
      end
      HALF_CLEAR: begin
        write_enable = stage3_valid;
        for (int way = 0; way < WAYS; way++) begin
          new_row[way]      = '0;
          new_row[way].rank = 2'(way);
        end
      end
      default: begin
        write_enable = 1'b0;
      end
    endcase
  end

  // ---------------------------------------------------------------------------
  // Outputs
  // ---------------------------------------------------------------------------

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      result_valid <= 1'b0;
      done_valid   <= 1'b0;
    end else begin
      result_valid <= stage3_valid && (stage3_op.kind == HALF_LOOKUP);
      done_valid   <= stage3_valid && (stage3_op.kind != HALF_LOOKUP);
    end
  end

  always_ff @(posedge clk) begin
    result_hit     <= hit;
    result_entry   <= stage3_row[hit_way];
    done_requester <= stage3_op.requester;
  end

  // ---------------------------------------------------------------------------
  // Storage
  // ---------------------------------------------------------------------------

  hd_ram_1r1w #(
      .WIDTH(ROW_W),
      .DEPTH(SETS)
  ) u_sets (
      .clk          (clk),
      .write_enable (write_enable),
      .write_address(stage3_op.set),
      .write_data   (new_row),
      .read_enable  (accept),
      .read_address (op_set),
      .read_data    (read_row)
  );

endmodule
