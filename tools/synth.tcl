# Synthesis of one block at the slow corner
#
# Run from the project folder as
#   gatesyn tools/synth.tcl top=T reset=RESET files=LIST.f sdc=FILE out=DIR \
#     threads=N lib=FILE.. lef=FILE.. [param=NAME=VALUE..] [stages=DIR]
# stages= keeps the inner stages that guide the equivalence check.
# Liberty files are read in the order given: the standard cells first, since the
# first sets the units, then the macros.

set settings [dict create threads 1 lib {} lef {} param {}]
foreach word $argv {
  if {![regexp {^([a-z]+)=(.*)$} $word -> key value]} {
    error "synth.tcl: word '$word' is not key=value"
  }
  if {$key in {lib lef param}} {
    dict lappend settings $key $value
  } else {
    dict set settings $key $value
  }
}
foreach key {top reset files sdc out} {
  if {![dict exists $settings $key]} {
    error "synth.tcl: $key= is missing"
  }
}
set top [dict get $settings top]
set out [dict get $settings out]
file mkdir $out

# Expand a file list, with nested -f lists, into its sources
proc list_sources {list_file} {
  set sources {}
  set channel [open $list_file r]
  set words [read $channel]
  close $channel
  set nested 0
  foreach word $words {
    if {$word eq "-f"} {
      set nested 1
    } elseif {$nested} {
      lappend sources {*}[list_sources $word]
      set nested 0
    } else {
      lappend sources $word
    }
  }
  return $sources
}

# Read the libraries and the technology
puts "synth: reading [llength [dict get $settings lib]] Liberty files"
foreach lib [dict get $settings lib] {
  read_liberty $lib
}
foreach lef [dict get $settings lef] {
  read_lef $lef
}

# Cells the platform keeps out of synthesis
set_dont_use {sg13g2_lgcp_1 sg13g2_sighold sg13g2_slgcp_1 sg13g2_dfrbp_2}
set_thread_count [dict get $settings threads]

# Keep every register in its polarity, so netlists prove against the RTL
set_design_rules -same_polarity
set_reset_inputs [dict get $settings reset]

# Read the design and its constraints
set sources [list_sources [dict get $settings files]]
puts "synth: reading [llength $sources] sources for $top"
set overrides {}
foreach param [dict get $settings param] {
  puts "synth: parameter $param"
  lappend overrides -parameter $param
}
read_rtl -top $top {*}$overrides {*}$sources
read_sdc [dict get $settings sdc]

# Build for the clock of the constraints
puts "synth: synthesizing"
if {[dict exists $settings stages]} {
  synthesize -stages [dict get $settings stages]
} else {
  synthesize
}

# Write the netlist and the reports that tools/synth_report.py reads
write_netlist $out/$top.v
report_results > $out/results.rpt
report_checks -path_count 10 > $out/paths.rpt
report_checks -format end -path_count 200 > $out/endpoints.rpt
report_cell_usage -flat > $out/cells.rpt
report_memories > $out/memories.rpt
report_estimate > $out/estimate.rpt
puts "synth: done, reports in $out"
