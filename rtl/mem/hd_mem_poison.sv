// =============================================================================
// hd_mem_poison.sv: table of lines with bytes lost to failed writes
// =============================================================================

// The write queue inserts and updates entries; the compares are made by the
// stages that read the table. Each entry keeps the byte lanes that failed
// writes carried and no later write has rewritten, and is cleared when none
// is left. Insert and update never come in one cycle, because both follow
// the single write response of that cycle.
module hd_mem_poison
  import hd_pkg::*;
  import hd_mem_pkg::*;
(
    input  logic                                            clk,
    input  logic                                            rst_n,
    input  logic                                            load,
    input  logic                                            insert,
    input  logic [HBM_LINE_ADDR_W-1:0]                      insert_line,
    input  logic [     LINE_BYTES-1:0]                      strobe,
    output logic                                            room,
    output logic [       POISON_W-1:0]                      insert_index,
    input  logic                                            mark,
    input  logic                                            wash,
    input  logic                                            clear,
    input  logic [       POISON_W-1:0]                      update_index,
    output logic [ POISON_ENTRIES-1:0]                      entry_valid,
    output logic [ POISON_ENTRIES-1:0][HBM_LINE_ADDR_W-1:0] entry_line,
    output logic [ POISON_ENTRIES-1:0][     LINE_BYTES-1:0] entry_lanes,
    output logic [         POISON_W:0]                      count
);

  logic found;

  hd_prio_enc #(
      .N(POISON_ENTRIES)
  ) u_free (
      .request(~entry_valid),
      .index  (insert_index),
      .found  (found)
  );

  assign room = found;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      entry_valid <= '0;
    end else begin
      if (insert) begin
        entry_valid[insert_index] <= 1'b1;
      end
      if (clear) begin
        entry_valid[update_index] <= 1'b0;
      end
    end
  end

  // A failed response loads its line into the free slot before the settling
  // check decides on the insert, because that decision is too late for the
  // enables of every line register. A line in a free slot is never compared.
  always_ff @(posedge clk) begin
    if (load && room) begin
      entry_line[insert_index]  <= insert_line;
      entry_lanes[insert_index] <= strobe;
    end
    if (mark) begin
      entry_lanes[update_index] <= entry_lanes[update_index] | strobe;
    end else if (wash) begin
      entry_lanes[update_index] <= entry_lanes[update_index] & ~strobe;
    end
  end

  // Lines recorded
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      count <= '0;
    end else begin
      count <= count + (POISON_W + 1)'(insert) - (POISON_W + 1)'(clear);
    end
  end

endmodule
