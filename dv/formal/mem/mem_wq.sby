# =============================================================================
# mem_wq.sby: write queue proof, a read returns the latest write
# =============================================================================

[tasks]
prove
cover

[options]
prove: mode prove
prove: depth 3
cover: mode cover
cover: depth 14

[engines]
smtbmc bitwuzla

[script]
read_slang --top hd_mem_wq_fv hd_pkg.sv hd_mem_pkg.sv hd_prio_enc.sv hd_fifo.sv hd_mem_pick_tree.sv hd_mem_pick.sv hd_mem_line_ram_flops.sv hd_ram_array_flops.sv hd_mem_wq.sv hd_mem_wq_fv.sv
prep -top hd_mem_wq_fv
techmap t:$shiftx
opt_clean
setundef -anyseq

[files]
rtl/common/hd_pkg.sv
rtl/mem/hd_mem_pkg.sv
rtl/common/hd_prio_enc.sv
rtl/common/hd_fifo.sv
rtl/mem/hd_mem_pick_tree.sv
rtl/mem/hd_mem_pick.sv
dv/formal/mem/hd_mem_line_ram_flops.sv
dv/formal/mem/hd_ram_array_flops.sv
rtl/mem/hd_mem_wq.sv
dv/formal/mem/hd_mem_wq_fv.sv
