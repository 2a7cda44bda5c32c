// =============================================================================
// hd_engine_tb.sv: engine testbench with its neighbours and reference model
// =============================================================================

// The testbench plays the context manager (tasks), the flow table (context
// deliveries), the frame store (descriptors and frames), the binder
// (completions, snapshots, write-back results) and the segment store
// (answers scripted by each test). Expected values come from a
// TCP model written from the specification, an automaton built here from the
// pattern list, and a plain byte-stream scanner.
module hd_engine_tb
  import hd_pkg::*;
#(
    parameter string TEST = "inorder"
);

  localparam int ENGINE = 3;
  localparam int WATCHDOG_CYCLES = 400000;
  localparam int HEADER_BYTES = 54;

  logic clk = 1'b0;
  logic rst_n = 1'b0;
  logic [TIME_W-1:0] time_ns;
  hd_cfg_t cfg;
  longint cycle = 0;
  int errors = 0;

  // Rate mode: every ready is high, descriptor and frame reads answer after
  // RATE_READ cycles, and the retained store after rate_append cycles for an
  // append and rate_other for any other request
  localparam int RATE_READ = 4;
  bit rate_mode = 1'b0;
  int rate_append = 0;
  int rate_other = 0;

  always #1 clk = !clk;

  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (cycle > WATCHDOG_CYCLES) begin
      $display("RESULT: FAIL engine_%s watchdog after %0d cycles", TEST, cycle);
      $finish;
    end
  end

  // ---------------------------------------------------------------------------
  // Device under test
  // ---------------------------------------------------------------------------

  hd_task_if task_bus ();
  hd_ctx_dlv_if dlv_bus ();
  hd_wb_done_if done_bus ();
  hd_snap_if snap_bus ();
  hd_desc_rd_if desc_bus ();
  hd_frame_rd_if frame_bus ();
  hd_cpl_if cpl_bus ();
  hd_hit_if hit_bus ();
  hd_event_if event_bus ();
  hd_load_if load_bus ();
  hd_seg_hold_if hold_bus ();
  hd_seg_flow_if flow_bus ();
  hd_seg_dlv_if seg_dlv_bus ();

  logic                  idle;
  logic [    LOAD_W-1:0] load_number;
  logic                  stat_out_of_window;
  logic                  stat_retransmit;
  logic                  stat_untracked;
  logic                  stat_held_drop;
  logic [           1:0] stat_hits;
  logic                  stat_ack_ahead;
  logic                  stat_stripped;
  logic                  stat_slide;
  logic                  stat_window_drop;
  logic                  stat_full_drop;
  logic                  stat_parked_drop;
  logic                  stat_early_drop;
  logic                  stat_syn_data;
  logic                  stat_synack_drop;
  logic [RET_TICK_W-1:0] ret_tick;

  hd_ret_req_if ret_bus ();

  hd_engine dut (
      .clk               (clk),
      .rst_n             (rst_n),
      .engine_index      (ENGINE_W'(ENGINE)),
      .cfg               (cfg),
      .time_ns           (time_ns),
      .load_number       (load_number),
      .ret_tick          (ret_tick),
      .task_in           (task_bus),
      .dlv_in            (dlv_bus),
      .wb_done_in        (done_bus),
      .snap              (snap_bus),
      .desc_rd           (desc_bus),
      .frame_rd          (frame_bus),
      .cpl_out           (cpl_bus),
      .hit_out           (hit_bus),
      .event_out         (event_bus),
      .load_in           (load_bus),
      .seg_hold          (hold_bus),
      .seg_flow          (flow_bus),
      .seg_dlv           (seg_dlv_bus),
      .ret_req           (ret_bus),
      .idle              (idle),
      .stat_out_of_window(stat_out_of_window),
      .stat_retransmit   (stat_retransmit),
      .stat_untracked    (stat_untracked),
      .stat_held_drop    (stat_held_drop),
      .stat_hits         (stat_hits),
      .stat_ack_ahead    (stat_ack_ahead),
      .stat_stripped     (stat_stripped),
      .stat_slide        (stat_slide),
      .stat_window_drop  (stat_window_drop),
      .stat_full_drop    (stat_full_drop),
      .stat_parked_drop  (stat_parked_drop),
      .stat_early_drop   (stat_early_drop),
      .stat_syn_data     (stat_syn_data),
      .stat_synack_drop  (stat_synack_drop)
  );

  // ---------------------------------------------------------------------------
  // Automaton built from the pattern list
  // ---------------------------------------------------------------------------

  string       patterns[  $];
  hd_verdict_e actions [  $];
  int          class_of[256];
  int          classes;
  int          delta   [  $] [CLASSES];
  int          fail    [  $];
  int          outputs [  $] [      $];

  function automatic void add_pattern(string text, hd_verdict_e action);
    patterns.push_back(text);
    actions.push_back(action);
  endfunction

  function automatic int new_state();
    int row[CLASSES];
    int none[$];
    foreach (row[c]) row[c] = -1;
    delta.push_back(row);
    fail.push_back(0);
    outputs.push_back(none);
    return delta.size() - 1;
  endfunction

  // Aho-Corasick: trie, failure links in breadth order, full transitions
  function automatic void build_automaton();
    int queue[$];
    foreach (class_of[b]) class_of[b] = 0;
    classes = 1;
    foreach (patterns[p]) begin
      for (int i = 0; i < patterns[p].len(); i++) begin
        if (class_of[patterns[p][i]] == 0) begin
          class_of[patterns[p][i]] = classes;
          classes++;
        end
      end
    end
    if (classes > CLASSES) $fatal(1, "too many pattern bytes");
    void'(new_state());
    foreach (patterns[p]) begin
      int s = 0;
      for (int i = 0; i < patterns[p].len(); i++) begin
        int c = class_of[patterns[p][i]];
        if (delta[s][c] < 0) begin
          int t = new_state();
          delta[s][c] = t;
        end
        s = delta[s][c];
      end
      outputs[s].push_back(p);
    end
    for (int c = 0; c < CLASSES; c++) begin
      if (delta[0][c] < 0) begin
        delta[0][c] = 0;
      end else begin
        fail[delta[0][c]] = 0;
        queue.push_back(delta[0][c]);
      end
    end
    while (queue.size() != 0) begin
      int s = queue.pop_front();
      for (int c = 0; c < CLASSES; c++) begin
        int t = delta[s][c];
        if (t < 0) begin
          delta[s][c] = delta[fail[s]][c];
        end else begin
          fail[t] = delta[fail[s]][c];
          foreach (outputs[fail[t]][k]) outputs[t].push_back(outputs[fail[t]][k]);
          queue.push_back(t);
        end
      end
    end
  endfunction

  task automatic load_word(hd_load_target_e target, int address, logic [31:0] data);
    @(negedge clk);
    load_bus.valid = 1'b1;
    load_bus.load  = '{target: target, address: 17'(address), data: data};
    @(posedge clk);
    load_bus.valid <= 1'b0;
  endtask

  // Image: class map, transitions with the output flag in bit 12, output
  // descriptors (start, count << 16), list entries and action classes
  task automatic load_automaton();
    int list_index = 0;
    for (int b = 0; b < 256; b++) load_word(LOAD_CLASS_MAP, b, 32'(class_of[b]));
    foreach (delta[s]) begin
      for (int c = 0; c < CLASSES; c++) begin
        int t = delta[s][c];
        load_word(LOAD_TRANSITION, s * CLASSES + c, {19'd0, outputs[t].size() != 0, 12'(t)});
      end
    end
    foreach (outputs[s]) begin
      if (outputs[s].size() != 0) begin
        load_word(LOAD_OUTPUT_LIST, s, {6'd0, 10'(outputs[s].size()), 4'd0, 12'(list_index)});
        foreach (outputs[s][k]) begin
          load_word(LOAD_OUTPUT_LIST, (1 << 16) | list_index, 32'(outputs[s][k]));
          list_index++;
        end
      end
    end
    foreach (actions[p]) load_word(LOAD_ACTION, p, 32'(actions[p]));
  endtask

  // ---------------------------------------------------------------------------
  // Frame store
  // ---------------------------------------------------------------------------

  logic     [DATA_W-1:0] page_beats[PAGES] [BEATS_PER_PAGE];
  int                    page_next [PAGES];
  hd_desc_t              descs     [PAGES];
  int                    free_pages[    $];
  int                    pages_of  [int]   [             $];

  function automatic void init_store();
    for (int p = 0; p < PAGES; p++) free_pages.push_back(p);
    free_pages.shuffle();
  endfunction

  // Frame bytes: random header, then the payload; pages chained at random
  function automatic int store_frame(hd_desc_t desc, byte payload[$]);
    int length = desc.frame_len;
    int pages = (length + PAGE_BYTES - 1) / PAGE_BYTES;
    int chain[$];
    for (int k = 0; k < pages; k++) chain.push_back(free_pages.pop_front());
    for (int k = 0; k < pages; k++)
    page_next[chain[k]] = (k + 1 < pages) ? chain[k+1] : $urandom_range(0, PAGES - 1);
    for (int i = 0; i < pages * PAGE_BYTES; i++) begin
      byte value = byte'($urandom);
      int  page = chain[i/PAGE_BYTES];
      int  beat = (i % PAGE_BYTES) / BEAT_BYTES;
      int  lane = i % BEAT_BYTES;
      if (i >= desc.payload_offset && i < desc.payload_offset + payload.size()) begin
        value = payload[i-desc.payload_offset];
      end
      page_beats[page][beat][8*lane+:8] = value;
    end
    descs[chain[0]] = desc;
    pages_of[chain[0]] = chain;
    return chain[0];
  endfunction

  function automatic void free_frame(int handle);
    foreach (pages_of[handle][k]) free_pages.push_back(pages_of[handle][k]);
    pages_of.delete(handle);
  endfunction

  // Descriptor and frame ports: random ready, in-order responses after a
  // random latency
  typedef struct {
    longint   due;
    hd_desc_t desc;
    int       handle;
  } desc_rsp_t;
  typedef struct {
    longint            due;
    logic [DATA_W-1:0] data;
    int                next;
  } frame_rsp_t;

  desc_rsp_t  desc_queue [$];
  frame_rsp_t frame_queue[$];

  always @(posedge clk) begin
    desc_bus.req_ready  <= rst_n && (rate_mode || $urandom_range(0, 3) != 0);
    frame_bus.req_ready <= rst_n && (rate_mode || $urandom_range(0, 3) != 0);
    desc_bus.rsp_valid  <= 1'b0;
    frame_bus.rsp_valid <= 1'b0;
    if (rst_n && desc_bus.req_valid && desc_bus.req_ready) begin
      desc_queue.push_back('{due: cycle + (rate_mode ? RATE_READ : $urandom_range(1, 6)),
                           desc: descs[desc_bus.req_handle], handle: desc_bus.req_handle});
    end
    if (rst_n && frame_bus.req_valid && frame_bus.req_ready) begin
      frame_queue.push_back('{due: cycle + (rate_mode ? RATE_READ : $urandom_range(1, 8)),
                            data: page_beats[frame_bus.req_page][frame_bus.req_beat],
                            next: page_next[frame_bus.req_page]});
    end
    if (desc_queue.size() != 0 && desc_queue[0].due <= cycle) begin
      automatic desc_rsp_t r = desc_queue.pop_front();
      desc_bus.rsp_valid  <= 1'b1;
      desc_bus.rsp_desc   <= r.desc;
      desc_bus.rsp_handle <= HANDLE_W'(r.handle);
    end
    if (frame_queue.size() != 0 && frame_queue[0].due <= cycle) begin
      automatic frame_rsp_t r = frame_queue.pop_front();
      frame_bus.rsp_valid     <= 1'b1;
      frame_bus.rsp_data      <= r.data;
      frame_bus.rsp_next_page <= PAGE_W'(r.next);
    end
  end

  // ---------------------------------------------------------------------------
  // Reference model
  // ---------------------------------------------------------------------------

  typedef struct {
    int     dir;
    longint offset;
    int     pattern;
  } hit_t;

  typedef struct {
    int          flow_cell;
    hd_verdict_e verdict;
    bit          active;
    bit          has_frame;
    bit          strip;
  } expect_cpl_t;

  // Model state of each cell's flow
  hd_record_t   model_rec               [CELLS];
  bit           model_slot_valid        [CELLS];
  byte          window                  [CELLS] [2] [$];
  longint       stream_off              [CELLS] [2];
  hit_t         expect_hits             [CELLS] [$];
  expect_cpl_t  expect_cpl              [int];
  int           expect_order            [CELLS] [$];
  int           expect_oow = 0;
  int           expect_retx = 0;
  int           expect_held = 0;
  int           expect_untracked = 0;
  int           expect_events = 0;
  int           expect_reuse_ends = 0;
  int           expect_ack_ahead = 0;
  hd_ret_done_t expect_ret_done         [int];
  int           expect_stripped = 0;
  int           expect_slides = 0;
  int           expect_window_drops = 0;
  int           expect_full_drops = 0;
  int           expect_parked_drops = 0;
  int           expect_early_drops = 0;
  int           expect_syn_data = 0;
  int           expect_synack_drops = 0;
  hd_alert_e    expect_alerts           [    $];
  int           max_pattern = 0;

  function automatic longint offset_of(hd_dir_state_t d);
    return {d.wrap, d.next_seq - d.isn - 32'd1};
  endfunction

  function automatic void model_start(int flow_cell, hd_record_t rec);
    model_rec[flow_cell] = rec;
    for (int d = 0; d < 2; d++) begin
      window[flow_cell][d].delete();
      stream_off[flow_cell][d] = offset_of(d ? rec.state_line.dir1 : rec.state_line.dir0);
    end
  endfunction

  // Plain scanner: every pattern that ends at each new byte is a hit
  function automatic hd_verdict_e model_scan(int flow_cell, int dir, byte bytes[$]);
    hd_verdict_e verdict = VERDICT_FORWARD;
    foreach (bytes[i]) begin
      window[flow_cell][dir].push_back(bytes[i]);
      if (window[flow_cell][dir].size() > max_pattern) void'(window[flow_cell][dir].pop_front());
      foreach (patterns[p]) begin
        int n = patterns[p].len();
        int w = window[flow_cell][dir].size();
        bit match = w >= n;
        for (int k = 0; k < n && match; k++) begin
          if (window[flow_cell][dir][w-n+k] != byte'(patterns[p][k])) match = 0;
        end
        if (match) begin
          expect_hits[flow_cell].push_back('{dir: dir, offset: stream_off[flow_cell][dir],
                                           pattern: p});
          if (actions[p] > verdict) verdict = actions[p];
        end
      end
      stream_off[flow_cell][dir]++;
    end
    return verdict;
  endfunction

  function automatic int sdiff(logic [31:0] a, logic [31:0] b);
    return int'(a - b);
  endfunction

  // A task on a context saved under another load starts both directions at
  // the root, and the context takes the current load number
  function automatic void model_task_start(int flow_cell);
    if (model_rec[flow_cell].state_line.load_number != load_number) begin
      window[flow_cell][0].delete();
      window[flow_cell][1].delete();
    end
    model_rec[flow_cell].state_line.load_number = load_number;
  endfunction

  // A test scripts the store's answers per cell, in request order. Both the
  // model and the responder take them from the same script.
  class dlv_item;
    hd_dlv_kind_e        kind;
    bit                  dir;
    logic         [31:0] seq;
    int                  length;
    byte                 payload [$];
    bit                  fin;
    bit                  drop;
    bit                  holding;
    int                  skip;
  endclass

  class flow_item;
    hd_seg_rsp_e status;
    bit          holding;
    dlv_item     deliveries[$];
  endclass

  class hold_item;
    hd_hold_status_e status;
    int              holder;
  endclass

  typedef struct {
    bit          holder_valid;
    int          holder;
    logic [31:0] scan_point;
    logic [31:0] seq;
    int          length;
    bit          fin;
    int          dir;
  } hold_req_t;

  typedef struct {
    hd_seg_op_e  op;
    bit          holder_valid;
    int          holder;
    int          tag;
    int          dir;
    logic [31:0] seq;
    logic [31:0] end_seq;
  } flow_req_t;

  hold_item    model_hold_plan [CELLS][$];
  hold_item    store_hold_plan [CELLS][$];
  flow_item    model_flow_plan [CELLS][$];
  flow_item    store_flow_plan [CELLS][$];
  hold_req_t   expect_hold_req [CELLS][$];
  flow_req_t   expect_flow_req [CELLS][$];
  hd_verdict_e expect_readback [CELLS][$];
  bit          model_held;
  bit          model_delivered;
  flow_item    model_run;

  // ---------------------------------------------------------------------------
  // Retained copy
  // ---------------------------------------------------------------------------

  // The model keeps the retained bytes of each direction by sequence number
  // and decides each answer of the store by the rules of the store. A test
  // can force the next comparison or append of a cell to an outcome. The
  // responder replays the answers in request order per cell and checks every
  // request and the frame bytes it names.
  typedef struct {
    hd_ret_op_e   op;
    logic [31:0]  seq;
    int           length;
    hd_ret_span_t span;
    hd_ret_rsp_t  rsp;
    byte          bytes[$];
  } ret_item_t;

  byte             retained        [CELLS][2] [int unsigned];
  hd_ret_outcome_e ret_force       [CELLS][$];
  ret_item_t       ret_plan        [CELLS][$];
  bit              model_readback;
  bit              model_strip;
  bit              model_syn_strip;

  function automatic hd_ret_span_t span_of(hd_dir_state_t d);
    hd_ret_span_t span;
    span.retainer = d.retainer;
    span.scan_page = d.scan_page;
    span.scan_point = d.next_seq - 32'(d.flags.fin_seen);
    span.ack_distance = (d.flags.fin_seen && d.ack_distance != 0) ? d.ack_distance - 1 :
        d.ack_distance;
    span.fin = d.flags.fin_seen;
    return span;
  endfunction

  function automatic logic [RET_PAGE_W-1:0] page_value(logic [31:0] seq);
    return {1'b1, seq[30:12]};
  endfunction

  function automatic void ret_push(
      int flow_cell, hd_ret_op_e op, logic [31:0] seq, int length, hd_ret_span_t span,
      hd_ret_outcome_e outcome, logic [RET_PAGE_W-1:0] retainer, logic [RET_PAGE_W-1:0] scan_page,
      logic [RET_DIST_W-1:0] distance, byte bytes[$]);
    ret_item_t item;
    item.op = op;
    item.seq = seq;
    item.length = length;
    item.span = span;
    item.rsp = '{
        cell_index: CELL_W'(flow_cell),
        outcome: outcome,
        retainer: retainer,
        scan_page: scan_page,
        ack_distance: distance
    };
    item.bytes = bytes;
    ret_plan[flow_cell].push_back(item);
  endfunction

  function automatic hd_ret_outcome_e take_force(int flow_cell, hd_ret_outcome_e fallback);
    if (ret_force[flow_cell].size() != 0) return ret_force[flow_cell].pop_front();
    return fallback;
  endfunction

  // Bytes below the scan point of a segment that starts at or above the
  // acknowledgement point
  function automatic hd_ret_outcome_e model_compare(int flow_cell, int dir, hd_dir_state_t s,
                                                    logic [31:0] seq, int length, byte payload[$]);
    hd_ret_outcome_e outcome = RET_EQUAL;
    byte part[$];
    for (int i = 0; i < length; i++) begin
      part.push_back(payload[i]);
      if (!retained[flow_cell][dir].exists(seq + i)) outcome = RET_ERROR;
      else if (outcome == RET_EQUAL && retained[flow_cell][dir][seq+i] != payload[i]) begin
        outcome = RET_DIFFER;
      end
    end
    outcome = take_force(flow_cell, outcome);
    ret_push(flow_cell, RET_COMPARE, seq, length, span_of(s), outcome, s.retainer, s.scan_page,
             s.ack_distance, part);
    return outcome;
  endfunction

  function automatic void forget_below(int flow_cell, int dir, logic [31:0] point);
    int unsigned keys[$];
    foreach (retained[flow_cell][dir][k]) if (sdiff(k, point) < 0) keys.push_back(k);
    foreach (keys[i]) retained[flow_cell][dir].delete(keys[i]);
  endfunction

  // Acknowledgement that moves a direction's point; the span is the old one
  function automatic void model_ret_ack(int flow_cell, int dir, hd_dir_state_t old,
                                        ref hd_dir_state_t d, input logic [31:0] point);
    hd_ret_span_t span = span_of(old);
    bit empties = (point == span.scan_point) && span.ack_distance != 0;
    byte none[$];
    ret_push(flow_cell, RET_ACK, point, 0, span, RET_DONE, empties ? '0 : old.retainer,
             empties ? '0 : old.scan_page, RET_DIST_W'(span.scan_point - point), none);
    d.retainer  = empties ? '0 : old.retainer;
    d.scan_page = empties ? '0 : old.scan_page;
    forget_below(flow_cell, dir, point);
  endfunction

  // Append of the bytes from the scan point of s (the state before the
  // segment) on. A read-back frame first slides the acknowledgement point and
  // is delivered unretained when it still can't be kept. Returns 0 when the
  // segment is dropped.
  function automatic bit model_append(int flow_cell, int dir, hd_dir_state_t s,
                                      ref hd_dir_state_t d, input byte bytes[$], bit readback,
                                      bit fin_now);
    logic [31:0] scan = s.next_seq;
    logic [31:0] last = s.next_seq + bytes.size() - 1;
    int window_pages = cfg.retain_window == 0 ? 1 : int'(cfg.retain_window);
    hd_dir_state_t span_state = s;
    bit slid = 0;
    byte none[$];
    forever begin
      logic [31:0] ack = scan - span_state.ack_distance;
      int touched = int'(20'((last >> 12) - (ack >> 12))) + 1;
      hd_ret_outcome_e outcome = touched > window_pages ? RET_WINDOW : RET_DONE;
      if (!slid) outcome = take_force(flow_cell, outcome);
      if (outcome == RET_DONE) begin
        logic [RET_PAGE_W-1:0] keep = span_state.retainer != 0 ? span_state.retainer :
            RET_PAGE_W'(1 + 2 * flow_cell + dir);
        ret_push(flow_cell, RET_APPEND, scan, bytes.size(), span_of(span_state), RET_DONE, keep,
                 page_value(last), span_state.ack_distance + RET_DIST_W'(bytes.size()), bytes);
        foreach (bytes[i]) retained[flow_cell][dir][scan+i] = bytes[i];
        if (span_state.ack_distance == 0) d.ack_tick = ret_tick;
        d.retainer = keep;
        d.scan_page = page_value(last);
        d.ack_distance = span_state.ack_distance + RET_DIST_W'(bytes.size()) + RET_DIST_W'(fin_now);
        return 1;
      end
      ret_push(flow_cell, RET_APPEND, scan, bytes.size(), span_of(span_state), outcome,
               span_state.retainer, span_state.scan_page, span_state.ack_distance, bytes);
      if (!readback) begin
        if (outcome == RET_WINDOW) expect_window_drops++;
        else expect_full_drops++;
        return 0;
      end
      if (outcome == RET_WINDOW && !slid) begin
        logic [31:0] target = ack + {20'(touched - window_pages), 12'h000};
        hd_dir_state_t moved = span_state;
        bit empties;
        if (sdiff(target, scan) > 0) target = scan;
        empties = target == scan;
        ret_push(flow_cell, RET_ACK, target, 0, span_of(span_state), RET_DONE,
                 empties ? '0 : span_state.retainer, empties ? '0 : span_state.scan_page,
                 RET_DIST_W'(scan - target), none);
        moved.retainer = empties ? '0 : span_state.retainer;
        moved.scan_page = empties ? '0 : span_state.scan_page;
        moved.ack_distance = RET_DIST_W'(scan - target);
        moved.ack_tick = ret_tick;
        d.ack_tick = ret_tick;
        forget_below(flow_cell, dir, target);
        span_state = moved;
        slid = 1;
        expect_slides++;
        continue;
      end
      // Delivered without its copy: the span empties at the new scan point
      if (span_state.retainer != 0) begin
        ret_push(flow_cell, RET_ACK, scan, 0, span_of(span_state), RET_DONE, '0, '0, '0, none);
      end
      retained[flow_cell][dir].delete();
      d.retainer = '0;
      d.scan_page = '0;
      d.ack_distance = '0;
      return 1;
    end
  endfunction

  // Takes back an append whose segment the segment store then dropped. The
  // store answers the old span, or an empty one for each give-back that
  // undo_lose asks to lose the old scan page's entry.
  int undo_lose = 0;

  function automatic void model_undo(int flow_cell, int dir, hd_dir_state_t old,
                                     hd_dir_state_t after, int length, bit fin_now);
    logic [31:0] stop = old.next_seq + length;
    hd_ret_span_t span = span_of(after);
    byte none[$];
    for (int i = 0; i < length; i++) retained[flow_cell][dir].delete(old.next_seq + i);
    if (old.retainer != 0 && after.scan_page == old.scan_page) return;
    span.scan_point = stop;
    span.ack_distance = after.ack_distance - RET_DIST_W'(fin_now);
    span.fin = 1'b0;
    if (old.retainer != 0 && undo_lose == 0) begin
      ret_push(flow_cell, RET_UNDO, old.next_seq, length, span, RET_DONE, old.retainer,
               old.scan_page, span_of(old).ack_distance, none);
      return;
    end
    if (old.retainer != 0) undo_lose--;
    ret_push(flow_cell, RET_UNDO, old.next_seq, length, span, RET_DONE, '0, '0, '0, none);
    retained[flow_cell][dir].delete();
    if (dir) begin
      model_rec[flow_cell].state_line.dir1.retainer     = '0;
      model_rec[flow_cell].state_line.dir1.scan_page    = '0;
      model_rec[flow_cell].state_line.dir1.ack_distance = '0;
    end else begin
      model_rec[flow_cell].state_line.dir0.retainer     = '0;
      model_rec[flow_cell].state_line.dir0.scan_page    = '0;
      model_rec[flow_cell].state_line.dir0.ack_distance = '0;
    end
  endfunction

  // A flow that ends gives back each retained span
  function automatic void model_ret_release(int flow_cell);
    hd_state_line_t line = model_rec[flow_cell].state_line;
    byte none[$];
    if (!(line.state inside {FLOW_CLOSED, FLOW_UNTRACKED} || line.flags.untracked)) return;
    for (int d = 0; d < 2; d++) begin
      hd_dir_state_t dir_state = d ? line.dir1 : line.dir0;
      if (dir_state.retainer == 0) continue;
      ret_push(flow_cell, RET_RELEASE, span_of(dir_state).scan_point, 0, span_of(dir_state),
               RET_DONE, '0, '0, '0, none);
      dir_state.retainer = '0;
      dir_state.scan_page = '0;
      dir_state.ack_distance = '0;
      retained[flow_cell][d].delete();
      if (d) line.dir1 = dir_state;
      else line.dir0 = dir_state;
    end
    model_rec[flow_cell].state_line = line;
  endfunction

  // A SYN payload is never scanned: it raises an alert, and the frame is
  // dropped or leaves without it. Returns 1 when the frame is dropped.
  function automatic bit model_syn_payload(ref hd_verdict_e floor);
    expect_syn_data++;
    expect_events++;
    expect_alerts.push_back(ALERT_SYN_DATA);
    if (cfg.syn_data_verdict == VERDICT_DROP) return 1;
    floor = cfg.syn_data_verdict;
    model_strip = 1;
    model_syn_strip = 1;
    return 0;
  endfunction

  // One segment against the specification's sequencing rules
  function automatic hd_verdict_e model_segment(int flow_cell, hd_desc_t desc, byte payload[$]);
    hd_state_line_t line;
    hd_dir_state_t s;
    hd_dir_state_t r;
    logic [7:0] f = desc.tcp.flags;
    int len = payload.size();
    logic [31:0] dseq = desc.tcp.seq + (f[TCP_SYN] ? 1 : 0);
    hd_verdict_e floor = VERDICT_FORWARD;
    hd_verdict_e scanned = VERDICT_FORWARD;
    byte scan_bytes[$];
    bit drop = 0;
    int dir = desc.dir;
    hd_dir_state_t s_old;
    // Key-line flag 2 marks direction 1 as the handshake's initiator
    int initiator = model_rec[flow_cell].key_line.flags[2];

    model_task_start(flow_cell);
    if (model_slot_valid[flow_cell]) begin
      model_rec[flow_cell].state_line.flags.parked = 1'b0;
    end
    line = model_rec[flow_cell].state_line;
    s = desc.dir ? line.dir1 : line.dir0;
    r = desc.dir ? line.dir0 : line.dir1;
    s_old = s;
    s.packets++;
    s.tcp_flags |= f;
    if (line.state == FLOW_UNTRACKED || line.flags.untracked) begin
      floor = cfg.untracked_verdict;
      expect_untracked++;
    end else if (line.state == FLOW_CLOSED) begin
      // Frames after a FIN or RST teardown leave the context alone. One
      // after an expiry is counted and scanned as the continued stream.
      if (line.dir0.flags.rst_seen || line.dir1.flags.rst_seen ||
          (line.dir0.flags.fin_acked && line.dir1.flags.fin_acked)) begin
        return line.verdict;
      end
      if (!desc.is_tcp) begin
        scan_bytes = payload;
        s.next_seq += len;
      end else if (len != 0 && sdiff(dseq, s.next_seq) <= 0 && sdiff(dseq + len, s.next_seq) > 0)
      begin
        longint old_off = offset_of(s);
        for (int i = sdiff(s.next_seq, dseq); i < len; i++) scan_bytes.push_back(payload[i]);
        s.next_seq = dseq + len;
        if (32'(s.next_seq - s.isn - 32'd1) < 32'(old_off)) s.wrap++;
      end
    end else if (!desc.is_tcp) begin
      if (line.state == FLOW_NEW) line.state = FLOW_UDP;
      scan_bytes = payload;
      s.next_seq += len;
    end else if (line.state == FLOW_NEW && !f[TCP_SYN]) begin
      line.state = FLOW_UNTRACKED;
      line.flags.untracked = 1;
      floor = cfg.untracked_verdict;
      expect_untracked++;
    end else if (f[TCP_SYN] && f[TCP_ACK] && r.flags.isn_valid &&
                 line.state inside {FLOW_SYN_SENT, FLOW_SYN_RCVD} &&
                 desc.tcp.ack != r.isn + 1) begin
      // Acknowledges other than the SYN without its payload
      expect_synack_drops++;
      expect_events++;
      expect_alerts.push_back(ALERT_SYNACK_ACK);
      return VERDICT_DROP;
    end else if (f[TCP_SYN] && ((line.state == FLOW_NEW && !s.flags.isn_valid) ||
               (f[TCP_ACK] && r.flags.isn_valid && desc.tcp.ack == r.isn + 1 &&
                dir != initiator && line.state inside {FLOW_SYN_SENT, FLOW_SYN_RCVD}))) begin
      // A SYN-ACK of the handshake at the ISN plus one sets the
      // responder's ISN again unless it carries the ISN held
      if (len != 0 && model_syn_payload(floor)) return VERDICT_DROP;
      if (line.state == FLOW_NEW) initiator = f[TCP_ACK] ? 1 - dir : dir;
      if (!(s.flags.isn_valid && desc.tcp.seq == s.isn)) begin
        s.isn = desc.tcp.seq;
        s.flags.isn_valid = 1;
        s.next_seq = dseq;
        s.wrap = 0;
        stream_off[flow_cell][dir] = 0;
      end
      s.wscale = desc.tcp.wscale_valid ? desc.tcp.wscale : 0;
      if (f[TCP_ACK]) begin
        // The SYN-ACK's window is not scaled; it is kept in units of the
        // announced scale, rounded up
        int scale = desc.tcp.wscale_valid ? int'(desc.tcp.wscale) : 0;
        r.window = 16'((int'(desc.tcp.window) + (1 << scale) - 1) >> scale);
        if (!desc.tcp.wscale_valid) r.wscale = 0;
        if (line.state == FLOW_NEW) begin
          // The initiator's SYN was not seen: its scale is taken as 14
          r.isn = desc.tcp.ack - 1;
          r.flags.isn_valid = 1;
          r.next_seq = desc.tcp.ack;
          r.wrap = 0;
          r.wscale = desc.tcp.wscale_valid ? 14 : 0;
          stream_off[flow_cell][1-dir] = 0;
        end
      end
      line.state = f[TCP_ACK] ? FLOW_SYN_RCVD : FLOW_SYN_SENT;
    end else if (!s.flags.isn_valid) begin
      if (f[TCP_SYN] && len != 0 && model_syn_payload(floor)) return VERDICT_DROP;
      if (f[TCP_RST] && f[TCP_ACK] && desc.tcp.ack == r.next_seq) begin
        line.state = FLOW_CLOSED;
        s.flags.rst_seen = 1;
      end
    end else if (f[TCP_SYN]) begin
      // A repeated SYN changes only the counts
      if (len != 0 && model_syn_payload(floor)) return VERDICT_DROP;
    end else if (f[TCP_ACK] && r.flags.isn_valid && sdiff(desc.tcp.ack, r.next_seq) > 0) begin
      // Acknowledges bytes that were never forwarded
      drop = 1;
      expect_ack_ahead++;
    end else if (cfg.window_check && r.flags.isn_valid && (sdiff(
            desc.tcp.seq, s.next_seq
        ) < -(1 << 30) || sdiff(
            dseq + len, s.next_seq - s.ack_distance + (32'(s.window) << r.wscale)
        ) > 0)) begin
      // Outside [scan point - 2^30, window edge] of the sender's direction
      drop = 1;
      expect_oow++;
    end else if (f[TCP_RST]) begin
      if (desc.tcp.seq == s.next_seq) begin
        line.state = FLOW_CLOSED;
        s.flags.rst_seen = 1;
      end
    end else begin
      int start = sdiff(dseq, s.next_seq);
      int stop = sdiff(dseq + len, s.next_seq);
      longint old_off = offset_of(s);
      bit in_order = 0;
      bit fin_now = 0;
      bit handshake = line.state inside {FLOW_NEW, FLOW_SYN_SENT, FLOW_SYN_RCVD};
      // Only a segment that completes the handshake leaves it
      bit keeps_span = !handshake || (line.state == FLOW_SYN_RCVD && f[TCP_ACK] && dir == initiator &&
                                      desc.tcp.ack == r.isn + 1 && desc.tcp.seq == s.isn + 1);
      bit above = (len != 0 && start > 0) ||
          (len == 0 && f[TCP_FIN] && !s.flags.fin_seen && stop > 0);
      if (above && line.flags.parked && !model_slot_valid[flow_cell]) begin
        // A parked context holds nothing
        expect_parked_drops++;
        return VERDICT_DROP;
      end else if (above && handshake) begin
        expect_early_drops++;
        return VERDICT_DROP;
      end else if (above) begin
        // Above the scan point: the store's scripted answer decides
        hold_item plan = next_hold(flow_cell);
        expect_hold_req[flow_cell].push_back(
            '{holder_valid: line.holder_valid, holder: line.holder, scan_point: s.next_seq,
            seq: desc.tcp.seq, length: len, fin: f[TCP_FIN], dir: dir});
        if (plan.status == HOLD_HELD) begin
          line.holder_valid = 1;
          line.holder = HOLDER_W'(plan.holder);
          model_held = 1;
        end else if (plan.status == HOLD_UNCHECKED) begin
          expect_events++;
          expect_alerts.push_back(ALERT_UNCHECKED);
          return VERDICT_DROP;
        end else begin
          expect_held++;
          return VERDICT_DROP;
        end
      end else if (len != 0 && ((len == 1 && start == -1) || sdiff(
              dseq, s.next_seq - s.ack_distance
          ) < 0)) begin
        // Acknowledged bytes leave stripped
        model_strip = 1;
      end else if (len != 0) begin
        if (start < 0) begin
          hd_ret_outcome_e outcome = model_compare(
              flow_cell, dir, s_old, dseq, stop <= 0 ? len : -start, payload
          );
          if (outcome == RET_DIFFER) begin
            expect_events++;
            expect_alerts.push_back(ALERT_CONFLICT);
          end else if (outcome == RET_ERROR) begin
            expect_events++;
            expect_alerts.push_back(ALERT_GAP);
          end
          if (!(outcome inside {RET_EQUAL, RET_ERROR})) return VERDICT_DROP;
          if (stop <= 0) expect_retx++;
        end else if (stop <= 0) begin
          expect_retx++;
        end
        if (stop > 0) begin
          for (int i = -start; i < len; i++) scan_bytes.push_back(payload[i]);
          s.next_seq = dseq + len;
          in_order   = 1;
        end
      end
      if (f[TCP_FIN] && !model_strip && !s.flags.fin_seen && stop >= 0 && !model_held) begin
        s.flags.fin_seen = 1;
        s.next_seq = dseq + len + 1;
        s.ack_distance += 1;
        in_order = 1;
        fin_now  = 1;
      end
      // The new bytes go to the retained store ahead of the segment store's
      // advance, so a refusal drops the segment before any read-back
      if (scan_bytes.size() != 0 && keeps_span) begin
        if (!model_append(flow_cell, dir, s_old, s, scan_bytes, 0, fin_now)) return VERDICT_DROP;
      end
      // An in-order segment of a flow with a holder then asks the segment
      // store. A conflict takes the append back: the old span stands when
      // the append stayed in its scan page, and is emptied otherwise.
      if (in_order && line.holder_valid) begin
        flow_item plan = next_flow(flow_cell, SEGOP_ADVANCE);
        expect_flow_req[flow_cell].push_back('{op: SEGOP_ADVANCE, holder_valid: 1'b1,
                                             holder: line.holder, tag: 0, dir: dir,
                                             seq: desc.tcp.seq, end_seq: desc.tcp.seq + len});
        if (plan.status == SEGRSP_CONFLICT) begin
          expect_events++;
          expect_alerts.push_back(ALERT_CONFLICT);
          if (scan_bytes.size() != 0) begin
            model_undo(flow_cell, dir, s_old, s, scan_bytes.size(), fin_now);
          end
          return VERDICT_DROP;
        end
        line.holder_valid = plan.holding;
        if (!plan.holding) line.holder = '0;
        if (plan.status == SEGRSP_RUN) model_run = plan;
      end
      if (fin_now) stream_off[flow_cell][dir] += 1;
      if (32'(s.next_seq - s.isn - 32'd1) < 32'(old_off)) s.wrap++;
      if (f[TCP_ACK]) begin
        // The window and the highest acknowledgement give the other
        // direction's window edge
        r.window = desc.tcp.window;
        if (r.flags.isn_valid && sdiff(desc.tcp.ack, r.next_seq - r.ack_distance) > 0) begin
          hd_dir_state_t r_old = r;
          r.ack_distance = RET_DIST_W'(r.next_seq - desc.tcp.ack);
          r.ack_tick = ret_tick;
          if (r_old.retainer != 0) begin
            model_ret_ack(flow_cell, 1 - dir, r_old, r, span_of(r_old).scan_point - span_of(r
                          ).ack_distance);
          end
        end
        if (r.flags.fin_seen && desc.tcp.ack == r.next_seq) r.flags.fin_acked = 1;
        if (line.state == FLOW_SYN_RCVD && dir == initiator && desc.tcp.ack == r.isn + 1 &&
            desc.tcp.seq == s.isn + 1) begin
          line.state = FLOW_ESTABLISHED;
        end
      end
      if (line.state inside {FLOW_ESTABLISHED, FLOW_FIN_WAIT, FLOW_CLOSING}) begin
        if (s.flags.fin_seen && r.flags.fin_seen) begin
          line.state = (s.flags.fin_acked && r.flags.fin_acked) ? FLOW_CLOSED : FLOW_CLOSING;
        end else if (s.flags.fin_seen || r.flags.fin_seen) begin
          line.state = FLOW_FIN_WAIT;
        end
      end
      if (model_strip) s = s_old;
    end

    if (drop) return VERDICT_DROP;
    // The stream offset of the task's first byte comes from the model state
    if (scan_bytes.size() != 0) scanned = model_scan(flow_cell, dir, scan_bytes);
    if (scanned > line.verdict) line.verdict = scanned;
    if (desc.dir) begin
      line.dir1 = s;
      line.dir0 = r;
    end else begin
      line.dir0 = s;
      line.dir1 = r;
    end
    line.last_time = line_stamp(desc.timestamp);
    model_rec[flow_cell].state_line = line;
    model_rec[flow_cell].key_line.flags[2] =
        (line.state inside {FLOW_NEW, FLOW_SYN_SENT, FLOW_SYN_RCVD}) && initiator == 1;
    return (line.verdict > floor) ? line.verdict : floor;
  endfunction

  // ---------------------------------------------------------------------------
  // Segment store plans
  // ---------------------------------------------------------------------------

  function automatic void plan_hold(int flow_cell, hd_hold_status_e status, int holder = 0);
    hold_item item = new();
    item.status = status;
    item.holder = holder;
    model_hold_plan[flow_cell].push_back(item);
    store_hold_plan[flow_cell].push_back(item);
  endfunction

  function automatic flow_item plan_flow(int flow_cell, hd_seg_rsp_e status, bit holding);
    flow_item item = new();
    item.status  = status;
    item.holding = holding;
    model_flow_plan[flow_cell].push_back(item);
    store_flow_plan[flow_cell].push_back(item);
    return item;
  endfunction

  function automatic void plan_frame(flow_item run, bit dir, logic [31:0] seq, byte payload[$],
                                     int skip, bit drop = 0, bit fin = 0);
    dlv_item item = new();
    item.kind = DLV_FRAME;
    item.dir = dir;
    item.seq = seq;
    item.length = payload.size();
    item.payload = payload;
    item.fin = fin;
    item.drop = drop;
    item.skip = skip;
    run.deliveries.push_back(item);
  endfunction

  function automatic void plan_skip(flow_item run, bit dir, logic [31:0] seq, int length);
    dlv_item item = new();
    item.kind = DLV_SKIP;
    item.dir = dir;
    item.seq = seq;
    item.length = length;
    run.deliveries.push_back(item);
  endfunction

  function automatic void plan_end(flow_item run, bit holding);
    dlv_item item = new();
    item.kind = DLV_END;
    item.holding = holding;
    run.deliveries.push_back(item);
  endfunction

  // Unscripted holds are refused for room, unscripted advances find nothing
  function automatic hold_item next_hold(int flow_cell);
    hold_item item;
    if (model_hold_plan[flow_cell].size() != 0) return model_hold_plan[flow_cell].pop_front();
    item = new();
    item.status = HOLD_SHARE;
    store_hold_plan[flow_cell].push_back(item);
    return item;
  endfunction

  function automatic flow_item next_flow(int flow_cell, hd_seg_op_e op);
    flow_item item;
    if (model_flow_plan[flow_cell].size() != 0) return model_flow_plan[flow_cell].pop_front();
    item = new();
    item.status = (op == SEGOP_ADVANCE) ? SEGRSP_NONE : SEGRSP_DONE;
    item.holding = op == SEGOP_ADVANCE;
    store_flow_plan[flow_cell].push_back(item);
    return item;
  endfunction

  function automatic void model_wrap(ref hd_dir_state_t d, input longint old_off);
    if (32'(d.next_seq - d.isn - 32'd1) < 32'(old_off)) d.wrap++;
  endfunction

  // The run's deliveries in order: frames scanned past the scan point, skipped
  // ranges moving it with the automaton at the root, END giving the holder
  function automatic void model_deliveries(int flow_cell, flow_item run);
    model_delivered = 1'b1;
    foreach (run.deliveries[k]) begin
      dlv_item item = run.deliveries[k];
      hd_state_line_t line = model_rec[flow_cell].state_line;
      hd_dir_state_t s = item.dir ? line.dir1 : line.dir0;
      hd_dir_state_t r = item.dir ? line.dir0 : line.dir1;
      longint old_off = offset_of(s);
      int len = item.payload.size();
      int start = sdiff(item.seq, s.next_seq);
      int stop = sdiff(item.seq + len, s.next_seq);
      case (item.kind)
        DLV_FRAME: begin
          hd_dir_state_t s_old = s;
          byte bytes[$];
          bit fin_now = item.fin && !s.flags.fin_seen && stop >= 0 && start <= 0;
          if (item.drop) begin
            expect_events++;
            expect_alerts.push_back(ALERT_CONFLICT);
            expect_readback[flow_cell].push_back(VERDICT_DROP);
            continue;
          end
          if (len != 0 && stop > 0 && start <= 0) begin
            hd_verdict_e scanned;
            for (int i = -start; i < len; i++) bytes.push_back(item.payload[i]);
            scanned = model_scan(flow_cell, item.dir, bytes);
            if (scanned > line.verdict) line.verdict = scanned;
            s.next_seq = item.seq + len;
          end
          if (fin_now) begin
            s.flags.fin_seen = 1;
            s.next_seq = item.seq + len + 1;
            s.ack_distance += 1;
            stream_off[flow_cell][item.dir] += 1;
          end
          if (bytes.size() != 0) begin
            void'(model_append(flow_cell, item.dir, s_old, s, bytes, 1, fin_now));
          end
          if (line.state inside {FLOW_ESTABLISHED, FLOW_FIN_WAIT, FLOW_CLOSING}) begin
            if (s.flags.fin_seen && r.flags.fin_seen) begin
              line.state = (s.flags.fin_acked && r.flags.fin_acked) ? FLOW_CLOSED : FLOW_CLOSING;
            end else if (s.flags.fin_seen || r.flags.fin_seen) begin
              line.state = FLOW_FIN_WAIT;
            end
          end
          expect_readback[flow_cell].push_back(line.verdict);
        end
        DLV_SKIP: begin
          int gap = sdiff(item.seq + item.length, s.next_seq);
          if (gap > 0) begin
            byte none[$];
            window[flow_cell][item.dir].delete();
            stream_off[flow_cell][item.dir] += gap;
            if (s.retainer != 0) begin
              ret_push(flow_cell, RET_ACK, s.next_seq, 0, span_of(s), RET_DONE, '0, '0, '0, none);
            end
            retained[flow_cell][item.dir].delete();
            s.retainer     = '0;
            s.scan_page    = '0;
            s.ack_distance = '0;
            s.next_seq     = item.seq + item.length;
            s.astate       = 0;
          end
        end
        default: begin
          line.holder_valid = item.holding;
          if (!item.holding) line.holder = '0;
        end
      endcase
      model_wrap(s, old_off);
      if (item.dir) begin
        line.dir1 = s;
        line.dir0 = r;
      end else begin
        line.dir0 = s;
        line.dir1 = r;
      end
      model_rec[flow_cell].state_line = line;
    end
  endfunction

  // A flow that ends while it holds segments releases them
  function automatic void model_release_check(int flow_cell);
    hd_state_line_t line = model_rec[flow_cell].state_line;
    model_release_store(flow_cell, line);
    model_ret_release(flow_cell);
  endfunction

  function automatic void model_release_store(int flow_cell, hd_state_line_t line);
    if (line.holder_valid && (line.state inside {FLOW_CLOSED, FLOW_UNTRACKED} ||
                              line.flags.untracked)) begin
      flow_item plan = next_flow(flow_cell, SEGOP_RELEASE);
      expect_flow_req[flow_cell].push_back('{op: SEGOP_RELEASE, holder_valid: 1'b1,
                                           holder: line.holder, tag: 0, dir: 0,
                                           seq: line.dir0.next_seq, end_seq: line.dir1.next_seq});
      if (plan.status == SEGRSP_RUN) begin
        model_deliveries(flow_cell, plan);
      end else begin
        model_rec[flow_cell].state_line.holder_valid = plan.holding;
        if (!plan.holding) model_rec[flow_cell].state_line.holder = '0;
      end
    end
  endfunction

  // An eviction task sends the holder from its context and both scan points
  function automatic void model_evict(int flow_cell, int tag);
    hd_state_line_t line = model_rec[flow_cell].state_line;
    flow_item plan = next_flow(flow_cell, SEGOP_EVICT);
    model_task_start(flow_cell);
    expect_flow_req[flow_cell].push_back('{op: SEGOP_EVICT, holder_valid: line.holder_valid,
                                         holder: line.holder, tag: tag, dir: 0,
                                         seq: line.dir0.next_seq, end_seq: line.dir1.next_seq});
    if (plan.status == SEGRSP_RUN) begin
      model_deliveries(flow_cell, plan);
    end else begin
      model_rec[flow_cell].state_line.holder_valid = line.holder_valid && plan.holding;
      if (!(line.holder_valid && plan.holding)) model_rec[flow_cell].state_line.holder = '0;
    end
    model_release_check(flow_cell);
  endfunction

  // ---------------------------------------------------------------------------
  // Drivers
  // ---------------------------------------------------------------------------

  hd_key_t flow_key         [CELLS];
  int      next_time = 1000;

  function automatic hd_record_t base_record(int flow_cell);
    hd_record_t rec = '0;
    rec.key_line.flags[KEY_LINE_VALID] = 1'b1;
    rec.key_line.key = flow_key[flow_cell];
    rec.key_line.flow_id = 32'hF000_0000 | 32'(flow_cell);
    rec.key_line.created = 64'(next_time);
    return rec;
  endfunction

  function automatic hd_record_t established_record(int flow_cell, logic [31:0] isn0,
                                                    logic [31:0] isn1);
    hd_record_t rec = base_record(flow_cell);
    rec.state_line.state = FLOW_ESTABLISHED;
    rec.state_line.dir0.isn = isn0;
    rec.state_line.dir0.next_seq = isn0 + 1;
    rec.state_line.dir0.flags.isn_valid = 1'b1;
    rec.state_line.dir0.tcp_flags = 8'h12;
    rec.state_line.dir0.window = 16'hFFFF;
    rec.state_line.dir1.isn = isn1;
    rec.state_line.dir1.next_seq = isn1 + 1;
    rec.state_line.dir1.flags.isn_valid = 1'b1;
    rec.state_line.dir1.tcp_flags = 8'h12;
    rec.state_line.dir1.window = 16'hFFFF;
    return rec;
  endfunction

  // Like the manager, the first task of a residency opens the cell and the
  // context is delivered after it
  bit          cell_open         [CELLS];
  bit          dlv_waiting       [CELLS];
  hd_ctx_src_e dlv_source        [CELLS];
  hd_record_t  dlv_record        [CELLS];
  bit          dlv_slot_valid    [CELLS];
  int          dlv_slot          [CELLS];
  bit          delivered         [CELLS];

  bit          task_bus_busy = 0;
  bit          dlv_bus_busy = 0;

  task automatic send_task(int flow_cell, hd_task_kind_e kind, int handle, bit reread = 0,
                           int engine = ENGINE);
    bit alloc = (engine == ENGINE) && !cell_open[flow_cell];
    if (alloc) cell_open[flow_cell] = 1;
    // Threads that drive the bus in the same cycle take turns
    while (task_bus_busy) @(posedge clk);
    task_bus_busy = 1;
    @(negedge clk);
    task_bus.valid = 1'b1;
    task_bus.task_entry = '{
        engine: ENGINE_W'(engine),
        cell_index: CELL_W'(flow_cell),
        kind: kind,
        handle: HANDLE_W'(handle),
        reread: reread,
        alloc: alloc
    };
    @(posedge clk);
    task_bus.valid <= 1'b0;
    task_bus_busy = 0;
    if (alloc && dlv_waiting[flow_cell]) begin
      dlv_waiting[flow_cell] = 0;
      repeat ($urandom_range(0, 40)) @(posedge clk);
      drive_delivery(flow_cell, dlv_source[flow_cell], dlv_record[flow_cell],
                     dlv_slot_valid[flow_cell], dlv_slot[flow_cell]);
    end
  endtask

  // The next task for the cell opens a new residency
  function automatic void end_residency(int flow_cell);
    cell_open[flow_cell] = 0;
  endfunction

  task automatic deliver(int flow_cell, hd_ctx_src_e source, hd_record_t rec, bit slot_valid = 0,
                         int slot = 0);
    model_slot_valid[flow_cell] = slot_valid;
    if (!cell_open[flow_cell] && source inside {CTX_FRESH, CTX_FROM_HBM, CTX_FROM_HALF_OPEN}) begin
      dlv_waiting[flow_cell]    = 1;
      dlv_source[flow_cell]     = source;
      dlv_record[flow_cell]     = rec;
      dlv_slot_valid[flow_cell] = slot_valid;
      dlv_slot[flow_cell]       = slot;
    end else begin
      drive_delivery(flow_cell, source, rec, slot_valid, slot);
    end
  endtask

  task automatic drive_delivery(int flow_cell, hd_ctx_src_e source, hd_record_t rec, bit slot_valid,
                                int slot);
    while (dlv_bus_busy) @(posedge clk);
    dlv_bus_busy = 1;
    @(negedge clk);
    dlv_bus.valid = 1'b1;
    dlv_bus.dlv = '{
        engine: ENGINE_W'(ENGINE),
        cell_index: CELL_W'(flow_cell),
        source: source,
        slot_valid: slot_valid,
        slot: SLOT_W'(slot),
        record: rec
    };
    @(posedge clk);
    dlv_bus.valid <= 1'b0;
    dlv_bus_busy = 0;
    delivered[flow_cell] = 1;
  endtask

  // Builds the frame, runs the model and queues the task
  task automatic send_segment(int flow_cell, bit dir, logic [31:0] seq, logic [31:0] ack,
                              logic [7:0] flags, byte payload[$], bit queue_task = 1,
                              int window = 65535, bit model = 1, output int handle,
                              input int wscale = -1, input bit udp = 0);
    hd_desc_t desc = '0;
    desc.is_tcp = !udp;
    desc.dir = dir;
    desc.key = flow_key[flow_cell];
    desc.flow_id = 32'hF000_0000 | 32'(flow_cell);
    desc.tcp.seq = seq;
    desc.tcp.ack = ack;
    desc.tcp.flags = flags;
    desc.tcp.window = 16'(window);
    desc.tcp.wscale_valid = wscale >= 0;
    desc.tcp.wscale = 4'(wscale);
    if (udp) desc.tcp = '0;
    desc.payload_offset = 8'(HEADER_BYTES);
    desc.payload_len = LEN_W'(payload.size());
    desc.frame_len = LEN_W'(HEADER_BYTES + payload.size());
    // The manager holds at most REF_CAP references to a cell
    while (expect_order[flow_cell].size() >= REF_CAP) @(posedge clk);
    desc.timestamp = 64'(next_time);
    next_time += 100;
    handle = store_frame(desc, payload);
    if (model) begin
      hd_verdict_e verdict;
      model_held      = 0;
      model_run       = null;
      model_delivered = 0;
      model_strip     = 0;
      model_syn_strip = 0;
      verdict         = model_segment(flow_cell, desc, payload);
      if (model_run != null) model_deliveries(flow_cell, model_run);
      model_release_check(flow_cell);

      // A frame that started reads completes after them with the flow's verdict
      if (model_delivered) verdict = verdict_max(verdict, model_rec[flow_cell].state_line.verdict);
      expect_cpl[handle] = '{
          flow_cell: flow_cell,
          verdict: verdict,
          active: model_rec[flow_cell].state_line.state != FLOW_CLOSED,
          has_frame: !model_held,
          strip: model_strip && verdict != VERDICT_DROP
      };
      if (model_strip && !model_syn_strip && verdict != VERDICT_DROP) expect_stripped++;
    end
    expect_order[flow_cell].push_back(handle);
    if (queue_task) send_task(flow_cell, TASK_PACKET, handle);
  endtask

  // ---------------------------------------------------------------------------
  // Monitors
  // ---------------------------------------------------------------------------

  int                completed = 0;
  int                readback_done     [    $];
  int                got_oow = 0;
  int                got_retx = 0;
  int                got_held = 0;
  int                got_untracked = 0;
  hd_event_t         events            [    $];
  hit_t              got_hits          [CELLS] [$];
  logic      [127:0] block_words       [    $];

  always @(posedge clk) begin
    cpl_bus.ready   <= rst_n && (rate_mode || $urandom_range(0, 3) != 0);
    hit_bus.ready   <= rst_n && (rate_mode || $urandom_range(0, 4) != 0);
    event_bus.ready <= rst_n && (rate_mode || $urandom_range(0, 2) != 0);
    if (rst_n) begin
      got_oow += int'(stat_out_of_window);
      got_retx += int'(stat_retransmit);
      got_held += int'(stat_held_drop);
      got_untracked += int'(stat_untracked);
    end

    if (rst_n && cpl_bus.valid && cpl_bus.ready) begin
      automatic hd_cpl_t c = cpl_bus.cpl;
      automatic int h = c.handle;
      completed++;
      if (c.engine != ENGINE_W'(ENGINE)) begin
        $display("ERROR: ", "completion for engine %0d", c.engine);
        errors++;
      end
      if (c.readback) begin
        if (c.kind != TASK_PACKET || !c.has_frame || c.strip ||
            expect_readback[c.cell_index].size() == 0) begin
          $display("ERROR: ", "unexpected read-back completion %p", c);
          errors++;
        end else begin
          automatic hd_verdict_e want = expect_readback[c.cell_index].pop_front();
          if (c.verdict != want) begin
            $display("ERROR: ", "read-back handle %0d: verdict %s, expected %s", h,
                     c.verdict.name(), want.name());
            errors++;
          end
          // The task that started the run completes after it
          if (expect_order[c.cell_index].size() == 0) begin
            $display("ERROR: ", "read-back completion after its task, cell %0d", c.cell_index);
            errors++;
          end
        end
        readback_done.push_back(h);
        free_frame(h);
      end else if (c.kind == TASK_PACKET) begin
        if (!expect_cpl.exists(h)) begin
          $display("ERROR: ", "unexpected completion handle %0d", h);
          errors++;
        end else begin
          if (expect_order[c.cell_index].size() == 0 || expect_order[c.cell_index][0] != h) begin
            $display("ERROR: ",
                     "cell %0d completed handle %0d out of order, expected %0d at cycle %0d",
                     c.cell_index, h, expect_order[c.cell_index][0], cycle);
            errors++;
          end else begin
            void'(expect_order[c.cell_index].pop_front());
          end
          if ((expect_cpl[h].has_frame && c.verdict != expect_cpl[h].verdict) ||
              c.has_frame != expect_cpl[h].has_frame || c.strip != expect_cpl[h].strip ||
              c.cell_index != CELL_W'(expect_cpl[h].flow_cell)) begin
            $display(
                "ERROR: ",
                "handle %0d: verdict %s frame %0b strip %0b cell %0d, expected %s %0b %0b cell %0d",
                h, c.verdict.name(), c.has_frame, c.strip, c.cell_index,
                expect_cpl[h].verdict.name(), expect_cpl[h].has_frame, expect_cpl[h].strip,
                expect_cpl[h].flow_cell);
            errors++;
          end
          expect_cpl.delete(h);
          free_frame(h);
        end
      end else begin
        if (!expect_cpl.exists(1000000 + h)) begin
          $display("ERROR: ", "unexpected control completion tag %0d: %p", h, c);
          errors++;
        end else begin
          if (c.flow_active != expect_cpl[1000000+h].active || c.has_frame || c.strip ||
              c.ret !== (expect_ret_done.exists(
                  h
              ) ? expect_ret_done[h] : '0)) begin
            $display("ERROR: ", "control tag %0d: active %0b, expected %0b", h, c.flow_active,
                     expect_cpl[1000000+h].active);
            errors++;
          end
          void'(expect_order[c.cell_index].pop_front());
          expect_cpl.delete(1000000 + h);
        end
      end
    end

    if (rst_n && event_bus.valid && event_bus.ready) events.push_back(event_bus.event_rec);

    // Hit blocks: header bits [127:0] first, then entries four to a word with
    // entry 0 in bits [31:0]
    if (rst_n && hit_bus.valid && hit_bus.ready) begin
      block_words.push_back(hit_bus.data);
      if (hit_bus.last) begin
        automatic hd_hit_hdr_t hdr = {block_words[1], block_words[0]};
        automatic int flow_cell = hdr.flow_id & 32'hF;
        if (hdr.marker != HIT_MARKER || hdr.engine != 16'(ENGINE) || hdr.entries == 0 ||
            hdr.entries > HIT_BLOCK_MAX ||
            block_words.size() != 2 + (int'(hdr.entries) + 3) / 4) begin
          $display("ERROR: ", "malformed hit block: %p", hdr);
          errors++;
        end
        for (int e = 0; e < hdr.entries; e++) begin
          automatic hd_hit_entry_t entry = block_words[2+e/4][32*(e%4)+:32];
          got_hits[flow_cell].push_back('{dir: hdr.dir,
                                        offset: longint'(hdr.base_offset) + longint'(entry.offset),
                                        pattern: entry.pattern});
        end
        for (int e = hdr.entries; e % 4 != 0; e++) begin
          if (block_words[2+e/4][32*(e%4)+:32] != 0) begin
            $display("ERROR: ", "unused hit entry not zero");
            errors++;
          end
        end
        block_words.delete();
      end
    end
  end


  // ---------------------------------------------------------------------------
  // Segment store responder
  // ---------------------------------------------------------------------------

  // Answers five to twelve cycles after a request, in request order. After a
  // RUN answer the cell's deliveries follow, at most two frames ahead of the
  // engine's credits.
  typedef struct {
    longint       due;
    hd_hold_rsp_t rsp;
  } hold_due_t;
  typedef struct {
    longint           due;
    hd_seg_flow_rsp_t rsp;
    flow_item         plan;
    int               flow_cell;
  } flow_due_t;

  hold_due_t hold_due          [    $];
  flow_due_t flow_due          [    $];
  dlv_item   dlv_pending       [CELLS] [$];
  int        frames_ahead      [CELLS];
  int        max_ahead = 0;
  int        hold_requests = 0;
  int        flow_requests = 0;
  int        credits = 0;

  function automatic void check_hold_req(hd_hold_req_t q);
    int flow_cell = q.cell_index;
    hold_req_t want;
    if (expect_hold_req[flow_cell].size() == 0) begin
      $display("ERROR: ",
               "unexpected hold request: cell %0d dir %0d scan point %h seq %h length %0d",
               q.cell_index, q.dir, q.scan_point, q.seq, q.length);
      errors++;
      return;
    end
    want = expect_hold_req[flow_cell].pop_front();
    if (q.holder_valid != want.holder_valid || (want.holder_valid && q.holder != HOLDER_W'(want.holder))
        || q.scan_point != want.scan_point || q.seq != want.seq || q.length != LEN_W'(want.length)
        || q.fin != want.fin || q.dir != want.dir[0] || q.flow_id != (32'hF000_0000 | 32'(flow_cell))
        || descs[q.handle].tcp.seq != q.seq || q.frame_len != descs[q.handle].frame_len
        || q.payload_offset != descs[q.handle].payload_offset) begin
      $display("ERROR: ", "hold request cell %0d: %p, expected %p", flow_cell, q, want);
      errors++;
    end
  endfunction

  function automatic void check_flow_req(hd_seg_flow_req_t q);
    int flow_cell = q.cell_index;
    flow_req_t want;
    if (expect_flow_req[flow_cell].size() == 0) begin
      $display("ERROR: ", "unexpected flow request %p", q);
      errors++;
      return;
    end
    want = expect_flow_req[flow_cell].pop_front();
    if (q.op != want.op || q.holder_valid != want.holder_valid ||
        (want.holder_valid && q.holder != HOLDER_W'(want.holder)) || q.seq != want.seq ||
        q.end_seq != want.end_seq || q.flow_id != (32'hF000_0000 | 32'(flow_cell)) ||
        (q.op == SEGOP_EVICT && q.tag != EVICT_W'(want.tag)) ||
        (q.op == SEGOP_ADVANCE && (q.dir != want.dir[0] || descs[q.handle].tcp.seq != q.seq ||
                                   q.payload_offset != descs[q.handle].payload_offset))) begin
      $display("ERROR: ", "flow request cell %0d: %p, expected %p", flow_cell, q, want);
      errors++;
    end
  endfunction

  // A delivered frame is written into the frame store under a new handle
  function automatic int store_readback(dlv_item item);
    hd_desc_t desc = '0;
    desc.is_tcp = 1'b1;
    desc.dir = item.dir;
    desc.tcp.seq = item.seq;
    desc.tcp.flags = item.fin ? 8'h11 : 8'h10;
    desc.payload_offset = 8'(HEADER_BYTES);
    desc.payload_len = LEN_W'(item.payload.size());
    desc.frame_len = LEN_W'(HEADER_BYTES + item.payload.size());
    desc.timestamp = 64'(next_time);
    return store_frame(desc, item.payload);
  endfunction

  always @(posedge clk) begin
    hold_bus.req_ready <= rst_n && ($urandom_range(0, 3) != 0);
    flow_bus.req_ready <= rst_n && ($urandom_range(0, 3) != 0);
    hold_bus.rsp_valid <= 1'b0;
    flow_bus.rsp_valid <= 1'b0;
    seg_dlv_bus.valid  <= 1'b0;

    if (rst_n && hold_bus.req_valid && hold_bus.req_ready) begin
      automatic hd_hold_req_t q = hold_bus.req;
      automatic hd_hold_rsp_t rsp = '0;
      hold_requests++;
      check_hold_req(q);
      rsp.cell_index = q.cell_index;
      if (store_hold_plan[q.cell_index].size() == 0) begin
        $display("ERROR: ", "hold request without a plan, cell %0d", q.cell_index);
        errors++;
        rsp.status = HOLD_SHARE;
      end else begin
        automatic hold_item plan = store_hold_plan[q.cell_index].pop_front();
        rsp.status = plan.status;
        rsp.holder = HOLDER_W'(plan.holder);
      end
      hold_due.push_back('{due: cycle + $urandom_range(5, 12), rsp: rsp});
    end

    if (rst_n && flow_bus.req_valid && flow_bus.req_ready) begin
      automatic hd_seg_flow_req_t q = flow_bus.req;
      automatic flow_due_t d;
      flow_requests++;
      check_flow_req(q);
      d.due = cycle + $urandom_range(5, 12);
      d.flow_cell = q.cell_index;
      d.rsp = '0;
      d.rsp.cell_index = q.cell_index;
      d.rsp.scan_end = q.end_seq;
      if (store_flow_plan[q.cell_index].size() == 0) begin
        $display("ERROR: ", "flow request without a plan, cell %0d", q.cell_index);
        errors++;
        d.plan = null;
        d.rsp.status = SEGRSP_NONE;
      end else begin
        d.plan = store_flow_plan[q.cell_index].pop_front();
        d.rsp.status = d.plan.status;
        d.rsp.holding = d.plan.holding;
      end
      if (flow_due.size() != 0 && flow_due[$].due > d.due) d.due = flow_due[$].due;
      flow_due.push_back(d);
    end

    if (hold_due.size() != 0 && hold_due[0].due <= cycle) begin
      automatic hold_due_t d = hold_due.pop_front();
      hold_bus.rsp_valid <= 1'b1;
      hold_bus.rsp       <= d.rsp;
    end

    if (flow_due.size() != 0 && flow_due[0].due <= cycle) begin
      automatic flow_due_t d = flow_due.pop_front();
      flow_bus.rsp_valid <= 1'b1;
      flow_bus.rsp       <= d.rsp;
      if (d.plan != null && d.plan.status == SEGRSP_RUN) begin
        foreach (d.plan.deliveries[k]) dlv_pending[d.flow_cell].push_back(d.plan.deliveries[k]);
      end
    end

    // Credits name the flow_cell of a finished frame
    if (rst_n && seg_dlv_bus.credit) begin
      automatic int flow_cell = seg_dlv_bus.credit_cell;
      credits++;
      if (frames_ahead[flow_cell] == 0) begin
        $display("ERROR: ", "credit for cell %0d with no frame out", flow_cell);
        errors++;
      end else begin
        frames_ahead[flow_cell]--;
      end
    end

    // One delivery a cycle, some cycles none
    if (rst_n && $urandom_range(0, 2) != 0) begin
      for (int flow_cell = 0; flow_cell < CELLS; flow_cell++) begin
        if (dlv_pending[flow_cell].size() != 0 &&
            (dlv_pending[flow_cell][0].kind != DLV_FRAME || frames_ahead[flow_cell] < 2)) begin
          automatic dlv_item item = dlv_pending[flow_cell].pop_front();
          automatic hd_dlv_t out = '0;
          out.kind = item.kind;
          out.cell_index = CELL_W'(flow_cell);
          out.dir = item.dir;
          out.seq = item.seq;
          out.length = SEQ_W'(item.length);
          out.skip = LEN_W'(item.skip);
          out.drop = item.drop;
          out.holding = item.kind == DLV_END ? item.holding : 1'b1;
          if (item.kind == DLV_FRAME) begin
            out.handle = HANDLE_W'(store_readback(item));
            frames_ahead[flow_cell]++;
            if (frames_ahead[flow_cell] > max_ahead) max_ahead = frames_ahead[flow_cell];
          end
          seg_dlv_bus.valid <= 1'b1;
          seg_dlv_bus.dlv   <= out;
          break;
        end
      end
    end
  end

  // Every script used up, every request answered, every frame credited
  function automatic void check_store();
    for (int flow_cell = 0; flow_cell < CELLS; flow_cell++) begin
      if (store_hold_plan[flow_cell].size() != 0 || store_flow_plan[flow_cell].size() != 0 ||
          expect_hold_req[flow_cell].size() != 0 || expect_flow_req[flow_cell].size() != 0 ||
          dlv_pending[flow_cell].size() != 0 || frames_ahead[flow_cell] != 0 ||
          expect_readback[flow_cell].size() != 0) begin
        $display("ERROR: ", "cell %0d store left: holds %0d/%0d flows %0d/%0d deliveries %0d",
                 flow_cell, store_hold_plan[flow_cell].size(), expect_hold_req[flow_cell].size(),
                 store_flow_plan[flow_cell].size(), expect_flow_req[flow_cell].size(),
                 dlv_pending[flow_cell].size());
        $display("ERROR: ", "cell %0d frames ahead %0d, read-back completions missing %0d",
                 flow_cell, frames_ahead[flow_cell], expect_readback[flow_cell].size());
        errors++;
      end
    end
    if (hold_due.size() != 0 || flow_due.size() != 0) begin
      $display("ERROR: ", "store answers still due");
      errors++;
    end
  endfunction

  // ---------------------------------------------------------------------------
  // Retained store responder
  // ---------------------------------------------------------------------------

  // Takes requests at random, answers each after 2 to 40 cycles, out of
  // request order across cells, and checks that the frame a comparison or
  // append names is still held when its answer comes
  typedef struct {
    longint      due;
    hd_ret_rsp_t rsp;
    int          handle;
    bit          frame;
  } ret_due_t;

  ret_due_t ret_due              [    $];
  int       ret_open             [CELLS];
  int       ret_requests = 0;
  int       ret_held_checks = 0;
  int       got_ack_ahead = 0;
  int       got_stripped = 0;
  int       got_slides = 0;
  int       got_window_drops = 0;
  int       got_full_drops = 0;
  int       got_parked_drops = 0;
  int       got_early_drops = 0;
  int       got_syn_data = 0;
  int       got_synack_drops = 0;

  function automatic byte frame_byte(int handle, int index);
    int page = pages_of[handle][index/PAGE_BYTES];
    return byte'(page_beats[page][(index%PAGE_BYTES)/BEAT_BYTES][8*(index%BEAT_BYTES)+:8]);
  endfunction

  function automatic void check_ret_req(hd_ret_req_t q);
    int flow_cell = q.cell_index;
    int delay;
    ret_item_t want;
    if (ret_plan[flow_cell].size() == 0) begin
      $display("ERROR: ", "unexpected retained-store request %p", q);
      errors++;
      return;
    end
    want = ret_plan[flow_cell].pop_front();
    if (q.op != want.op || q.seq != want.seq || (want.op inside {RET_APPEND, RET_COMPARE,
        RET_UNDO} && q.length != LEN_W'(want.length)) || q.span !== want.span) begin
      $display("ERROR: ", "cell %0d retained-store request\n  got  %s seq %h length %0d %p",
               flow_cell, q.op.name(), q.seq, q.length, q.span);
      $display("  want %s seq %h length %0d %p", want.op.name(), want.seq, want.length, want.span);
      errors++;
    end
    if (want.op inside {RET_APPEND, RET_COMPARE}) begin
      if (!pages_of.exists(q.handle)) begin
        $display("ERROR: ", "cell %0d %s names handle %0d, which holds no frame", flow_cell,
                 q.op.name(), q.handle);
        errors++;
      end else begin
        for (int i = 0; i < want.bytes.size(); i++) begin
          if (frame_byte(q.handle, int'(q.offset) + i) != want.bytes[i]) begin
            $display("ERROR: ", "cell %0d %s byte %0d at frame offset %0d differs", flow_cell,
                     q.op.name(), i, int'(q.offset) + i);
            errors++;
            break;
          end
        end
      end
    end
    if (ret_open[flow_cell] != 0) begin
      $display("ERROR: ", "cell %0d sent a second retained-store request", flow_cell);
      errors++;
    end
    ret_open[flow_cell]++;
    if (rate_mode) delay = (want.op == RET_APPEND) ? rate_append : rate_other;
    else delay = $urandom_range(2, 40);
    ret_due.push_back('{due: cycle + delay, rsp: want.rsp, handle: q.handle,
                      frame: want.op inside {RET_APPEND, RET_COMPARE}});
  endfunction

  always @(posedge clk) begin
    ret_bus.req_ready <= rst_n && (rate_mode || $urandom_range(0, 2) != 0);
    ret_bus.rsp_valid <= 1'b0;
    if (rst_n) begin
      got_ack_ahead += int'(stat_ack_ahead);
      got_stripped += int'(stat_stripped);
      got_slides += int'(stat_slide);
      got_window_drops += int'(stat_window_drop);
      got_full_drops += int'(stat_full_drop);
      got_parked_drops += int'(stat_parked_drop);
      got_early_drops += int'(stat_early_drop);
      got_syn_data += int'(stat_syn_data);
      got_synack_drops += int'(stat_synack_drop);
    end
    if (rst_n && ret_bus.req_valid && ret_bus.req_ready) begin
      ret_requests++;
      check_ret_req(ret_bus.req);
    end
    if (rst_n) begin
      automatic int ready[$] = ret_due.find_index(x) with (x.due <= cycle);
      if (ready.size() != 0) begin
        automatic int pick = ready[$urandom_range(0, ready.size()-1)];
        automatic ret_due_t answer = ret_due[pick];
        ret_due.delete(pick);
        if (answer.frame) begin
          ret_held_checks++;
          if (!pages_of.exists(answer.handle)) begin
            $display("ERROR: ", "cell %0d frame %0d left before its retained-store answer",
                     answer.rsp.cell_index, answer.handle);
            errors++;
          end
        end
        ret_open[answer.rsp.cell_index]--;
        ret_bus.rsp_valid <= 1'b1;
        ret_bus.rsp       <= answer.rsp;
      end
    end
  end

  function automatic void check_ret();
    for (int flow_cell = 0; flow_cell < CELLS; flow_cell++) begin
      if (ret_plan[flow_cell].size() != 0 || ret_force[flow_cell].size() != 0) begin
        $display("ERROR: ",
                 "cell %0d: %0d retained-store requests not sent, %0d forced answers unused",
                 flow_cell, ret_plan[flow_cell].size(), ret_force[flow_cell].size());
        foreach (ret_plan[flow_cell][i]) begin
          $display("  missing %s seq %h length %0d", ret_plan[flow_cell][i].op.name(),
                   ret_plan[flow_cell][i].seq, ret_plan[flow_cell][i].length);
        end
        errors++;
      end
    end
    if (ret_due.size() != 0) begin
      $display("ERROR: ", "retained-store answers still due");
      errors++;
    end
    if (got_ack_ahead != expect_ack_ahead || got_stripped != expect_stripped ||
        got_slides != expect_slides || got_window_drops != expect_window_drops ||
        got_full_drops != expect_full_drops) begin
      $display("ERROR: ", "retained counters: ack ahead %0d/%0d, stripped %0d/%0d, slides %0d/%0d",
               got_ack_ahead, expect_ack_ahead, got_stripped, expect_stripped, got_slides,
               expect_slides);
      $display("ERROR: ", "retained counters: window drops %0d/%0d, full drops %0d/%0d",
               got_window_drops, expect_window_drops, got_full_drops, expect_full_drops);
      errors++;
    end
    if (got_parked_drops != expect_parked_drops || got_early_drops != expect_early_drops ||
        got_syn_data != expect_syn_data || got_synack_drops != expect_synack_drops) begin
      $display("ERROR: ", "handshake counters: parked drops %0d/%0d, early drops %0d/%0d",
               got_parked_drops, expect_parked_drops, got_early_drops, expect_early_drops);
      $display("ERROR: ", "handshake counters: SYN data %0d/%0d, SYN-ACK drops %0d/%0d",
               got_syn_data, expect_syn_data, got_synack_drops, expect_synack_drops);
      errors++;
    end
    $display(
        "handshake counters: parked drops %0d, early drops %0d, SYN data %0d, SYN-ACK drops %0d",
        got_parked_drops, got_early_drops, got_syn_data, got_synack_drops);
    $display("retained store: %0d requests, %0d answers checked against a held frame",
             ret_requests, ret_held_checks);
    $display(
        "retained counters: ack ahead %0d, stripped %0d, slides %0d, window drops %0d, full drops %0d",
        got_ack_ahead, got_stripped, got_slides, got_window_drops, got_full_drops);
  endfunction

  // ---------------------------------------------------------------------------
  // Checks
  // ---------------------------------------------------------------------------

  task automatic wait_quiet();
    int quiet = 0;
    while (quiet < 200) begin
      @(posedge clk);
      quiet = (idle && expect_cpl.size() == 0 && !hit_bus.valid && !event_bus.valid &&
               ret_due.size() == 0) ? quiet + 1 : 0;
    end
  endtask

  task automatic snapshot(int flow_cell, output hd_snapshot_t rsp);
    snap_bus.req_valid  <= 1'b1;
    snap_bus.req_engine <= ENGINE_W'(ENGINE);
    snap_bus.req_cell   <= CELL_W'(flow_cell);
    do @(posedge clk); while (!snap_bus.req_ready);
    snap_bus.req_valid <= 1'b0;
    do @(posedge clk); while (!snap_bus.rsp_valid);
    rsp = snap_bus.rsp;
  endtask

  function automatic string hit_text(hit_t h);
    return $sformatf("dir %0d offset %0d pattern %0d", h.dir, h.offset, h.pattern);
  endfunction

  function automatic void check_hits(int flow_cell);
    hit_t expected[$] = expect_hits[flow_cell];
    hit_t got[$] = got_hits[flow_cell];
    foreach (expected[i]) begin
      int found[$] = got.find_first_index(
      g
      ) with (g.dir == expected[i].dir &&
          g.offset == expected[i].offset && g.pattern == expected[i].pattern);
      if (found.size() == 0) begin
        $display("ERROR: ", "cell %0d missing hit %s", flow_cell, hit_text(expected[i]));
        errors++;
      end else begin
        got.delete(found[0]);
      end
    end
    foreach (got[i]) begin
      $display("ERROR: ", "cell %0d extra hit %s", flow_cell, hit_text(got[i]));
      errors++;
    end
    $display("cell %0d: %0d hits expected, %0d reported", flow_cell, expect_hits[flow_cell].size(),
             got_hits[flow_cell].size());
  endfunction

  task automatic check_record(int flow_cell);
    hd_snapshot_t   rsp;
    hd_state_line_t got;
    hd_state_line_t want;
    snapshot(flow_cell, rsp);
    got = rsp.record.state_line;
    want = model_rec[flow_cell].state_line;
    // The automaton state is the RTL's own; the model keeps no state numbers
    got.dir0.astate = 0;
    got.dir1.astate = 0;
    want.dir0.astate = 0;
    want.dir1.astate = 0;
    if (got !== want) begin
      $display("ERROR: ", "cell %0d record differs\n  got  %p\n  want %p", flow_cell, got, want);
      errors++;
    end
    if (rsp.record.key_line !== model_rec[flow_cell].key_line) begin
      $display("ERROR: ", "cell %0d key line differs", flow_cell);
      errors++;
    end
  endtask

  function automatic void check_counters();
    hd_alert_e want[$] = expect_alerts;
    if (got_oow != expect_oow || got_retx != expect_retx || got_held != expect_held ||
        got_untracked != expect_untracked || events.size() != expect_events) begin
      $display("ERROR: ", "counters: out of window %0d/%0d, retransmit %0d/%0d, held %0d/%0d",
               got_oow, expect_oow, got_retx, expect_retx, got_held, expect_held);
      $display("ERROR: ", "counters: untracked %0d/%0d, events %0d/%0d", got_untracked,
               expect_untracked, events.size(), expect_events);
      errors++;
    end
    // Every expected alert is an alert record of its reason, in any order
    foreach (events[i]) begin
      int found[$];
      if (events[i].hdr.kind == EVENT_FLOW_END && events[i].hdr.reason == 8'(END_REUSE)) begin
        expect_reuse_ends--;
        continue;
      end
      if (events[i].hdr.kind != EVENT_ALERT) begin
        $display("ERROR: ", "event %0d is of kind %0d, not an alert", i, events[i].hdr.kind);
        errors++;
        continue;
      end
      found = want.find_first_index(w) with (8'(w) == 8'(events[i].hdr.reason));
      if (found.size() == 0) begin
        $display("ERROR: ", "unexpected alert reason %0d", events[i].hdr.reason);
        errors++;
      end else begin
        want.delete(found[0]);
      end
    end
    if (expect_reuse_ends != 0) begin
      $display("ERROR: ", "reuse flow-end records: %0d missing", expect_reuse_ends);
      errors++;
    end
  endfunction

  // ---------------------------------------------------------------------------
  // Payloads
  // ---------------------------------------------------------------------------

  function automatic void append_text(ref byte payload[$], input string text);
    for (int i = 0; i < text.len(); i++) payload.push_back(byte'(text[i]));
  endfunction

  function automatic void append_random(ref byte payload[$], input int count,
                                        input string alphabet = "actkxyz");
    for (int i = 0; i < count; i++) begin
      payload.push_back(byte'(alphabet[$urandom_range(0, alphabet.len()-1)]));
    end
  endfunction

  // Cuts one stream into segments of random length
  function automatic void cut(byte stream[$], int low, int high, ref int lengths[$]);
    int at = 0;
    while (at < stream.size()) begin
      int n = $urandom_range(low, high);
      if (at + n > stream.size()) n = stream.size() - at;
      lengths.push_back(n);
      at += n;
    end
  endfunction

  function automatic void place(ref byte stream[$], input int at, input string text);
    for (int i = 0; i < text.len(); i++) stream[at+i] = byte'(text[i]);
  endfunction

  function automatic void slice(byte stream[$], int from, int count, ref byte part[$]);
    part.delete();
    for (int i = 0; i < count; i++) part.push_back(stream[from+i]);
  endfunction

  // ---------------------------------------------------------------------------
  // Scenarios
  // ---------------------------------------------------------------------------

  // Data in both directions of an established flow, cut at random
  task automatic stream_pair(int flow_cell, logic [31:0] isn0, logic [31:0] isn1, int bytes0,
                             int bytes1, int low, int high);
    byte stream[2][$];
    int lengths[2][$];
    int at[2] = '{0, 0};
    int index[2] = '{0, 0};
    int handle;
    append_random(stream[0], bytes0, "actkevilx");
    append_random(stream[1], bytes1, "atckilx");
    cut(stream[0], low, high, lengths[0]);
    cut(stream[1], low, high, lengths[1]);
    while (index[0] < lengths[0].size() || index[1] < lengths[1].size()) begin
      int d = (index[0] >= lengths[0].size()) ? 1 :
          (index[1] >= lengths[1].size()) ? 0 : $urandom_range(
          0, 1
      );
      byte part[$];
      slice(stream[d], at[d], lengths[d][index[d]], part);
      send_segment(flow_cell, d[0], (d ? isn1 : isn0) + 1 + at[d], (d ? isn0 : isn1) + 1 + at[1-d],
                   8'h18, part, 1, 65535, 1, handle);
      at[d] += lengths[d][index[d]];
      index[d]++;
      repeat ($urandom_range(0, 30)) @(posedge clk);
    end
  endtask

  task automatic scenario_inorder();
    int flow_cell = 2;
    int handle;
    byte none[$];
    logic [31:0] a = 32'h1000_0000;
    logic [31:0] b = 32'h7000_0000;
    int sent0;
    int sent1;
    hd_snapshot_t rsp;
    model_start(flow_cell, base_record(flow_cell));
    deliver(flow_cell, CTX_FRESH, model_rec[flow_cell]);
    send_segment(flow_cell, 0, a, 0, 8'h02, none, 1, 65535, 1, handle);
    send_segment(flow_cell, 1, b, a + 1, 8'h12, none, 1, 65535, 1, handle);
    send_segment(flow_cell, 0, a + 1, b + 1, 8'h10, none, 1, 65535, 1, handle);
    stream_pair(flow_cell, a, b, 3000, 2000, 1, 200);
    wait_quiet();
    if (model_rec[flow_cell].state_line.state != FLOW_ESTABLISHED) begin
      $display("ERROR: ", "model not established");
      errors++;
    end
    sent0 = 3000;
    sent1 = 2000;
    // FIN from each side, each acknowledged, the last ACK closes
    send_segment(flow_cell, 0, a + 1 + sent0, b + 1 + sent1, 8'h11, none, 1, 65535, 1, handle);
    send_segment(flow_cell, 1, b + 1 + sent1, a + 2 + sent0, 8'h10, none, 1, 65535, 1, handle);
    send_segment(flow_cell, 1, b + 1 + sent1, a + 2 + sent0, 8'h11, none, 1, 65535, 1, handle);
    wait_quiet();
    snapshot(flow_cell, rsp);
    if (rsp.record.state_line.state != FLOW_CLOSING) begin
      $display("ERROR: ", "state %s after both FINs, expected closing",
               rsp.record.state_line.state.name());
      errors++;
    end
    send_segment(flow_cell, 0, a + 2 + sent0, b + 2 + sent1, 8'h10, none, 1, 65535, 1, handle);
    wait_quiet();
    check_hits(flow_cell);
    check_record(flow_cell);
    if (model_rec[flow_cell].state_line.state != FLOW_CLOSED) begin
      $display("ERROR: ", "model did not close");
      errors++;
    end
  endtask

  task automatic scenario_retransmit();
    int flow_cell = 5;
    int handle;
    byte stream[$];
    byte part[$];
    logic [31:0] a = 32'h2222_0000;
    logic [31:0] b = 32'h3333_0000;
    model_start(flow_cell, established_record(flow_cell, a, b));
    deliver(flow_cell, CTX_FROM_HBM, model_rec[flow_cell], 1, 77);
    // Three outputs at every "attack", more than one hit block in one task
    for (int k = 0; k < 30; k++) append_text(stream, "attack");
    append_text(stream, "xxattackxxevilxx");
    append_random(stream, 1500, "actkeviltxyz");
    // In order
    slice(stream, 0, 150, part);
    send_segment(flow_cell, 0, a + 1, b + 1, 8'h18, part, 1, 65535, 1, handle);
    // Wholly below the scan point
    slice(stream, 20, 100, part);
    send_segment(flow_cell, 0, a + 1 + 20, b + 1, 8'h18, part, 1, 65535, 1, handle);
    // Starts below and ends above: only the new bytes, pattern across the edge
    slice(stream, 100, 106, part);
    send_segment(flow_cell, 0, a + 1 + 100, b + 1, 8'h18, part, 1, 65535, 1, handle);
    slice(stream, 206, 300, part);
    send_segment(flow_cell, 0, a + 1 + 206, b + 1, 8'h18, part, 1, 65535, 1, handle);
    // Above the scan point: skipped and announced, the scan point moves on
    slice(stream, 700, 200, part);
    send_segment(flow_cell, 0, a + 1 + 700, b + 1, 8'h18, part, 1, 65535, 1, handle);
    slice(stream, 900, 500, part);
    send_segment(flow_cell, 0, a + 1 + 900, b + 1, 8'h18, part, 1, 65535, 1, handle);
    // The missing range arrives late: below the scan point now
    slice(stream, 506, 194, part);
    send_segment(flow_cell, 0, a + 1 + 506, b + 1, 8'h18, part, 1, 65535, 1, handle);
    wait_quiet();
    check_hits(flow_cell);
    check_record(flow_cell);
  endtask

  task automatic scenario_window();
    int flow_cell = 11;
    int handle;
    byte part[$];
    logic [31:0] a = 32'h4444_0000;
    logic [31:0] b = 32'h5555_0000;
    hd_record_t rec = established_record(flow_cell, a, b);
    // The receiver has advertised 2000 bytes
    rec.state_line.dir0.window = 16'd2000;
    model_start(flow_cell, rec);
    deliver(flow_cell, CTX_FROM_HBM, rec, 1, 99);
    append_random(part, 400, "attackevil");
    send_segment(flow_cell, 0, a + 1, b + 1, 8'h18, part, 1, 65535, 1, handle);
    // Far past the edge, with a drop pattern that must not be scanned
    part.delete();
    append_text(part, "kill");
    append_random(part, 300, "xyz");
    send_segment(flow_cell, 0, a + 1 + 65535 - 100, b + 1, 8'h18, part, 1, 65535, 1, handle);
    // The receiver opens its window to 3000 bytes beyond its ACK
    part.delete();
    send_segment(flow_cell, 1, b + 1, a + 401, 8'h10, part, 1, 3000, 1, handle);
    append_random(part, 3100, "kilxyz");
    send_segment(flow_cell, 0, a + 401, b + 1, 8'h18, part, 1, 65535, 1, handle);
    part.delete();
    append_random(part, 900, "attackxyz");
    send_segment(flow_cell, 0, a + 401, b + 1, 8'h18, part, 1, 65535, 1, handle);
    wait_quiet();
    if (expect_oow != 2) begin
      $display("ERROR: ", "scenario expected two out-of-window segments, model has %0d",
               expect_oow);
      errors++;
    end
    check_hits(flow_cell);
    check_record(flow_cell);
  endtask

  task automatic scenario_rst();
    int flow_cell = 12;
    int handle;
    byte part[$];
    byte none[$];
    logic [31:0] a = 32'h6666_0000;
    logic [31:0] b = 32'hFFFF_FF00;
    model_start(flow_cell, established_record(flow_cell, a, b));
    deliver(flow_cell, CTX_FROM_HBM, model_rec[flow_cell], 1, 5);
    append_random(part, 500, "attackevil");
    send_segment(flow_cell, 1, b + 1, a + 1, 8'h18, part, 1, 65535, 1, handle);
    // Below the scan point: ignored
    send_segment(flow_cell, 1, b + 1 + 100, a + 1, 8'h04, none, 1, 65535, 1, handle);
    if (model_rec[flow_cell].state_line.state != FLOW_ESTABLISHED) begin
      $display("ERROR: ", "model closed on a stale RST");
      errors++;
    end
    send_segment(flow_cell, 1, b + 1 + 500, a + 1, 8'h14, none, 1, 65535, 1, handle);
    wait_quiet();
    if (model_rec[flow_cell].state_line.state != FLOW_CLOSED) begin
      $display("ERROR: ", "model did not close on RST");
      errors++;
    end
    check_hits(flow_cell);
    check_record(flow_cell);
  endtask

  // Lane overlap
  logic both_lanes_busy;

`ifdef HD_ROUTED_ENGINE
  // The routed netlist keeps no lane signals, so there the overlap of the
  // lanes test is left to the equivalence check
  assign both_lanes_busy = 1'b1;
`else
  assign both_lanes_busy = !dut.lane_idle[0] && !dut.lane_idle[1];
`endif

  task automatic scenario_lanes();
    int cells[2] = '{1, 9};
    bit both = 0;
    fork
      begin
        model_start(cells[0], established_record(cells[0], 32'h0100_0000, 32'h0200_0000));
        deliver(cells[0], CTX_FROM_HBM, model_rec[cells[0]], 1, 11);
        stream_pair(cells[0], 32'h0100_0000, 32'h0200_0000, 4000, 1500, 300, 1400);
      end
      begin
        repeat (3) @(posedge clk);
        model_start(cells[1], established_record(cells[1], 32'h0300_0000, 32'h0400_0000));
        deliver(cells[1], CTX_FROM_HBM, model_rec[cells[1]], 1, 12);
        stream_pair(cells[1], 32'h0300_0000, 32'h0400_0000, 3000, 3000, 300, 1400);
      end
      begin
        while (!both) begin
          @(posedge clk);
          both = both_lanes_busy;
        end
      end
    join
    wait_quiet();
    if (!both) begin
      $display("ERROR: ", "the two lanes never ran together");
      errors++;
    end
    check_hits(cells[0]);
    check_hits(cells[1]);
    check_record(cells[0]);
    check_record(cells[1]);
  endtask

  task automatic scenario_order();
    int flow_cell = 4;
    int handle;
    byte part[$];
    logic [31:0] a = 32'h0A00_0000;
    logic [31:0] b = 32'h0B00_0000;
    int early = completed;
    hd_record_t rec = established_record(flow_cell, a, b);
    model_start(flow_cell, rec);
    // Tasks for other engines are not taken
    send_task(flow_cell, TASK_PACKET, 5, 0, ENGINE + 1);
    for (int k = 0; k < 8; k++) begin
      part.delete();
      append_random(part, $urandom_range(1, 300), "attackevil");
      send_segment(flow_cell, 0, model_rec[flow_cell].state_line.dir0.next_seq, b + 1, 8'h18, part,
                   1, 65535, 1, handle);
    end
    repeat (300) @(posedge clk);
    if (completed != early) begin
      $display("ERROR: ", "a task ran before its cell was loaded");
      errors++;
    end
    deliver(flow_cell, CTX_FROM_HBM, rec, 1, 3);
    for (int k = 0; k < 6; k++) begin
      part.delete();
      append_random(part, $urandom_range(1, 300), "attackevil");
      send_segment(flow_cell, 0, model_rec[flow_cell].state_line.dir0.next_seq, b + 1, 8'h18, part,
                   1, 65535, 1, handle);
    end
    wait_quiet();
    check_hits(flow_cell);
    check_record(flow_cell);
  endtask

  task automatic scenario_snapshot();
    int flow_cell = 6;
    int handle;
    byte part[$];
    logic [31:0] a = 32'h0C00_0000;
    logic [31:0] b = 32'h0D00_0000;
    hd_state_line_t history[int];
    bit done = 0;
    int checked = 0;
    model_start(flow_cell, established_record(flow_cell, a, b));
    history[0] = model_rec[flow_cell].state_line;
    deliver(flow_cell, CTX_FROM_HBM, model_rec[flow_cell], 1, 8);
    fork
      begin
        for (int k = 1; k <= 40; k++) begin
          part.delete();
          append_random(part, $urandom_range(1, 200), "attackevil");
          send_segment(flow_cell, k[0],
                       k[0] ? model_rec[flow_cell].state_line.dir1.next_seq :
                       model_rec[flow_cell].state_line.dir0.next_seq,
                       (k[0] ? a : b) + 1, 8'h08, part, 1, 65535, 1, handle);
          history[k] = model_rec[flow_cell].state_line;
        end
        wait_quiet();
        done = 1;
      end
      begin
        // The binder snapshots a loaded cell only
        wait (delivered[flow_cell]);
        repeat (2) @(posedge clk);
        while (!done) begin
          hd_snapshot_t rsp;
          hd_state_line_t got;
          int k;
          snapshot(flow_cell, rsp);
          got = rsp.record.state_line;
          k = got.dir0.packets + got.dir1.packets;
          got.dir0.astate = 0;
          got.dir1.astate = 0;
          if (history.exists(k)) begin
            hd_state_line_t want = history[k];
            want.dir0.astate = 0;
            want.dir1.astate = 0;
            if (got !== want) begin
              $display("ERROR: ", "snapshot after %0d packets is not a task boundary", k);
              errors++;
            end
            checked++;
          end
          if (!rsp.slot_valid || rsp.slot != SLOT_W'(8) || rsp.holding) begin
            $display("ERROR: ", "snapshot slot %0d valid %0b", rsp.slot, rsp.slot_valid);
            errors++;
          end
          repeat ($urandom_range(0, 20)) @(posedge clk);
        end
      end
    join
    $display("%0d snapshots compared", checked);
    if (checked < 20) begin
      $display("ERROR: ", "too few snapshots compared");
      errors++;
    end
    check_hits(flow_cell);
    check_record(flow_cell);
  endtask

  task automatic scenario_wrap();
    int flow_cell = 13;
    hd_record_t rec;
    // Sequence numbers of direction 0 cross 2^32; direction 1 starts 64
    // bytes short of a stream offset wrap
    rec = established_record(flow_cell, 32'hFFFF_F000, 32'h1234_5678);
    rec.state_line.dir1.next_seq = 32'h1234_5678 - 32'd64;
    rec.state_line.dir1.wrap = WRAP_W'(5);
    rec.state_line.dir1.window = 16'hFFFF;
    model_start(flow_cell, rec);
    deliver(flow_cell, CTX_FROM_HBM, rec, 1, 21);
    stream_pair(flow_cell, 32'hFFFF_F000, 32'h1234_5678 - 32'd65, 9000, 3000, 100, 900);
    wait_quiet();
    if (model_rec[flow_cell].state_line.dir1.wrap != WRAP_W'(6)) begin
      $display("ERROR: ", "model wrap %0d", model_rec[flow_cell].state_line.dir1.wrap);
      errors++;
    end
    check_hits(flow_cell);
    check_record(flow_cell);
  endtask

  task automatic scenario_control();
    int flow_cell = 7;
    hd_record_t rec;
    rec = established_record(flow_cell, 32'h10, 32'h20);
    rec.state_line.last_time = line_stamp(time_ns);
    model_start(flow_cell, rec);
    deliver(flow_cell, CTX_FROM_HBM, rec, 1, 30);
    // Active, then idle past the established timeout
    expect_cpl[1000000+17] = '{
        flow_cell: flow_cell,
        verdict: VERDICT_FORWARD,
        active: 1,
        has_frame: 0,
        strip: 0
    };
    expect_order[flow_cell].push_back(17);
    send_task(flow_cell, TASK_EXPIRY, 17);
    wait_quiet();
    expect_cpl[1000000+18] = '{
        flow_cell: flow_cell,
        verdict: VERDICT_FORWARD,
        active: 1,
        has_frame: 0,
        strip: 0
    };
    expect_order[flow_cell].push_back(18);
    send_task(flow_cell, TASK_RELEASE, 18);
    wait_quiet();
    time_ns = time_ns + 64'(cfg.timeout_established) * 64'd1024 + 64'd10;
    expect_cpl[1000000+19] = '{
        flow_cell: flow_cell,
        verdict: VERDICT_FORWARD,
        active: 0,
        has_frame: 0,
        strip: 0
    };
    expect_order[flow_cell].push_back(19);
    send_task(flow_cell, TASK_EXPIRY, 19);
    wait_quiet();
    model_rec[flow_cell].state_line.state = FLOW_CLOSED;
    check_record(flow_cell);
  endtask

  // An expired context goes to its teardown snapshot. A frame that runs
  // before the snapshot is counted in the closed context, and one that runs
  // after it starts a new flow with only its own counts. Frames offered at
  // each cycle around the snapshot must land in exactly one of the two.
  task automatic expire_cell(int flow_cell, int tag);
    hd_record_t rec;
    rec = established_record(flow_cell, 32'h100 * flow_cell, 32'h900 * flow_cell);
    rec.state_line.last_time = line_stamp(time_ns);
    model_start(flow_cell, rec);
    deliver(flow_cell, CTX_FROM_HBM, rec, 1, 40 + flow_cell);
    time_ns = time_ns + 64'(cfg.timeout_established) * 64'd1024 + 64'd10;
    expect_cpl[1000000+tag] = '{
        flow_cell: flow_cell,
        verdict: VERDICT_FORWARD,
        active: 0,
        has_frame: 0,
        strip: 0
    };
    expect_order[flow_cell].push_back(tag);
    send_task(flow_cell, TASK_EXPIRY, tag);
    wait_quiet();
  endtask

  task automatic rejoin_frame(int flow_cell, bit dir, output int handle, output longint stamp);
    byte payload[$];
    append_random(payload, 24);
    stamp = longint'(next_time);
    send_segment(flow_cell, dir, dir ? 32'h900 * flow_cell + 1 : 32'h100 * flow_cell + 1, 0, 8'h10,
                 payload, 0, 65535, 0, handle);
    expect_cpl[handle] = '{
        flow_cell: flow_cell,
        verdict: VERDICT_FORWARD,
        active: 1,
        has_frame: 1,
        strip: 0
    };
  endtask

  function automatic bit counts_only(hd_record_t rec, bit dir, longint stamp);
    hd_dir_state_t own = dir ? rec.state_line.dir1 : rec.state_line.dir0;
    hd_dir_state_t other = dir ? rec.state_line.dir0 : rec.state_line.dir1;
    return rec.state_line.state != FLOW_CLOSED && own.packets == 1 && other.packets == 0 &&
        rec.key_line.created == 64'(stamp) && rec.state_line.last_time == line_stamp(
        64'(stamp)
    );
  endfunction

  // ---------------------------------------------------------------------------
  // Retained copy scenarios
  // ---------------------------------------------------------------------------

  task automatic send_part(int flow_cell, bit dir, logic [31:0] seq, logic [31:0] ack,
                           byte stream[$], int from, int count, logic [7:0] flags = 8'h18);
    byte part[$];
    int handle;
    slice(stream, from, count, part);
    send_segment(flow_cell, dir, seq, ack, flags, part, 1, 65535, 1, handle);
  endtask

  task automatic send_changed(int flow_cell, bit dir, logic [31:0] seq, logic [31:0] ack,
                              byte stream[$], int from, int count, int at);
    byte part[$];
    int handle;
    slice(stream, from, count, part);
    part[at] = part[at] ^ 8'h20;
    send_segment(flow_cell, dir, seq, ack, 8'h18, part, 1, 65535, 1, handle);
  endtask

  task automatic send_empty(int flow_cell, bit dir, logic [31:0] seq, logic [31:0] ack,
                            logic [7:0] flags = 8'h10);
    byte none[$];
    int handle;
    send_segment(flow_cell, dir, seq, ack, flags, none, 1, 65535, 1, handle);
  endtask

  task automatic scenario_ret_classes();
    int flow_cell = 3;
    byte stream[$];
    logic [31:0] a = 32'h7000_0000;
    logic [31:0] b = 32'h7100_0000;
    model_start(flow_cell, established_record(flow_cell, a, b));
    deliver(flow_cell, CTX_FROM_HBM, model_rec[flow_cell], 1, 33);
    append_random(stream, 3000, "xyz");
    place(stream, 520, "evil");
    place(stream, 1450, "attack");
    place(stream, 130, "evil");
    place(stream, 610, "cat");

    // In order: appended and scanned
    send_part(flow_cell, 0, a + 1, b + 1, stream, 0, 1000);
    send_part(flow_cell, 0, a + 1 + 1000, b + 1, stream, 1000, 500);
    send_empty(flow_cell, 1, b + 1, a + 1 + 400);

    // At or above the acknowledgement point: compared; a changed copy is dropped
    send_part(flow_cell, 0, a + 1 + 500, b + 1, stream, 500, 200);
    send_changed(flow_cell, 0, a + 1 + 450, b + 1, stream, 450, 100, 30);

    // Straddling the acknowledgement point, wholly below it, and a keep-alive
    send_part(flow_cell, 0, a + 1 + 300, b + 1, stream, 300, 120);
    send_part(flow_cell, 0, a + 1 + 100, b + 1, stream, 100, 100);
    send_part(flow_cell, 0, a + 1 + 1499, b + 1, stream, 1499, 1, 8'h10);

    // Across the scan point: compared below it, appended and scanned above it
    send_part(flow_cell, 0, a + 1 + 1400, b + 1, stream, 1400, 200);

    // A read error is forwarded with a gap alert; a busy store drops
    ret_force[flow_cell].push_back(RET_ERROR);
    send_part(flow_cell, 0, a + 1 + 600, b + 1, stream, 600, 50);
    ret_force[flow_cell].push_back(RET_BUSY);
    send_part(flow_cell, 0, a + 1 + 600, b + 1, stream, 600, 50);

    // No payload below the scan point: forwarded as it is
    send_empty(flow_cell, 0, a + 1 + 800, b + 1);
    wait_quiet();
    check_hits(flow_cell);
    check_record(flow_cell);
  endtask

  task automatic scenario_ret_ack();
    int flow_cell = 4;
    byte stream[2][$];
    logic [31:0] a = 32'h0123_4000;
    logic [31:0] b = 32'h89AB_C000;
    model_start(flow_cell, established_record(flow_cell, a, b));
    deliver(flow_cell, CTX_FROM_HBM, model_rec[flow_cell], 1, 44);
    append_random(stream[0], 2000, "xyz");
    append_random(stream[1], 1500, "xyz");
    place(stream[1], 650, "kill");

    send_part(flow_cell, 0, a + 1, b + 1, stream[0], 0, 800);
    send_part(flow_cell, 1, b + 1, a + 1 + 800, stream[1], 0, 600);
    send_part(flow_cell, 0, a + 1 + 800, b + 1 + 300, stream[0], 800, 800);

    // An acknowledgement above the other direction's scan point is dropped
    // and moves nothing; its payload is not scanned
    send_part(flow_cell, 1, b + 1 + 600, a + 1 + 1700, stream[1], 600, 100);

    // A segment dropped by the store moves no acknowledgement point
    ret_force[flow_cell].push_back(RET_BUSY);
    send_part(flow_cell, 1, b + 1 + 400, a + 1 + 1600, stream[1], 400, 100);

    // A forwarded one does; an older acknowledgement moves nothing
    send_part(flow_cell, 1, b + 1 + 600, a + 1 + 1600, stream[1], 600, 300);
    send_part(flow_cell, 0, a + 1 + 1600, b + 1 + 100, stream[0], 1600, 100);
    send_part(flow_cell, 0, a + 1 + 1700, b + 1 + 900, stream[0], 1700, 300);
    wait_quiet();
    check_hits(flow_cell);
    check_record(flow_cell);
  endtask

  // The single alert of a reason among the events from index first on
  function automatic void check_alert(int first, hd_alert_e reason, bit dir, logic [31:0] seq,
                                      int length);
    hd_alert_body_t body;
    int found = 0;
    for (int i = first; i < events.size(); i++) begin
      if (events[i].hdr.kind != EVENT_ALERT || events[i].hdr.reason != 8'(reason)) continue;
      found++;
      body = hd_alert_body_t'(events[i].body);
      if (body.dir != 8'(dir) || body.seq != seq || body.length != SEQ_W'(length)) begin
        $display("ERROR: ",
                 "%s alert: dir %0d seq %h length %0d, expected dir %0d seq %h length %0d",
                 reason.name(), body.dir, body.seq, body.length, dir, seq, length);
        errors++;
      end
    end
    if (found != 1) begin
      $display("ERROR: ", "%0d %s alerts, expected 1", found, reason.name());
      errors++;
    end
  endfunction

  // Resends compared with the retained copy after a handshake, with nothing
  // acknowledged. A conflict alert gives the segment's own payload length,
  // also when the segment runs past the scan point, and a gap alert the
  // compared range.
  task automatic scenario_ret_alert_length();
    int flow_cell = 5;
    int handle;
    int first;
    byte stream[$];
    byte none[$];
    logic [31:0] a = 32'h5A00_0000;
    logic [31:0] b = 32'h5B00_0000;
    append_random(stream, 2500, "xyz");

    model_start(flow_cell, base_record(flow_cell));
    deliver(flow_cell, CTX_FRESH, model_rec[flow_cell]);
    send_segment(flow_cell, 0, a, 0, 8'h02, none, 1, 65535, 1, handle);
    send_segment(flow_cell, 1, b, a + 1, 8'h12, none, 1, 65535, 1, handle);
    send_segment(flow_cell, 0, a + 1, b + 1, 8'h10, none, 1, 65535, 1, handle);
    for (int part = 0; part < 4; part++) begin
      send_part(flow_cell, 0, a + 1 + 500 * part, b + 1, stream, 500 * part, 500);
    end
    wait_quiet();

    // 217 bytes below the scan point, one of them changed, and 26 above
    first = events.size();
    send_changed(flow_cell, 0, a + 1 + 1783, b + 1, stream, 1783, 243, 100);
    wait_quiet();
    check_alert(first, ALERT_CONFLICT, 0, a + 1 + 1783, 243);

    // Wholly below the scan point
    first = events.size();
    send_changed(flow_cell, 0, a + 1 + 1200, b + 1, stream, 1200, 300, 10);
    wait_quiet();
    check_alert(first, ALERT_CONFLICT, 0, a + 1 + 1200, 300);

    // A read error on 100 bytes below the scan point: forwarded, and the
    // 50 bytes above it are appended and scanned
    first = events.size();
    ret_force[flow_cell].push_back(RET_ERROR);
    send_part(flow_cell, 0, a + 1 + 1900, b + 1, stream, 1900, 150);
    wait_quiet();
    check_alert(first, ALERT_GAP, 0, a + 1 + 1900, 100);

    check_hits(flow_cell);
    check_record(flow_cell);
  endtask

  task automatic scenario_ret_window();
    int flow_cell = 6;
    byte stream[$];
    flow_item run;
    byte part[$];
    logic [31:0] a = 32'h0800_0FFF;
    logic [31:0] b = 32'h0900_0000;
    cfg.retain_window = RET_WINDOW_W'(2);
    model_start(flow_cell, established_record(flow_cell, a, b));
    deliver(flow_cell, CTX_FROM_HBM, model_rec[flow_cell], 1, 66);
    append_random(stream, 24000, "xyz");
    place(stream, 8390, "evil");
    place(stream, 12286, "cat");

    // Two pages from the acknowledgement point's page on; the third is refused
    for (int at = 0; at < 8400; at += 1400) begin
      send_part(flow_cell, 0, a + 1 + at, b + 1, stream, at, 1400);
    end
    send_empty(flow_cell, 1, b + 1, a + 1 + 4096);
    send_part(flow_cell, 0, a + 1 + 7000, b + 1, stream, 7000, 1400);

    // No page free: dropped, then taken on the retransmission
    ret_force[flow_cell].push_back(RET_FULL);
    send_part(flow_cell, 0, a + 1 + 8400, b + 1, stream, 8400, 1400);
    send_part(flow_cell, 0, a + 1 + 8400, b + 1, stream, 8400, 1400);
    wait_quiet();

    // Read-back frames are always delivered: the first slides the
    // acknowledgement point by whole pages, the second can't be kept at all
    plan_hold(flow_cell, HOLD_HELD, 7);
    send_part(flow_cell, 0, a + 1 + 10000, b + 1, stream, 10000, 600);
    run = plan_flow(flow_cell, SEGRSP_RUN, 0);
    slice(stream, 10000, 2400, part);
    plan_frame(run, 0, a + 1 + 10000, part, 0);
    slice(stream, 12400, 8200, part);
    plan_frame(run, 0, a + 1 + 12400, part, 0);
    plan_end(run, 0);
    send_part(flow_cell, 0, a + 1 + 9800, b + 1, stream, 9800, 200);
    wait_quiet();

    // The span starts again from the new scan point
    send_part(flow_cell, 0, a + 1 + 20600, b + 1, stream, 20600, 1000);
    send_part(flow_cell, 0, a + 1 + 20000, b + 1, stream, 20000, 100);
    wait_quiet();
    check_hits(flow_cell);
    check_record(flow_cell);
  endtask

  task automatic scenario_ret_wrap();
    int flow_cell = 7;
    byte stream[$];
    logic [31:0] a = 32'hFFFF_F800;
    logic [31:0] b = 32'hFFFF_FFF0;
    model_start(flow_cell, established_record(flow_cell, a, b));
    deliver(flow_cell, CTX_FROM_HBM, model_rec[flow_cell], 1, 77);
    append_random(stream, 4000, "xyz");
    place(stream, 2045, "attack");

    // Sequence numbers, pages and the acknowledgement point cross 2^32
    for (int at = 0; at < 3000; at += 700) begin
      send_part(flow_cell, 0, a + 1 + at, b + 1, stream, at, at + 700 > 3000 ? 3000 - at : 700);
    end
    send_empty(flow_cell, 1, b + 1, a + 1 + 2100);
    send_part(flow_cell, 0, a + 1 + 2100, b + 1, stream, 2100, 500);
    send_changed(flow_cell, 0, a + 1 + 2200, b + 1, stream, 2200, 300, 299);
    send_part(flow_cell, 0, a + 1 + 1900, b + 1, stream, 1900, 400);
    send_part(flow_cell, 0, a + 1 + 2999, b + 1, stream, 2999, 1, 8'h10);
    send_part(flow_cell, 0, a + 1 + 2900, b + 1, stream, 2900, 400);
    send_empty(flow_cell, 1, b + 1, a + 1 + 3400);
    send_empty(flow_cell, 1, b + 1, a + 1 + 3300);
    wait_quiet();
    check_hits(flow_cell);
    check_record(flow_cell);
  endtask

  // Expected span of an aged direction, as the completion carries it
  function automatic void model_ret_age(int flow_cell, int tag);
    hd_ret_done_t done = '0;
    for (int d = 0; d < 2; d++) begin
      hd_dir_state_t dir_state = d ? model_rec[flow_cell].state_line.dir1 :
          model_rec[flow_cell].state_line.dir0;
      if (cfg.retain_age != 0 && dir_state.retainer != 0 &&
          RET_TICK_W'(ret_tick - dir_state.ack_tick) >= cfg.retain_age) begin
        done.released[d] = 1'b1;
        done.span[d] = span_of(dir_state);
        dir_state.retainer = '0;
        dir_state.scan_page = '0;
        dir_state.ack_distance = '0;
        retained[flow_cell][d].delete();
      end
      if (d) model_rec[flow_cell].state_line.dir1 = dir_state;
      else model_rec[flow_cell].state_line.dir0 = dir_state;
    end
    expect_ret_done[tag] = done;
    expect_cpl[1000000+tag] = '{
        flow_cell: flow_cell,
        verdict: VERDICT_FORWARD,
        active: 1,
        has_frame: 0,
        strip: 0
    };
    expect_order[flow_cell].push_back(tag);
  endfunction

  task automatic scenario_ret_teardown();
    byte stream[$];
    logic [31:0] a = 32'h5000_0000;
    logic [31:0] b = 32'h6000_0000;
    append_random(stream, 2000, "xyz");

    // An RST at the scan point ends the flow, and both spans are released
    model_start(8, established_record(8, a, b));
    deliver(8, CTX_FROM_HBM, model_rec[8], 1, 88);
    send_part(8, 0, a + 1, b + 1, stream, 0, 500);
    send_part(8, 1, b + 1, a + 1 + 200, stream, 500, 300);
    send_empty(8, 0, a + 1 + 500, b + 1 + 100);
    send_empty(8, 0, a + 1 + 500, b + 1 + 100, 8'h14);
    wait_quiet();
    check_record(8);

    // A FIN each way: the acknowledgement of each FIN empties its span
    model_start(10, established_record(10, a, b));
    deliver(10, CTX_FROM_HBM, model_rec[10], 1, 100);
    send_part(10, 0, a + 1, b + 1, stream, 0, 700);
    send_part(10, 1, b + 1, a + 1 + 300, stream, 700, 400);
    send_empty(10, 0, a + 1 + 700, b + 1 + 400, 8'h11);
    send_empty(10, 1, b + 1 + 400, a + 1 + 701, 8'h11);
    send_empty(10, 0, a + 1 + 701, b + 1 + 401);
    wait_quiet();
    check_record(10);

    // Expiry ends the flow and releases what is left
    model_start(12, established_record(12, a, b));
    model_rec[12].state_line.last_time = line_stamp(time_ns);
    deliver(12, CTX_FROM_HBM, model_rec[12], 1, 120);
    send_part(12, 0, a + 1, b + 1, stream, 0, 900);
    wait_quiet();
    time_ns = time_ns + 64'(cfg.timeout_established) * 64'd1024 + 64'd10;
    expect_cpl[1000000+21] = '{
        flow_cell: 12,
        verdict: VERDICT_FORWARD,
        active: 0,
        has_frame: 0,
        strip: 0
    };
    expect_order[12].push_back(21);
    model_rec[12].state_line.state = FLOW_CLOSED;
    model_ret_release(12);
    send_task(12, TASK_EXPIRY, 21);
    wait_quiet();
    check_record(12);

    // RETAIN_AGE: a direction is released once its point is that old
    cfg.retain_age = RET_TICK_W'(3);
    model_start(14, established_record(14, a, b));
    deliver(14, CTX_FROM_HBM, model_rec[14], 1, 140);
    send_part(14, 0, a + 1, b + 1, stream, 0, 600);
    send_part(14, 1, b + 1, a + 1 + 100, stream, 600, 200);
    wait_quiet();
    ret_tick = ret_tick + RET_TICK_W'(2);
    model_ret_age(14, 31);
    send_task(14, TASK_RET_AGE, 31);
    wait_quiet();
    send_empty(14, 1, b + 1 + 200, a + 1 + 300);
    wait_quiet();
    ret_tick = ret_tick + RET_TICK_W'(1);
    model_ret_age(14, 32);
    send_task(14, TASK_RET_AGE, 32);
    wait_quiet();
    check_record(14);

    // Later retransmissions of the released direction are stripped
    send_part(14, 1, b + 1 + 50, a + 1 + 300, stream, 650, 100);
    wait_quiet();
    check_record(14);
  endtask

  // In-order segments of a holding flow: the append is decided before the
  // segment store's advance, so a refused append leaves the held frames held,
  // and a conflict after the append takes the append back
  task automatic scenario_ret_hold();
    int flow_cell = 5;
    byte stream[$];
    byte part[$];
    flow_item run;
    logic [31:0] a = 32'h2000_0000;
    logic [31:0] b = 32'h2100_0000;
    cfg.retain_window = RET_WINDOW_W'(2);
    model_start(flow_cell, established_record(flow_cell, a, b));
    deliver(flow_cell, CTX_FROM_HBM, model_rec[flow_cell], 1, 55);
    append_random(stream, 14000, "xyz");
    place(stream, 5990, "evil");
    place(stream, 7010, "cat");
    place(stream, 12390, "attack");

    // Two pages of span, then a held frame past a hole
    for (int at = 0; at < 6000; at += 1000) begin
      send_part(flow_cell, 0, a + 1 + at, b + 1, stream, at, 1000);
    end
    plan_hold(flow_cell, HOLD_HELD, 3);
    send_part(flow_cell, 0, a + 1 + 7000, b + 1, stream, 7000, 600);

    // Past RETAIN_WINDOW: dropped with no advance; taken once the point moves
    send_part(flow_cell, 0, a + 1 + 6000, b + 1, stream, 6000, 2500);
    wait_quiet();
    send_empty(flow_cell, 1, b + 1, a + 1 + 4096);
    run = plan_flow(flow_cell, SEGRSP_RUN, 0);
    slice(stream, 7000, 600, part);
    plan_frame(run, 0, a + 1 + 7000, part, 0);
    plan_end(run, 0);
    send_part(flow_cell, 0, a + 1 + 6000, b + 1, stream, 6000, 1000);
    wait_quiet();

    // No page free: dropped with no advance, then taken on the retransmission
    plan_hold(flow_cell, HOLD_HELD, 4);
    send_part(flow_cell, 0, a + 1 + 8000, b + 1, stream, 8000, 400);
    ret_force[flow_cell].push_back(RET_FULL);
    send_part(flow_cell, 0, a + 1 + 7600, b + 1, stream, 7600, 400);
    wait_quiet();
    run = plan_flow(flow_cell, SEGRSP_RUN, 0);
    slice(stream, 8000, 400, part);
    plan_frame(run, 0, a + 1 + 8000, part, 0);
    plan_end(run, 0);
    send_part(flow_cell, 0, a + 1 + 7600, b + 1, stream, 7600, 400);
    wait_quiet();

    // A conflict after an append within the scan page keeps the old span
    plan_hold(flow_cell, HOLD_HELD, 6);
    send_part(flow_cell, 0, a + 1 + 9000, b + 1, stream, 9000, 200);
    void'(plan_flow(flow_cell, SEGRSP_CONFLICT, 1));
    send_part(flow_cell, 0, a + 1 + 8400, b + 1, stream, 8400, 600);
    wait_quiet();
    check_record(flow_cell);
    run = plan_flow(flow_cell, SEGRSP_RUN, 0);
    slice(stream, 9000, 200, part);
    plan_frame(run, 0, a + 1 + 9000, part, 0);
    plan_end(run, 0);
    send_part(flow_cell, 0, a + 1 + 8400, b + 1, stream, 8400, 600);
    send_part(flow_cell, 0, a + 1 + 8500, b + 1, stream, 8500, 100);
    wait_quiet();

    // One that crossed into a new page gives back its pages, and the old
    // bytes are still compared
    send_empty(flow_cell, 1, b + 1, a + 1 + 9100);
    plan_hold(flow_cell, HOLD_HELD, 7);
    send_part(flow_cell, 0, a + 1 + 12400, b + 1, stream, 12400, 200);
    void'(plan_flow(flow_cell, SEGRSP_CONFLICT, 1));
    send_part(flow_cell, 0, a + 1 + 9200, b + 1, stream, 9200, 3200);
    wait_quiet();
    check_record(flow_cell);
    send_part(flow_cell, 0, a + 1 + 9150, b + 1, stream, 9150, 50);
    run = plan_flow(flow_cell, SEGRSP_RUN, 0);
    slice(stream, 12400, 200, part);
    plan_frame(run, 0, a + 1 + 12400, part, 0);
    plan_end(run, 0);
    send_part(flow_cell, 0, a + 1 + 9200, b + 1, stream, 9200, 3200);
    wait_quiet();

    // One that opened the span empties it again
    send_empty(flow_cell, 1, b + 1, a + 1 + 12600);
    plan_hold(flow_cell, HOLD_HELD, 8);
    send_part(flow_cell, 0, a + 1 + 13000, b + 1, stream, 13000, 100);
    void'(plan_flow(flow_cell, SEGRSP_CONFLICT, 1));
    send_part(flow_cell, 0, a + 1 + 12600, b + 1, stream, 12600, 400);
    wait_quiet();
    check_record(flow_cell);
    run = plan_flow(flow_cell, SEGRSP_RUN, 0);
    slice(stream, 13000, 100, part);
    plan_frame(run, 0, a + 1 + 13000, part, 0);
    plan_end(run, 0);
    send_part(flow_cell, 0, a + 1 + 12600, b + 1, stream, 12600, 400);
    wait_quiet();
    if (expect_window_drops != 1 || expect_full_drops != 1) begin
      $display("ERROR: ",
               "scenario expected one window drop and one full drop, model has %0d and %0d",
               expect_window_drops, expect_full_drops);
      errors++;
    end
    check_hits(flow_cell);
    check_record(flow_cell);
  endtask

  // Give-backs after a conflict. The span keeps its bytes, so an equal
  // retransmission passes and a changed one is dropped. A give-back that
  // lost the old scan page's entry empties the span, and the next
  // retransmission is stripped.
  task automatic scenario_ret_undo();
    int flow_cell = 6;
    byte stream[$];
    byte part[$];
    flow_item run;
    logic [31:0] a = 32'h3000_0f00;
    logic [31:0] b = 32'h3100_0000;
    model_start(flow_cell, established_record(flow_cell, a, b));
    deliver(flow_cell, CTX_FROM_HBM, model_rec[flow_cell], 1, 56);
    append_random(stream, 20000, "xyz");
    place(stream, 2500, "evil");
    place(stream, 9100, "cat");

    for (int at = 0; at < 6000; at += 1000) begin
      send_part(flow_cell, 0, a + 1 + at, b + 1, stream, at, 1000);
    end
    wait_quiet();

    // Two new pages given back
    plan_hold(flow_cell, HOLD_HELD, 3);
    send_part(flow_cell, 0, a + 1 + 14000, b + 1, stream, 14000, 300);
    void'(plan_flow(flow_cell, SEGRSP_CONFLICT, 1));
    send_part(flow_cell, 0, a + 1 + 6000, b + 1, stream, 6000, 8000);
    wait_quiet();
    check_record(flow_cell);
    send_part(flow_cell, 0, a + 1 + 2000, b + 1, stream, 2000, 1500);
    send_changed(flow_cell, 0, a + 1 + 5000, b + 1, stream, 5000, 1000, 999);
    wait_quiet();
    check_record(flow_cell);

    // The run is taken on the next in-order segment
    run = plan_flow(flow_cell, SEGRSP_RUN, 0);
    slice(stream, 14000, 300, part);
    plan_frame(run, 0, a + 1 + 14000, part, 0);
    plan_end(run, 0);
    send_part(flow_cell, 0, a + 1 + 6000, b + 1, stream, 6000, 8000);
    wait_quiet();
    check_record(flow_cell);

    // A lost entry empties the span
    send_empty(flow_cell, 1, b + 1, a + 1 + 12000);
    undo_lose = 1;
    plan_hold(flow_cell, HOLD_HELD, 4);
    send_part(flow_cell, 0, a + 1 + 17000, b + 1, stream, 17000, 200);
    void'(plan_flow(flow_cell, SEGRSP_CONFLICT, 1));
    send_part(flow_cell, 0, a + 1 + 14300, b + 1, stream, 14300, 2700);
    wait_quiet();
    check_record(flow_cell);
    send_part(flow_cell, 0, a + 1 + 13000, b + 1, stream, 13000, 1000);
    wait_quiet();
    if (undo_lose != 0) begin
      $display("ERROR: ", "the give-back that loses its entry was not reached");
      errors++;
    end
    check_hits(flow_cell);
    check_record(flow_cell);
  endtask

  // SYN payloads: the first is scanned and not retained, so its resend is
  // stripped. A repeated SYN's payload is compared where the span holds its
  // bytes and stripped otherwise.
  // A Fast Open SYN leaves without its payload, and the client's resend of
  // those bytes after the handshake is scanned and retained in order.
  // Repeated SYNs with payload leave stripped wherever they lie.
  task automatic scenario_ret_syn();
    int handle;
    byte stream[$];
    byte part[$];
    byte none[$];
    hd_snapshot_t rsp;
    logic [31:0] a = 32'h3000_0000;
    logic [31:0] b = 32'h3100_0000;
    append_random(stream, 1000, "xyz");
    place(stream, 4, "evil");

    model_start(11, base_record(11));
    deliver(11, CTX_FRESH, model_rec[11]);
    slice(stream, 0, 20, part);
    send_segment(11, 0, a, 0, 8'h02, part, 1, 65535, 1, handle);
    send_segment(11, 1, b, a + 1, 8'h12, none, 1, 65535, 1, handle);
    send_segment(11, 0, a + 1, b + 1, 8'h10, none, 1, 65535, 1, handle);
    wait_quiet();
    snapshot(11, rsp);
    if (rsp.record.state_line.dir0.next_seq != a + 1 || got_hits[11].size() != 0) begin
      $display("ERROR: ", "SYN payload moved the scan point to %h or was scanned (%0d hits)",
               rsp.record.state_line.dir0.next_seq, got_hits[11].size());
      errors++;
    end
    send_segment(11, 0, a + 1, b + 1, 8'h18, part, 1, 65535, 1, handle);
    send_segment(11, 0, a, 0, 8'h02, part, 1, 65535, 1, handle);
    wait_quiet();
    snapshot(11, rsp);
    if (rsp.record.state_line.dir0.retainer == 0 || rsp.record.state_line.dir0.next_seq != a + 21 ||
        got_hits[11].size() == 0) begin
      $display("ERROR: ", "resent SYN payload: retainer %0d, scan point %h, %0d hits",
               rsp.record.state_line.dir0.retainer, rsp.record.state_line.dir0.next_seq,
               got_hits[11].size());
      errors++;
    end
    check_hits(11);
    check_record(11);

    // Repeated SYNs at the ISN inside the span, changed, past the scan
    // point and at another sequence number, before and after the
    // acknowledgement
    model_start(13, base_record(13));
    deliver(13, CTX_FRESH, model_rec[13]);
    send_segment(13, 0, a, 0, 8'h02, none, 1, 65535, 1, handle);
    send_segment(13, 1, b, a + 1, 8'h12, none, 1, 65535, 1, handle);
    send_segment(13, 0, a + 1, b + 1, 8'h10, none, 1, 65535, 1, handle);
    send_part(13, 0, a + 1, b + 1, stream, 0, 400);
    slice(stream, 0, 300, part);
    send_segment(13, 0, a, 0, 8'h02, part, 1, 65535, 1, handle);
    part[100] = part[100] ^ 8'h20;
    send_segment(13, 0, a, 0, 8'h02, part, 1, 65535, 1, handle);
    slice(stream, 0, 500, part);
    send_segment(13, 0, a, 0, 8'h02, part, 1, 65535, 1, handle);
    slice(stream, 5, 100, part);
    send_segment(13, 0, a + 5, 0, 8'h02, part, 1, 65535, 1, handle);
    wait_quiet();
    send_empty(13, 1, b + 1, a + 201);
    slice(stream, 0, 300, part);
    send_segment(13, 0, a, 0, 8'h02, part, 1, 65535, 1, handle);
    wait_quiet();
    check_hits(13);
    check_record(13);
  endtask

  // SYN and SYN-ACK payloads under each verdict. A dropped frame changes no
  // state; a kept one leaves stripped, with the verdict as its floor.
  task automatic scenario_syn_data();
    int handle;
    byte part[$];
    byte none[$];
    hd_snapshot_t rsp;
    logic [31:0] a = 32'h5000_0000;
    logic [31:0] b = 32'h5100_0000;
    append_text(part, "xxkillxxevilxx");

    cfg.syn_data_verdict = VERDICT_DROP;
    model_start(4, base_record(4));
    deliver(4, CTX_FRESH, model_rec[4]);
    send_segment(4, 0, a, 0, 8'h02, part, 1, 65535, 1, handle);
    wait_quiet();
    snapshot(4, rsp);
    if (rsp.record.state_line.state != FLOW_NEW || rsp.record.state_line.dir0.packets != 0) begin
      $display("ERROR: ", "dropped SYN changed the context: state %s, %0d packets",
               rsp.record.state_line.state.name(), rsp.record.state_line.dir0.packets);
      errors++;
    end
    send_segment(4, 0, a, 0, 8'h02, none, 1, 65535, 1, handle);
    send_segment(4, 1, b, a + 1, 8'h12, part, 1, 65535, 1, handle);
    wait_quiet();
    snapshot(4, rsp);
    if (rsp.record.state_line.state != FLOW_SYN_SENT ||
        rsp.record.state_line.dir1.flags.isn_valid) begin
      $display("ERROR: ", "dropped SYN-ACK changed the context: state %s",
               rsp.record.state_line.state.name());
      errors++;
    end
    send_segment(4, 1, b, a + 1, 8'h12, none, 1, 65535, 1, handle);
    send_segment(4, 0, a + 1, b + 1, 8'h10, none, 1, 65535, 1, handle);
    send_segment(4, 0, a, 0, 8'h02, part, 1, 65535, 1, handle);
    send_segment(4, 0, a + 1, b + 1, 8'h18, part, 1, 65535, 1, handle);
    wait_quiet();
    check_hits(4);
    check_record(4);

    // Forwarded without payload: the drop pattern in it is not seen until
    // the client sends the bytes again
    cfg.syn_data_verdict = VERDICT_FORWARD;
    model_start(5, base_record(5));
    deliver(5, CTX_FRESH, model_rec[5]);
    send_segment(5, 0, a, 0, 8'h02, part, 1, 65535, 1, handle, 7);
    send_segment(5, 1, b, a + 1, 8'h12, part, 1, 65535, 1, handle, 7);
    send_segment(5, 0, a + 1, b + 1, 8'h10, none, 1, 65535, 1, handle);
    wait_quiet();
    snapshot(5, rsp);
    if (rsp.record.state_line.state != FLOW_ESTABLISHED ||
        rsp.record.state_line.verdict != VERDICT_FORWARD ||
        rsp.record.state_line.dir1.next_seq != b + 1 || got_hits[5].size() != 0) begin
      $display("ERROR: ", "stripped handshake: state %s, verdict %s, responder at %h, %0d hits",
               rsp.record.state_line.state.name(), rsp.record.state_line.verdict.name(),
               rsp.record.state_line.dir1.next_seq, got_hits[5].size());
      errors++;
    end
    send_segment(5, 1, b + 1, a + 1, 8'h18, part, 1, 65535, 1, handle);
    send_segment(5, 0, a + 1, b + 1 + part.size(), 8'h18, part, 1, 65535, 1, handle);
    wait_quiet();
    check_hits(5);
    check_record(5);

    // With the mirror verdict, on a SYN-ACK without its SYN
    cfg.syn_data_verdict = VERDICT_MIRROR;
    model_start(6, base_record(6));
    deliver(6, CTX_FRESH, model_rec[6]);
    send_segment(6, 1, b, a + 1, 8'h12, part, 1, 65535, 1, handle);
    send_segment(6, 0, a + 1, b + 1, 8'h10, none, 1, 65535, 1, handle);
    wait_quiet();
    if (got_syn_data != 6 || got_stripped != 0) begin
      $display("ERROR: ", "%0d SYN data frames and %0d stripped, expected 6 and 0", got_syn_data,
               got_stripped);
      errors++;
    end
    check_hits(6);
    check_record(6);
  endtask

  // SYN-ACKs in SYN_SENT and SYN_RCVD that acknowledge other than the
  // initiator's ISN plus one are dropped with an alert, and every one at the
  // ISN plus one sets the responder's ISN again
  task automatic scenario_synack_ack();
    int handle;
    byte part[$];
    byte none[$];
    hd_snapshot_t rsp;
    byte stream[$];
    logic [31:0] a = 32'h6000_0000;
    logic [31:0] b = 32'h6100_0000;
    logic [31:0] c = 32'h6180_0000;
    append_random(part, 20, "actkevil");
    append_random(stream, 60, "xyz");
    place(stream, 20, "evil");

    model_start(7, base_record(7));
    deliver(7, CTX_FRESH, model_rec[7]);
    send_segment(7, 0, a, 0, 8'h02, part, 1, 65535, 1, handle);
    send_segment(7, 1, b, a + 21, 8'h12, none, 1, 65535, 1, handle);
    send_segment(7, 1, b, a + 2, 8'h12, part, 1, 65535, 1, handle);
    wait_quiet();
    snapshot(7, rsp);
    if (rsp.record.state_line.state != FLOW_SYN_SENT ||
        rsp.record.state_line.dir1.flags.isn_valid || rsp.record.state_line.dir1.packets != 0) begin
      $display("ERROR: ", "SYN-ACK of the payload taken: state %s, responder ISN valid %0b",
               rsp.record.state_line.state.name(), rsp.record.state_line.dir1.flags.isn_valid);
      errors++;
    end
    send_segment(7, 1, b, a + 1, 8'h12, none, 1, 65535, 1, handle);
    send_segment(7, 1, b, a + 100, 8'h12, none, 1, 65535, 1, handle);
    send_segment(7, 1, b, a + 1, 8'h12, part, 1, 65535, 1, handle);
    send_segment(7, 0, a + 1, b + 1, 8'h10, none, 1, 65535, 1, handle);
    send_part(7, 0, a + 1, b + 1, part, 0, 20);
    wait_quiet();
    snapshot(7, rsp);
    if (rsp.record.state_line.state != FLOW_ESTABLISHED || rsp.record.state_line.dir1.isn != b) begin
      $display("ERROR: ", "SYN-ACK at the ISN plus one: state %s, responder ISN %h",
               rsp.record.state_line.state.name(), rsp.record.state_line.dir1.isn);
      errors++;
    end
    check_hits(7);
    check_record(7);

    // Below the ISN plus one, in SYN_SENT and in SYN_RCVD
    model_start(8, base_record(8));
    deliver(8, CTX_FRESH, model_rec[8]);
    send_segment(8, 0, a, 0, 8'h02, none, 1, 65535, 1, handle);
    send_segment(8, 1, b, a, 8'h12, none, 1, 65535, 1, handle);
    wait_quiet();
    snapshot(8, rsp);
    if (rsp.record.state_line.state != FLOW_SYN_SENT ||
        rsp.record.state_line.dir1.flags.isn_valid || rsp.record.state_line.dir1.packets != 0) begin
      $display("ERROR: ", "SYN-ACK below the ISN plus one taken: state %s, responder ISN valid %0b",
               rsp.record.state_line.state.name(), rsp.record.state_line.dir1.flags.isn_valid);
      errors++;
    end
    send_segment(8, 1, b, a + 1, 8'h12, none, 1, 65535, 1, handle);
    send_segment(8, 1, b + 32'h100, a - 32'h400, 8'h12, none, 1, 65535, 1, handle);
    wait_quiet();
    snapshot(8, rsp);
    if (rsp.record.state_line.state != FLOW_SYN_RCVD || rsp.record.state_line.dir1.isn != b ||
        rsp.record.state_line.dir1.packets != 1) begin
      $display("ERROR: ", "SYN-ACK below the ISN plus one in SYN_RCVD: ISN %h, %0d packets",
               rsp.record.state_line.dir1.isn, rsp.record.state_line.dir1.packets);
      errors++;
    end
    send_segment(8, 0, a + 1, b + 1, 8'h10, none, 1, 65535, 1, handle);
    wait_quiet();
    if (got_synack_drops != 5 || got_syn_data != 2) begin
      $display("ERROR: ", "%0d SYN-ACK drops and %0d SYN data frames, expected 5 and 2",
               got_synack_drops, got_syn_data);
      errors++;
    end
    check_record(8);

    // A second SYN-ACK in SYN_RCVD with another ISN and scale replaces the
    // first, and the initiator's ACK of it completes the handshake
    model_start(9, base_record(9));
    deliver(9, CTX_FRESH, model_rec[9]);
    send_segment(9, 0, a, 0, 8'h02, none, 1, 65535, 1, handle, 7);
    send_segment(9, 1, b, a + 1, 8'h12, none, 1, 1000, 1, handle, 3);
    send_segment(9, 1, c, a + 1, 8'h12, none, 1, 2000, 1, handle, 5);
    send_segment(9, 0, a + 1, c + 1, 8'h10, none, 1, 65535, 1, handle);
    send_part(9, 1, c + 1, a + 1, stream, 0, 60);
    wait_quiet();
    snapshot(9, rsp);
    if (rsp.record.state_line.state != FLOW_ESTABLISHED || rsp.record.state_line.dir1.isn != c ||
        rsp.record.state_line.dir1.wscale != 4'd5 || rsp.record.state_line.dir1.next_seq != c + 61 ||
        got_hits[9].size() == 0) begin
      $display("ERROR: ", "second SYN-ACK: state %s, responder ISN %h, scale %0d, scan point %h",
               rsp.record.state_line.state.name(), rsp.record.state_line.dir1.isn,
               rsp.record.state_line.dir1.wscale, rsp.record.state_line.dir1.next_seq);
      errors++;
    end
    check_hits(9);
    check_record(9);

    // The same ISN again, without the scale option, after responder bytes
    // in SYN_RCVD: the scan point stays after the bytes, both scales become
    // 0, and the resent bytes leave stripped and unscanned. An ACK short of
    // the handshake opens the responder's window first, and the bytes carry
    // no ACK so that they don't complete the handshake.
    model_start(10, base_record(10));
    deliver(10, CTX_FRESH, model_rec[10]);
    send_segment(10, 0, a, 0, 8'h02, none, 1, 65535, 1, handle, 7);
    send_segment(10, 1, b, a + 1, 8'h12, none, 1, 1000, 1, handle, 3);
    send_empty(10, 0, a + 1, b, 8'h10);
    send_part(10, 1, b + 1, 0, stream, 0, 60, 8'h08);
    wait_quiet();
    snapshot(10, rsp);
    if (rsp.record.state_line.state != FLOW_SYN_RCVD ||
        rsp.record.state_line.dir1.next_seq != b + 61 || got_hits[10].size() != 1) begin
      $display("ERROR: ", "responder bytes in SYN_RCVD: state %s, scan point %h, %0d hits",
               rsp.record.state_line.state.name(), rsp.record.state_line.dir1.next_seq,
               got_hits[10].size());
      errors++;
    end
    send_segment(10, 1, b, a + 1, 8'h12, none, 1, 3000, 1, handle);
    wait_quiet();
    snapshot(10, rsp);
    if (rsp.record.state_line.state != FLOW_SYN_RCVD ||
        rsp.record.state_line.dir1.next_seq != b + 61 || rsp.record.state_line.dir0.wscale != 0 ||
        rsp.record.state_line.dir1.wscale != 0) begin
      $display("ERROR: ", "repeated SYN-ACK: state %s, scan point %h, scales %0d/%0d",
               rsp.record.state_line.state.name(), rsp.record.state_line.dir1.next_seq,
               rsp.record.state_line.dir0.wscale, rsp.record.state_line.dir1.wscale);
      errors++;
    end
    send_segment(10, 0, a + 1, b + 1, 8'h10, none, 1, 65535, 1, handle);
    send_part(10, 1, b + 1, a + 1, stream, 0, 60);
    wait_quiet();
    check_hits(10);
    check_record(10);
  endtask

  // Segments above the scan point before ESTABLISHED are dropped without a
  // hold request, and in-order bytes then are scanned but not retained
  task automatic scenario_early_drop();
    int handle;
    byte stream[$];
    byte part[$];
    byte none[$];
    logic [31:0] a = 32'h7700_0000;
    logic [31:0] b = 32'h7800_0000;
    append_random(stream, 600, "xyz");
    place(stream, 30, "evil");

    model_start(9, base_record(9));
    deliver(9, CTX_FRESH, model_rec[9]);
    send_segment(9, 0, a, 0, 8'h02, none, 1, 65535, 1, handle);
    send_part(9, 0, a + 101, 0, stream, 100, 50, 8'h08);
    send_empty(9, 0, a + 51, 0, 8'h01);
    send_segment(9, 1, b, a + 1, 8'h12, none, 1, 65535, 1, handle);
    send_part(9, 0, a + 201, b + 1, stream, 200, 50);
    // An acknowledgement short of the handshake opens the responder's window
    send_empty(9, 0, a + 1, b, 8'h10);
    send_part(9, 1, b + 51, a + 1, stream, 0, 40);
    send_empty(9, 1, b + 31, a + 1, 8'h11);
    wait_quiet();
    if (got_early_drops != 5 || got_held != 0 || got_oow != 0) begin
      $display("ERROR: ", "before ESTABLISHED: %0d early drops, %0d held, %0d out of window",
               got_early_drops, got_held, got_oow);
      errors++;
    end
    send_segment(9, 0, a + 1, b + 1, 8'h10, none, 1, 65535, 1, handle);
    plan_hold(9, HOLD_HELD, 6);
    send_part(9, 0, a + 301, b + 1, stream, 300, 50);
    wait_quiet();
    check_hits(9);
    check_record(9);

    // In order before the SYN-ACK: scanned, no append
    model_start(10, base_record(10));
    deliver(10, CTX_FRESH, model_rec[10]);
    send_segment(10, 0, a, 0, 8'h02, none, 1, 65535, 1, handle);
    send_part(10, 0, a + 1, 0, stream, 0, 100, 8'h08);
    wait_quiet();
    check_hits(10);
    check_record(10);
  endtask

  // A parked context holds no segments: above its scan point a segment is
  // dropped and counted, and in-order data is scanned and appended
  task automatic scenario_parked_drop();
    byte stream[$];
    hd_record_t rec;
    logic [31:0] a = 32'h8800_0000;
    logic [31:0] b = 32'h8900_0000;
    append_random(stream, 2000, "xyz");
    place(stream, 130, "evil");
    place(stream, 1210, "attack");

    rec = established_record(12, a, b);
    rec.state_line.flags.parked = 1'b1;
    model_start(12, rec);
    deliver(12, CTX_FROM_HALF_OPEN, model_rec[12]);
    send_part(12, 0, a + 1, b + 1, stream, 0, 500);
    send_part(12, 0, a + 1001, b + 1, stream, 1000, 300);
    send_part(12, 1, b + 101, a + 501, stream, 0, 200);
    send_empty(12, 0, a + 801, b + 1, 8'h11);
    send_part(12, 0, a + 501, b + 1, stream, 500, 500);
    wait_quiet();
    if (got_parked_drops != 3 || got_early_drops != 0) begin
      $display("ERROR: ", "parked context: %0d parked drops, %0d early drops", got_parked_drops,
               got_early_drops);
      errors++;
    end
    check_hits(12);
    check_record(12);

    // A cell that holds a slot after its retried insert is parked no longer,
    // although the record it was given still carries the flag
    rec = established_record(13, a, b);
    rec.state_line.flags.parked = 1'b1;
    model_start(13, rec);
    deliver(13, CTX_FROM_HALF_OPEN, model_rec[13], 1, 77);
    plan_hold(13, HOLD_HELD, 1);
    send_part(13, 0, a + 1001, b + 1, stream, 1000, 300);
    send_part(13, 0, a + 1, b + 1, stream, 0, 500);
    wait_quiet();
    if (got_parked_drops != 3) begin
      $display("ERROR: ", "a parked context with a slot dropped %0d segments",
               got_parked_drops - 3);
      errors++;
    end
    check_hits(13);
    check_record(13);
  endtask

  // A span whose only unacknowledged sequence number is a FIN holds no
  // retainer, and an aged span names its FIN
  task automatic scenario_ret_fin();
    byte stream[$];
    hd_snapshot_t rsp;
    logic [31:0] a = 32'h4000_0000;
    logic [31:0] b = 32'h4100_0000;
    append_random(stream, 2000, "xyz");

    // Data with the FIN, acknowledged up to the FIN and then past it
    model_start(15, established_record(15, a, b));
    deliver(15, CTX_FROM_HBM, model_rec[15], 1, 150);
    send_part(15, 0, a + 1, b + 1, stream, 0, 500, 8'h19);
    send_empty(15, 1, b + 1, a + 1 + 500);
    wait_quiet();
    snapshot(15, rsp);
    if (rsp.record.state_line.dir0.retainer != 0 || rsp.record.state_line.dir0.ack_distance != 1 ||
        rsp.record.state_line.dir0.next_seq != a + 502) begin
      $display("ERROR: ", "FIN left unacknowledged: retainer %0d, distance %0d, scan point %h",
               rsp.record.state_line.dir0.retainer, rsp.record.state_line.dir0.ack_distance,
               rsp.record.state_line.dir0.next_seq);
      errors++;
    end
    check_record(15);

    // Data, then the FIN alone, acknowledged in part, then up to the FIN
    send_part(15, 1, b + 1, a + 1 + 501, stream, 500, 700);
    send_empty(15, 1, b + 1 + 700, a + 1 + 501, 8'h11);
    send_empty(15, 0, a + 1 + 501, b + 1 + 300);
    wait_quiet();
    check_record(15);
    send_empty(15, 0, a + 1 + 501, b + 1 + 700);
    wait_quiet();
    snapshot(15, rsp);
    if (rsp.record.state_line.dir1.retainer != 0 || rsp.record.state_line.dir1.ack_distance != 1) begin
      $display("ERROR: ", "FIN alone left unacknowledged: retainer %0d, distance %0d",
               rsp.record.state_line.dir1.retainer, rsp.record.state_line.dir1.ack_distance);
      errors++;
    end
    check_record(15);

    // RETAIN_AGE on a span that ends in a FIN: the completion names the FIN
    cfg.retain_age = RET_TICK_W'(2);
    model_start(14, established_record(14, a, b));
    deliver(14, CTX_FROM_HBM, model_rec[14], 1, 140);
    send_part(14, 0, a + 1, b + 1, stream, 0, 800);
    send_empty(14, 0, a + 1 + 800, b + 1, 8'h11);
    send_empty(14, 1, b + 1, a + 1 + 100);
    wait_quiet();
    ret_tick = ret_tick + RET_TICK_W'(2);
    model_ret_age(14, 41);
    if (!expect_ret_done[41].released[0] || !expect_ret_done[41].span[0].fin ||
        expect_ret_done[41].span[0].scan_point != a + 801) begin
      $display("ERROR: ", "aged span with a FIN: %p", expect_ret_done[41]);
      errors++;
    end
    send_task(14, TASK_RET_AGE, 41);
    wait_quiet();
    check_record(14);
  endtask

  // Lane rate at 64 B frames carrying 10 bytes each, on 16 flows, with and
  // without an acknowledgement request per frame. Every frame carries new
  // bytes, and in both directions each acknowledges all the other's bytes.
  int rate_at[CELLS][2];

  task automatic rate_phase(string name, bit both, output real per_cycle);
    localparam int FRAMES_PER_CELL = 40;
    localparam int PAYLOAD = 10;
    int handle;
    int first_completed;
    longint start;
    byte part[$];
    first_completed = completed;
    start = cycle;
    for (int k = 0; k < FRAMES_PER_CELL; k++) begin
      for (int c = 0; c < CELLS; c++) begin
        bit d = both ? k[0] : 1'b0;
        logic [31:0] isn[2] = '{
            32'h1000_0000 + 32'(c) * 32'h0100_0000,
            32'h8000_0000 + 32'(c) * 32'h0100_0000
        };
        part.delete();
        append_random(part, PAYLOAD, "xyz");
        send_segment(c, d, isn[d] + 1 + 32'(rate_at[c][d]), isn[!d] + 1 + 32'(rate_at[c][!d]),
                     8'h18, part, 1, 65535, 1, handle);
        rate_at[c][d] += PAYLOAD;
      end
    end
    while (completed - first_completed < FRAMES_PER_CELL * CELLS) @(posedge clk);
    per_cycle = real'(FRAMES_PER_CELL * CELLS) / real'(cycle - start);
    $display(
        "RATE %s: %0d frames in %0d cycles, %0.4f per cycle per engine, %0.1f cycles per frame per lane",
        name, FRAMES_PER_CELL * CELLS, cycle - start, per_cycle, 2.0 / per_cycle);
  endtask

  task automatic scenario_ret_rate();
    // 148.8 Mpps at 425 MHz over 20 engines
    real need = 148.8 / 425.0 / 20.0;
    real got;
    int latency[2][2] = '{'{12, 4}, '{40, 40}};
    rate_mode = 1'b1;
    for (int c = 0; c < CELLS; c++) begin
      rate_at[c] = '{0, 0};
      model_start(c, established_record(
                  c, 32'h1000_0000 + 32'(c) * 32'h0100_0000, 32'h8000_0000 + 32'(c) * 32'h0100_0000
                  ));
      deliver(c, CTX_FROM_HBM, model_rec[c], 1, 200 + c);
    end
    wait_quiet();
    for (int l = 0; l < 2; l++) begin
      rate_append = latency[l][0];
      rate_other  = latency[l][1];
      for (int both = 0; both < 2; both++) begin
        string name = $sformatf(
            "%s, append after %0d cycles, acknowledgement after %0d",
            both ? "both directions" : "one direction",
            rate_append,
            rate_other
        );
        rate_phase(name, both[0], got);
        if (got < need) begin
          $display("ERROR: ", "%s: %0.4f frames per cycle per engine, need %0.4f", name, got, need);
          errors++;
        end
        wait_quiet();
      end
    end
    if (expect_stripped != 0 || expect_retx != 0) begin
      $display("ERROR: ", "rate frames were stripped (%0d) or compared (%0d)", expect_stripped,
               expect_retx);
      errors++;
    end
    for (int c = 0; c < CELLS; c++) check_record(c);
  endtask

  task automatic scenario_expiry_rejoin();
    hd_snapshot_t first;
    hd_snapshot_t second;
    int           handle;
    longint       stamp;
    int           counted = 0;
    int           restarted = 0;
    int           held = 0;
    bit           fresh_after;

    // Before the snapshot: counted in the closed context
    expire_cell(5, 21);
    rejoin_frame(5, 1'b0, handle, stamp);
    send_task(5, TASK_PACKET, handle);
    wait_quiet();
    snapshot(5, first);
    if (first.record.state_line.state != FLOW_CLOSED ||
        first.record.state_line.dir0.packets != 1 ||
        dir_bytes(
            first.record.state_line.dir0
        ) != 24 || first.record.state_line.last_time != line_stamp(
            64'(stamp)
        )) begin
      $display("ERROR: ", "frame before the snapshot not in the closed context %p",
               first.record.state_line);
      errors++;
    end

    // After the snapshot: a new flow of its own, untracked because its
    // first frame is no SYN
    rejoin_frame(5, 1'b1, handle, stamp);
    expect_untracked++;
    send_task(5, TASK_PACKET, handle);
    wait_quiet();
    snapshot(5, second);
    if (!counts_only(second.record, 1'b1, stamp)) begin
      $display("ERROR: ", "frame after the snapshot did not start a new flow %p",
               second.record.state_line);
      errors++;
    end

    // Frames offered 0 to 15 cycles ahead of the snapshot request
    for (int delay = 0; delay < 16; delay++) begin
      int flow_cell = 8 + delay % 8;
      end_residency(flow_cell);
      expire_cell(flow_cell, 100 + delay);
      rejoin_frame(flow_cell, 1'b1, handle, stamp);
      fork
        send_task(flow_cell, TASK_PACKET, handle);
        begin
          repeat (delay) @(posedge clk);
          fork
            snapshot(flow_cell, first);
            begin
              @(posedge clk);
              while (snap_bus.req_valid) begin
                held += int'(!snap_bus.req_ready);
                @(posedge clk);
              end
            end
          join
        end
      join
      wait_quiet();
      snapshot(flow_cell, second);
      fresh_after = counts_only(second.record, 1'b1, stamp);
      if (first.record.state_line.dir1.packets == 1) begin
        counted++;
        if (second.record !== first.record) begin
          $display("ERROR: ", "delay %0d: frame counted at the snapshot, then the context changed",
                   delay);
          errors++;
        end
      end else if (first.record.state_line.state == FLOW_CLOSED &&
                   first.record.state_line.dir1.packets == 0 && fresh_after) begin
        restarted++;
        expect_untracked++;
      end else begin
        $display("ERROR: ",
                 "delay %0d: frame not counted exactly once\n  at the snapshot %p\n  after %p",
                 delay, first.record.state_line, second.record.state_line);
        errors++;
      end
    end
    $display("%0d frames in the closed context, %0d in a new flow, %0d cycles of held snapshots",
             counted, restarted, held);
    if (counted == 0 || restarted == 0 || held == 0) begin
      $display("ERROR: ", "the frames did not cross the snapshot");
      errors++;
    end
  endtask

  // An expiry task judged at the time it entered the queue: one that waits
  // past the deadline for its context finds the flow active, and one queued
  // after the deadline expires it
  task automatic scenario_expiry_wait();
    int flow_cell = 6;
    hd_record_t rec;
    rec = established_record(flow_cell, 32'h600, 32'hE00);
    rec.state_line.last_time = line_stamp(time_ns);
    model_start(flow_cell, rec);
    expect_cpl[1000000+31] = '{
        flow_cell: flow_cell,
        verdict: VERDICT_FORWARD,
        active: 1,
        has_frame: 0,
        strip: 0
    };
    expect_order[flow_cell].push_back(31);
    send_task(flow_cell, TASK_EXPIRY, 31);
    repeat (20) @(posedge clk);
    time_ns = time_ns + 64'(cfg.timeout_established) * 64'd1024 + 64'd5000;
    repeat (20) @(posedge clk);
    deliver(flow_cell, CTX_FROM_HBM, rec, 1, 70);
    wait_quiet();
    check_record(flow_cell);

    time_ns = time_ns + 64'(cfg.timeout_established) * 64'd1024 + 64'd10;
    expect_cpl[1000000+32] = '{
        flow_cell: flow_cell,
        verdict: VERDICT_FORWARD,
        active: 0,
        has_frame: 0,
        strip: 0
    };
    expect_order[flow_cell].push_back(32);
    send_task(flow_cell, TASK_EXPIRY, 32);
    wait_quiet();
    model_rec[flow_cell].state_line.state = FLOW_CLOSED;
    check_record(flow_cell);
  endtask

  // Frames that run in the cell after an expiry and before the snapshot are
  // scanned as the continued stream: TCP in order, TCP that starts below
  // the scan point, and UDP
  task automatic expire_model(int flow_cell, int tag, logic [31:0] timeout);
    time_ns = (time_ns > 64'(next_time) ? time_ns : 64'(next_time)) + 64'(timeout) * 64'd1024 +
        64'd2048;
    expect_cpl[1000000+tag] = '{
        flow_cell: flow_cell,
        verdict: model_rec[flow_cell].state_line.verdict,
        active: 0,
        has_frame: 0,
        strip: 0
    };
    expect_order[flow_cell].push_back(tag);
    model_rec[flow_cell].state_line.state = FLOW_CLOSED;
    model_release_check(flow_cell);
    send_task(flow_cell, TASK_EXPIRY, tag);
    wait_quiet();
  endtask

  task automatic scenario_expiry_scan();
    int handle;
    byte part[$];
    hd_record_t rec;
    hd_snapshot_t rsp;

    // TCP, both directions
    rec = established_record(3, 32'h300, 32'hB00);
    rec.state_line.last_time = line_stamp(time_ns);
    model_start(3, rec);
    deliver(3, CTX_FROM_HBM, rec, 1, 61);
    append_text(part, "attack12");
    send_segment(3, 0, 32'h301, 32'hB01, 8'h18, part, 1, 65535, 1, handle);
    part.delete();
    append_text(part, "hello");
    send_segment(3, 1, 32'hB01, 32'h309, 8'h18, part, 1, 65535, 1, handle);
    wait_quiet();
    expire_model(3, 41, cfg.timeout_established);
    part.delete();
    append_text(part, "zzattackzz");
    send_segment(3, 0, 32'h309, 32'hB06, 8'h18, part, 1, 65535, 1, handle);
    part.delete();
    append_text(part, "lokill");
    send_segment(3, 1, 32'hB04, 32'h313, 8'h18, part, 1, 65535, 1, handle);
    wait_quiet();
    check_hits(3);
    snapshot(3, rsp);
    if (rsp.record.state_line.state != FLOW_CLOSED ||
        rsp.record.state_line.dir0.next_seq != 32'h313 ||
        rsp.record.state_line.dir1.next_seq != 32'hB0A ||
        rsp.record.state_line.verdict != VERDICT_DROP) begin
      $display("ERROR: ", "frames after the expiry: state %s, scan points %h/%h, verdict %s",
               rsp.record.state_line.state.name(), rsp.record.state_line.dir0.next_seq,
               rsp.record.state_line.dir1.next_seq, rsp.record.state_line.verdict.name());
      errors++;
    end
    check_record(3);

    // UDP
    rec = base_record(4);
    rec.state_line.state = FLOW_UDP;
    rec.state_line.dir0.isn = '1;
    rec.state_line.dir1.isn = '1;
    rec.state_line.last_time = line_stamp(time_ns);
    model_start(4, rec);
    deliver(4, CTX_FROM_HBM, rec, 1, 62);
    part.delete();
    append_text(part, "attackzz");
    send_segment(4, 0, 0, 0, 8'h00, part, 1, 65535, 1, handle, -1, 1);
    wait_quiet();
    expire_model(4, 42, cfg.timeout_udp);
    part.delete();
    append_text(part, "12345attack");
    send_segment(4, 0, 0, 0, 8'h00, part, 1, 65535, 1, handle, -1, 1);
    wait_quiet();
    if (expect_hits[4].size() != 6) begin
      $display("ERROR: ", "UDP model expects %0d hits, 6 intended", expect_hits[4].size());
      errors++;
    end
    check_hits(4);
    check_record(4);
  endtask

  // A repeated SYN-ACK with the ISN held leaves the responder's scan point,
  // so its resent bytes are not scanned again. A responder segment that
  // acknowledges the initiator's ISN plus one does not complete the
  // handshake, and the bytes it carries are scanned but not retained.
  task automatic scenario_synack_repeat();
    int handle;
    byte part[$];
    byte none[$];
    byte data[$];
    hd_snapshot_t rsp;
    logic [31:0] a = 32'h7000_0000;
    logic [31:0] b = 32'h7100_0000;
    append_text(part, "hello attack zz");
    append_random(data, 30, "xyz");
    place(data, 10, "evil");

    // Issue input: SYN, SYN-ACK, bytes, the SYN-ACK again, the bytes again
    model_start(5, base_record(5));
    deliver(5, CTX_FRESH, model_rec[5]);
    send_segment(5, 0, a, 0, 8'h02, none, 1, 65535, 1, handle);
    send_segment(5, 1, b, a + 1, 8'h12, none, 1, 65535, 1, handle);
    send_empty(5, 0, a + 1, b, 8'h10);
    send_segment(5, 1, b + 1, 0, 8'h08, part, 1, 65535, 1, handle);
    send_segment(5, 1, b, a + 1, 8'h12, none, 1, 65535, 1, handle);
    send_segment(5, 1, b + 1, 0, 8'h08, part, 1, 65535, 1, handle);
    wait_quiet();
    snapshot(5, rsp);
    if (rsp.record.state_line.state != FLOW_SYN_RCVD ||
        rsp.record.state_line.dir1.next_seq != b + 16 || got_hits[5].size() != 3) begin
      $display("ERROR: ", "repeated SYN-ACK: state %s, scan point %h, %0d hits, expected %h and 3",
               rsp.record.state_line.state.name(), rsp.record.state_line.dir1.next_seq,
               got_hits[5].size(), b + 16);
      errors++;
    end
    send_segment(5, 0, a + 1, b + 1, 8'h10, none, 1, 65535, 1, handle);
    send_part(5, 0, a + 1, b + 16, data, 0, 30);
    send_part(5, 1, b + 16, a + 31, data, 0, 30);
    wait_quiet();
    check_hits(5);
    check_record(5);

    // Responder bytes that acknowledge the initiator's ISN plus one leave
    // the flow in SYN_RCVD, with the initiator in either direction. Their
    // resend after the handshake leaves stripped.
    for (int initiator = 0; initiator < 2; initiator++) begin
      int flow_cell = 11 + initiator;
      bit responder = !initiator;
      model_start(flow_cell, base_record(flow_cell));
      deliver(flow_cell, CTX_FRESH, model_rec[flow_cell]);
      send_segment(flow_cell, initiator, a, 0, 8'h02, none, 1, 65535, 1, handle);
      send_segment(flow_cell, responder, b, a + 1, 8'h12, none, 1, 65535, 1, handle);
      send_empty(flow_cell, initiator, a + 1, b, 8'h10);
      send_segment(flow_cell, responder, b + 1, a + 1, 8'h18, part, 1, 65535, 1, handle);
      wait_quiet();
      snapshot(flow_cell, rsp);
      if (rsp.record.state_line.state != FLOW_SYN_RCVD ||
          rsp.record.key_line.flags[2] != initiator) begin
        $display("ERROR: ", "initiator %0d: responder bytes gave state %s, initiator flag %0b",
                 initiator, rsp.record.state_line.state.name(), rsp.record.key_line.flags[2]);
        errors++;
      end
      send_segment(flow_cell, initiator, a + 1, b + 1, 8'h10, none, 1, 65535, 1, handle);
      send_segment(flow_cell, responder, b + 1, a + 1, 8'h18, part, 1, 65535, 1, handle);
      wait_quiet();
      snapshot(flow_cell, rsp);
      if (rsp.record.state_line.state != FLOW_ESTABLISHED || rsp.record.key_line.flags[2]) begin
        $display("ERROR: ", "initiator %0d: handshake ACK gave state %s, initiator flag %0b",
                 initiator, rsp.record.state_line.state.name(), rsp.record.key_line.flags[2]);
        errors++;
      end
      check_hits(flow_cell);
      check_record(flow_cell);
    end
  endtask

  task automatic scenario_reread();
    int handle;
    byte none[$];
    byte part[$];
    hd_record_t table_rec;
    hd_record_t other_rec;
    hd_record_t responder_rec;
    hd_snapshot_t rsp;
    logic [63:0] old_time;
    // Cell 8: the ACK completes the half-open handshake, so the cell wins
    model_start(8, base_record(8));
    deliver(8, CTX_FRESH, model_rec[8]);
    send_segment(8, 0, 32'h100, 0, 8'h02, none, 1, 65535, 1, handle);
    send_segment(8, 1, 32'h900, 32'h101, 8'h12, none, 1, 65535, 1, handle);
    send_segment(8, 0, 32'h101, 32'h901, 8'h10, none, 0, 65535, 1, handle);
    model_rec[8].state_line.flags.reread_done = 1'b1;
    expect_events++;
    expect_reuse_ends++;
    send_task(8, TASK_PACKET, handle, 1);
    // Cell 10: the ACK does not complete it, so the table's record wins
    model_start(10, base_record(10));
    deliver(10, CTX_FRESH, model_rec[10]);
    send_segment(10, 0, 32'h5000, 0, 8'h02, none, 1, 65535, 1, handle);
    table_rec = established_record(10, 32'h7000, 32'h8000);
    append_random(part, 300, "attackevil");
    model_start(10, table_rec);
    model_rec[10].state_line.flags.reread_done = 1'b1;
    expect_events++;
    expect_alerts.push_back(ALERT_HALF_OPEN_LOST);
    send_segment(10, 0, 32'h7001, 32'h8001, 8'h18, part, 0, 65535, 1, handle);
    send_task(10, TASK_PACKET, handle, 1);
    // Cell 12: the responder's segment carries the handshake's numbers but
    // does not complete it, so the table's record wins
    model_start(12, base_record(12));
    deliver(12, CTX_FRESH, model_rec[12]);
    send_segment(12, 0, 32'h100, 0, 8'h02, none, 1, 65535, 1, handle);
    send_segment(12, 1, 32'h900, 32'h101, 8'h12, none, 1, 65535, 1, handle);
    responder_rec = established_record(12, 32'h100, 32'h900);
    model_start(12, responder_rec);
    model_rec[12].state_line.flags.reread_done = 1'b1;
    expect_events++;
    expect_alerts.push_back(ALERT_HALF_OPEN_LOST);
    send_segment(12, 1, 32'h901, 32'h101, 8'h10, none, 0, 65535, 1, handle);
    send_task(12, TASK_PACKET, handle, 1);
    repeat (200) @(posedge clk);
    if (expect_order[8].size() != 1 || expect_order[10].size() != 1 ||
        expect_order[12].size() != 1) begin
      $display("ERROR: ", "a reread task ran before its reread result");
      errors++;
    end
    other_rec = established_record(8, 32'h4444, 32'h5555);
    // The old flow's byte counts and last time: 1,000 bytes one way, and
    // three wraps, 77 bytes and a FIN the other
    other_rec.state_line.dir0.next_seq = 32'h4444 + 1001;
    other_rec.state_line.dir1.next_seq = 32'h5555 + 78;
    other_rec.state_line.dir1.wrap = 12'd3;
    other_rec.state_line.dir1.flags.fin_seen = 1'b1;
    while (time_ns < 64'd20000) @(posedge clk);
    old_time = time_ns - 64'd5000;
    other_rec.state_line.last_time = line_stamp(old_time);
    deliver(8, CTX_REREAD_FOUND, other_rec, 1, 1234);
    deliver(10, CTX_REREAD_FOUND, table_rec, 1, 4321);
    deliver(12, CTX_REREAD_FOUND, responder_rec, 1, 2222);
    wait_quiet();
    snapshot(8, rsp);
    if (!rsp.slot_valid || rsp.slot != SLOT_W'(1234)) begin
      $display("ERROR: ", "cell 8 slot %0d valid %0b, expected the table's slot", rsp.slot,
               rsp.slot_valid);
      errors++;
    end
    // The reused slot's write-back rewrites created, once
    if (!rsp.record.key_line.flags[1] ||
        rsp.record.key_line.created != model_rec[8].key_line.created) begin
      $display("ERROR: ", "cell 8 snapshot created mark %0b created %0d, expected 1 and %0d",
               rsp.record.key_line.flags[1], rsp.record.key_line.created,
               model_rec[8].key_line.created);
      errors++;
    end
    snapshot(8, rsp);
    if (rsp.record.key_line.flags[1]) begin
      $display("ERROR: ", "cell 8 second snapshot still marks created");
      errors++;
    end
    snapshot(10, rsp);
    if (rsp.record.key_line.flags[1]) begin
      $display("ERROR: ", "cell 10 marks created, but the table's record won");
      errors++;
    end
    if (!rsp.slot_valid || rsp.slot != SLOT_W'(4321)) begin
      $display("ERROR: ", "cell 10 slot %0d valid %0b, expected the table's slot", rsp.slot,
               rsp.slot_valid);
      errors++;
    end
    // Cell 8 ends the table's old record with a reuse record, cells 10 and
    // 12 raise the alert
    if (events.size() != 3) begin
      $display("ERROR: ", "expected a reuse record and two half-open-lost alerts, got %0d events",
               events.size());
      errors++;
    end
    foreach (events[i]) begin
      if (events[i].hdr.kind == EVENT_FLOW_END) begin
        hd_end_body_t body;
        body = hd_end_body_t'(events[i].body);
        if (events[i].hdr.reason != 8'(END_REUSE) || events[i].hdr.slot != 32'd1234) begin
          $display("ERROR: ", "flow-end record reason %0d slot %0d, expected reuse of slot 1234",
                   events[i].hdr.reason, events[i].hdr.slot);
          errors++;
        end
        // The record ends the table's old flow, so it carries that flow's counts
        if (body.dir0.tcp_flags != other_rec.state_line.dir0.tcp_flags ||
            body.dir1.tcp_flags != other_rec.state_line.dir1.tcp_flags ||
            body.dir0.packets != 32'(other_rec.state_line.dir0.packets) ||
            body.dir1.packets != 32'(other_rec.state_line.dir1.packets)) begin
          $display("ERROR: ", "reuse record flags %h/%h packets %0d/%0d, expected the old flow's",
                   body.dir0.tcp_flags, body.dir1.tcp_flags, body.dir0.packets, body.dir1.packets);
          errors++;
        end
        if (body.dir0.bytes != 64'd1000 || body.dir1.bytes != (64'd3 << 32) + 64'd76 ||
            body.last_time != {old_time[63:10], 10'h3FF} || body.last_time > events[i].hdr.time_ns)
        begin
          $display("ERROR: ",
                   "reuse record bytes %0d/%0d last time %0d at %0d, expected 1000/%0d and %0d",
                   body.dir0.bytes, body.dir1.bytes, body.last_time, events[i].hdr.time_ns,
                   (64'd3 << 32) + 64'd76, {old_time[63:10], 10'h3FF});
          errors++;
        end
      end
      if (events[i].hdr.kind == EVENT_ALERT && events[i].hdr.reason != ALERT_HALF_OPEN_LOST) begin
        $display("ERROR: ", "alert reason %0d, expected half-open lost", events[i].hdr.reason);
        errors++;
      end
    end
    check_record(8);
    check_record(10);
    check_record(12);
    check_hits(10);
  endtask

  // RSTs away from the scan point change nothing; the one at it tears down
  task automatic scenario_rst_ahead();
    int flow_cell = 14;
    int handle;
    int found;
    byte part[$];
    byte none[$];
    hd_snapshot_t rsp;
    logic [31:0] a = 32'h7777_0000;
    logic [31:0] b = 32'h8888_0000;
    logic [31:0] scan;
    model_start(flow_cell, established_record(flow_cell, a, b));
    deliver(flow_cell, CTX_FROM_HBM, model_rec[flow_cell], 1, 40);
    append_text(part, "xxxxxxxx");
    send_segment(flow_cell, 0, a + 1, b + 1, 8'h18, part, 1, 65535, 1, handle);
    scan = a + 9;
    // In window, 1000 bytes ahead of the scan point, with and without ACK
    send_segment(flow_cell, 0, scan + 1000, b + 1, 8'h04, none, 1, 65535, 1, handle);
    send_segment(flow_cell, 0, scan + 1000, b + 1, 8'h14, none, 1, 65535, 1, handle);
    // Past the window edge: dropped as out of window
    send_segment(flow_cell, 0, scan + 200000, b + 1, 8'h04, none, 1, 65535, 1, handle);
    // Below the other direction's scan point
    send_segment(flow_cell, 1, b + 1 - 10, scan, 8'h14, none, 1, 65535, 1, handle);
    // The data the RST jumped ahead of
    part.delete();
    append_text(part, "xxevilxxattackxx");
    send_segment(flow_cell, 0, scan, b + 1, 8'h18, part, 1, 65535, 1, handle);
    wait_quiet();
    snapshot(flow_cell, rsp);
    if (rsp.record.state_line.state != FLOW_ESTABLISHED ||
        rsp.record.state_line.dir0.flags.rst_seen || rsp.record.state_line.dir1.flags.rst_seen ||
        rsp.record.state_line.dir0.next_seq != scan + 16) begin
      $display("ERROR: ", "after the early RSTs: state %s, RST seen %0b/%0b, scan point %h",
               rsp.record.state_line.state.name(), rsp.record.state_line.dir0.flags.rst_seen,
               rsp.record.state_line.dir1.flags.rst_seen, rsp.record.state_line.dir0.next_seq);
      errors++;
    end
    found = 0;
    foreach (got_hits[flow_cell][i]) begin
      if (got_hits[flow_cell][i].dir == 0 && got_hits[flow_cell][i].pattern == 4 &&
          got_hits[flow_cell][i].offset == 8 + 5) begin
        found++;
      end
    end
    if (found != 1 || expect_oow != 1) begin
      $display("ERROR: ", "pattern evil reported %0d times at offset 13, %0d out of window", found,
               expect_oow);
      errors++;
    end
    check_record(flow_cell);
    // Exactly at the scan point
    send_segment(flow_cell, 0, scan + 16, b + 1, 8'h04, none, 1, 65535, 1, handle);
    // Data after the teardown leaves the context alone
    part.delete();
    append_text(part, "killkill");
    send_segment(flow_cell, 0, scan + 16, b + 1, 8'h18, part, 1, 65535, 1, handle);
    wait_quiet();
    snapshot(flow_cell, rsp);
    if (rsp.record.state_line.state != FLOW_CLOSED || !rsp.record.state_line.dir0.flags.rst_seen) begin
      $display("ERROR: ", "RST at the scan point: state %s, RST seen %0b",
               rsp.record.state_line.state.name(), rsp.record.state_line.dir0.flags.rst_seen);
      errors++;
    end
    check_hits(flow_cell);
    check_record(flow_cell);
  endtask

  // Counts the reported hits of one pattern in one cell
  function automatic int hits_of(int flow_cell, int pattern);
    int count = 0;
    foreach (got_hits[flow_cell][i]) count += int'(got_hits[flow_cell][i].pattern == pattern);
    return count;
  endfunction

  // Saves a mid-pattern flow, then resumes it in a new residency of its cell
  task automatic save_and_resume(int flow_cell, output hd_record_t saved);
    hd_snapshot_t rsp;
    wait_quiet();
    check_record(flow_cell);
    snapshot(flow_cell, rsp);
    saved = rsp.record;
    if (saved.state_line.dir0.astate == '0) begin
      $display("ERROR: ", "cell %0d saved at the root, not inside a pattern", flow_cell);
      errors++;
    end
    end_residency(flow_cell);
  endtask

  // A flow saved under load 0 restarts at the root under load 1, while one
  // saved and resumed under load 1 keeps its state
  task automatic scenario_reload();
    int stale = 0;
    int kept = 15;
    int handle;
    byte part[$];
    hd_record_t saved_stale;
    hd_record_t saved_kept;
    logic [31:0] a = 32'h9999_0000;
    logic [31:0] b = 32'hAAAA_0000;
    // Under load 0: "kil" at the end of the stream
    model_start(stale, established_record(stale, a, b));
    deliver(stale, CTX_FROM_HBM, model_rec[stale], 1, 50);
    append_text(part, "xxxxxxxxkil");
    send_segment(stale, 0, a + 1, b + 1, 8'h18, part, 1, 65535, 1, handle);
    save_and_resume(stale, saved_stale);
    if (saved_stale.state_line.load_number != LOAD_W'(0)) begin
      $display("ERROR: ", "saved under load number %0d, expected 0",
               saved_stale.state_line.load_number);
      errors++;
    end

    // A second load of the same image, so the old state numbers still mean
    // the same prefix
    load_number = LOAD_W'(1);
    load_automaton();
    repeat (3) @(posedge clk);

    // Under load 1 throughout
    model_start(kept, established_record(kept, a, b));
    deliver(kept, CTX_FROM_HBM, model_rec[kept], 1, 51);
    part.delete();
    append_text(part, "xxxxxxxxkil");
    send_segment(kept, 0, a + 1, b + 1, 8'h18, part, 1, 65535, 1, handle);
    save_and_resume(kept, saved_kept);
    if (saved_kept.state_line.load_number != LOAD_W'(1)) begin
      $display("ERROR: ", "saved under load number %0d, expected 1",
               saved_kept.state_line.load_number);
      errors++;
    end
    deliver(kept, CTX_FROM_HBM, saved_kept, 1, 51);
    part.delete();
    append_text(part, "lxxevilxx");
    send_segment(kept, 0, a + 12, b + 1, 8'h18, part, 1, 65535, 1, handle);

    // The flow saved under load 0 comes back
    deliver(stale, CTX_FROM_HBM, saved_stale, 1, 50);
    part.delete();
    append_text(part, "lxxevilxx");
    send_segment(stale, 0, a + 12, b + 1, 8'h18, part, 1, 65535, 1, handle);
    wait_quiet();

    if (hits_of(stale, 5) != 0 || hits_of(stale, 4) != 1) begin
      $display("ERROR: ", "stale flow: %0d kill and %0d evil hits, expected 0 and 1", hits_of(
               stale, 5), hits_of(stale, 4));
      errors++;
    end
    if (hits_of(kept, 5) != 1 || hits_of(kept, 4) != 1) begin
      $display("ERROR: ", "kept flow: %0d kill and %0d evil hits, expected 1 and 1", hits_of(
               kept, 5), hits_of(kept, 4));
      errors++;
    end
    check_hits(stale);
    check_hits(kept);
    check_record(stale);
    check_record(kept);
  endtask

  // A SYN-ACK on a fresh context rebuilds the initiator with scale 14
  task automatic scenario_synack();
    int flow_cell = 3;
    int handle;
    int oow;
    byte part[$];
    byte none[$];
    hd_snapshot_t rsp;
    logic [31:0] a = 32'hBBBB_0000;
    logic [31:0] b = 32'hCCCC_0000;
    model_start(flow_cell, base_record(flow_cell));
    deliver(flow_cell, CTX_FRESH, model_rec[flow_cell]);
    // SYN-ACK with scale 7 and a window of 1000 for the initiator
    send_segment(flow_cell, 1, b, a + 1, 8'h12, none, 1, 1000, 1, handle, 7);
    // The initiator's ACK opens 100 << 14 bytes for the responder
    send_segment(flow_cell, 0, a + 1, b + 1, 8'h10, none, 1, 100, 1, handle);
    // Initiator data within and past the SYN-ACK's unscaled window
    append_random(part, 600, "attackevil");
    send_segment(flow_cell, 0, a + 1, b + 1, 8'h18, part, 1, 100, 1, handle);
    send_segment(flow_cell, 0, a + 601, b + 1, 8'h18, part, 1, 100, 1, handle);
    oow = expect_oow;
    // Responder data ending 200,100 bytes on: inside 100 << 14 only, so it
    // goes to the segment store
    part.delete();
    append_random(part, 500, "attackevil");
    send_segment(flow_cell, 1, b + 1, a + 601, 8'h18, part, 1, 65535, 1, handle);
    part.delete();
    append_random(part, 100, "attackevil");
    plan_hold(flow_cell, HOLD_HELD, 4);
    send_segment(flow_cell, 1, b + 1 + 200000, a + 601, 8'h18, part, 1, 65535, 1, handle);
    wait_quiet();
    snapshot(flow_cell, rsp);
    if (rsp.record.state_line.state != FLOW_ESTABLISHED ||
        rsp.record.state_line.dir0.wscale != 4'd14 || rsp.record.state_line.dir1.wscale != 4'd7 ||
        rsp.record.state_line.dir1.next_seq != b + 501 || !rsp.record.state_line.holder_valid ||
        oow != 1 || expect_oow != 1) begin
      $display("ERROR: ", "rebuilt initiator: state %s, scales %0d/%0d, responder scan point %h",
               rsp.record.state_line.state.name(), rsp.record.state_line.dir0.wscale,
               rsp.record.state_line.dir1.wscale, rsp.record.state_line.dir1.next_seq);
      $display("ERROR: ", "out of window %0d then %0d, expected 1 and 1", oow, expect_oow);
      errors++;
    end
    check_hits(flow_cell);
    check_record(flow_cell);
  endtask


  // Direction 1 holds a bare FIN and the data before it, and reads both back
  // across the 2^32 wrap. A later hold of direction 0 is released when the
  // flow expires.
  task automatic store_fin_expiry();
    int flow_cell = 10;
    int handle;
    byte part[$];
    byte none[$];
    flow_item run;
    hd_record_t rec;
    logic [31:0] p = 32'h0000_1001;
    logic [31:0] q = 32'hFFFF_FFF1;
    rec = established_record(flow_cell, 32'h0000_1000, 32'hFFFF_FFF0);
    rec.state_line.last_time = line_stamp(time_ns);
    model_start(flow_cell, rec);
    deliver(flow_cell, CTX_FROM_HBM, rec, 1, 91);

    plan_hold(flow_cell, HOLD_HELD, 2);
    send_segment(flow_cell, 1, q + 50, p, 8'h11, none, 1, 65535, 1, handle);
    plan_hold(flow_cell, HOLD_HELD, 2);
    append_text(part, "xxxxxxxxxxxxxxxxxxxxxxxxxxxxxxxx");
    part = part[0:29];
    place(part, 0, "ck");
    place(part, 26, "evil");
    send_segment(flow_cell, 1, q + 20, p, 8'h18, part, 1, 65535, 1, handle);

    run = plan_flow(flow_cell, SEGRSP_RUN, 0);
    plan_frame(run, 1, q + 20, part, 0);
    plan_frame(run, 1, q + 50, none, 0, 0, 1);
    plan_end(run, 0);
    part.delete();
    append_text(part, "xxxxxxxxxxxxxxxxxxxxxxxxxxxxxxxx");
    part = part[0:19];
    place(part, 16, "atta");
    send_segment(flow_cell, 1, q, p, 8'h18, part, 1, 65535, 1, handle);
    wait_quiet();
    if (model_rec[flow_cell].state_line.state != FLOW_FIN_WAIT) begin
      $display("ERROR: ", "model state %s after the read-back FIN",
               model_rec[flow_cell].state_line.state.name());
      errors++;
    end

    plan_hold(flow_cell, HOLD_HELD, 6);
    part.delete();
    append_text(part, "xxxxxxxx");
    send_segment(flow_cell, 0, p + 100, q + 51, 8'h18, part, 1, 65535, 1, handle);
    wait_quiet();

    // Expiry closes the flow, which then gives its holder back
    time_ns = time_ns + 64'(cfg.timeout_closing) * 64'd1024 + 64'd10;
    void'(plan_flow(flow_cell, SEGRSP_DONE, 0));
    model_rec[flow_cell].state_line.state = FLOW_CLOSED;
    model_release_check(flow_cell);
    expect_cpl[1000000+21] = '{
        flow_cell: flow_cell,
        verdict: VERDICT_FORWARD,
        active: 0,
        has_frame: 0,
        strip: 0
    };
    expect_order[flow_cell].push_back(21);
    send_task(flow_cell, TASK_EXPIRY, 21);
    wait_quiet();
    check_hits(flow_cell);
    check_record(flow_cell);
  endtask

  // Holds, advances, read-back runs, an eviction and a release on one flow
  // whose sequence numbers and stream offsets both wrap during the run
  task automatic scenario_store();
    int flow_cell = 9;
    int handle;
    byte stream[$];
    byte part[$];
    byte none[$];
    flow_item run;
    hd_record_t rec;
    logic [31:0] p = 32'hFFFF_FF80;
    logic [31:0] q = 32'h5000_0001;
    rec = established_record(flow_cell, p + 32'd299, 32'h5000_0000);
    rec.state_line.dir0.next_seq = p;
    rec.state_line.dir0.wrap = WRAP_W'(2);
    rec.state_line.dir0.window = 16'hFFFF;
    model_start(flow_cell, rec);
    deliver(flow_cell, CTX_FROM_HBM, rec, 1, 90);
    // Patterns across the in-order segment and the first read-back frame,
    // across two overlapping frames, and split by a skipped range (no hit)
    append_random(stream, 600, "xyz");
    place(stream, 40, "evil");
    place(stream, 147, "attack");
    place(stream, 228, "evil");
    place(stream, 278, "ki");
    place(stream, 300, "ll");
    place(stream, 410, "cat");
    place(stream, 520, "kill");

    slice(stream, 0, 100, part);
    send_segment(flow_cell, 0, p, q, 8'h18, part, 1, 65535, 1, handle);

    // Held, then each refusal, then an overlap the store can't check
    plan_hold(flow_cell, HOLD_HELD, 5);
    slice(stream, 150, 80, part);
    send_segment(flow_cell, 0, p + 150, q, 8'h18, part, 1, 65535, 1, handle);
    plan_hold(flow_cell, HOLD_HOLES);
    plan_hold(flow_cell, HOLD_BYTES);
    plan_hold(flow_cell, HOLD_SHARE);
    plan_hold(flow_cell, HOLD_TABLE);
    slice(stream, 300, 40, part);
    repeat (4) send_segment(flow_cell, 0, p + 300, q, 8'h18, part, 1, 65535, 1, handle);
    plan_hold(flow_cell, HOLD_UNCHECKED);
    slice(stream, 160, 40, part);
    send_segment(flow_cell, 0, p + 160, q, 8'h18, part, 1, 65535, 1, handle);

    // In order with a holder: nothing to read, then a conflict
    void'(plan_flow(flow_cell, SEGRSP_NONE, 1));
    slice(stream, 100, 30, part);
    send_segment(flow_cell, 0, p + 100, q, 8'h18, part, 1, 65535, 1, handle);
    void'(plan_flow(flow_cell, SEGRSP_CONFLICT, 1));
    slice(stream, 130, 20, part);
    send_segment(flow_cell, 0, p + 130, q, 8'h18, part, 1, 65535, 1, handle);

    // The same segment again opens a run: overlapping frames, a frame
    // dropped for a conflict, a skipped range and a pattern across frames
    run = plan_flow(flow_cell, SEGRSP_RUN, 1);
    slice(stream, 150, 80, part);
    plan_frame(run, 0, p + 150, part, 0);
    slice(stream, 200, 60, part);
    plan_frame(run, 0, p + 200, part, 30);
    slice(stream, 240, 30, part);
    plan_frame(run, 0, p + 240, part, 20, 1);
    slice(stream, 260, 20, part);
    plan_frame(run, 0, p + 260, part, 0);
    plan_skip(run, 0, p + 280, 20);
    slice(stream, 300, 60, part);
    plan_frame(run, 0, p + 300, part, 0);
    plan_end(run, 1);
    slice(stream, 130, 20, part);
    send_segment(flow_cell, 0, p + 130, q, 8'h18, part, 1, 65535, 1, handle);
    wait_quiet();

    // Eviction: both directions' gaps, one frame, the holder given up
    run = plan_flow(flow_cell, SEGRSP_RUN, 1);
    plan_skip(run, 0, p + 360, 40);
    slice(stream, 400, 50, part);
    plan_frame(run, 0, p + 400, part, 0);
    plan_skip(run, 1, q, 100);
    plan_end(run, 0);
    model_evict(flow_cell, 3);
    expect_cpl[1000000+3] = '{
        flow_cell: flow_cell,
        verdict: VERDICT_FORWARD,
        active: 1,
        has_frame: 0,
        strip: 0
    };
    expect_order[flow_cell].push_back(3);
    send_task(flow_cell, TASK_EVICT, 3);
    wait_quiet();

    // An eviction of another flow's holder leaves this context without one
    void'(plan_flow(flow_cell, SEGRSP_DONE, 1));
    model_evict(flow_cell, 5);
    expect_cpl[1000000+5] = '{
        flow_cell: flow_cell,
        verdict: VERDICT_FORWARD,
        active: 1,
        has_frame: 0,
        strip: 0
    };
    expect_order[flow_cell].push_back(5);
    send_task(flow_cell, TASK_EVICT, 5);
    wait_quiet();

    // A new hold, then an RST at the scan point releases it
    plan_hold(flow_cell, HOLD_HELD, 9);
    slice(stream, 500, 40, part);
    send_segment(flow_cell, 0, p + 500, q + 100, 8'h18, part, 1, 65535, 1, handle);
    run = plan_flow(flow_cell, SEGRSP_RUN, 0);
    plan_skip(run, 0, p + 450, 50);
    plan_frame(run, 0, p + 500, part, 0);
    plan_end(run, 0);
    send_segment(flow_cell, 0, p + 450, q + 100, 8'h04, none, 1, 65535, 1, handle);
    wait_quiet();

    store_fin_expiry();
    $display("store: %0d holds, %0d flow requests, %0d credits, %0d read-back completions",
             hold_requests, flow_requests, credits, readback_done.size());

    if (max_ahead != 2) begin
      $display("ERROR: ", "deliveries reached %0d frames ahead, expected 2", max_ahead);
      errors++;
    end
    if (model_rec[flow_cell].state_line.dir0.wrap != WRAP_W'(3)) begin
      $display("ERROR: ", "model stream offset did not wrap");
      errors++;
    end
    check_hits(flow_cell);
    check_record(flow_cell);
  endtask

  // ---------------------------------------------------------------------------
  // Jobs of a write-back
  // ---------------------------------------------------------------------------

  // A job runs as a control task of kind RELEASE, tagged 1 when it ends the
  // flow, and completes without a frame
  task automatic send_job(int flow_cell, bit job_end);
    expect_cpl[1000000+int'(job_end)] = '{
        flow_cell: flow_cell,
        verdict: VERDICT_FORWARD,
        active: 1,
        has_frame: 0,
        strip: 0
    };
    expect_order[flow_cell].push_back(int'(job_end));
    @(negedge clk);
    snap_bus.job_valid = 1'b1;
    snap_bus.job_cell  = CELL_W'(flow_cell);
    snap_bus.job_end   = job_end;
    @(posedge clk);
    snap_bus.job_valid <= 1'b0;
  endtask

  // A release job sends the holder from its context and both scan points
  function automatic void model_release_job(int flow_cell);
    hd_state_line_t line = model_rec[flow_cell].state_line;
    flow_item plan;
    model_task_start(flow_cell);
    if (!line.holder_valid) return;
    plan = next_flow(flow_cell, SEGOP_RELEASE);
    expect_flow_req[flow_cell].push_back('{op: SEGOP_RELEASE, holder_valid: 1'b1,
                                         holder: line.holder, tag: 0, dir: 0,
                                         seq: line.dir0.next_seq, end_seq: line.dir1.next_seq});
    if (plan.status == SEGRSP_RUN) begin
      model_deliveries(flow_cell, plan);
    end else begin
      model_rec[flow_cell].state_line.holder_valid = plan.holding;
      if (!plan.holding) model_rec[flow_cell].state_line.holder = '0;
    end
  endfunction

  // An end job marks the flow untracked, and the close check gives back its
  // segments and spans
  function automatic void model_end_job(int flow_cell);
    model_task_start(flow_cell);
    model_rec[flow_cell].state_line.flags.untracked = 1'b1;
    model_release_check(flow_cell);
  endfunction

  // A refused insert's release job on a flow without a slot: its held frames
  // of both directions come back in order after their skipped ranges, are
  // scanned and leave, and the flow goes on without a holder. A frame that
  // the cell runs before the job is held in the same holder and released
  // with the others. An end job after a retry without a place marks a
  // holding flow with both spans retained untracked and releases them all.
  task automatic scenario_release_job();
    int flow_cell = 6;
    int handle;
    byte stream0[$];
    byte stream1[$];
    byte part[$];
    flow_item run;
    hd_record_t rec;
    logic [31:0] a = 32'h3000_0001;
    logic [31:0] b = 32'h7FFF_FFA1;

    rec = established_record(flow_cell, a - 1, b - 1);
    model_start(flow_cell, rec);
    deliver(flow_cell, CTX_FROM_HALF_OPEN, rec, 0, 0);
    append_random(stream0, 400, "xyz");
    append_random(stream1, 300, "xyz");
    place(stream0, 130, "evil");
    place(stream0, 210, "attack");
    place(stream1, 160, "kill");

    // Held above each scan point, leaving a gap before each
    plan_hold(flow_cell, HOLD_HELD, 9);
    slice(stream0, 100, 60, part);
    send_segment(flow_cell, 0, a + 100, b, 8'h18, part, 1, 65535, 1, handle);
    plan_hold(flow_cell, HOLD_HELD, 9);
    slice(stream1, 150, 40, part);
    send_segment(flow_cell, 1, b + 150, a, 8'h18, part, 1, 65535, 1, handle);
    wait_quiet();

    // A frame the cell takes ahead of the job joins the same holder
    plan_hold(flow_cell, HOLD_HELD, 9);
    slice(stream0, 200, 50, part);
    send_segment(flow_cell, 0, a + 200, b, 8'h18, part, 1, 65535, 1, handle);
    repeat (4) @(posedge clk);

    run = plan_flow(flow_cell, SEGRSP_RUN, 0);
    plan_skip(run, 0, a, 100);
    slice(stream0, 100, 60, part);
    plan_frame(run, 0, a + 100, part, 0);
    plan_skip(run, 0, a + 160, 40);
    slice(stream0, 200, 50, part);
    plan_frame(run, 0, a + 200, part, 0);
    plan_skip(run, 1, b, 150);
    slice(stream1, 150, 40, part);
    plan_frame(run, 1, b + 150, part, 0);
    plan_end(run, 0);
    model_release_job(flow_cell);
    send_job(flow_cell, 0);
    wait_quiet();
    check_hits(flow_cell);
    check_record(flow_cell);
    if (model_rec[flow_cell].state_line.holder_valid) begin
      $display("ERROR: ", "the model still holds segments after the release job");
      errors++;
    end

    // The flow goes on in order from the ends of the released ranges
    slice(stream0, 250, 50, part);
    send_segment(flow_cell, 0, a + 250, b, 8'h18, part, 1, 65535, 1, handle);
    wait_quiet();
    check_hits(flow_cell);
    check_record(flow_cell);

    // End job: both spans retained, a segment held
    flow_cell = 7;
    rec = established_record(flow_cell, a - 1, b - 1);
    model_start(flow_cell, rec);
    deliver(flow_cell, CTX_FROM_HALF_OPEN, rec, 0, 0);
    send_part(flow_cell, 0, a, b, stream0, 0, 120);
    send_part(flow_cell, 1, b, a + 20, stream1, 0, 90);
    plan_hold(flow_cell, HOLD_HELD, 4);
    slice(stream0, 200, 30, part);
    send_segment(flow_cell, 0, a + 200, b + 10, 8'h18, part, 1, 65535, 1, handle);
    wait_quiet();
    if (model_rec[flow_cell].state_line.dir0.retainer == '0 ||
        model_rec[flow_cell].state_line.dir1.retainer == '0) begin
      $display("ERROR: ", "the flow retains no span in one direction before its end");
      errors++;
    end
    run = plan_flow(flow_cell, SEGRSP_RUN, 0);
    plan_skip(run, 0, a + 120, 80);
    slice(stream0, 200, 30, part);
    plan_frame(run, 0, a + 200, part, 0);
    plan_end(run, 0);
    model_end_job(flow_cell);
    send_job(flow_cell, 1);
    wait_quiet();
    check_hits(flow_cell);
    check_record(flow_cell);
  endtask

  task automatic run_scenario();
    case (TEST)
      "inorder":          scenario_inorder();
      "retransmit":       scenario_retransmit();
      "window":           scenario_window();
      "rst":              scenario_rst();
      "lanes":            scenario_lanes();
      "order":            scenario_order();
      "snapshot":         scenario_snapshot();
      "wrap":             scenario_wrap();
      "control":          scenario_control();
      "reread":           scenario_reread();
      "rst_ahead":        scenario_rst_ahead();
      "reload":           scenario_reload();
      "synack":           scenario_synack();
      "store":            scenario_store();
      "expiry_rejoin":    scenario_expiry_rejoin();
      "ret_classes":      scenario_ret_classes();
      "ret_ack":          scenario_ret_ack();
      "ret_window":       scenario_ret_window();
      "ret_wrap":         scenario_ret_wrap();
      "ret_teardown":     scenario_ret_teardown();
      "ret_hold":         scenario_ret_hold();
      "ret_syn":          scenario_ret_syn();
      "syn_data":         scenario_syn_data();
      "synack_ack":       scenario_synack_ack();
      "early_drop":       scenario_early_drop();
      "parked_drop":      scenario_parked_drop();
      "ret_fin":          scenario_ret_fin();
      "ret_rate":         scenario_ret_rate();
      "ret_undo":         scenario_ret_undo();
      "ret_alert_length": scenario_ret_alert_length();
      "expiry_wait":      scenario_expiry_wait();
      "expiry_scan":      scenario_expiry_scan();
      "synack_repeat":    scenario_synack_repeat();
      "release_job":      scenario_release_job();
      default: begin
        $display("ERROR: ", "unknown scenario %s", TEST);
        errors++;
      end
    endcase
  endtask

  initial begin
    cfg = '0;
    cfg.enable = 1'b1;
    cfg.window_check = 1'b1;
    cfg.untracked_verdict = VERDICT_FORWARD;
    cfg.syn_data_verdict = VERDICT_MIRROR;
    cfg.timeout_established = 32'd1_000_000;
    cfg.timeout_closing = 32'd50_000;
    cfg.timeout_closed = 32'd10_000;
    cfg.timeout_udp = 32'd200_000;
    cfg.retain_window = RET_WINDOW_W'(RET_WINDOW_MAX);
    cfg.retain_age = '0;
    ret_tick = RET_TICK_W'(8'h5A);
    ret_bus.rsp = '0;
    time_ns = 64'd1000;
    load_number = '0;
    task_bus.valid = 1'b0;
    dlv_bus.valid = 1'b0;
    done_bus.valid = 1'b0;
    snap_bus.req_valid = 1'b0;
    snap_bus.job_valid = 1'b0;
    load_bus.valid = 1'b0;
    hold_bus.rsp = '0;
    flow_bus.rsp = '0;
    seg_dlv_bus.dlv = '0;
    for (int c = 0; c < CELLS; c++) begin
      flow_key[c] = '0;
      flow_key[c].ip_version = 8'd4;
      flow_key[c].addr_low = 128'h0a00_0001;
      flow_key[c].addr_high = 128'h0a00_0100 + c;
      flow_key[c].port_low = 16'd1024 + 16'(c);
      flow_key[c].port_high = 16'd80;
      flow_key[c].protocol = 8'd6;
    end

    add_pattern("attack", VERDICT_FORWARD);
    add_pattern("tack", VERDICT_FORWARD);
    add_pattern("ack", VERDICT_FORWARD);
    add_pattern("cat", VERDICT_FORWARD);
    add_pattern("evil", VERDICT_MIRROR);
    add_pattern("kill", VERDICT_DROP);
    foreach (patterns[p]) if (patterns[p].len() > max_pattern) max_pattern = patterns[p].len();
    build_automaton();
    init_store();

    repeat (5) @(posedge clk);
    rst_n <= 1'b1;
    @(posedge clk);
    load_automaton();
    repeat (3) @(posedge clk);

    run_scenario();
    wait_quiet();
    check_counters();
    check_store();
    check_ret();

    if (errors == 0) begin
      $display("RESULT: PASS engine_%s", TEST);
    end else begin
      $display("RESULT: FAIL engine_%s %0d errors", TEST, errors);
    end
    $finish;
  end

  always @(posedge clk) time_ns <= time_ns + 64'd2;

endmodule
