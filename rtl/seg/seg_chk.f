rtl/seg/hd_seg_chk.sv
