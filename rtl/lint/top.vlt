`verilator_config
// =============================================================================
// top.vlt: Verilator waivers for the whole block
// =============================================================================

// The host master issues every burst with ID 0 and counts beats, so it reads
// neither the response IDs nor RLAST
lint_off -rule UNUSEDSIGNAL -file "*rtl/common/hd_axi_if.sv" -match "*'bid'*"
lint_off -rule UNUSEDSIGNAL -file "*rtl/common/hd_axi_if.sv" -match "*'rid'*"
lint_off -rule UNUSEDSIGNAL -file "*rtl/common/hd_axi_if.sv" -match "*'rlast'*"

// Register accesses are 32-bit aligned, so address bits [1:0] are not decoded
lint_off -rule UNUSEDSIGNAL -file "*rtl/common/hd_axil_if.sv" -match "*'awaddr'*"
lint_off -rule UNUSEDSIGNAL -file "*rtl/common/hd_axil_if.sv" -match "*'araddr'*"

// Control-task outcomes and tasks by slot belong to the timer wheel and the
// segment store, which are not built; their ports are held idle in hd_top
lint_off -rule UNUSEDSIGNAL -file "*rtl/common/hd_ctl_done_if.sv" -match "*'done'*"
lint_off -rule UNUSEDSIGNAL -file "*rtl/common/hd_slot_task_if.sv" -match "*'ready'*"
