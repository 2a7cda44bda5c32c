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

// A large table is cleared at 2^10 buckets and then given its size here,
// while the block is disabled. Its rows past the cleared ones hold no
// defined value until preload_records writes every fingerprint row of the
// new size, which leaves the table as a clear at that size would.
task automatic resize_table(int bucket_bits);
  bit [31:0] buckets;
  h.csr_write(CSR_TABLE_BUCKETS, 32'(bucket_bits));
  h.csr_read(CSR_TABLE_BUCKETS, buckets);
  if (buckets != 32'(bucket_bits)) begin
    sb.error($sformatf("TABLE_BUCKETS reads %0d after a write of %0d", buckets, bucket_bits));
  end
  cfg.table_bucket_bits = bucket_bits;
endtask

// The HBM model answers a read of a line that the block never wrote from
// the preload, so the records of a large table take no memory until written
class hd_table_backing extends hd_tb_backing;
  hd_ref_preload preload;
  bit [39:0]     base;
  int            flow_of[];  // flow number plus one by slot, 0 when free

  function new(hd_ref_preload source, bit [39:0] table_base, int slots);
    preload = source;
    base = table_base;
    flow_of = new[slots];
  endfunction

  virtual function bit line(bit [63:0] addr, output bit [AXI_MAX_DATA_W-1:0] data);
    longint offset = longint'(addr) - longint'(base);
    hd_ref_flow flow;
    data = '0;
    if (offset < 0 || offset >= 128 * longint'(flow_of.size())) return 1'b0;
    if (flow_of[offset/128] == 0) return 1'b0;
    flow = preload.context_of(flow_of[offset/128] - 1);
    data = offset[6] ? flow.state_line() : flow.key_line();
    return 1'b1;
  endfunction
endclass

hd_table_backing table_backing;

// Both lines of every placed flow are served by the HBM model, and the
// fingerprints go on chip through the testbench preload bound into the
// harness as u_preload. The block must be disabled.
task automatic preload_records(int flows, bit tcp_only, int mirror_every, int drop_every);
  preload = new(cfg, flows, tcp_only, model.load_number);
  preload.mirror_every = mirror_every;
  preload.drop_every = drop_every;
  table_backing = new(preload, TABLE_BASE, 2 << cfg.table_bucket_bits);
  for (int n = 0; n < flows; n++) begin
    hd_ref_desc desc = preload.describe(n);
    int slot = preload.place(n, desc);
    if (slot < 0) continue;
    table_backing.flow_of[slot] = n + 1;
    h.u_preload.mark(SLOT_W'(slot), desc.fp);
  end
  h.hbm_set_backing(table_backing);
  h.u_preload.load(cfg.table_bucket_bits);
  h.u_preload.forget();
  sb.note($sformatf("%0d flows preloaded, %0d found no free candidate slot",
                    preload.placed.size(), preload.unplaced));
endtask

// The model starts each flow with traffic from its stored context
task automatic model_preloaded(int numbers[$]);
  foreach (numbers[i]) begin
    hd_ref_desc desc = preload.describe(numbers[i]);
    model.seed(preload.context_of(numbers[i], desc));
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

