rtl/seg/hd_seg_chk.sv
rtl/seg/hd_seg_buckets_chk.sv
