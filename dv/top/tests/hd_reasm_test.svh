// =============================================================================
// hd_reasm_test.svh: reassembly checks, capture and stream follow
// =============================================================================

// Included after hd_ref_test.svh

`include "dv/top/tests/hd_refuse_test.svh"

localparam string CAPTURE_DIR = "build/capture";

// -----------------------------------------------------------------------------
// Case file lines
// -----------------------------------------------------------------------------

// Flow IDs of the "B" (benign) or "A" (attack) lines of a case file
function automatic void case_flows(string lines[$], byte kind, ref bit flows[bit [31:0]]);
  foreach (lines[i]) begin
    bit [31:0] flow_id;
    if (lines[i].len() < 3 || lines[i][0] != kind) continue;
    void'($sscanf(lines[i].substr(2, lines[i].len() - 1), "%h", flow_id));
    flows[flow_id] = 1'b1;
  end
endfunction

// The generator's hits ("H" lines) against the model's, for every flow that
// the generator names benign or gives a hit
function automatic void check_generator_hits(string lines[$]);
  int want[string];
  int got[string];
  bit flows[bit [31:0]];
  int compared = 0;
  case_flows(lines, "B", flows);
  foreach (lines[i]) begin
    bit [31:0] flow_id;
    int dir;
    longint offset;
    int pattern;
    if (lines[i][0] != "H") continue;
    void'($sscanf(lines[i], "H %h %d %d %d", flow_id, dir, offset, pattern));
    want[$sformatf("%08x/%0d/%0d/%0d", flow_id, dir, offset, pattern)]++;
    flows[flow_id] = 1'b1;
  end
  foreach (model.blocks[b]) begin
    hd_ref_block block = model.blocks[b];
    if (!flows.exists(block.flow_id)) continue;
    foreach (block.pattern[e]) got[hd_ref_scoreboard::hit_text(block, e)]++;
  end
  foreach (want[k]) begin
    compared += want[k];
    if (!got.exists(k) || got[k] != want[k]) begin
      sb.error(
          $sformatf(
          "generator hit %s: model has %0d, generator %0d", k, got.exists(k) ? got[k] : 0, want[k]
          ));
    end
  end
  foreach (got[k]) if (!want.exists(k)) sb.error($sformatf("model hit %s not in the generator", k));
  sb.note($sformatf(
          "%0d generator hits compared with the model over %0d flows", compared, flows.size()));
endfunction

// -----------------------------------------------------------------------------
// Model run with the block's own decisions
// -----------------------------------------------------------------------------

// Evictions of the watermark come from the event ring, and refused inserts
// from the block's output. Where refusals are open, a frame that the model
// held and delivered but that never left was refused by the block at hold
// time (SHARE or TABLE), and the model is run again with that outcome.
task automatic reasm_run_model(bit refusals_open);
  model.seg.refusals_open = refusals_open;
  foreach (sb.got_events[i]) begin
    if (sb.got_events[i].hdr.kind == EVENT_EVICTION &&
        int'(sb.got_events[i].hdr.reason) == SEG_REASON_EVICT) begin
      model.seg.add_pending(sb.got_events[i]);
    end
  end
  refusal_run_model();
endtask

// Rings are drained first, because the model needs the block's evictions
task automatic reasm_check(string lines[$], bit refusals_open = 1'b0);
  drain_rings();
  reasm_run_model(refusals_open);
  sb.check_egress(model, h.tx_frames);
  sb.check_hits(model);
  sb.check_events(model);
  read_counters();
  sb.check_counters(model, counters);
  if (sb.errors != 0) show_counters();
  check_table();
  check_generator_hits(lines);
  sb.note($sformatf(
          "%0d frames in, %0d out, %0d compared, %0d hits, %0d events",
          h.rx_frames.size(),
          h.tx_frames.size(),
          sb.compared_frames,
          sb.compared_hits,
          sb.got_events.size()
          ));
  sb.note($sformatf(
          "model: %0d frames held, %0d still held, %0d refused by the block, peak %0d chunks, %0d releases, %0d evictions placed",
          model.seg.held_frames,
          model.seg.frames_still_held(
              model
          ),
          model.seg.refusals,
          model.seg.peak_chunks,
          model.seg.releases,
          model.seg.evictions_matched
          ));
endtask

// -----------------------------------------------------------------------------
// Capture and independent checks
// -----------------------------------------------------------------------------

function automatic void put_le32(int fd, bit [31:0] value);
  for (int i = 0; i < 4; i++) $fwrite(fd, "%c", value[8*i+:8]);
endfunction

// Ingress frames in arrival order, pcap with nanosecond times
task automatic write_capture(string path);
  int fd = $fopen(path, "wb");
  if (fd == 0) begin
    sb.error($sformatf("cannot write %s", path));
    return;
  end
  put_le32(fd, 32'hA1B2_3C4D);
  put_le32(fd, 32'h0004_0002);
  put_le32(fd, 0);
  put_le32(fd, 0);
  put_le32(fd, 65535);
  put_le32(fd, 1);
  foreach (h.rx_frames[i]) begin
    hd_frame frame = h.rx_frames[i];
    put_le32(fd, 32'(frame.ts / 1_000_000_000));
    put_le32(fd, 32'(frame.ts % 1_000_000_000));
    put_le32(fd, 32'(frame.data.size()));
    put_le32(fd, 32'(frame.data.size()));
    foreach (frame.data[j]) $fwrite(fd, "%c", frame.data[j]);
  end
  $fclose(fd);
endtask

function automatic string key_hex(bit [327:0] key);
  string text = "";
  for (int j = 0; j < 41; j++) text = {text, $sformatf("%02x", key[327-8*j-:8])};
  return text;
endfunction

// Model streams of the benign flows and every flow ID the block wrote: in
// hit blocks, events (with the key of alert and flow-end bodies) and the
// key lines of the records that the table check found
task automatic write_expect(string path, bit benign[bit [31:0]]);
  int fd = $fopen(path, "w");
  if (fd == 0) begin
    sb.error($sformatf("cannot write %s", path));
    return;
  end
  foreach (model.flow_order[i]) begin
    hd_ref_flow flow = model.flows[model.flow_order[i]];
    if (!flow.desc.is_tcp || !benign.exists(flow.desc.flow_id)) continue;
    for (int dir = 0; dir < 2; dir++) begin
      string text = "";
      foreach (flow.dirs[dir].scanned[b])
      text = {text, $sformatf("%02x", flow.dirs[dir].scanned[b])};
      $fwrite(fd, "S %s %0d %s\n", key_to_text(flow.desc.key), dir, text == "" ? "-" : text);
    end
  end
  foreach (sb.got_blocks[b]) $fwrite(fd, "I %08x -\n", sb.got_blocks[b].flow_id);
  foreach (sb.got_events[e]) begin
    hd_event_t value = sb.got_events[e];
    hd_alert_body_t alert = hd_alert_body_t'(value.body);
    hd_end_body_t flow_end = hd_end_body_t'(value.body);
    string key = "-";
    if (value.hdr.kind == EVENT_ALERT) key = key_hex(alert.key);
    if (value.hdr.kind == EVENT_FLOW_END) key = key_hex(flow_end.key);
    $fwrite(fd, "I %08x %s\n", value.hdr.flow_id, key);
  end
  foreach (model.flow_order[i]) begin
    hd_ref_flow flow = model.flows[model.flow_order[i]];
    int slots[4] = '{
        2 * flow.desc.bucket1,
        2 * flow.desc.bucket1 + 1,
        2 * flow.desc.bucket2,
        2 * flow.desc.bucket2 + 1
    };
    if (!flow.record || flow.unchecked) continue;
    foreach (slots[s]) begin
      bit [511:0] line;
      string key = "";
      h.hbm_read_line(40'(slot_addr(slots[s])), line);
      if (!line[8*KEY_VALID]) continue;
      for (int j = 0; j < 41; j++) key = {key, $sformatf("%02x", line[8*(KEY_LAST_BYTE-j)+:8])};
      if (key != key_to_text(flow.desc.key)) continue;
      $fwrite(fd, "I %08x %s\n", line[8*KEY_FLOW_ID+:32], key);
    end
  end
  $fclose(fd);
endtask

// tshark's stream follow and zlib's crc32, run by the checker script; a
// checker that can't run fails the test
task automatic check_capture(bit benign[bit [31:0]]);
  string base = {CAPTURE_DIR, "/", h.test};
  string log_path = {base, ".check.log"};
  int status;
  int fd;
  string line;
  void'($system({"mkdir -p ", CAPTURE_DIR}));
  write_capture({base, ".pcap"});
  write_expect({base, ".expect"}, benign);
  status = $system({"python3 dv/tests/check_streams.py ", base, ".pcap ", base, ".expect > ",
                    log_path, " 2>&1"});
  fd = $fopen(log_path, "r");
  if (fd != 0) begin
    while ($fgets(line, fd) != 0) sb.note(line.substr(0, line.len() - 2));
    $fclose(fd);
  end
  if (status != 0) sb.error($sformatf("stream and flow ID check failed (status %0d)", status));
endtask
