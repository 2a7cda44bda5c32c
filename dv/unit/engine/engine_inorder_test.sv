// =============================================================================
// engine_inorder_test.sv: engine unit test, inorder scenario
// =============================================================================

module engine_inorder_test;
  hd_engine_tb #(.TEST("inorder")) tb ();
endmodule
