// =============================================================================
// hd_cmgr_pages.sv: frame page counts and pages queued per cell
// =============================================================================

// A frame's page count is written by handle when its descriptor is written,
// which is at least one cycle ahead of its lookup, and read when the lookup
// is accepted. Each cell keeps the page counts of its references in a ring of
// REF_CAP entries in reference order. A commit appends to the tail, and a
// reference return takes the head, because a cell's tasks complete and return
// in dispatch order. The tail is therefore always the head plus the count.
module hd_cmgr_pages
  import hd_pkg::*;
#(
    parameter  int ENTRY_COUNT   = DIR_ENTRIES,
    localparam int INDEX_W       = $clog2(ENTRY_COUNT),
    localparam int FRAME_PAGES_W = LEN_W - $clog2(PAGE_BYTES) + 1,
    localparam int QUEUED_W      = $clog2(REF_CAP * (1 << (FRAME_PAGES_W - 1)) + 1),
    localparam int RING_SLOT_W   = $clog2(REF_CAP)
) (
    input  logic                                   clk,
    input  logic                                   rst_n,
    // Descriptor write
    input  logic                                   desc_valid,
    input  logic [     HANDLE_W-1:0]               desc_handle,
    input  logic [        LEN_W-1:0]               desc_frame_len,
    // Lookup accepted; pages holds from the next cycle until the next read
    input  logic                                   lookup_read,
    input  logic [     HANDLE_W-1:0]               lookup_handle,
    output logic [FRAME_PAGES_W-1:0]               frame_pages,
    // Commit of a join or an allocation
    input  logic                                   commit_valid,
    input  logic [  ENTRY_COUNT-1:0]               commit_cell,
    input  logic [  ENTRY_COUNT-1:0]               commit_cells,
    input  logic [      INDEX_W-1:0]               commit_index,
    input  logic [FRAME_PAGES_W-1:0]               commit_pages,
    // Reference return
    input  logic                                   release_valid,
    input  logic [      INDEX_W-1:0]               release_index,
    // Pages queued per cell
    output logic [  ENTRY_COUNT-1:0][QUEUED_W-1:0] queued
);

  localparam int RING_DEPTH = ENTRY_COUNT * REF_CAP;
  localparam int RING_ADDRESS_W = INDEX_W + RING_SLOT_W;
  localparam int BYTE_W = $clog2(PAGE_BYTES);

  if (REF_CAP != (1 << RING_SLOT_W)) begin : g_ring_check
    $error("the ring slot wraps at REF_CAP");
  end

  // -----------------------------------------------------------------------------
  // Page count by handle
  // -----------------------------------------------------------------------------
  logic [FRAME_PAGES_W-1:0] desc_pages;

  assign desc_pages = FRAME_PAGES_W'(desc_frame_len[LEN_W-1:BYTE_W])
      + FRAME_PAGES_W'(desc_frame_len[BYTE_W-1:0] != '0);

  hd_ram_1r1w #(
      .WIDTH(FRAME_PAGES_W),
      .DEPTH(PAGES)
  ) u_frame_pages (
      .clk          (clk),
      .write_enable (desc_valid),
      .write_address(desc_handle),
      .write_data   (desc_pages),
      .read_enable  (lookup_read),
      .read_address (lookup_handle),
      .read_data    (frame_pages)
  );

  // -----------------------------------------------------------------------------
  // Ring pointers
  // -----------------------------------------------------------------------------
  logic [ENTRY_COUNT-1:0][RING_SLOT_W-1:0] head;
  logic [ENTRY_COUNT-1:0][RING_SLOT_W-1:0] tail;
  logic [RING_SLOT_W-1:0]                  commit_tail;
  logic [RING_SLOT_W-1:0]                  release_head;

  always_comb begin
    commit_tail = '0;
    for (int entry = 0; entry < ENTRY_COUNT; entry++) begin
      commit_tail |= commit_cell[entry] ? tail[entry] : '0;
    end
  end

  always_comb begin
    release_head = '0;
    for (int entry = 0; entry < ENTRY_COUNT; entry++) begin
      release_head |= (release_index == INDEX_W'(entry)) ? head[entry] : '0;
    end
  end

  for (genvar entry = 0; entry < ENTRY_COUNT; entry++) begin : g_pointer
    always_ff @(posedge clk) begin
      if (!rst_n) begin
        head[entry] <= '0;
        tail[entry] <= '0;
      end else begin
        if (release_valid && (release_index == INDEX_W'(entry))) begin
          head[entry] <= head[entry] + 1'b1;
        end
        if (commit_cells[entry]) begin
          tail[entry] <= tail[entry] + 1'b1;
        end
      end
    end
  end

  // -----------------------------------------------------------------------------
  // Ring of page counts
  // -----------------------------------------------------------------------------
  // The write is registered after the commit to keep the tail select off the
  // RAM inputs. A reference can't return before its task has left, so the
  // entry is never read in the cycle it is written.
  logic                      ring_write;
  logic [RING_ADDRESS_W-1:0] ring_write_address;
  logic [ FRAME_PAGES_W-1:0] ring_write_pages;
  logic                      drain_valid;
  logic [       INDEX_W-1:0] drain_index;
  logic [ FRAME_PAGES_W-1:0] drain_pages;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      ring_write  <= 1'b0;
      drain_valid <= 1'b0;
    end else begin
      ring_write  <= commit_valid;
      drain_valid <= release_valid;
    end
  end

  always_ff @(posedge clk) begin
    ring_write_address <= {commit_index, commit_tail};
    ring_write_pages   <= commit_pages;
    drain_index        <= release_index;
  end

  hd_ram_1r1w #(
      .WIDTH(FRAME_PAGES_W),
      .DEPTH(RING_DEPTH)
  ) u_ring (
      .clk          (clk),
      .write_enable (ring_write),
      .write_address(ring_write_address),
      .write_data   (ring_write_pages),
      .read_enable  (release_valid),
      .read_address ({release_index, release_head}),
      .read_data    (drain_pages)
  );

  // -----------------------------------------------------------------------------
  // Queued pages
  // -----------------------------------------------------------------------------
  // A return is subtracted one cycle after the directory applies it, so the
  // count may be high for a cycle but is never low.
  for (genvar entry = 0; entry < ENTRY_COUNT; entry++) begin : g_queued
    logic [QUEUED_W-1:0] kept;

    assign kept = queued[entry]
        - ((drain_valid && (drain_index == INDEX_W'(entry))) ? QUEUED_W'(drain_pages) : '0);

    always_ff @(posedge clk) begin
      if (!rst_n) begin
        queued[entry] <= '0;
      end else begin
        queued[entry] <= commit_cells[entry] ? kept + QUEUED_W'(commit_pages) : kept;
      end
    end
  end

endmodule
