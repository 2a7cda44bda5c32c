rtl/seg/hd_seg_pkg.sv
rtl/seg/hd_seg_chunks.sv
rtl/seg/hd_seg_buckets.sv
rtl/seg/hd_seg_decide.sv
rtl/seg/hd_seg_commit.sv
rtl/seg/hd_seg_intake.sv
rtl/seg/hd_seg_walk.sv
rtl/seg/hd_seg_hold.sv
rtl/seg/hd_seg_copy.sv
rtl/seg/hd_seg_read.sv
rtl/seg/hd_seg_write.sv
rtl/seg/hd_seg_cmp.sv
rtl/seg/hd_seg_pair.sv
rtl/seg/hd_seg_evict.sv
rtl/seg/hd_seg_ports.sv
rtl/seg/hd_seg_records.sv
rtl/seg/hd_seg_flight.sv
rtl/seg/hd_seg_readback.sv
rtl/seg/hd_seg.sv
