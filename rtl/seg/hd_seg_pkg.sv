// =============================================================================
// hd_seg_pkg.sv: segment store records and sizes
// =============================================================================

/* verilator lint_off UNUSEDPARAM */
package hd_seg_pkg;
  import hd_pkg::*;

  // ---------------------------------------------------------------------------
  // Sizes
  // ---------------------------------------------------------------------------

  localparam int RUNS = HOLDER_RUNS;
  localparam int RUN_W = $clog2(RUNS);
  // A flow's runs span at most 1 MB together, and a held frame takes at least
  // one sequence number, so every frame of a run starts below 1 MB into it
  localparam int RUN_OFFSET_W = $clog2(MAX_HELD_BYTES);
  localparam int RUN_LEN_W = RUN_OFFSET_W + 1;
  localparam int HELD_BYTES_W = 21;
  localparam int FRAMES_W = 7;
  localparam int HOLDER_CHUNKS_W = CHUNK_W + 1;
  localparam int CHUNK_LINES = CHUNK_BYTES / LINE_BYTES;
  localparam int WORD_BITS = 64;
  // Arrival times keep their low 40 bits, about 18 minutes of nanoseconds,
  // for the read-back descriptor only; first-arrived is decided by the rank
  localparam int ARRIVAL_W = 40;

  // Holder buckets, one per chunk count from 1 to 4,096 (1 MB of chunks);
  // the last bucket takes every larger holder
  localparam int HOLDER_BUCKETS = MAX_HELD_BYTES / CHUNK_BYTES;
  localparam int HOLDER_BUCKET_W = $clog2(HOLDER_BUCKETS);

  // Pipeline requesters: the engines' hold and flow ports, the eviction
  // control, the outcomes of comparisons, the binder's slot notes, then the
  // holds placed by a walk
  localparam int OP_SOURCES = 2 * ENGINES + 4;
  localparam int NOTE_SOURCE = 2 * ENGINES + 2;
  localparam int WALK_SOURCE = 2 * ENGINES + 3;

  // Holds waiting for or in a walk of their run
  localparam int WALKS = 4;
  localparam int OP_SOURCE_W = $clog2(OP_SOURCES);

  // Chunks of the largest frame
  localparam int FRAME_CHUNKS_MAX = (MAX_FRAME_BYTES + CHUNK_BYTES - 1) / CHUNK_BYTES;
  localparam int FRAME_CHUNKS_W = $clog2(FRAME_CHUNKS_MAX + 1);

  // ---------------------------------------------------------------------------
  // Holder table
  // ---------------------------------------------------------------------------

  // A run is a chain of held frames sorted by sequence start. length spans
  // from start to the furthest end of any of its frames, and last_offset is
  // the start of its last frame relative to start. A run is in use while it
  // holds a frame (run_valid).
  typedef struct packed {
    logic                       dir;
    logic [SEQ_W-1:0]           start;
    logic [RUN_LEN_W-1:0]       length;
    logic [RUN_OFFSET_W-1:0]    last_offset;
    logic [CHUNK_W-1:0]         first;
    logic [CHUNK_W-1:0]         last;
    logic [FRAMES_W-1:0]        frames;
    logic [HOLDER_CHUNKS_W-1:0] chunks;
  } seg_run_t;

  typedef struct packed {
    logic                 valid;
    logic                 evicting;
    logic                 slot_valid;
    logic [SLOT_W-1:0]    slot;
    logic [FLOW_ID_W-1:0] flow_id;
    seg_run_t [RUNS-1:0]  runs;
  } seg_holder_t;

  // ---------------------------------------------------------------------------
  // Frame records, indexed by the frame's first chunk
  // ---------------------------------------------------------------------------

  // next is the following frame of the run when the frame was placed in
  // front of it. A frame that was last when placed finds its successor in the
  // next-frame RAM instead. seq keeps the low RUN_OFFSET_W bits of the
  // sequence number, from which a reader takes the frame's offset in its run
  // (frame_offset). The frame's direction is its run's. rank is the arrival
  // order within the run: the number of frames that the run held before this
  // one (126 once the count saturates). A frame that overlaps another always
  // arrived with a higher rank than it, because an overlapping frame joins
  // only a run of at most MAX_HELD_FRAMES frames and a run's count never
  // falls.
  typedef struct packed {
    logic                    next_valid;
    logic [CHUNK_W-1:0]      next;
    logic [RUN_OFFSET_W-1:0] seq;
    logic [LEN_W-1:0]        length;
    logic                    fin;
    logic [LEN_W-1:0]        frame_len;
    logic [7:0]              payload_offset;
    logic [7:0]              tcp_flags;
    logic [ARRIVAL_W-1:0]    arrival;
    logic [FRAMES_W-1:0]     rank;
  } seg_frame_t;

  // ---------------------------------------------------------------------------
  // Internal jobs
  // ---------------------------------------------------------------------------

  typedef enum logic [3:0] {
    OP_HOLD    = 4'd0,
    OP_ADVANCE = 4'd1,
    OP_EVICT   = 4'd2,
    OP_RELEASE = 4'd3,
    OP_MARK    = 4'd4,
    OP_CLEANUP = 4'd5,
    OP_RESUME  = 4'd6,
    OP_REFUSE  = 4'd7,
    OP_SLOT    = 4'd8
  } seg_op_e;

  // Reason of the eviction record of a frame lost to an HBM error. The other
  // eviction records take the code of their op.
  localparam logic [7:0] EVICT_REASON_LOST = 8'd4;

  // One request in the holder pipeline
  // holder is the entry the op works on. For an eviction it is the victim,
  // and claimed tells whether the engine's context names the same holder.
  typedef struct packed {
    seg_op_e              op;
    logic [ENGINE_W-1:0]  engine;
    logic [CELL_W-1:0]    cell_index;
    logic                 holder_valid;
    logic [HOLDER_W-1:0]  holder;
    logic                 claimed;
    logic [EVICT_W-1:0]   tag;
    logic                 slot_valid;
    logic [SLOT_W-1:0]    slot;
    logic [FLOW_ID_W-1:0] flow_id;
    logic                 dir;
    logic [SEQ_W-1:0]     scan_point;
    logic [SEQ_W-1:0]     other_point;
    logic [SEQ_W-1:0]     seq;
    logic [LEN_W-1:0]     length;
    logic                 fin;
    logic [HANDLE_W-1:0]  handle;
    logic [LEN_W-1:0]     frame_len;
    logic [7:0]           payload_offset;
    logic [7:0]           tcp_flags;
    logic [TIME_W-1:0]    timestamp;
    // A hold taken while the copy or move queue had no room
    logic                 queues_full;
    // A hold back from its walk goes after walk_after and before walk_before
    logic                 walked;
    logic [CHUNK_W-1:0]   walk_after;
    logic [CHUNK_W-1:0]   walk_before;
  } seg_op_t;

  // An op with its entry and comparisons, from S2 of the holder pipeline
  typedef struct packed {
    seg_op_t                    op;
    seg_holder_t                entry;
    logic                       owned;
    logic [SEQ_W-1:0]           start;
    logic [SEQ_W-1:0]           span;
    logic [RUNS-1:0][SEQ_W-1:0] run_start;
    logic [RUNS-1:0][SEQ_W-1:0] run_last;
    logic [RUNS-1:0][SEQ_W-1:0] reach;
    logic [RUNS-1:0][SEQ_W-1:0] gap_length;
    logic [FRAME_CHUNKS_W-1:0]  frame_chunks;
    logic [HOLDER_CHUNKS_W-1:0] chunks;
    logic [SEQ_W-1:0]           held;
    logic [RUNS-1:0]            valid_run;
    logic [RUNS-1:0]            earlier;
    logic [RUNS-1:0]            touch;
    logic [RUNS-1:0]            front;
    logic [RUNS-1:0]            back;
    logic [RUNS-1:0]            crowded;
    logic [RUNS-1:0]            two_frames;
    logic [RUNS-1:0]            ready;
    logic [RUNS-1:0]            overlap;
  } seg_judge_t;

  // What S3 makes of an op
  typedef enum logic [3:0] {
    MODE_NONE    = 4'd0,
    MODE_NEW     = 4'd1,
    MODE_FRONT   = 4'd2,
    MODE_BACK    = 4'd3,
    MODE_JOIN    = 4'd4,
    MODE_TAKE    = 4'd5,
    MODE_DRAIN   = 4'd6,
    MODE_MARK    = 4'd7,
    MODE_COMPARE = 4'd8,
    MODE_INSIDE  = 4'd9,
    MODE_SPAN    = 4'd10,
    MODE_WALK    = 4'd11
  } seg_mode_e;

  // A decided op from S3. runs is the entry after the op but for the joined
  // run, which S4 places at new_index with the new frame's chunk, and taken
  // holds the runs that leave for read-back. The link goes to the new frame
  // unless link_target_valid names another.
  typedef struct packed {
    seg_op_t                    op;
    seg_holder_t                entry;
    seg_mode_e                  mode;
    hd_hold_status_e            status;
    logic                       fresh;
    logic                       owned;
    seg_run_t [RUNS-1:0]        runs;
    seg_run_t                   joined;
    seg_run_t [RUNS-1:0]        taken;
    logic [RUN_W-1:0]           new_index;
    logic                       link_valid;
    logic [CHUNK_W-1:0]         link_from;
    logic                       link_target_valid;
    logic [CHUNK_W-1:0]         link_target;
    logic                       record_next_valid;
    logic [CHUNK_W-1:0]         record_next;
    logic [FRAME_CHUNKS_W-1:0]  frame_chunks;
    logic [HOLDER_CHUNKS_W-1:0] chunks;
    logic [HOLDER_CHUNKS_W-1:0] taken_chunks;
    logic                       holding;
    logic                       deliver;
    hd_skip_range_t [RUNS-1:0]  skipped;
  } seg_decided_t;

  typedef struct packed {
    logic [CHUNK_W-1:0]  first;
    logic [HANDLE_W-1:0] handle;
    logic [LEN_W-1:0]    frame_len;
  } seg_copy_t;

  // What the read-back needs of a run
  typedef struct packed {
    logic               valid;
    logic               dir;
    logic [SEQ_W-1:0]   start;
    logic [CHUNK_W-1:0] first;
    logic [CHUNK_W-1:0] last;
  } seg_read_run_t;

  // A read-back job walks its runs in order, each from first to last frame.
  // point0 and point1 are the scan points of the two directions; a run that
  // starts above its direction's point is preceded by a skipped range. With
  // deliver clear the frames are dropped and only their chunks freed.
  // A compare job reads back, one at a time, the frames that start below
  // the in-order segment's end (point1, from its start point0) and keeps
  // their chunks; handle and payload_offset are the segment's own frame.
  typedef struct packed {
    logic                     deliver;
    logic                     compare;
    logic                     holding;
    logic [ENGINE_W-1:0]      engine;
    logic [CELL_W-1:0]        cell_index;
    logic [HOLDER_W-1:0]      holder;
    logic [FLOW_ID_W-1:0]     flow_id;
    logic                     slot_valid;
    logic [SLOT_W-1:0]        slot;
    logic [HANDLE_W-1:0]      handle;
    logic [7:0]               payload_offset;
    logic [SEQ_W-1:0]         point0;
    logic [SEQ_W-1:0]         point1;
    seg_read_run_t [RUNS-1:0] runs;
  } seg_read_t;

  // Outcomes of comparisons waiting for the holder pipeline
  localparam int COMPARE_QUEUE = 32;

  // Held frames waiting for their copy. A hold finds no room, and is answered
  // SHARE, once 120 are waiting, which leaves a place for every op in flight.
  // Use case 2 sends flows in reverse order beside 500 others, and 25
  // waiting frames refused some of its holds.
  localparam int COPY_QUEUE = 128;
  localparam int COPY_COUNT_W = $clog2(COPY_QUEUE + 1);

  // Copies from their hold to their last write, at most COPY_QUEUE waiting,
  // three in the copy and one last write
  localparam int COPY_FLIGHT = 2 * COPY_QUEUE;
  localparam int COPY_FLIGHT_W = $clog2(COPY_FLIGHT);

  // Read-back ring of 32 chunks, and a frame waiting for the writer
  localparam int READ_RING = 32;
  localparam int READ_RING_W = $clog2(READ_RING);
  localparam int READ_SLOT_W = $clog2(READBACKS);

  // A delivering slot whose frames overlap keeps up to two frames back for
  // comparison and so runs three frames ahead of its lane. At most 11 slots
  // do at once. Slots waiting for the walker then hold at most two frames
  // each if wide and one otherwise, so with the frame being reserved they
  // take at most (11 x 2 + 1 + 1) x 38 = 912 pages of the 918 above the
  // 1,130 kept for ingress, where 12 wide slots could take 950.
  localparam int WIDE_SLOTS = READBACKS - 1;

  typedef struct packed {
    logic [CHUNK_W-1:0] chunk;
    logic [2:0]         lines;
    logic               first;
    logic               last;
    logic               keep;
  } seg_ring_meta_t;

  // first and last mark the frame's place in its run, and point is the
  // walker's scan point of the frame's direction before the frame
  typedef struct packed {
    logic [READ_SLOT_W-1:0] slot;
    logic [ENGINE_W-1:0]    engine;
    logic [CELL_W-1:0]      cell_index;
    logic                   first;
    logic                   last;
    logic [SEQ_W-1:0]       point;
    logic                   compare;
    logic [HANDLE_W-1:0]    segment_handle;
    logic [7:0]             segment_offset;
    logic [SEQ_W-1:0]       segment_seq;
    logic [SEQ_W-1:0]       segment_end;
    logic                   dir;
    logic [SEQ_W-1:0]       seq;
    seg_frame_t             record;
  } seg_queued_t;

  // One held frame, read back, against the in-order segment or, with keep
  // set, against the frame before it in its run. keep leaves the held
  // frame's pages in the frame store.
  typedef struct packed {
    logic                   keep;
    logic [READ_SLOT_W-1:0] slot;
    logic [HANDLE_W-1:0]    segment_handle;
    logic [7:0]             segment_offset;
    logic [SEQ_W-1:0]       segment_seq;
    logic [SEQ_W-1:0]       segment_end;
    logic [HANDLE_W-1:0]    held_handle;
    logic [7:0]             held_offset;
    logic [SEQ_W-1:0]       held_seq;
    logic [LEN_W-1:0]       held_length;
  } seg_cmp_t;

  // A read-back frame in the frame store on its way to the lane. hd_seg_pair
  // keeps the last kept frames of a run, compares each next frame with them
  // and delivers the frames in sequence order.
  typedef struct packed {
    logic [READ_SLOT_W-1:0] slot;
    logic [ENGINE_W-1:0]    engine;
    logic [CELL_W-1:0]      cell_index;
    logic                   dir;
    logic [HANDLE_W-1:0]    handle;
    logic [SEQ_W-1:0]       seq;
    logic [LEN_W-1:0]       length;
    logic                   fin;
    logic [7:0]             payload_offset;
    logic [FRAMES_W-1:0]    rank;
    logic                   error;
    logic                   first;
    logic                   last;
    logic [SEQ_W-1:0]       point;
  } seg_pair_t;

  // A holder leaves old_bucket and joins new_bucket, either of which may be none
  typedef struct packed {
    logic [HOLDER_W-1:0] holder;
    logic                old_valid;
    logic [HOLDER_BUCKET_W-1:0] old_bucket;
    logic                new_valid;
    logic [HOLDER_BUCKET_W-1:0] new_bucket;
  } seg_move_t;

  // ---------------------------------------------------------------------------
  // Helpers
  // ---------------------------------------------------------------------------

  function automatic logic [HOLDER_BUCKET_W-1:0] bucket_of(logic [HOLDER_CHUNKS_W-1:0] chunks);
    if (chunks >= HOLDER_CHUNKS_W'(HOLDER_BUCKETS)) begin
      return HOLDER_BUCKET_W'(HOLDER_BUCKETS - 1);
    end
    return (chunks == '0) ? '0 : HOLDER_BUCKET_W'(chunks - 1'b1);
  endfunction

  function automatic logic run_valid(logic [FRAMES_W-1:0] frames);
    return frames != '0;
  endfunction

  // A frame starts less than 1 MB above its run's start, so the low bits of
  // both give the frame's offset in the run
  function automatic logic [SEQ_W-1:0] frame_offset(logic [RUN_OFFSET_W-1:0] run_start,
                                                    logic [RUN_OFFSET_W-1:0] low);
    return SEQ_W'(RUN_OFFSET_W'(low - run_start));
  endfunction

  function automatic logic [FRAME_CHUNKS_W-1:0] chunks_of(logic [LEN_W-1:0] frame_len);
    return FRAME_CHUNKS_W'((frame_len + LEN_W'(CHUNK_BYTES - 1)) >> $clog2(CHUNK_BYTES));
  endfunction

endpackage
/* verilator lint_on UNUSEDPARAM */
