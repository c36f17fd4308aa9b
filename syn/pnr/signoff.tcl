# Figures of the routed layout for the report reader

set signoff_file $::env(REPORTS_DIR)/6_signoff.rpt
set channel [open $signoff_file w]

# Setup and hold slack at each corner, over every path group
proc worst_slack_at {corner delay} {
  set ends [find_timing_paths -path_delay $delay -scenes $corner -sort_by_slack \
    -group_path_count 1]
  if {[llength $ends] == 0} {
    error "signoff: no $delay path at corner $corner"
  }
  set worst {}
  foreach end $ends {
    set slack [get_property $end slack]
    if {$worst eq {} || $slack < $worst} {
      set worst $slack
    }
  }
  return $worst
}

foreach corner $::env(CORNERS) {
  puts $channel [format "slack %s setup %.4f hold %.4f" $corner \
    [worst_slack_at $corner max] [worst_slack_at $corner min]]
}

# Count signal nets that need wires, and those that have them
set block [ord::get_db_block]
set nets 0
set routed 0
foreach net [$block getNets] {
  if {[$net isSpecial] || [$net getSigType] in {POWER GROUND}} {
    continue
  }
  set pins [expr {[llength [$net getITerms]] + [llength [$net getBTerms]]}]
  if {$pins < 2} {
    continue
  }
  incr nets
  if {[$net getWire] ne "NULL"} {
    incr routed
  }
}
puts $channel "nets $nets routed $routed"

# Cell area over the core area
set dbu [$block getDbUnitsPerMicron]
set core [$block getCoreArea]
set core_area [expr {double([$core dx]) * [$core dy] / ($dbu * $dbu)}]
set cell_area 0.0
set macro_area 0.0
foreach inst [$block getInsts] {
  set master [$inst getMaster]
  set area [expr {double([$master getWidth]) * [$master getHeight] / ($dbu * $dbu)}]
  if {[$master isBlock]} {
    set macro_area [expr {$macro_area + $area}]
  } elseif {![$master isFiller]} {
    set cell_area [expr {$cell_area + $area}]
  }
}
puts $channel [format "area core %.1f macros %.1f cells %.1f" $core_area $macro_area $cell_area]
puts $channel [format "utilization %.2f" [expr {100.0 * ($macro_area + $cell_area) / $core_area}]]
close $channel
puts "signoff: wrote $signoff_file"
