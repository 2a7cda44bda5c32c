rtl/seg/hd_seg_chk.sv
rtl/seg/hd_seg_walk_chk.sv
rtl/seg/hd_seg_buckets_chk.sv
rtl/seg/hd_seg_flight_chk.sv
