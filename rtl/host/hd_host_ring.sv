// =============================================================================
// hd_host_ring.sv: hit and event ring writer on the host master
// =============================================================================

// One record at a time is placed: its room is checked against the consumer
// offset in three stages, a pad record fills the end of the ring when the
// record does not fit before it, and the record's bursts follow. A producer
// offset is written when its ring has no record waiting, after eight records,
// and before a full ring stalls, so software always sees what was written.
// The records that a producer write publishes count toward the interrupt
// when its write response arrives. An event record leaves its queue on the
// cycle after its last beat, when the queue tells whether another waits.
module hd_host_ring
  import hd_pkg::*;
(
    input logic clk,
    input logic rst_n,

    // Ring registers; ring 0 is the hit ring, ring 1 the event ring. A base
    // is taken on a 16-byte boundary and a producer address on a word.
    /* verilator lint_off UNUSEDSIGNAL */
    input logic [1:0][HOST_ADDR_W-1:0] ring_base,
    input logic [1:0][            4:0] ring_size_log2,
    input logic [1:0][HOST_ADDR_W-1:0] ring_prod_address,
    /* verilator lint_on UNUSEDSIGNAL */
    input logic [1:0][           31:0] ring_cons,

    // Hit blocks
    input  logic                   hit_valid,
    output logic                   hit_ready,
    input  logic [HOST_DATA_W-1:0] hit_data,
    input  logic                   hit_last,
    input  logic                   hit_first,

    // Event records
    input  logic      event_valid,
    output logic      event_ready,
    input  hd_event_t event_rec,
    input  logic      event_more,

    // Host write channels
    output logic                     awvalid,
    input  logic                     awready,
    output logic [  HOST_ADDR_W-1:0] awaddr,
    output logic [              7:0] awlen,
    output logic                     wvalid,
    input  logic                     wready,
    output logic [  HOST_DATA_W-1:0] wdata,
    output logic [HOST_DATA_W/8-1:0] wstrb,
    output logic                     wlast,
    input  logic                     bvalid,
    input  logic [              1:0] bresp,
    output logic                     bready,

    // Status
    output logic [1:0]      stall,
    output logic [1:0][3:0] records,
    output logic            host_error
);

  localparam logic RING_HIT = 1'b0;
  localparam logic RING_EVENT = 1'b1;
  localparam int BEAT_BYTES_HOST = HOST_DATA_W / 8;
  localparam int RECORD_BEATS_W = 5;
  localparam int EVENT_BEATS = EVENT_W / HOST_DATA_W;
  localparam int BURST_MAX = 16;
  localparam int PAGE_BEATS = 4096 / BEAT_BYTES_HOST;
  localparam int COALESCE = 8;
  localparam int MIN_SIZE_LOG2 = 12;
  localparam logic [15:0] PAD_MARKER = 16'h4850;
  localparam int OUTSTANDING = 32;

  typedef enum logic [2:0] {
    S_IDLE,
    S_MEASURE,
    S_ROOM,
    S_FIT,
    S_WRITE,
    S_PROD
  } state_e;

  state_e             state;

  // ---------------------------------------------------------------------------
  // Ring state
  // ---------------------------------------------------------------------------

  logic   [1:0][31:0] prod;
  logic   [1:0]       dirty;
  logic   [1:0][ 3:0] since;
  logic   [1:0]       blocked;
  logic   [1:0]       waiting;
  logic   [1:0][31:0] size;
  logic   [1:0][31:0] mask;

  logic               event_write;
  logic               event_taken;

  assign waiting = {event_taken ? event_more : event_valid, hit_valid && hit_first};

  // Sizes and masks are registered from the size registers, which software
  // sets before it enables the block
  always_ff @(posedge clk) begin
    for (int ring = 0; ring < 2; ring++) begin
      size[ring] <= 32'd1 << ring_size_log2[ring];
      mask[ring] <= (32'd1 << ring_size_log2[ring]) - 32'd1;
    end
  end

  // Hit block length: two header beats and four entries a beat
  logic [RECORD_BEATS_W-1:0] hit_beats;
  logic [              15:0] hit_entries;

  assign hit_entries = (hit_data[31:16] > 16'(HIT_BLOCK_MAX)) ? 16'(HIT_BLOCK_MAX) : hit_data[31:16];
  assign hit_beats = RECORD_BEATS_W'(2) + RECORD_BEATS_W'((hit_entries + 16'd3) >> 2);

  // ---------------------------------------------------------------------------
  // Placement
  // ---------------------------------------------------------------------------

  logic                      ring;
  logic                      last_ring;
  logic [RECORD_BEATS_W-1:0] beats;
  logic [              31:0] length;
  logic [              31:0] used;
  logic [              31:0] room;
  logic [              31:0] free;
  logic [              31:0] need;
  logic                      need_pad;
  logic                      fits;
  logic                      configured;
  logic                      pad;
  logic [RECORD_BEATS_W-1:0] write_beats;
  logic                      write_done;
  logic                      prod_done;
  logic                      pick_prod;
  logic                      pick_record;
  logic                      pick_ring;
  logic [RECORD_BEATS_W-1:0] pad_beats;

  assign length = 32'({beats, 4'b0000});
  assign fits   = configured && (free >= need);

  // Producer writes come first when their ring has nothing more to add
  always_comb begin
    pick_prod = 1'b0;
    pick_ring = last_ring;
    for (int step = 0; step < 2; step++) begin
      if (dirty[last_ring ^ step[0]] &&
          (!waiting[last_ring ^ step[0]] || since[last_ring ^ step[0]] >= 4'(COALESCE)) &&
          !pick_prod) begin
        pick_prod = 1'b1;
        pick_ring = last_ring ^ step[0];
      end
    end
    pick_record = 1'b0;
    if (!pick_prod) begin
      if (waiting[!last_ring]) begin
        pick_record = 1'b1;
        pick_ring   = !last_ring;
      end else if (waiting[last_ring]) begin
        pick_record = 1'b1;
        pick_ring   = last_ring;
      end
    end
  end

  // Pad: a hit pad is one header; an event pad is one zero record
  always_comb begin
    pad_beats = (ring == RING_HIT) ? RECORD_BEATS_W'(2) : RECORD_BEATS_W'(EVENT_BEATS);
    if (32'(pad_beats) > (room >> 4)) begin
      pad_beats = RECORD_BEATS_W'(room >> 4);
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      state     <= S_IDLE;
      last_ring <= 1'b0;
      pad       <= 1'b0;
      prod      <= '0;
      dirty     <= '0;
      since     <= '0;
      blocked   <= '0;
    end else begin
      case (state)
        S_IDLE: begin
          if (pick_prod) begin
            ring  <= pick_ring;
            state <= S_PROD;
          end else if (pick_record) begin
            ring      <= pick_ring;
            last_ring <= pick_ring;
            beats     <= (pick_ring == RING_HIT) ? hit_beats : RECORD_BEATS_W'(EVENT_BEATS);
            state     <= S_MEASURE;
          end
        end
        S_MEASURE: state <= S_ROOM;
        S_ROOM:    state <= S_FIT;
        S_FIT: begin
          if (fits) begin
            blocked[ring] <= 1'b0;
            pad           <= need_pad;
            write_beats   <= need_pad ? pad_beats : beats;
            state         <= S_WRITE;
          end else begin
            blocked[ring] <= 1'b1;
            state         <= dirty[ring] ? S_PROD : S_IDLE;
          end
        end
        S_WRITE: begin
          if (write_done) begin
            if (pad) begin
              prod[ring] <= '0;
              state      <= S_MEASURE;
            end else begin
              prod[ring]  <= (prod[ring] + length) & mask[ring];
              dirty[ring] <= 1'b1;
              since[ring] <= since[ring] + 1'b1;
              state       <= S_IDLE;
            end
          end
        end
        default: begin
          if (prod_done) begin
            dirty[ring] <= 1'b0;
            since[ring] <= '0;
            state       <= S_IDLE;
          end
        end
      endcase
    end
  end

  // Room in three stages: used and end room, then free and need, then
  // compare. The first address of the record is formed beside them.
  logic [HOST_ADDR_W-1:0] start_address;

  always_ff @(posedge clk) begin
    start_address <= {ring_base[ring][HOST_ADDR_W-1:4], 4'b0000} + HOST_ADDR_W'(prod[ring]);
    configured    <= ring_size_log2[ring] >= 5'(MIN_SIZE_LOG2);
    used          <= (prod[ring] - ring_cons[ring]) & mask[ring];
    room          <= size[ring] - prod[ring];
    free          <= size[ring] - used;
    need_pad      <= length > room;
    need          <= (length > room) ? room + length : {length[30:0], 1'b0};
  end

  // ---------------------------------------------------------------------------
  // Address bursts
  // ---------------------------------------------------------------------------

  logic [   HOST_ADDR_W-1:0] aw_address;
  logic [RECORD_BEATS_W-1:0] aw_left;
  logic [RECORD_BEATS_W-1:0] aw_burst;
  logic [               8:0] aw_page_left;
  logic                      aw_fire;
  logic                      aw_start;
  logic                      length_ready;
  logic                      length_valid;
  logic [RECORD_BEATS_W-1:0] length_head;
  logic                      prod_aw_sent;
  logic                      prod_w_sent;

  // A burst step adds into the low 12 bits, with the page number incremented
  // beside it, so no long carry follows the burst choice
  logic [              12:0] step_low;
  logic [  HOST_ADDR_W-13:0] next_page;
  logic [   HOST_ADDR_W-1:0] aw_step;

  assign step_low = {1'b0, aw_address[11:0]} + 13'({aw_burst, 4'b0000});
  assign next_page = aw_address[HOST_ADDR_W-1:12] + 1'b1;
  assign aw_step = step_low[12] ? {next_page, step_low[11:0]} :
      {aw_address[HOST_ADDR_W-1:12], step_low[11:0]};

  assign aw_start = (state == S_FIT) && fits;
  assign aw_page_left = 9'(PAGE_BEATS) - 9'(aw_address[11:4]);

  always_comb begin
    aw_burst = aw_left;
    if (aw_burst > RECORD_BEATS_W'(BURST_MAX)) begin
      aw_burst = RECORD_BEATS_W'(BURST_MAX);
    end
    if (9'(aw_burst) > aw_page_left) begin
      aw_burst = RECORD_BEATS_W'(aw_page_left);
    end
  end

  logic pending_room;

  always_comb begin
    awvalid = 1'b0;
    awaddr  = aw_address;
    awlen   = 8'(aw_burst - 1'b1);
    if (state == S_WRITE) begin
      awvalid = (aw_left != '0) && length_ready && pending_room;
    end else if (state == S_PROD) begin
      awvalid = !prod_aw_sent && pending_room;
      awaddr  = {ring_prod_address[ring][HOST_ADDR_W-1:2], 2'b00};
      awlen   = 8'd0;
    end
  end

  assign aw_fire = awvalid && awready;

  always_ff @(posedge clk) begin
    if (aw_start) begin
      aw_address <= start_address;
      aw_left    <= need_pad ? pad_beats : beats;
    end else if (aw_fire && state == S_WRITE) begin
      aw_address <= aw_step;
      aw_left    <= aw_left - aw_burst;
    end
  end

  // Burst lengths in issue order, for the data side
  /* verilator lint_off PINCONNECTEMPTY */
  // A burst length is pushed only when the queue has room
  hd_fifo #(
      .WIDTH(RECORD_BEATS_W),
      .DEPTH(2)
  ) u_lengths (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (aw_fire && state == S_WRITE),
      .in_ready (length_ready),
      .in_data  (aw_burst),
      .out_valid(length_valid),
      .out_ready(wvalid && wready && wlast && state == S_WRITE),
      .out_data (length_head),
      .count    ()
  );
  /* verilator lint_on PINCONNECTEMPTY */

  // ---------------------------------------------------------------------------
  // Data beats
  // ---------------------------------------------------------------------------

  logic [RECORD_BEATS_W-1:0] w_index;
  logic [RECORD_BEATS_W-1:0] w_in_burst;
  logic                      w_fire;
  logic                      source_beat;
  logic [   HOST_DATA_W-1:0] record_beat;
  logic [       EVENT_W-1:0] event_bytes;
  logic [   HOST_DATA_W-1:0] prod_beat;
  logic [ HOST_DATA_W/8-1:0] prod_strobe;
  logic [               3:0] prod_lane;

  // Record byte 0 is the header's least significant byte
  assign event_bytes = {event_rec.body, event_rec.hdr};

  always_comb begin
    record_beat = '0;
    source_beat = 1'b1;
    if (pad) begin
      if (ring == RING_HIT && w_index == '0) begin
        record_beat[15:0] = PAD_MARKER;
      end
    end else if (ring == RING_HIT) begin
      record_beat = hit_data;
      source_beat = hit_valid;
    end else begin
      record_beat = event_bytes[HOST_DATA_W*w_index[2:0]+:HOST_DATA_W];
    end
  end

  assign prod_lane   = {ring_prod_address[ring][3:2], 2'b00};
  assign prod_beat   = HOST_DATA_W'(prod[ring]) << {prod_lane, 3'b000};
  assign prod_strobe = (HOST_DATA_W / 8)'(4'hF) << prod_lane;

  always_comb begin
    wvalid = 1'b0;
    wdata  = record_beat;
    wstrb  = '1;
    wlast  = 1'b0;
    if (state == S_WRITE) begin
      wvalid = length_valid && source_beat;
      wlast  = w_in_burst == length_head - 1'b1;
    end else if (state == S_PROD) begin
      wvalid = !prod_w_sent;
      wdata  = prod_beat;
      wstrb  = prod_strobe;
      wlast  = 1'b1;
    end
  end

  assign w_fire = wvalid && wready;
  assign hit_ready = (state == S_WRITE) && !pad && (ring == RING_HIT) && length_valid && wready;
  assign event_write = (state == S_WRITE) && !pad && (ring == RING_EVENT);
  assign event_ready = event_taken;
  assign write_done = (state == S_WRITE) && w_fire && (w_index == write_beats - 1'b1);

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      event_taken <= 1'b0;
    end else begin
      event_taken <= event_write && write_done;
    end
  end

  always_ff @(posedge clk) begin
    if (aw_start) begin
      w_index    <= '0;
      w_in_burst <= '0;
    end else if (w_fire && state == S_WRITE) begin
      w_index    <= w_index + 1'b1;
      w_in_burst <= wlast ? '0 : w_in_burst + 1'b1;
    end
  end

  // Producer offset: one beat, four byte lanes
  always_ff @(posedge clk) begin
    if (state != S_PROD) begin
      prod_aw_sent <= 1'b0;
      prod_w_sent  <= 1'b0;
    end else begin
      if (aw_fire) begin
        prod_aw_sent <= 1'b1;
      end
      if (w_fire) begin
        prod_w_sent <= 1'b1;
      end
    end
  end

  assign prod_done = (state == S_PROD) && (prod_aw_sent || aw_fire) && (prod_w_sent || w_fire);

  // ---------------------------------------------------------------------------
  // Responses and status
  // ---------------------------------------------------------------------------

  typedef struct packed {
    logic       producer;
    logic       ring;
    logic [3:0] count;
  } pending_t;

  pending_t pending_in;
  pending_t pending_head;
  logic     pending_valid;
  logic     answered;

  assign bready = 1'b1;

  // The entry of the next write is set where the state machine picks its
  // ring, so the ring select does not also drive the queue's entries. The
  // count of a ring stays unchanged until its producer write is done.
  always_ff @(posedge clk) begin
    if (state == S_IDLE) begin
      pending_in <= '{producer: pick_prod, ring: pick_ring, count: since[pick_ring]};
    end else if (state == S_FIT && !fits) begin
      pending_in.producer <= 1'b1;
    end
  end

  // Writes in issue order; responses come back in that order on one ID
  /* verilator lint_off PINCONNECTEMPTY */
  hd_fifo #(
      .WIDTH($bits(pending_t)),
      .DEPTH(OUTSTANDING)
  ) u_pending (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (aw_fire),
      .in_ready (pending_room),
      .in_data  (pending_in),
      .out_valid(pending_valid),
      .out_ready(bvalid),
      .out_data (pending_head),
      .count    ()
  );
  /* verilator lint_on PINCONNECTEMPTY */

  assign answered = bvalid && pending_valid && pending_head.producer;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      host_error <= 1'b0;
      records    <= '0;
    end else begin
      host_error <= bvalid && (bresp inside {2'b10, 2'b11});
      for (int index = 0; index < 2; index++) begin
        records[index] <= (answered && pending_head.ring == index[0]) ? pending_head.count : '0;
      end
    end
  end

  assign stall = blocked & {waiting[RING_EVENT], hit_valid};

endmodule
