// =============================================================================
// ftab_stream.sv: flow table test top, streamed inserts and moves
// =============================================================================

module ftab_stream;
  ftab_tb #(.TEST("stream")) tb ();
endmodule
