// =============================================================================
// hd_mem_wrsp.sv: write response tickets
// =============================================================================

// Every accepted write holds a ticket naming its entry and the phase of the
// entry's data that carries it. A write response completes every ticket of
// its entry and phase at once, and completed tickets are answered one per
// cycle to clients that have room.
module hd_mem_wrsp
  import hd_pkg::*;
  import hd_mem_pkg::*;
(
    input  logic                          clk,
    input  logic                          rst_n,
    // Allocation
    output logic                          ticket_space,
    output logic           [TICKET_W-1:0] free_index,
    input  logic                          write,
    input  logic           [TICKET_W-1:0] write_index,
    input  hd_mem_client_e                write_client,
    input  logic           [   TAG_W-1:0] write_tag,
    input  logic           [ ENTRY_W-1:0] write_entry,
    input  logic                          write_phase,
    // Completion
    input  logic                          done,
    input  logic           [ ENTRY_W-1:0] done_entry,
    input  logic                          done_phase,
    input  logic                          done_error,
    // Responses towards the client ports
    input  logic           [ CLIENTS-1:0] credit_return,
    output logic                          push_valid,
    output hd_mem_client_e                push_client,
    output logic           [   TAG_W-1:0] push_tag,
    output logic                          push_error
);

  localparam int FREE_COUNT_W = $clog2(TICKETS + 1);

  typedef struct packed {
    hd_mem_client_e   client;
    logic [TAG_W-1:0] tag;
    logic             error;
  } answer_t;

  localparam int ANSWER_W = $bits(answer_t);

  logic           [     TICKETS-1:0]                     pending;
  logic           [     TICKETS-1:0]                     complete;
  hd_mem_client_e [     TICKETS-1:0]                     client;
  logic           [     TICKETS-1:0][         TAG_W-1:0] tag;
  logic           [     TICKETS-1:0][       ENTRY_W-1:0] entry;
  logic           [     TICKETS-1:0]                     phase;
  logic           [     TICKETS-1:0]                     error;

  logic           [     TICKETS-1:0]                     write_onehot;
  logic           [     TICKETS-1:0]                     complete_now;
  logic           [     TICKETS-1:0]                     eligible;
  logic           [     TICKETS-1:0]                     pick_onehot;
  // The picked ticket's fields come with the grant, so its index is not needed
  /* verilator lint_off UNUSEDSIGNAL */
  logic           [    TICKET_W-1:0]                     pick_index;
  /* verilator lint_on UNUSEDSIGNAL */
  logic                                                  pick_valid;
  answer_t        [     TICKETS-1:0]                     answer;
  answer_t                                               pick_answer;
  logic           [CLIENT_CODES-1:0]                     credit_ok;
  logic           [     CLIENTS-1:0][WRITE_CREDIT_W-1:0] credit;
  logic           [     CLIENTS-1:0]                     credit_take;
  logic                                                  free_found;
  logic           [FREE_COUNT_W-1:0]                     free_count;

  always_comb begin
    write_onehot = '0;
    if (write) begin
      write_onehot[write_index] = 1'b1;
    end
  end

  // ---------------------------------------------------------------------------
  // Allocation
  // ---------------------------------------------------------------------------

  // The free index skips the ticket being written in this cycle
  hd_prio_enc #(
      .N(TICKETS)
  ) u_free_pick (
      .request(~pending & ~complete & ~write_onehot),
      .index  (free_index),
      .found  (free_found)
  );

  always_comb begin
    free_count = '0;
    for (int t = 0; t < TICKETS; t++) begin
      free_count = free_count + FREE_COUNT_W'(!pending[t] && !complete[t]);
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      ticket_space <= 1'b1;
    end else begin
      ticket_space <= free_found && (free_count >= FREE_COUNT_W'(WRITE_SLACK));
    end
  end

  // ---------------------------------------------------------------------------
  // Tickets
  // ---------------------------------------------------------------------------

  for (genvar t = 0; t < TICKETS; t++) begin : g_ticket
    assign complete_now[t] = pending[t] && done && (entry[t] == done_entry) &&
        (phase[t] == done_phase);
    assign eligible[t] = complete[t] && credit_ok[client[t]];

    always_ff @(posedge clk) begin
      if (!rst_n) begin
        pending[t]  <= 1'b0;
        complete[t] <= 1'b0;
      end else begin
        if (write_onehot[t]) begin
          pending[t] <= 1'b1;
        end else if (complete_now[t]) begin
          pending[t] <= 1'b0;
        end
        if (complete_now[t]) begin
          complete[t] <= 1'b1;
        end else if (pick_onehot[t]) begin
          complete[t] <= 1'b0;
        end
      end
    end

    always_ff @(posedge clk) begin
      if (write_onehot[t]) begin
        client[t] <= write_client;
        tag[t]    <= write_tag;
        entry[t]  <= write_entry;
        phase[t]  <= write_phase;
      end
      if (complete_now[t]) begin
        error[t] <= done_error;
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Answer
  // ---------------------------------------------------------------------------

  for (genvar t = 0; t < TICKETS; t++) begin : g_answer
    assign answer[t] = '{client: client[t], tag: tag[t], error: error[t]};
  end

  // The client, tag and error of the picked ticket come out of the arbiter
  // with it, ahead of the credit update
  hd_mem_pick #(
      .N    (TICKETS),
      .WIDTH(ANSWER_W)
  ) u_pick (
      .clk         (clk),
      .rst_n       (rst_n),
      .request     (eligible),
      .request_data(answer),
      .advance     (pick_valid),
      .grant       (pick_onehot),
      .grant_index (pick_index),
      .grant_valid (pick_valid),
      .grant_data  (pick_answer)
  );

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      push_valid <= 1'b0;
    end else begin
      push_valid <= pick_valid;
    end
  end

  always_ff @(posedge clk) begin
    if (pick_valid) begin
      push_client <= pick_answer.client;
      push_tag    <= pick_answer.tag;
      push_error  <= pick_answer.error;
    end
  end

  // Places in each client's write response FIFO; codes past the last
  // client never have room
  assign credit_ok[CLIENT_CODES-1:CLIENTS] = '0;

  for (genvar c = 0; c < CLIENTS; c++) begin : g_credit
    assign credit_take[c] = pick_valid && (pick_answer.client == hd_mem_client_e'(c));
    assign credit_ok[c]   = credit[c] != '0;

    always_ff @(posedge clk) begin
      if (!rst_n) begin
        credit[c] <= WRITE_CREDIT_W'(WRITE_RSP_DEPTH);
      end else begin
        credit[c] <= credit[c] - WRITE_CREDIT_W'(credit_take[c]) +
            WRITE_CREDIT_W'(credit_return[c]);
      end
    end
  end

endmodule
