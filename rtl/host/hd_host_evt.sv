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

    output logic stat_alert,
    output logic stat_alert_dropped,
    output logic stat_eviction
);

  localparam int INPUTS = EVENT_SOURCES + 1;
  localparam int INPUT_W = $clog2(INPUTS);
  localparam int SOURCE_W = (EVENT_SOURCES > 1) ? $clog2(EVENT_SOURCES) : 1;
  localparam int ERROR_KINDS = 3;
  localparam int PENDING_W = 4;
  localparam logic [TIME_W-1:0] WINDOW_NS = TIME_W'(1_000_000);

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
  // output register is full they are taken through an arbiter of their own
  // at the rate they are raised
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

  assign out_open  = !out_valid || out_ready;
  assign take_out  = rst_n && grant_valid && out_open;
  assign take_drop = rst_n && drop_valid && !out_open;
  assign take      = take_out || take_drop;
  assign source_ready = take_out ? grant[EVENT_SOURCES-1:0] :
      (take_drop ? drop_grant : '0);
  assign error_take = take_out && grant[EVENT_SOURCES];
  assign is_alert = take_drop || ((grant[EVENT_SOURCES-1:0] & source_alert) != '0);
  assign drop = is_alert && !alert_pass;

  // ---------------------------------------------------------------------------
  // Alert limiter
  // ---------------------------------------------------------------------------

  localparam int TIME_HALF_W = TIME_W / 2;

  logic [     TIME_W-1:0] window_start;
  logic [  TIME_HALF_W:0] elapsed_low;
  logic [TIME_HALF_W-1:0] elapsed_now_high;
  logic [TIME_HALF_W-1:0] elapsed_start_high;
  logic [TIME_HALF_W-1:0] elapsed_high;
  logic [TIME_HALF_W-1:0] now_low;
  logic [TIME_HALF_W-1:0] start_low;
  logic                   window_over;
  logic [            1:0] window_settle;
  logic                   window_restart;
  logic [           16:0] window_alerts;
  logic [           31:0] suppressed;

  // The elapsed time takes two stages, the low half with its borrow and then
  // the high half beside the compare, so a restart waits for them to settle.
  // The window is shorter than 2^32 ns.
  assign now_low = time_ns[TIME_HALF_W-1:0];
  assign start_low = window_start[TIME_HALF_W-1:0];
  assign elapsed_high = elapsed_now_high - elapsed_start_high -
      TIME_HALF_W'(elapsed_low[TIME_HALF_W]);

  always_ff @(posedge clk) begin
    elapsed_low <= {1'b0, now_low} - {1'b0, start_low};
    elapsed_now_high <= time_ns[TIME_W-1:TIME_HALF_W];
    elapsed_start_high <= window_start[TIME_W-1:TIME_HALF_W];
    window_over        <= (elapsed_high != '0) ||
        (elapsed_low[TIME_HALF_W-1:0] >= WINDOW_NS[TIME_HALF_W-1:0]);
  end

  assign window_restart = window_over && (window_settle == '0);
  assign alert_pass = window_restart || (window_alerts < {1'b0, alert_rate});

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      window_start  <= time_ns;
      window_settle <= '1;
      window_alerts <= '0;
      suppressed    <= '0;
    end else begin
      if (window_restart) begin
        window_start  <= time_ns;
        window_settle <= '1;
      end else if (window_settle != '0) begin
        window_settle <= window_settle - 1'b1;
      end

      if (take && is_alert && alert_pass) begin
        window_alerts <= (window_restart ? 17'd0 : window_alerts) + 17'd1;
        suppressed    <= '0;
      end else if (window_restart) begin
        window_alerts <= '0;
      end
      if (take && drop && suppressed != '1) begin
        suppressed <= suppressed + 1'b1;
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Output
  // ---------------------------------------------------------------------------

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      out_valid <= 1'b0;
    end else if (take && !drop) begin
      out_valid <= 1'b1;
    end else if (out_ready) begin
      out_valid <= 1'b0;
    end
  end

  always_ff @(posedge clk) begin
    if (take && !drop) begin
      out_rec <= picked;
      if (is_alert) begin
        out_rec.hdr.count <= suppressed;
      end
    end
  end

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
