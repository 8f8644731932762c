# Sign-off figures of one layout

source $::env(SCRIPTS_DIR)/load.tcl
load_design 6_final.odb 6_final.sdc
set_propagated_clock [all_clocks]

# Load the extracted wires, else estimate them from the global route
set spef $::env(RESULTS_DIR)/6_final.spef
if {[file exists $spef]} {
  read_spef $spef
  puts "check: parasitics extracted"
} else {
  estimate_parasitics -global_routing
  puts "check: parasitics estimated from the global route"
}

# Count cells and macros, leaving out fillers, taps and decaps
set block [ord::get_db_block]
set cells 0
set macros 0
foreach inst [$block getInsts] {
  set master [$inst getMaster]
  if {[$master isBlock]} {
    incr macros
  } elseif {[$master getType] eq "CORE" && ![regexp {^(DECAP|FILLER|TAPCELL)} [$master getName]]} {
    incr cells
  }
}
puts "check: cells $cells"
puts "check: macros $macros"

# Count signal nets with two or more pins and no wire
set unrouted 0
foreach net [$block getNets] {
  if {[$net getSigType] ni {SIGNAL CLOCK}} {
    continue
  }
  if {[llength [$net getITerms]] + [llength [$net getBTerms]] < 2} {
    continue
  }
  if {[$net getWire] eq "NULL"} {
    incr unrouted
  }
}
puts "check: unrouted $unrouted"

# Report setup and hold at each corner
puts "check: corners $::env(CORNERS)"
foreach corner $::env(CORNERS) {
  set wns [sta::worst_slack -corner $corner -max]
  set tns [sta::total_negative_slack -corner $corner -max]
  set hold [sta::worst_slack -corner $corner -min]
  puts [format "check: timing %s %.2f %.2f %.2f" $corner $wns $tns $hold]
}

# Show the worst paths for the log
foreach corner $::env(CORNERS) {
  report_checks -corner $corner -path_delay max -group_path_count 3
  report_checks -corner $corner -path_delay min -group_path_count 3
}
