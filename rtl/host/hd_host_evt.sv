// =============================================================================
// hd_host_evt.sv: event merge, error records and alert limiter
// =============================================================================

module hd_host_evt
  import hd_pkg::*;
#(
    parameter int EVENT_SOURCES = 4
) (
    input logic              clk,
    input logic              rst_n,
    input logic [TIME_W-1:0] time_ns,
    input logic [      15:0] alert_rate,

    // Sources
    input  logic      [EVENT_SOURCES-1:0] source_valid,
    output logic      [EVENT_SOURCES-1:0] source_ready,
    input  hd_event_t [EVENT_SOURCES-1:0] source_rec,

    // Memory and host errors
    input logic err_hbm_read,
    input logic err_hbm_write,
    input logic err_poisoned,
    input logic err_host,

    // Records for the event ring
    output logic      out_valid,
    input  logic      out_ready,
    output hd_event_t out_rec,
    output logic      out_more,

    output logic stat_alert,
    output logic stat_alert_dropped,
    output logic stat_eviction
);

  localparam int INPUTS = EVENT_SOURCES + 1;
  localparam int INPUT_W = $clog2(INPUTS);
  localparam int SOURCE_W = (EVENT_SOURCES > 1) ? $clog2(EVENT_SOURCES) : 1;
  localparam int ERROR_KINDS = 3;
  localparam int PENDING_W = 4;
  localparam int ALERT_BURST = 16;

  // ---------------------------------------------------------------------------
  // Error records
  // ---------------------------------------------------------------------------

  // Errors wait as counts per reason and leave as header-only records. Error
  // records are not lossless, so a count saturates.
  logic      [        ERROR_KINDS-1:0]                error_pulse;
  logic      [        ERROR_KINDS-1:0][PENDING_W-1:0] error_pending;
  logic      [        ERROR_KINDS-1:0]                error_any;
  logic      [$clog2(ERROR_KINDS)-1:0]                error_pick;
  logic                                               error_valid;
  logic                                               error_take;
  hd_event_t                                          error_rec;

  // A read of a poisoned line is reported as an HBM read error, so the two
  // pulses of one failed read give one record
  assign error_pulse = {err_host, err_hbm_write, err_hbm_read || err_poisoned};

  always_comb begin
    for (int kind = 0; kind < ERROR_KINDS; kind++) begin
      error_any[kind] = error_pending[kind] != '0;
    end
  end

  hd_prio_enc #(
      .N(ERROR_KINDS)
  ) u_error_pick (
      .request(error_any),
      .index  (error_pick),
      .found  (error_valid)
  );

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      error_pending <= '0;
    end else begin
      for (int kind = 0; kind < ERROR_KINDS; kind++) begin
        if (error_take && error_pick == $clog2(ERROR_KINDS)'(kind)) begin
          if (!error_pulse[kind]) begin
            error_pending[kind] <= error_pending[kind] - 1'b1;
          end
        end else if (error_pulse[kind] && error_pending[kind] != '1) begin
          error_pending[kind] <= error_pending[kind] + 1'b1;
        end
      end
    end
  end

  // Header of the picked reason
  always_comb begin
    error_rec          = '0;
    error_rec.hdr.kind = EVENT_ERROR;
    case (error_pick)
      2'd0:    error_rec.hdr.reason = MEMERR_HBM_READ;
      2'd1:    error_rec.hdr.reason = MEMERR_HBM_WRITE;
      default: error_rec.hdr.reason = MEMERR_HOST;
    endcase
    error_rec.hdr.slot    = 32'hFFFF_FFFF;
    error_rec.hdr.time_ns = time_ns;
  end

  // ---------------------------------------------------------------------------
  // Merge
  // ---------------------------------------------------------------------------

  logic      [       INPUTS-1:0] request;
  logic      [       INPUTS-1:0] grant;
  logic                          grant_valid;
  hd_event_t [       INPUTS-1:0] candidate;
  hd_event_t                     picked;
  logic                          out_open;
  logic                          take_out;
  logic      [EVENT_SOURCES-1:0] source_alert;
  logic      [EVENT_SOURCES-1:0] drop_request;
  logic      [EVENT_SOURCES-1:0] drop_grant;
  logic                          drop_valid;
  logic                          take_drop;
  logic                          take;
  logic                          is_alert;
  logic                          drop;
  logic                          alert_pass;

  // The one-hot grants drive the data select
  /* verilator lint_off UNUSEDSIGNAL */
  logic      [      INPUT_W-1:0] grant_index;
  logic      [     SOURCE_W-1:0] drop_index;
  /* verilator lint_on UNUSEDSIGNAL */

  always_comb begin
    for (int source = 0; source < EVENT_SOURCES; source++) begin
      source_alert[source] = source_rec[source].hdr.kind == EVENT_ALERT;
    end
  end

  assign request   = {error_valid, source_valid};
  assign candidate = {error_rec, source_rec};

  hd_arb_rr #(
      .N(INPUTS)
  ) u_arb (
      .clk        (clk),
      .rst_n      (rst_n),
      .request    (request),
      .advance    (take_out),
      .grant      (grant),
      .grant_index(grant_index),
      .grant_valid(grant_valid)
  );

  always_comb begin
    picked = '0;
    for (int index = 0; index < INPUTS; index++) begin
      if (grant[index]) begin
        picked = picked | candidate[index];
      end
    end
  end

  // Alerts that the limiter will suppress need no output, so while the
  // queue is full they are taken through an arbiter of their own at the
  // rate they are raised
  assign drop_request = source_valid & source_alert & {EVENT_SOURCES{!alert_pass}};

  hd_arb_rr #(
      .N(EVENT_SOURCES)
  ) u_drop_arb (
      .clk        (clk),
      .rst_n      (rst_n),
      .request    (drop_request),
      .advance    (take_drop),
      .grant      (drop_grant),
      .grant_index(drop_index),
      .grant_valid(drop_valid)
  );

  assign take_out     = rst_n && grant_valid && out_open;
  assign take_drop    = rst_n && drop_valid && !out_open;
  assign take         = take_out || take_drop;
  assign source_ready = take_out ? grant[EVENT_SOURCES-1:0] : (take_drop ? drop_grant : '0);
  assign error_take   = take_out && grant[EVENT_SOURCES];
  assign is_alert     = take_drop || ((grant[EVENT_SOURCES-1:0] & source_alert) != '0);
  assign drop         = is_alert && !alert_pass;

  // ---------------------------------------------------------------------------
  // Alert limiter
  // ---------------------------------------------------------------------------

  // The bucket gains ALERT_RATE tokens per 1,000,000 ns of the time base. A
  // cycle adds its time step times the rate to a credit, and each whole
  // 1,000,000 becomes a token. The step is taken from the low four bits, so
  // a jump of the time base is credited as 15 ns at most. The credit stays
  // below 1,000,000 and a cycle adds less than that, so the top bit of the
  // difference tells whether a token is due.
  localparam int STEP_W = 4;
  localparam int CREDIT_W = 20;
  localparam logic [CREDIT_W:0] CREDIT_PER_TOKEN = (CREDIT_W + 1)'(1_000_000);
  localparam int TOKENS_W = $clog2(ALERT_BURST + 1);
  localparam logic [TOKENS_W-1:0] TOKENS_FULL = TOKENS_W'(ALERT_BURST);

  logic [  STEP_W-1:0] time_last;
  logic [  STEP_W-1:0] time_step;
  logic [CREDIT_W-1:0] credit_gain;
  logic [CREDIT_W-1:0] credit;
  logic [  CREDIT_W:0] credit_sum;
  logic [  CREDIT_W:0] credit_left;
  logic                token_gain;
  logic [TOKENS_W-1:0] tokens;
  logic                spend;
  logic [        31:0] suppressed;

  assign credit_sum  = {1'b0, credit} + {1'b0, credit_gain};
  assign credit_left = credit_sum - CREDIT_PER_TOKEN;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      time_last   <= time_ns[STEP_W-1:0];
      time_step   <= '0;
      credit_gain <= '0;
      credit      <= '0;
      token_gain  <= 1'b0;
    end else begin
      time_last   <= time_ns[STEP_W-1:0];
      time_step   <= time_ns[STEP_W-1:0] - time_last;
      credit_gain <= CREDIT_W'(time_step) * CREDIT_W'(alert_rate);
      if (!credit_left[CREDIT_W]) begin
        credit     <= CREDIT_W'(credit_left);
        token_gain <= 1'b1;
      end else begin
        credit     <= CREDIT_W'(credit_sum);
        token_gain <= 1'b0;
      end
    end
  end

  // Tokens
  assign alert_pass = tokens != '0;
  assign spend = take && is_alert && alert_pass;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      tokens     <= TOKENS_FULL;
      suppressed <= '0;
    end else begin
      tokens <= tokens - TOKENS_W'(spend) +
          TOKENS_W'(token_gain && (tokens != TOKENS_FULL || spend));
      if (spend) begin
        suppressed <= '0;
      end else if (take && drop && suppressed != '1) begin
        suppressed <= suppressed + 1'b1;
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Output
  // ---------------------------------------------------------------------------

  // A taken record waits a cycle in the stage before the queue write, to keep
  // the arbiters and the limiter off the queue's pointers and count. The stage
  // counts toward the queue's room, and it loads the merge output every cycle
  // because a staged record is always written on the next one.
  localparam int QUEUE_COUNT_W = $clog2(ALERT_BURST + 1);

  hd_event_t                     queue_in;
  logic                          stage_valid;
  hd_event_t                     stage_rec;
  logic      [QUEUE_COUNT_W-1:0] queue_count;

  // The stage never finds the queue full
  /* verilator lint_off UNUSEDSIGNAL */
  logic                          queue_ready;
  /* verilator lint_on UNUSEDSIGNAL */

  always_comb begin
    queue_in = picked;
    if (is_alert) begin
      queue_in.hdr.count = suppressed;
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      stage_valid <= 1'b0;
    end else begin
      stage_valid <= take && !drop;
    end
  end

  always_ff @(posedge clk) begin
    stage_rec <= queue_in;
  end

  assign out_open = (QUEUE_COUNT_W + 1)'(queue_count) + (QUEUE_COUNT_W + 1)'(stage_valid) <
      (QUEUE_COUNT_W + 1)'(ALERT_BURST);

  // The queue holds a whole burst of passed alerts, so the burst never waits
  // behind the ring writer
  hd_fifo_ram #(
      .WIDTH($bits(hd_event_t)),
      .DEPTH(ALERT_BURST)
  ) u_queue (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (stage_valid),
      .in_ready (queue_ready),
      .in_data  (stage_rec),
      .out_valid(out_valid),
      .out_ready(out_ready),
      .out_data (out_rec),
      .count    (queue_count)
  );

  // A record stands behind the head, in the queue or in the stage
  assign out_more = queue_count > QUEUE_COUNT_W'(1) || stage_valid;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      stat_alert         <= 1'b0;
      stat_alert_dropped <= 1'b0;
      stat_eviction      <= 1'b0;
    end else begin
      stat_alert         <= take && is_alert;
      stat_alert_dropped <= take && drop;
      stat_eviction      <= take_out && (picked.hdr.kind == EVENT_EVICTION);
    end
  end

endmodule
