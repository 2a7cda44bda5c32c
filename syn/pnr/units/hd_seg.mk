# =============================================================================
# hd_seg.mk: layout of the segment store, module by module
# =============================================================================
PNR_UNITS += hd_seg

PNR_MODULES.hd_seg := hd_seg_hold hd_seg_readback hd_seg_buckets hd_seg_chunks hd_seg_records \
  hd_seg_copy hd_seg_flight hd_seg_evict hd_seg_ports

# The holder table and the chunk records take 87 Mbit at full size, so the
# modules that hold them are taken at the sizes of the seg tests: 256 holders
# and 4,096 chunks. The allocator is taken at its full size.
PNR_PARAMS.hd_seg_hold    := HOLDER_BITS=8
PNR_PARAMS.hd_seg_buckets := HOLDER_BITS=8
PNR_PARAMS.hd_seg_records := CHUNK_BITS=12
PNR_PARAMS.hd_seg_chunks  := CHUNK_BITS=18

PNR_TESTS.hd_seg_hold     := seg_random seg_evict12 seg_order_random
PNR_TESTS.hd_seg_readback := seg_random seg_compare12 seg_pair_run
PNR_TESTS.hd_seg_buckets  := seg_evict12 seg_victim
PNR_TESTS.hd_seg_chunks   := seg_chunks_full
PNR_TESTS.hd_seg_records  := seg_random seg_holes
PNR_TESTS.hd_seg_copy     := seg_random seg_copy_age
PNR_TESTS.hd_seg_flight   := seg_random
PNR_TESTS.hd_seg_evict    := seg_evict12 seg_victim_read
PNR_TESTS.hd_seg_ports    := seg_random seg_slot_note

PNR_SHELL.hd_seg_hold     := dv/pnr/hd_seg_hold.sv
PNR_SHELL.hd_seg_buckets  := dv/pnr/hd_seg_buckets.sv
PNR_SHELL.hd_seg_records  := dv/pnr/hd_seg_records.sv
PNR_SHELL.hd_seg_chunks   := dv/pnr/hd_seg_chunks.sv
PNR_SHELL.hd_seg_readback := dv/pnr/hd_seg_readback.sv
