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
