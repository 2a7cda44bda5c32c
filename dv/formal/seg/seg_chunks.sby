# =============================================================================
# seg_chunks.sby: chunk allocator proof and cover
# =============================================================================

[tasks]
prove
cover

[options]
prove: mode prove
prove: depth 8
cover: mode cover
cover: depth 24

[engines]
smtbmc bitwuzla

[script]
read_slang --top hd_seg_chunks_fv hd_pkg.sv hd_seg_pkg.sv hd_prio_enc.sv hd_ram_1r1w.sv hd_seg_chunks.sv hd_ram_fv_words.sv hd_seg_chunks_fv.sv
prep -top hd_seg_chunks_fv
techmap t:$shiftx
opt_clean
setundef -anyseq

[files]
rtl/common/hd_pkg.sv
rtl/seg/hd_seg_pkg.sv
rtl/common/hd_prio_enc.sv
rtl/common/hd_ram_1r1w.sv
rtl/seg/hd_seg_chunks.sv
dv/formal/common/hd_ram_fv_words.sv
dv/formal/seg/hd_seg_chunks_fv.sv
