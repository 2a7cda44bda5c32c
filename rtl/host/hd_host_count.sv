// =============================================================================
// hd_host_count.sv: 64-bit counters behind one adder pipeline
// =============================================================================

// Each counter gathers its increments in a short pending sum. A sweep visits
// one counter per cycle and adds its pending sum into the 64-bit value in two
// 32-bit halves, so a counter lags its events by at most one sweep.
module hd_host_count
  import hd_pkg::*;
#(
    localparam int INDEX_W = $clog2(COUNTERS)
) (
    input logic clk,
    input logic rst_n,

    // Increments
    input hd_stat_t     stat,
    input hd_seg_stat_t seg_stat,
    input logic         alert,
    input logic         alert_dropped,
    input logic         eviction,
    input logic         hit_stall,
    input logic         event_stall,
    input logic         host_error,

    // Read port
    input  logic [INDEX_W-1:0] read_index,
    output logic [       63:0] read_value
);

  // Holds a full sweep of the largest increment (frame bytes) with margin
  localparam int PENDING_W = 24;

  // Rows up to the next power of two never count, so no index passes the end
  localparam int ROWS = 1 << INDEX_W;

  // ---------------------------------------------------------------------------
  // Increments per counter
  // ---------------------------------------------------------------------------

  hd_stat_t     stat_q;
  // Evictions are counted from the event records, which are lossless, and
  // refused holds by the engines that asked for them
  /* verilator lint_off UNUSEDSIGNAL */
  hd_seg_stat_t seg_stat_q;
  /* verilator lint_on UNUSEDSIGNAL */
  logic         alert_q;
  logic         alert_dropped_q;
  logic         eviction_q;
  logic         hit_stall_q;
  logic         event_stall_q;
  logic         host_error_q;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      stat_q          <= '0;
      seg_stat_q      <= '0;
      alert_q         <= 1'b0;
      alert_dropped_q <= 1'b0;
      eviction_q      <= 1'b0;
      hit_stall_q     <= 1'b0;
      event_stall_q   <= 1'b0;
      host_error_q    <= 1'b0;
    end else begin
      stat_q          <= stat;
      seg_stat_q      <= seg_stat;
      alert_q         <= alert;
      alert_dropped_q <= alert_dropped;
      eviction_q      <= eviction;
      hit_stall_q     <= hit_stall;
      event_stall_q   <= event_stall;
      host_error_q    <= host_error;
    end
  end

  logic [ROWS-1:0][LEN_W-1:0] increment;

  always_comb begin
    increment                       = '0;
    increment[CNT_RX_FRAMES]        = LEN_W'(stat_q.rx_frame);
    increment[CNT_RX_BYTES]         = stat_q.rx_bytes;
    increment[CNT_TX_FRAMES]        = LEN_W'(stat_q.tx_frame);
    increment[CNT_TX_BYTES]         = stat_q.tx_bytes;
    increment[CNT_DROP_FRAMES]      = LEN_W'(stat_q.drop_frame) + LEN_W'(seg_stat_q.frame_drop);
    increment[CNT_MIRROR_FRAMES]    = LEN_W'(stat_q.mirror_frame);
    increment[CNT_BYPASS_FRAMES]    = LEN_W'(stat_q.bypass_frame);
    increment[CNT_LOOKUPS]          = LEN_W'(stat_q.lookup);
    increment[CNT_CELL_HITS]        = LEN_W'(stat_q.cell_hit);
    increment[CNT_CELL_MISSES]      = LEN_W'(stat_q.cell_miss);
    increment[CNT_REF_CAP_DROPS]    = LEN_W'(stat_q.ref_cap_drop);
    increment[CNT_UNTRACKED]        = LEN_W'(stat_q.untracked);
    increment[CNT_OUT_OF_WINDOW]    = LEN_W'(stat_q.out_of_window);
    increment[CNT_RETRANSMIT]       = LEN_W'(stat_q.retransmit);
    increment[CNT_HELD_DROPS]       = LEN_W'(stat_q.held_drop);
    increment[CNT_INSERTS]          = LEN_W'(stat_q.insert);
    increment[CNT_DELETES]          = LEN_W'(stat_q.remove);
    increment[CNT_TABLE_FULL]       = LEN_W'(stat_q.table_full);
    increment[CNT_REFUSED_INSERTS]  = LEN_W'(stat_q.refused_insert);
    increment[CNT_HALF_OPEN_HITS]   = LEN_W'(stat_q.half_open_hit);
    increment[CNT_HBM_READS]        = LEN_W'(stat_q.hbm_read);
    increment[CNT_HBM_WRITES]       = LEN_W'(stat_q.hbm_write);
    increment[CNT_HITS]             = LEN_W'(stat_q.hits);
    increment[CNT_ALERTS]           = LEN_W'(alert_q);
    increment[CNT_ALERTS_DROPPED]   = LEN_W'(alert_dropped_q);
    increment[CNT_EVICTIONS]        = LEN_W'(eviction_q);
    increment[CNT_FLOW_ENDS]        = LEN_W'(stat_q.flow_end);
    increment[CNT_HIT_RING_STALL]   = LEN_W'(hit_stall_q);
    increment[CNT_EVT_RING_STALL]   = LEN_W'(event_stall_q);
    increment[CNT_MEM_ERRORS]       = LEN_W'(stat_q.mem_error) + LEN_W'(host_error_q);
    increment[CNT_PAGE_LIMIT_DROPS] = LEN_W'(stat_q.page_limit_drop);
    increment[CNT_HELD_SEGMENTS]    = LEN_W'(seg_stat_q.held);
    increment[CNT_UNCHECKED]        = LEN_W'(seg_stat_q.unchecked);
    increment[CNT_CONFLICTS]        = LEN_W'(seg_stat_q.conflict);
    increment[CNT_SEGMENT_ERRORS]   = LEN_W'(seg_stat_q.copy_error);
    increment[CNT_RETAIN_WINDOW]    = LEN_W'(stat_q.retain_window_drop);
    increment[CNT_RETAIN_FULL]      = LEN_W'(stat_q.retain_full_drop);
    increment[CNT_RETAIN_BUSY]      = LEN_W'(stat_q.retain_busy_drop);
    increment[CNT_ACK_AHEAD]        = LEN_W'(stat_q.ack_ahead_drop);
    increment[CNT_STRIPPED]         = LEN_W'(stat_q.stripped);
    increment[CNT_RETAIN_CONFLICTS] = LEN_W'(stat_q.retain_conflict);
    increment[CNT_RETAIN_RELEASES]  = LEN_W'(stat_q.retain_release);
    increment[CNT_RETAIN_SLIDES]    = LEN_W'(stat_q.retain_slide);
    increment[CNT_PARK_REFUSED]     = LEN_W'(stat_q.park_refused);
    increment[CNT_PARKED_DROPS]     = LEN_W'(stat_q.parked_drop);
    increment[CNT_EARLY_DATA_DROPS] = LEN_W'(stat_q.early_drop);
    increment[CNT_SYN_DATA]         = LEN_W'(stat_q.syn_data);
    increment[CNT_SYNACK_DROPS]     = LEN_W'(stat_q.synack_drop);
    increment[CNT_WHEEL_NO_BLOCK]   = LEN_W'(stat_q.wheel_no_block);
    for (int class_index = 1; class_index < ERR_CLASSES; class_index++) begin
      increment[32'(CNT_ERR_BASE)+class_index] = LEN_W'(stat_q.err_class[class_index]);
    end
  end

  // ---------------------------------------------------------------------------
  // Pending sums
  // ---------------------------------------------------------------------------

  logic [     ROWS-1:0][PENDING_W-1:0] pending;
  logic [  INDEX_W-1:0]                sweep;
  logic [PENDING_W-1:0]                sweep_pending;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      pending <= '0;
    end else begin
      for (int index = 0; index < ROWS; index++) begin
        if (sweep == INDEX_W'(index)) begin
          pending[index] <= PENDING_W'(increment[index]);
        end else begin
          pending[index] <= pending[index] + PENDING_W'(increment[index]);
        end
      end
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      sweep <= '0;
    end else begin
      sweep <= (sweep == INDEX_W'(COUNTERS - 1)) ? '0 : sweep + 1'b1;
    end
  end

  assign sweep_pending = pending[sweep];

  // ---------------------------------------------------------------------------
  // Adder pipeline
  // ---------------------------------------------------------------------------

  logic [     ROWS-1:0][63:0] value;
  logic                       read_valid;
  logic [  INDEX_W-1:0]       read_index_q;
  logic [         63:0]       read_old;
  logic [PENDING_W-1:0]       read_pending;
  logic                       low_valid;
  logic [  INDEX_W-1:0]       low_index;
  logic [         32:0]       low_sum;
  logic [         31:0]       low_high;

  // The counter and its pending sum are read in a cycle of their own. A
  // counter comes round again only after a whole sweep, long after its write.
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      read_valid <= 1'b0;
      low_valid  <= 1'b0;
    end else begin
      read_valid <= 1'b1;
      low_valid  <= read_valid;
    end
  end

  always_ff @(posedge clk) begin
    read_index_q <= sweep;
    read_old     <= value[sweep];
    read_pending <= sweep_pending;
  end

  // Low half with its carry
  always_ff @(posedge clk) begin
    low_index <= read_index_q;
    low_sum   <= {1'b0, read_old[31:0]} + 33'(read_pending);
    low_high  <= read_old[63:32];
  end

  // High half and write
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      value <= '0;
    end else if (low_valid) begin
      value[low_index] <= {low_high + 32'(low_sum[32]), low_sum[31:0]};
    end
  end

  assign read_value = value[read_index];

endmodule
