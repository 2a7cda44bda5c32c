`verilator_config
// =============================================================================
// unit.vlt: Verilator waivers for a unit linted on its own
// =============================================================================

// A unit's interface ports have no other side when the unit is the top, so
// half of each interface is undriven and half unread. The top build lints the
// same interfaces without this file.
lint_off -rule UNDRIVEN -file "*rtl/common/*_if.sv"
lint_off -rule UNUSEDSIGNAL -file "*rtl/common/*_if.sv"
