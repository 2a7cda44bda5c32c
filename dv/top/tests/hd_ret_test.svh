// =============================================================================
// hd_ret_test.svh: retained-store set-up and checks for top tests
// =============================================================================

// Included in a test module after hd_ref_test.svh

function automatic string retain_counter_name(int index);
  case (index)
    INDEX_RETAIN_WINDOW_DROPS: return "RETAIN_WINDOW_DROPS";
    INDEX_RETAIN_FULL_DROPS:   return "RETAIN_FULL_DROPS";
    INDEX_RETAIN_BUSY_DROPS:   return "RETAIN_BUSY_DROPS";
    INDEX_ACK_AHEAD_DROPS:     return "ACK_AHEAD_DROPS";
    INDEX_STRIPPED:            return "STRIPPED";
    INDEX_RETAIN_CONFLICTS:    return "RETAIN_CONFLICTS";
    INDEX_RETAIN_RELEASES:     return "RETAIN_RELEASES";
    default:                   return "RETAIN_SLIDES";
  endcase
endfunction

longint unsigned retain_counters[RETAIN_COUNTERS];

// RETAIN_PAGES is taken at the table clear, so this runs before ref_start,
// and the model's store is made after it
task automatic retain_setup(int unsigned window, int unsigned pages, int unsigned age_units);
  h.wait_cycles(4);
  h.csr_write(CSR_RETAIN_PAGES, pages);
  h.csr_write(CSR_RETAIN_WINDOW, window);
  h.csr_write(CSR_RETAIN_AGE, age_units);
endtask

function automatic hd_ref_retain retain_model(int unsigned window, int unsigned pages,
                                              int unsigned age_units = 0, int unsigned tick = 0);
  hd_ref_retain store = new(window, pages);
  store.age_units = age_units;
  store.tick_ns   = tick;
  return store;
endfunction

task automatic read_retain_counters();
  for (int n = 0; n < RETAIN_COUNTERS; n++) begin
    bit [31:0] low;
    bit [31:0] high;
    h.csr_read(CSR_COUNTERS + 12'(8 * (INDEX_RETAIN_WINDOW_DROPS + n)), low);
    h.csr_read(CSR_COUNTERS + 12'(8 * (INDEX_RETAIN_WINDOW_DROPS + n) + 4), high);
    retain_counters[n] = {high, low};
  end
endtask

// The busy drops depend on timing, so a test that can meet them checks them
// itself and passes skip_busy
task automatic check_retain_counters(bit skip_busy = 1'b0);
  read_retain_counters();
  for (int n = 0; n < RETAIN_COUNTERS; n++) begin
    if (skip_busy && n + INDEX_RETAIN_WINDOW_DROPS == INDEX_RETAIN_BUSY_DROPS) continue;
    if (retain_counters[n] != model.retain.counters[n]) begin
      sb.error($sformatf(
               "counter %s = %0d, expected %0d",
               retain_counter_name(
                   INDEX_RETAIN_WINDOW_DROPS + n
               ),
               retain_counters[n],
               model.retain.counters[n]
               ));
    end
  end
endtask

// Model run, due releases, then every check of ref_check and the counters
// of the retained copy
task automatic ret_check(bit skip_busy = 1'b0, bit skip_errors = 1'b0);
  ref_run_model();
  model.retain.finish(model, longint'(h.time_ns));
  foreach (model.retain.open_text[i]) sb.error({"open release time: ", model.retain.open_text[i]});
  foreach (model.retain.errors[i]) sb.error({"model: ", model.retain.errors[i]});
  foreach (model.retain.notes[i]) sb.note({"model: ", model.retain.notes[i]});
  ref_compare(1'b1, 1'b1, skip_errors);
  check_retain_counters(skip_busy);
endtask

// Each frame that the model strips goes into a capture beside the frame
// that left for it, and Scapy checks its lengths and checksums
task automatic check_stripped();
  bytes_t pairs[$];
  string report[$];
  hd_frame sent[int];
  string path = $sformatf("build/capture/%s.pcap", h.test);
  foreach (h.tx_frames[i]) sent[h.tx_frames[i].id] = h.tx_frames[i];
  foreach (h.rx_frames[i]) begin
    int id = h.rx_frames[i].id;
    hd_ref_desc desc;
    if (!model.retain.outcome.exists(id) || model.retain.outcome[id] != RETAIN_STRIP) continue;
    desc = ref_parse(h.rx_frames[i].data, cfg);
    if (!sent.exists(id) || desc.payload_len == 0) continue;
    pairs.push_back(h.rx_frames[i].data);
    pairs.push_back(sent[id].data);
  end
  sb.note($sformatf("%0d stripped frames with payload left, checked from %s", pairs.size() / 2, path
          ));
  if (pairs.size() == 0) begin
    sb.error("no stripped frame with payload left to check");
    return;
  end
  if (!ref_check_capture(path, pairs, report)) begin
    foreach (report[i]) sb.error({"capture check: ", report[i]});
    if (report.size() == 0) sb.error("capture check gave no result");
  end else begin
    sb.note({"capture check: ", report[$]});
  end
endtask
