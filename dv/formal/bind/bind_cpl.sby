# =============================================================================
# bind_cpl.sby: completion merge proofs and cover
# =============================================================================

[tasks]
prove
prove_shipped
cover

[options]
prove: mode prove
prove: depth 3
prove_shipped: mode prove
prove_shipped: depth 3
cover: mode cover
cover: depth 24

[engines]
smtbmc bitwuzla

[script]
prove_shipped: read_slang --top hd_bind_cpl_fv -G MERGE_DEPTH=4 hd_pkg.sv hd_prio_enc.sv hd_arb_rr.sv hd_fifo.sv hd_bind_cpl.sv hd_bind_cpl_fv.sv
~prove_shipped: read_slang --top hd_bind_cpl_fv hd_pkg.sv hd_prio_enc.sv hd_arb_rr.sv hd_fifo.sv hd_bind_cpl.sv hd_bind_cpl_fv.sv
prep -top hd_bind_cpl_fv
techmap t:$shiftx
opt_clean
setundef -anyseq

[files]
rtl/common/hd_pkg.sv
rtl/common/hd_prio_enc.sv
rtl/common/hd_arb_rr.sv
rtl/common/hd_fifo.sv
rtl/bind/hd_bind_cpl.sv
dv/formal/bind/hd_bind_cpl_fv.sv
