# Setup timing after synthesis

foreach lib $env(LIB_FILES) {
  read_liberty $lib
}
read_verilog $env(NETLIST)
link_design $env(TOP)
read_sdc $env(SDC_FILE)

# Skip recovery checks, because the reset tree is not buffered before placement
set sta_recovery_removal_checks_enabled 0

# Count leaf cells and macros below an instance
proc count_cells {instance} {
  set cells 0
  set macros 0
  set children [$instance child_iterator]
  while {[$children has_next]} {
    set child [$children next]
    set cell [$child liberty_cell]
    if {$cell eq "NULL"} {
      lassign [count_cells $child] child_cells child_macros
      incr cells $child_cells
      incr macros $child_macros
    } else {
      incr cells
      if {[string match fake* [$cell name]]} {
        incr macros
      }
    }
  }
  $children finish
  return [list $cells $macros]
}

# Report cells per unit
puts "cells by instance"
lassign [count_cells [sta::top_instance]] cells macros
puts [format "%-40s %8d %6d" $env(TOP) $cells $macros]
set children [[sta::top_instance] child_iterator]
while {[$children has_next]} {
  set child [$children next]
  if {[$child liberty_cell] eq "NULL"} {
    lassign [count_cells $child] cells macros
    puts [format "%-40s %8d %6d" [get_full_name $child] $cells $macros]
  }
}
$children finish

# Report worst setup paths
report_checks -path_delay max -group_path_count 20 -format end
report_checks -path_delay max -group_path_count 20 -fields {fanout}
report_tns
report_wns
report_worst_slack -max
puts "failing endpoints [sta::endpoint_violation_count max] of [sta::endpoint_count]"
puts "overloaded drivers [sta::max_capacitance_violation_count]"

# Group registers by unit
set unit_registers [dict create]
foreach register [all_registers -cells] {
  set name [get_full_name $register]
  set slash [string first / $name]
  if {$slash > 0} {
    dict lappend unit_registers [string range $name 0 [expr {$slash - 1}]] $register
  }
}
dict for {unit registers} $unit_registers {
  group_path -name $unit -to $registers
}

# Report the worst path into each unit
puts "worst path by unit"
report_checks -path_delay max -group_path_count 1 -format summary
report_checks -path_delay max -group_path_count 1 -fields {fanout}

# List drivers over their load limit, which placement will buffer
sta::redirect_string_begin
report_check_types -max_capacitance -violators
set overloaded_report [sta::redirect_string_end]
puts $overloaded_report

# Time again without paths through those drivers, to separate logic depth from fanout
set overloaded {}
foreach line [split $overloaded_report "\n"] {
  if {[string match *VIOLATED* $line]} {
    lappend overloaded [get_cells -of_objects [get_pins [lindex $line 0]]]
  }
}
if {[llength $overloaded] > 0} {
  set_disable_timing $overloaded
}
sta::redirect_string_begin
report_worst_slack -max
set worst [string trim [sta::redirect_string_end]]
puts "without overloaded drivers: $worst, failing endpoints [sta::endpoint_violation_count max]"
report_checks -path_delay max -group_path_count 5 -format end
