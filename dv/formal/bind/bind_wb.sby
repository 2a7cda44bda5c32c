# =============================================================================
# bind_wb.sby: write-back proof and cover
# =============================================================================

[tasks]
prove
cover

[options]
prove: mode prove
prove: depth 3
cover: mode cover
cover: depth 22

[engines]
smtbmc bitwuzla

[script]
read_slang --top hd_bind_wb_fv hd_pkg.sv hd_prio_enc.sv hd_arb_rr.sv hd_fifo.sv hd_bind_wb.sv hd_bind_wb_fv.sv
prep -top hd_bind_wb_fv
techmap t:$shiftx
opt_clean
setundef -anyseq

[files]
rtl/common/hd_pkg.sv
rtl/common/hd_prio_enc.sv
rtl/common/hd_arb_rr.sv
rtl/common/hd_fifo.sv
rtl/bind/hd_bind_wb.sv
dv/formal/bind/hd_bind_wb_fv.sv
