# =============================================================================
# synth.tcl: gatesyn script for one module at the slow corner
# =============================================================================
# The make include sets the environment: SYNTH_TOP, SYNTH_FLISTS, SYNTH_SDC,
# SYNTH_LIBS (cell libraries first, macros last), SYNTH_DONT_USE, SYNTH_OUT and
# SYNTH_THREADS, and optionally SYNTH_BLACKBOXES, modules left as instances,
# SYNTH_PARAMETERS, NAME=VALUE words for the top's parameters, and
# SYNTH_STAGES, the folder of the inner stages that guide eqcheck.

# -----------------------------------------------------------------------------
# File lists
# -----------------------------------------------------------------------------
proc read_flist {path} {
  set words {}
  set handle [open $path r]
  foreach line [split [read $handle] "\n"] {
    regsub {//.*$} $line {} line
    regsub {#.*$} $line {} line
    foreach word $line {
      lappend words $word
    }
  }
  close $handle

  set files {}
  set includes {}
  set next {}
  foreach word $words {
    if {$next eq "-f"} {
      lassign [read_flist $word] nested_files nested_includes
      lappend files {*}$nested_files
      lappend includes {*}$nested_includes
      set next {}
    } elseif {$next eq "-I"} {
      lappend includes $word
      set next {}
    } elseif {$word in {-f -I}} {
      set next $word
    } elseif {[string match "+incdir+*" $word]} {
      lappend includes {*}[lrange [split $word +] 2 end]
    } elseif {[string match "-I*" $word]} {
      lappend includes [string range $word 2 end]
    } else {
      lappend files $word
    }
  }
  return [list $files $includes]
}

set top     $::env(SYNTH_TOP)
set out_dir $::env(SYNTH_OUT)

set sources {}
set include_dirs {}
foreach flist $::env(SYNTH_FLISTS) {
  lassign [read_flist $flist] files includes
  lappend sources {*}$files
  lappend include_dirs {*}$includes
}

# -----------------------------------------------------------------------------
# Libraries and design
# -----------------------------------------------------------------------------
set_thread_count $::env(SYNTH_THREADS)

foreach lib $::env(SYNTH_LIBS) {
  read_liberty $lib
}
set_dont_use $::env(SYNTH_DONT_USE)

set rtl_options [list -top $top]
foreach dir [lsort -unique $include_dirs] {
  lappend rtl_options -include $dir
}
if {[info exists ::env(SYNTH_BLACKBOXES)]} {
  foreach module $::env(SYNTH_BLACKBOXES) {
    lappend rtl_options -blackbox $module
  }
}
if {[info exists ::env(SYNTH_PARAMETERS)]} {
  foreach parameter $::env(SYNTH_PARAMETERS) {
    lappend rtl_options -parameter $parameter
  }
}
# A register may not hold its complement, so the netlist can be proved
# equivalent to the RTL register by register.
set_design_rules -same_polarity
set_reset_inputs rst_n

read_rtl {*}$rtl_options {*}$sources
read_sdc $::env(SYNTH_SDC)

# -----------------------------------------------------------------------------
# Build and reports
# -----------------------------------------------------------------------------
if {[info exists ::env(SYNTH_STAGES)] && $::env(SYNTH_STAGES) ne ""} {
  synthesize -stages $::env(SYNTH_STAGES)
} else {
  synthesize
}

write_netlist $out_dir/$top.v
report_results > $out_dir/results.rpt
report_cell_usage > $out_dir/cells.rpt
report_worst_slack -max -digits 1 > $out_dir/timing.rpt
report_tns -max -digits 1 >> $out_dir/timing.rpt
report_checks -path_count 10 -format end >> $out_dir/timing.rpt
report_checks -path_count 3 -digits 1 >> $out_dir/timing.rpt
report_checks -path_count 2000 -slack_max 0 -format end > $out_dir/failing.rpt
