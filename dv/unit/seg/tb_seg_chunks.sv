// =============================================================================
// tb_seg_chunks.sv: chunk allocator test against a free-set model
// =============================================================================

module tb_seg_chunks
  import hd_pkg::*;
#(
    parameter int    CHUNK_BITS = 14,
    parameter int    SEED       = 57,
    parameter string TEST       = "seg_chunks",
    // Off, the drains and the region cut are left out
    parameter bit    DRAINS     = 1'b1
);

  localparam int TOTAL = 1 << CHUNK_BITS;
  localparam int WORD_BITS = 64;
  localparam int WORDS = TOTAL / WORD_BITS;
  localparam int GROUP_SIZE = (WORDS < WORD_BITS) ? WORDS : WORD_BITS;
  localparam int GROUPS = WORDS / GROUP_SIZE;
  localparam int OFFER_LIMIT = 64;
  localparam int CHURN_CYCLES = 20000;
  localparam int WATCHDOG = 2_000_000;

  logic clk = 1'b0;
  logic rst_n = 1'b0;
  always #1 clk = !clk;

  // ---------------------------------------------------------------------------
  // Design
  // ---------------------------------------------------------------------------

  logic               ready;
  logic               alloc_valid;
  logic [CHUNK_W-1:0] alloc_chunk;
  logic               alloc_take = 1'b0;
  logic               free_valid = 1'b0;
  logic               free_ready;
  logic [CHUNK_W-1:0] free_chunk = '0;
  logic [  CHUNK_W:0] free_count;
  logic [  CHUNK_W:0] region_free_count;
  logic [  CHUNK_W:0] limit = (CHUNK_W + 1)'(TOTAL);

  hd_seg_chunks #(
      .CHUNK_BITS(CHUNK_BITS)
  ) u_dut (
      .clk        (clk),
      .rst_n      (rst_n),
      .ready      (ready),
      .alloc_valid(alloc_valid),
      .alloc_chunk(alloc_chunk),
      .alloc_take (alloc_take),
      .free_valid (free_valid),
      .free_ready (free_ready),
      .free_chunk (free_chunk),
      .limit            (limit),
      .free_count       (free_count),
      .region_free_count(region_free_count)
  );

  // ---------------------------------------------------------------------------
  // Model
  // ---------------------------------------------------------------------------

  bit allocated[TOTAL];
  int used = 0;
  int errors = 0;
  int taken_count = 0;
  int freed_count = 0;
  int limit_age = 0;
  logic [CHUNK_W:0] limit_last = (CHUNK_W + 1)'(TOTAL);

  function automatic void fail(string message);
    if (errors < 20) $display("ERROR %0t: %s", $time, message);
    errors++;
  endfunction

  // Chunks held past a smaller region count as taken until they are freed
  function automatic int region_free_model();
    return (used >= int'(limit)) ? 0 : int'(limit) - used;
  endfunction

  // The count is registered, so it is compared before this edge's handshakes.
  // A new limit takes effect within two cycles.
  always @(posedge clk) begin
    limit_age  = (limit == limit_last) ? limit_age + 1 : 0;
    limit_last = limit;
    if (rst_n && ready) begin
      if (limit_age >= 2 && int'(region_free_count) != region_free_model()) begin
        fail($sformatf("region free count %0d with %0d chunks held and a region of %0d",
                       region_free_count, used, limit));
      end
      if (limit_age >= 2 && alloc_valid && alloc_take && int'(alloc_chunk) >= int'(limit)) begin
        fail($sformatf("chunk %0d taken past the region of %0d", alloc_chunk, limit));
      end
      if (free_count != (CHUNK_W + 1)'(TOTAL - used)) begin
        fail($sformatf("free count %0d, model %0d", free_count, TOTAL - used));
      end
      if (alloc_valid && alloc_take) begin
        if (int'(alloc_chunk) >= TOTAL) begin
          fail($sformatf("chunk %0d offered, outside the store", alloc_chunk));
        end else if (allocated[alloc_chunk]) begin
          fail($sformatf("chunk %0d offered while allocated", alloc_chunk));
        end else begin
          allocated[alloc_chunk] = 1'b1;
          used++;
        end
        taken_count++;
      end
      if (free_valid && free_ready) begin
        allocated[free_chunk] = 1'b0;
        used--;
        freed_count++;
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Drivers
  // ---------------------------------------------------------------------------

  task automatic free_one(int chunk);
    @(negedge clk);
    free_valid = 1'b1;
    free_chunk = CHUNK_W'(chunk);
    @(posedge clk);
    while (!free_ready) @(posedge clk);
    @(negedge clk);
    free_valid = 1'b0;
  endtask

  // Takes every offer until the region is full, and fails if a free chunk is
  // not offered within the limit
  task automatic fill(string phase);
    int idle = 0;
    alloc_take = 1'b1;
    while (used < int'(limit)) begin
      @(posedge clk);
      idle = alloc_valid ? 0 : idle + 1;
      if (idle > OFFER_LIMIT) begin
        fail($sformatf(
             "%s: %0d chunks free and none offered for %0d cycles", phase, TOTAL - used, idle));
        break;
      end
    end
    repeat (8) @(posedge clk);
    if (alloc_valid) fail($sformatf("%s: chunk %0d offered from a full store", phase, alloc_chunk));
  endtask

  // ---------------------------------------------------------------------------
  // Phases
  // ---------------------------------------------------------------------------

  // A free into the last word of a group, at each spacing after a free into
  // the same group, while the store is otherwise full
  task automatic group_edges();
    for (int group = 0; group < GROUPS; group++) begin
      int first_word = group * GROUP_SIZE;
      int last_word = first_word + GROUP_SIZE - 1;
      for (int spacing = 0; spacing < 16; spacing++) begin
        free_one(first_word * WORD_BITS + spacing);
        fill("group edge, first free");
        fork
          free_one((first_word + 1) * WORD_BITS + spacing);
          begin
            repeat (spacing) @(posedge clk);
            free_one(last_word * WORD_BITS + spacing);
          end
        join
        fill($sformatf("group %0d edge, spacing %0d", group, spacing));
      end
    end
  endtask

  // Random takes and frees around a half-full store
  task automatic churn();
    for (int step = 0; step < CHURN_CYCLES; step++) begin
      @(negedge clk);
      alloc_take = ($urandom_range(99) < 50);
      if (free_valid && !allocated[free_chunk]) free_valid = 1'b0;
      if (!free_valid && ($urandom_range(99) < 50)) begin
        int chunk = $urandom_range(TOTAL - 1);
        if (allocated[chunk]) begin
          free_valid = 1'b1;
          free_chunk = CHUNK_W'(chunk);
        end
      end
    end
    @(negedge clk);
    while (free_valid && allocated[free_chunk]) @(negedge clk);
    free_valid = 1'b0;
    alloc_take = 1'b0;
  endtask

  // Every chunk back, then every chunk offered once more
  task automatic drain_and_refill();
    alloc_take = 1'b0;
    for (int chunk = 0; chunk < TOTAL; chunk++) begin
      if (allocated[chunk]) free_one(chunk);
    end
    repeat (8) @(posedge clk);
    if (used != 0) fail($sformatf("%0d chunks still allocated after the drain", used));
    fill("refill");
  endtask

  task automatic take_chunks(int count);
    @(negedge clk);
    alloc_take = 1'b1;
    while (used < count) @(negedge clk);
    alloc_take = 1'b0;
  endtask

  // The region cut below chunks in use while the checked-out word lies above
  // the new limit and still holds free chunks. Nothing past the limit may be
  // offered, the held chunks past it leave the pool when freed, and every
  // chunk comes back when the region grows again.
  task automatic region_cut();
    int cut = TOTAL / 32;
    int taken_before;
    alloc_take = 1'b0;
    for (int chunk = 0; chunk < TOTAL; chunk++) begin
      if (allocated[chunk]) free_one(chunk);
    end
    repeat (8) @(posedge clk);
    take_chunks(2 * cut + WORD_BITS / 2);
    @(negedge clk);
    limit = (CHUNK_W + 1)'(cut);
    repeat (2) @(negedge clk);
    taken_before = taken_count;
    alloc_take = 1'b1;
    repeat (200) @(posedge clk);
    @(negedge clk);
    alloc_take = 1'b0;
    if (taken_count != taken_before) begin
      fail($sformatf("%0d chunks taken from a full region", taken_count - taken_before));
    end

    for (int chunk = cut; chunk < TOTAL; chunk++) begin
      if (allocated[chunk]) free_one(chunk);
    end
    taken_before = taken_count;
    alloc_take = 1'b1;
    repeat (200) @(posedge clk);
    @(negedge clk);
    alloc_take = 1'b0;
    if (taken_count != taken_before) begin
      fail($sformatf("%0d chunks taken after the chunks past the region were freed",
                     taken_count - taken_before));
    end

    for (int chunk = 0; chunk < WORD_BITS + 8; chunk += 3) free_one(chunk);
    fill("region after the cut");

    // The region grows back to the whole table
    limit = (CHUNK_W + 1)'(TOTAL);
    fill("region grown back");
    for (int chunk = 0; chunk < TOTAL; chunk++) begin
      if (allocated[chunk]) free_one(chunk);
    end
  endtask

  // ---------------------------------------------------------------------------
  // Sequence
  // ---------------------------------------------------------------------------

  initial begin
    process::self().srandom(SEED);
    repeat (5) @(posedge clk);
    @(negedge clk);
    rst_n = 1'b1;
    while (!ready) @(posedge clk);
    if (free_count != (CHUNK_W + 1)'(TOTAL)) fail("free count after the sweep");

    fill("first fill");
    group_edges();
    if (DRAINS) drain_and_refill();
    alloc_take = 1'b0;
    for (int chunk = 0; chunk < TOTAL; chunk += 2) free_one(chunk);
    churn();
    if (DRAINS) begin
      drain_and_refill();
      region_cut();
    end

    $display("CHUNKS: %0d taken, %0d freed, %0d groups of %0d words", taken_count, freed_count,
             GROUPS, GROUP_SIZE);
    repeat (10) @(posedge clk);
    if (errors == 0) $display("RESULT: PASS %s", TEST);
    else $display("RESULT: FAIL %s %0d errors", TEST, errors);
    $finish;
  end

  initial begin
    repeat (WATCHDOG) @(posedge clk);
    $display("RESULT: FAIL %s watchdog after %0d cycles", TEST, WATCHDOG);
    $finish;
  end

endmodule
