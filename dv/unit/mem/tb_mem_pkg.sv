// =============================================================================
// tb_mem_pkg.sv: shared constants of the hd_mem testbench
// =============================================================================

package tb_mem_pkg;
  import hd_pkg::*;

  localparam int CLIENTS = 5;
  localparam int TAGS = 64;

  localparam int CLIENT_CTX = 0;
  localparam int CLIENT_TABLE = 1;
  localparam int CLIENT_WB = 2;
  localparam int CLIENT_SEG = 3;
  localparam int CLIENT_TIMER = 4;

  localparam int TEST_FORWARD = 0;
  localparam int TEST_MERGE = 1;
  localparam int TEST_SAME_LINE = 2;
  localparam int TEST_ERROR = 3;
  localparam int TEST_SHARE = 4;
  localparam int TEST_BACKPRESSURE = 5;
  localparam int TEST_RANDOM = 6;
  localparam int TEST_RANDOM_ERROR = 7;
  localparam int TEST_CTX_ORDER = 8;
  localparam int TEST_RESET = 9;
  localparam int TEST_POISON_LANES = 10;
  localparam int TEST_LINE_ORDER = 11;

  typedef logic [LINE_W-1:0] line_t;

  function automatic string test_name(int test);
    case (test)
      TEST_FORWARD:      return "mem_forward";
      TEST_MERGE:        return "mem_merge";
      TEST_SAME_LINE:    return "mem_same_line";
      TEST_ERROR:        return "mem_error";
      TEST_SHARE:        return "mem_share";
      TEST_BACKPRESSURE: return "mem_backpressure";
      TEST_RANDOM_ERROR: return "mem_random_error";
      TEST_CTX_ORDER:    return "mem_ctx_order";
      TEST_RESET:        return "mem_reset";
      TEST_POISON_LANES: return "mem_poison_lanes";
      TEST_LINE_ORDER:   return "mem_line_order";
      default:           return "mem_random";
    endcase
  endfunction

endpackage
