// =============================================================================
// hd_hbm_monitor.svh: context reads and beats counted on the HBM port
// =============================================================================

// Included in a test module after hd_ref_test.svh

localparam bit [1:0] HBM_SOURCE_CONTEXT = 2'd0;

int     hbm_context_outstanding = 0;
int     hbm_context_peak = 0;
longint hbm_read_beats[4];
longint hbm_write_beats = 0;
longint hbm_burst_beats = 0;
longint hbm_timer_beats = 0;
longint hbm_first_cycle = 0;
longint hbm_last_cycle = 0;
bit     hbm_counting = 1'b0;

// Write beats of bursts whose address lies in the timer region, counted at
// the address handshake as the burst's length, because write data may come
// before its address
function automatic bit hbm_in_timer(bit [39:0] addr);
  return addr >= TIMER_BASE && addr < RETAIN_BASE;
endfunction

// Context reads are the bursts with source 0 in ID bits [7:6]. Each is
// outstanding from its AR handshake to its last R beat.
/* verilator lint_off BLKSEQ */
always @(posedge h.clk) begin
  if (!h.rst_n) begin
    hbm_context_outstanding = 0;
  end else begin
    if (h.m_axi_hbm_arvalid && h.m_axi_hbm_arready &&
        h.m_axi_hbm_arid[7:6] == HBM_SOURCE_CONTEXT) begin
      hbm_context_outstanding++;
    end
    if (h.m_axi_hbm_rvalid && h.m_axi_hbm_rready && h.m_axi_hbm_rlast &&
        h.m_axi_hbm_rid[7:6] == HBM_SOURCE_CONTEXT) begin
      hbm_context_outstanding--;
    end
    if (hbm_context_outstanding > hbm_context_peak) hbm_context_peak = hbm_context_outstanding;
    if (hbm_counting && h.m_axi_hbm_rvalid && h.m_axi_hbm_rready) begin
      hbm_read_beats[h.m_axi_hbm_rid[7:6]]++;
    end
    if (hbm_counting && h.m_axi_hbm_wvalid && h.m_axi_hbm_wready) hbm_write_beats++;
    if (hbm_counting && h.m_axi_hbm_awvalid && h.m_axi_hbm_awready) begin
      hbm_burst_beats += longint'(h.m_axi_hbm_awlen) + 1;
      if (hbm_in_timer(h.m_axi_hbm_awaddr)) hbm_timer_beats += longint'(h.m_axi_hbm_awlen) + 1;
    end
  end
end
/* verilator lint_on BLKSEQ */

function automatic void hbm_phase_start();
  hbm_context_peak = hbm_context_outstanding;
  foreach (hbm_read_beats[s]) hbm_read_beats[s] = 0;
  hbm_write_beats = 0;
  hbm_burst_beats = 0;
  hbm_timer_beats = 0;
  hbm_first_cycle = h.cycles;
  hbm_counting = 1'b1;
endfunction

function automatic void hbm_phase_stop();
  hbm_last_cycle = h.cycles;
  hbm_counting = 1'b0;
endfunction
