// =============================================================================
// hd_engine_queue.sv: per-cell task queues in one RAM
// =============================================================================

// Cell c owns entries c * TASKS_PER_CELL onwards, used as a ring. A cell never
// holds more tasks than references, so a push always finds room.
module hd_engine_queue
  import hd_pkg::*;
#(
    parameter  int ENTRY_W   = 16,
    localparam int POINTER_W = $clog2(TASKS_PER_CELL),
    localparam int COUNT_W   = $clog2(TASKS_PER_CELL + 1)
) (
    input logic clk,
    input logic rst_n,

    input logic               push,
    input logic [ CELL_W-1:0] push_cell,
    input logic [ENTRY_W-1:0] push_entry,

    // The entry appears the cycle after a pop
    input  logic               pop,
    input  logic [ CELL_W-1:0] pop_cell,
    output logic [ENTRY_W-1:0] pop_entry,

    output logic [CELLS-1:0][COUNT_W-1:0] count
);

  logic [CELLS-1:0][POINTER_W-1:0] head;
  logic [CELLS-1:0][POINTER_W-1:0] tail;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      head  <= '0;
      tail  <= '0;
      count <= '0;
    end else begin
      for (int index = 0; index < CELLS; index++) begin
        if (push && push_cell == CELL_W'(index)) begin
          tail[index] <= tail[index] + 1'b1;
        end
        if (pop && pop_cell == CELL_W'(index)) begin
          head[index] <= head[index] + 1'b1;
        end
        count[index] <= count[index] + COUNT_W'(push && push_cell == CELL_W'(index)) -
            COUNT_W'(pop && pop_cell == CELL_W'(index));
      end
    end
  end

  hd_ram_1r1w #(
      .WIDTH(ENTRY_W),
      .DEPTH(CELLS * TASKS_PER_CELL)
  ) u_entries (
      .clk          (clk),
      .write_enable (push),
      .write_address({push_cell, tail[push_cell]}),
      .write_data   (push_entry),
      .read_enable  (pop),
      .read_address ({pop_cell, head[pop_cell]}),
      .read_data    (pop_entry)
  );

endmodule
