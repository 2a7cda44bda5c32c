// =============================================================================
// ftab_hbm.sv: memory model behind the flow table's two ports
// =============================================================================

// Lines live in one sparse store. A read takes its data when it is accepted,
// so a write accepted earlier is always seen. Responses come back after a
// random latency, in order within a tag and in any order across tags.
module ftab_hbm #(
    parameter int SEED = 1
) (
    input logic            clk,
    input logic            rst_n,
          hd_mem_if.server ctx,
          hd_mem_if.server table_port
);
  import hd_pkg::*;

  logic   [LINE_W-1:0] lines              [longint];
  bit                  poisoned           [longint];
  int                  fail_reads         [longint];
  int                  latency_min = 20;
  int                  latency_max = 90;
  int                  ready_percent = 80;
  longint              cycle = 0;
  longint              ctx_reads = 0;
  longint              table_writes = 0;

  typedef struct {
    longint      due;
    hd_mem_rsp_t rsp;
  } pending_t;

  pending_t ctx_queue  [$];
  pending_t table_queue[$];

  function automatic logic [LINE_W-1:0] peek(longint line);
    return lines.exists(line) ? lines[line] : '0;
  endfunction

  function automatic void poke(longint line, logic [LINE_W-1:0] data);
    lines[line] = data;
  endfunction

  function automatic void accept(hd_mem_req_t req, ref pending_t queue[$]);
    pending_t entry;
    longint   line = longint'(req.line);
    longint   due = cycle + longint'($urandom_range(latency_max, latency_min));
    if (req.write) begin
      logic [LINE_W-1:0] old = peek(line);
      for (int byte_index = 0; byte_index < LINE_BYTES; byte_index++) begin
        if (req.strobe[byte_index]) begin
          old[8*byte_index+:8] = req.data[8*byte_index+:8];
        end
      end
      lines[line]     = old;
      entry.due       = due;
      entry.rsp       = '0;
      entry.rsp.write = 1'b1;
      entry.rsp.tag   = req.tag;
      entry.rsp.last  = 1'b1;
      entry.rsp.error = poisoned.exists(line);
      queue.push_back(entry);
    end else begin
      // As in the memory master, a failed line fails every line of its read
      bit failed = 1'b0;
      for (int index = 0; index <= int'(req.lines_minus_one); index++) begin
        if (poisoned.exists(line + index)) begin
          failed = 1'b1;
        end
        if (fail_reads.exists(line + index) && fail_reads[line+index] > 0) begin
          fail_reads[line+index]--;
          failed = 1'b1;
        end
      end
      for (int index = 0; index <= int'(req.lines_minus_one); index++) begin
        entry.due       = due;
        entry.rsp       = '0;
        entry.rsp.tag   = req.tag;
        entry.rsp.index = 2'(index);
        entry.rsp.last  = index == int'(req.lines_minus_one);
        entry.rsp.error = failed;
        entry.rsp.data  = failed ? '0 : peek(line + index);
        queue.push_back(entry);
      end
    end
  endfunction

  // The first due entry with no older entry of its tag and direction
  function automatic int pick(ref pending_t queue[$]);
    for (int index = 0; index < queue.size(); index++) begin
      bit blocked = 1'b0;
      if (queue[index].due > cycle) begin
        continue;
      end
      for (int older = 0; older < index; older++) begin
        if ((queue[older].rsp.tag == queue[index].rsp.tag) &&
            (queue[older].rsp.write == queue[index].rsp.write)) begin
          blocked = 1'b1;
        end
      end
      if (!blocked) begin
        return index;
      end
    end
    return -1;
  endfunction

  initial begin
    ctx.req_ready = 1'b0;
    ctx.rsp_valid = 1'b0;
    ctx.rsp = '0;
    table_port.req_ready = 1'b0;
    table_port.rsp_valid = 1'b0;
    table_port.rsp = '0;
  end

  always @(posedge clk) begin
    int index;
    cycle <= cycle + 1;
    if (!rst_n) begin
      ctx_queue.delete();
      table_queue.delete();
      ctx.req_ready <= 1'b0;
      table_port.req_ready <= 1'b0;
      ctx.rsp_valid <= 1'b0;
      table_port.rsp_valid <= 1'b0;
    end else begin
      if (ctx.req_valid && ctx.req_ready) begin
        accept(ctx.req, ctx_queue);
        ctx_reads++;
      end
      if (table_port.req_valid && table_port.req_ready) begin
        accept(table_port.req, table_queue);
        if (table_port.req.write) begin
          table_writes++;
        end
      end
      ctx.req_ready <= $urandom_range(99) < ready_percent;
      table_port.req_ready <= $urandom_range(99) < ready_percent;

      if (!ctx.rsp_valid || ctx.rsp_ready) begin
        index = pick(ctx_queue);
        ctx.rsp_valid <= index >= 0;
        if (index >= 0) begin
          ctx.rsp <= ctx_queue[index].rsp;
          ctx_queue.delete(index);
        end
      end
      if (!table_port.rsp_valid || table_port.rsp_ready) begin
        index = pick(table_queue);
        table_port.rsp_valid <= index >= 0;
        if (index >= 0) begin
          table_port.rsp <= table_queue[index].rsp;
          table_queue.delete(index);
        end
      end
    end
  end

endmodule
