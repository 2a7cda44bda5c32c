// =============================================================================
// hd_ref_pkg.sv: transaction-level reference model of the block
// =============================================================================

`timescale 1ns / 1ps

package hd_ref_pkg;
  import hd_pkg::*;
  import hd_tb_pkg::*;

  // Lint does not follow class members through handles
  /* verilator lint_off DECLFILENAME */
  /* verilator lint_off UNUSEDSIGNAL */
  /* verilator lint_off UNDRIVEN */
  `include "dv/top/model/hd_ref_frame.svh"
  `include "dv/top/model/hd_ref_parse.svh"
  `include "dv/top/model/hd_ref_automaton.svh"
  `include "dv/top/model/hd_ref_model.svh"
  `include "dv/top/model/hd_ref_seg.svh"
  `include "dv/top/model/hd_ref_check.svh"
  `include "dv/top/model/hd_ref_age.svh"
  `include "dv/top/model/hd_ref_refuse.svh"
  `include "dv/top/model/hd_ref_retain.svh"
  `include "dv/top/model/hd_ref_traffic.svh"
  /* verilator lint_on UNDRIVEN */
  /* verilator lint_on UNUSEDSIGNAL */
  /* verilator lint_on DECLFILENAME */

endpackage
