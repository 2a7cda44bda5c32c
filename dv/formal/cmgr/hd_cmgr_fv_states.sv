// =============================================================================
// hd_cmgr_fv_states.sv: packed view of the directory cell states
// =============================================================================

// The proof tools take no reference into an unpacked array from another
// module, so the bind streams the states into this packed port.
module hd_cmgr_fv_states #(
    parameter int DEPTH = 4
) (
    input logic [DEPTH-1:0][1:0] packed_states
);

endmodule
