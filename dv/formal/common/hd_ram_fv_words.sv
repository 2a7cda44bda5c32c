// =============================================================================
// hd_ram_fv_words.sv: packed view of a flop RAM for proofs
// =============================================================================

// The proof tools take no reference into an unpacked array from another
// module, so the words are brought out packed through a bound instance.
module hd_ram_fv_words #(
    parameter int WIDTH = 32,
    parameter int DEPTH = 256
) (
    input logic [WIDTH-1:0] words[DEPTH]
);

  logic [DEPTH-1:0][WIDTH-1:0] packed_words;

  for (genvar word = 0; word < DEPTH; word++) begin : g_word
    assign packed_words[word] = words[word];
  end

endmodule
