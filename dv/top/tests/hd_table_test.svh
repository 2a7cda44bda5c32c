// =============================================================================
// hd_table_test.svh: flow records preloaded into HBM and on chip
// =============================================================================

// Included in a test module after hd_ref_test.svh, in a test that binds
// hd_tb_preload into the harness as u_preload

import hd_ref_table_pkg::*;

// -----------------------------------------------------------------------------
// Preloaded records
// -----------------------------------------------------------------------------

hd_ref_preload preload;

// Both lines of every placed flow go into the HBM model by back door, and
// the fingerprints on chip through the testbench preload bound into the
// harness as u_preload. The table must be cleared and the block disabled.
task automatic preload_records(int flows, bit tcp_only, int mirror_every, int drop_every);
  preload = new(cfg, flows, tcp_only, model.load_number);
  preload.mirror_every = mirror_every;
  preload.drop_every = drop_every;
  for (int n = 0; n < flows; n++) begin
    hd_ref_desc desc = preload.describe(n);
    int slot = preload.place(n, desc);
    hd_ref_flow flow;
    if (slot < 0) continue;
    flow = preload.context_of(n, desc);
    h.hbm_write_line(40'(slot_addr(slot)), flow.key_line());
    h.hbm_write_line(40'(slot_addr(slot) + 64), flow.state_line());
    h.u_preload.mark(SLOT_W'(slot), desc.fp);
  end
  h.u_preload.load();
  sb.note($sformatf("%0d flows preloaded, %0d found no free candidate slot",
                    preload.placed.size(), preload.unplaced));
endtask

// The model starts each flow with traffic from its stored context
task automatic model_preloaded(int numbers[$]);
  foreach (numbers[i]) begin
    hd_ref_desc desc = preload.describe(numbers[i]);
    if (model.flows.exists(desc.key_text)) continue;
    model.flows[desc.key_text] = preload.context_of(numbers[i], desc);
    model.flow_order.push_back(desc.key_text);
  end
endtask

// The parser must find the preloaded key, flow ID, buckets and fingerprint
// in a frame of the flow
function automatic void check_preload_key(int number, bytes_t frame);
  hd_ref_desc want = preload.describe(number);
  hd_ref_desc got = ref_parse(frame, cfg);
  if (got.key_text != want.key_text || got.flow_id != want.flow_id ||
      got.bucket1 != want.bucket1 || got.bucket2 != want.bucket2 || got.fp != want.fp) begin
    sb.error($sformatf("flow %0d: frame key %s flow %08x, preloaded %s flow %08x", number,
                       got.key_text, got.flow_id, want.key_text, want.flow_id));
  end
endfunction

