// =============================================================================
// hd_cmgr_dir.sv: directory cell states, counts, generations and loads
// =============================================================================

// Events of one cycle act on a cell in this order: write-back done, context
// delivery, release, commit. A done that finds the cell without references
// while a lookup in flight has matched it is held, unless that lookup joins
// the cell in the same cycle, and it is taken again in each later cycle. The
// page limit may drop the lookup, and the held done then removes the cell or
// reissues its write-back as a done of its own would have.
//
// Whether a write-back was the latest is told by a changed bit per cell, set by
// every release and cleared when a command is taken into the output register,
// not by comparing generations, which wrap during a long write-back.
module hd_cmgr_dir
  import hd_pkg::*;
#(
    parameter  int ENGINE_COUNT = ENGINES,
    parameter  int CELL_COUNT   = CELLS,
    localparam int ENTRY_COUNT  = ENGINE_COUNT * CELL_COUNT,
    localparam int ENGINE_BITS  = $clog2(ENGINE_COUNT),
    localparam int CELL_BITS    = $clog2(CELL_COUNT),
    localparam int INDEX_W = $clog2(ENTRY_COUNT),
    localparam int ENGINE_LOAD_W = $clog2(CELL_COUNT * REF_CAP + 1)
) (
    input  logic                                       clk,
    input  logic                                       rst_n,
    // Lookup commit
    input  logic                                       commit_valid,
    input  logic                                       commit_alloc,
    input  logic [ ENTRY_COUNT-1:0]                    commit_cells,
    input  logic [ ENGINE_BITS-1:0]                    commit_engine,
    input  logic                                       commit_mark,
    input  logic                                       commit_reread_due,
    // Reference release
    input  logic                                       release_valid,
    input  logic [     INDEX_W-1:0]                    release_index,
    // Write-back done
    input  logic                                       done_valid,
    input  logic [     INDEX_W-1:0]                    done_index,
    // Write-back command taken for output
    input  logic [ ENTRY_COUNT-1:0]                    writeback_taken,
    // Context delivery
    input  logic                                       loaded_valid,
    input  logic [     INDEX_W-1:0]                    loaded_index,
    // Cells matched by lookups in flight
    input  logic [ ENTRY_COUNT-1:0]                    pinned,
    // Directory state
    output logic [ ENTRY_COUNT-1:0]                    occupied,
    output logic [ ENTRY_COUNT-1:0][        REF_W-1:0] count,
    output logic [ ENTRY_COUNT-1:0][        GEN_W-1:0] gen,
    output logic [ ENTRY_COUNT-1:0]                    reread_mark,
    output logic [ ENTRY_COUNT-1:0]                    writeback_request,
    output logic [ENGINE_COUNT-1:0][ENGINE_LOAD_W-1:0] load,
    output logic [       INDEX_W:0]                    free_cells
);

  typedef enum logic [1:0] {
    CELL_FREE     = 2'd0,
    CELL_PENDING  = 2'd1,
    CELL_LOADED   = 2'd2,
    CELL_DRAINING = 2'd3
  } cell_state_e;

  cell_state_e                   state        [ENTRY_COUNT];
  logic        [ENTRY_COUNT-1:0] wb_busy;
  logic        [ENTRY_COUNT-1:0] changed;
  logic        [ENTRY_COUNT-1:0] done_held;

  logic        [ENTRY_COUNT-1:0] removal;
  logic        [ENTRY_COUNT-1:0] held_removal;

  // -----------------------------------------------------------------------------
  // Cells
  // -----------------------------------------------------------------------------
  for (genvar entry = 0; entry < ENTRY_COUNT; entry++) begin : g_cell
    logic                    done_here;
    logic                    done_now;
    logic                    settled;
    logic                    hold;
    logic                    remove;
    logic                    reissue;
    logic                    loaded_here;
    logic                    release_here;
    logic                    commit_here;
    cell_state_e             state_next;
    logic        [REF_W-1:0] count_next;
    logic        [GEN_W-1:0] gen_next;
    logic                    busy_next;
    logic                    changed_next;
    logic                    mark_next;
    logic                    held_next;
    logic                    request;

    assign done_here    = done_valid && (done_index == INDEX_W'(entry));
    assign loaded_here  = loaded_valid && (loaded_index == INDEX_W'(entry));
    assign release_here = release_valid && (release_index == INDEX_W'(entry));
    assign commit_here  = commit_cells[entry];

    // Write-back done decision, for a new or a held done
    assign done_now     = done_here || done_held[entry];
    assign settled      = (count[entry] != '0) || pinned[entry];
    assign hold         = done_now && (count[entry] == '0) && pinned[entry] && !commit_here;
    assign remove       = done_now && !settled && !changed[entry];
    assign reissue      = done_now && !settled && changed[entry];

    always_comb begin
      state_next = state[entry];
      count_next = count[entry];
      gen_next   = gen[entry];
      busy_next  = wb_busy[entry];
      mark_next  = reread_mark[entry];
      held_next  = hold;
      request    = 1'b0;
      changed_next = changed[entry] && !writeback_taken[entry];

      // Write-back done; a held one keeps the write-back busy
      if (done_now) begin
        if (remove) begin
          state_next = CELL_FREE;
          busy_next  = 1'b0;
        end else if (reissue) begin
          request = 1'b1;
        end else if (!hold) begin
          busy_next = 1'b0;
        end
      end

      // Context delivery
      if (loaded_here && (state[entry] == CELL_PENDING)) begin
        state_next = CELL_LOADED;
      end

      // Release, ahead of a commit to the same cell
      if (release_here) begin
        count_next = count[entry] - 1'b1;
        gen_next = gen[entry] + 1'b1;
        changed_next = 1'b1;
        if (count[entry] == REF_W'(1)) begin
          state_next = CELL_DRAINING;
          if (!busy_next) begin
            busy_next = 1'b1;
            request   = 1'b1;
          end
        end
      end

      // Commit
      if (commit_here) begin
        if (commit_alloc) begin
          state_next = CELL_PENDING;
          count_next = REF_W'(1);
          gen_next   = '0;
          busy_next  = 1'b0;
          changed_next = 1'b0;
          mark_next  = commit_mark;
          held_next  = 1'b0;
          request    = 1'b0;
        end else begin
          count_next = count_next + 1'b1;
          if (state_next == CELL_DRAINING) begin
            state_next = CELL_LOADED;
          end
          // A commit that is no allocation joins, so the due flag is the reread
          if (commit_reread_due) begin
            mark_next = 1'b0;
          end
        end
      end
    end

    always_ff @(posedge clk) begin
      if (!rst_n) begin
        state[entry]       <= CELL_FREE;
        count[entry]       <= '0;
        gen[entry]         <= '0;
        wb_busy[entry]     <= 1'b0;
        changed[entry]     <= 1'b0;
        reread_mark[entry] <= 1'b0;
        done_held[entry]   <= 1'b0;
      end else begin
        state[entry]       <= state_next;
        count[entry]       <= count_next;
        gen[entry]         <= gen_next;
        wb_busy[entry]     <= busy_next;
        changed[entry]     <= changed_next;
        reread_mark[entry] <= mark_next;
        done_held[entry]   <= held_next;
      end
    end

    assign occupied[entry]          = state[entry] != CELL_FREE;
    assign removal[entry]           = remove && !done_held[entry];
    assign held_removal[entry]      = remove && done_held[entry];
    assign writeback_request[entry] = request;
  end

  // -----------------------------------------------------------------------------
  // Engine loads and free cells
  // -----------------------------------------------------------------------------
  logic [ENGINE_BITS-1:0] release_engine;

  assign release_engine = release_index[INDEX_W-1:CELL_BITS];

  for (genvar engine = 0; engine < ENGINE_COUNT; engine++) begin : g_engine
    logic joined;
    logic released;

    assign joined   = commit_valid && (commit_engine == ENGINE_BITS'(engine));
    assign released = release_valid && (release_engine == ENGINE_BITS'(engine));

    always_ff @(posedge clk) begin
      if (!rst_n) begin
        load[engine] <= '0;
      end else if (joined != released) begin
        load[engine] <= joined ? load[engine] + 1'b1 : load[engine] - 1'b1;
      end
    end
  end

  // A removal is counted one cycle late, which only delays admission, to keep
  // the write-back done decision off the counter's carry path. A new done and
  // a held one may each remove a cell in the same cycle. Only one lookup is
  // in resolve or commit at a time, so no more than one cell holds a done.
  logic [1:0] removed;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      removed    <= '0;
      free_cells <= (INDEX_W + 1)'(ENTRY_COUNT);
    end else begin
      removed <= 2'(|removal) + 2'(|held_removal);
      free_cells <= free_cells + (INDEX_W + 1)'(removed)
          - (INDEX_W + 1)'(commit_valid && commit_alloc);
    end
  end

endmodule
