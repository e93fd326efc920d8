# Timing, cell and area report of one flow result at one corner, run by
# syn/run_flow.sh under openroad. Every result line starts with "lth:" so the
# caller can tell a finished report from a broken one.

proc lth_env {name} {
  if {![info exists ::env($name)] || $::env($name) eq ""} {
    puts "lth: error missing $name"
    exit 1
  }
  return $::env($name)
}

set odb_file [lth_env LTH_ODB]
set sdc_file [lth_env LTH_SDC]
set corner [lth_env LTH_CORNER]
set stage [lth_env LTH_STAGE]
set lib_files [lth_env LTH_LIBS]
set path_count 10

# Design and libraries
source $::env(PLATFORM_DIR)/liberty_suppressions.tcl
foreach lib $lib_files {
  read_liberty $lib
}
read_db $odb_file
read_sdc $sdc_file
source $::env(PLATFORM_DIR)/setRC.tcl

# Parasitics
# After synthesis there is no wiring, so only cell delays and pin loads count.
# The synchronized reset net is not buffered yet, so its clear pins and every
# path from the reset synchronizer are left out until placement. After routing,
# the clock is propagated and the wires are extracted.
if {$stage eq "synth"} {
  set sta_recovery_removal_checks_enabled 0
  set reset_sources [list]
  foreach cell [get_cells *] {
    if {[string match "u_reset_sync.*" [get_full_name $cell]]} {
      lappend reset_sources $cell
    }
  }
  if {[llength $reset_sources] > 0} {
    set_false_path -from $reset_sources
  }
  puts "lth: reset_sources_untimed [llength $reset_sources]"
} else {
  set_propagated_clock [all_clocks]
  define_process_corner -ext_model_index 0 X
  extract_parasitics -ext_model_file [lth_env LTH_RCX_RULES]
  set spef_file [lth_env LTH_SPEF]
  write_spef $spef_file
  read_spef $spef_file
}

puts "lth: corner $corner"
puts "lth: stage $stage"

# Report units per nanosecond (1000 when the report is in picoseconds)
puts [format "lth: time_unit %.0f" [sta::time_sta_ui 1e-9]]

# Slack and total negative slack
foreach {kind delay} {setup max hold min} {
  set worst [sta::worst_slack_cmd $delay]
  set total [sta::total_negative_slack_cmd $delay]
  puts "lth: worst_slack_$kind [sta::format_time $worst 1]"
  puts "lth: tns_$kind [sta::format_time $total 1]"
}

# Worst endpoints over every path group
set worst [list]
foreach path_end [find_timing_paths -path_delay max -group_path_count $path_count \
    -endpoint_path_count 1 -sort_by_slack] {
  lappend worst [list [get_property $path_end slack] \
    [get_full_name [get_property $path_end startpoint]] \
    [get_full_name [get_property $path_end endpoint]]]
}
set rank 0
foreach path [lrange [lsort -real -index 0 $worst] 0 [expr {$path_count - 1}]] {
  incr rank
  puts [format "lth: path %d %.1f %s %s" $rank {*}$path]
}
puts "lth: paths $rank"

# Worst endpoint in each instance of the top module (units at the top,
# sub-blocks in a unit)
set owners [dict create]
foreach cell [get_cells *] {
  # Flat names use "." between levels, kept hierarchy uses "/"
  set owner [lindex [split [get_full_name $cell] "./"] 0]
  if {[string match "u_*" $owner]} {
    dict lappend owners $owner $cell
  }
}
foreach owner [lsort [dict keys $owners]] {
  set path_end [lindex [find_timing_paths -to [dict get $owners $owner] -path_delay max] 0]
  if {$path_end ne ""} {
    puts [format "lth: unit_path %s %.1f %s %s" $owner [get_property $path_end slack] \
      [get_full_name [get_property $path_end startpoint]] \
      [get_full_name [get_property $path_end endpoint]]]
  }
}

# One macro read, to check that the nanosecond macro libraries were scaled
# right: the arrival at a connected macro output less its clock pin arrival
set macro_pins [get_pins -quiet -hierarchical */rd_out*]
if {[llength $macro_pins] == 0} {
  set macro_pins [get_pins -quiet -hierarchical */rdata_out*]
}
foreach macro_pin $macro_pins {
  if {[get_nets -quiet -of_objects $macro_pin] eq ""} {
    continue
  }
  set macro_inst [get_cells -of_objects $macro_pin]
  set clock_pin [lindex [get_pins -of_objects $macro_inst -filter "lib_pin_name =~ *clk"] 0]
  set clock_arrival [get_property $clock_pin arrival_max_rise]
  set data_arrival [get_property $macro_pin arrival_max_rise]
  puts [format "lth: macro_clk_to_q %s %.1f" [get_property $macro_inst ref_name] \
    [expr {$data_arrival - $clock_arrival}]]
  break
}

# Cells and area
set block [ord::get_db_block]
set dbu [$block getDbUnitsPerMicron]
set logic_cells 0
set logic_area 0.0
set macro_cells 0
set macro_area 0.0
set physical_cells 0
foreach inst [$block getInsts] {
  set master [$inst getMaster]
  set area [expr {double([$master getWidth]) * [$master getHeight] / $dbu / $dbu}]
  set type [$master getType]
  if {[$master isBlock]} {
    incr macro_cells
    set macro_area [expr {$macro_area + $area}]
  } elseif {$type eq "CORE" || [string match "CORE_TIE*" $type]} {
    incr logic_cells
    set logic_area [expr {$logic_area + $area}]
  } else {
    incr physical_cells
  }
}
puts "lth: cells $logic_cells"
puts [format "lth: cell_area %.1f" $logic_area]
puts "lth: macros $macro_cells"
puts [format "lth: macro_area %.1f" $macro_area]
puts "lth: physical_cells $physical_cells"
set die [$block getDieArea]
puts [format "lth: die %.1f x %.1f" [expr {double([$die dx]) / $dbu}] \
  [expr {double([$die dy]) / $dbu}]]

# Signal nets with two or more pins and no routed wire
if {$stage eq "route"} {
  set signal_nets 0
  set unrouted_nets 0
  foreach net [$block getNets] {
    if {[$net getSigType] in {POWER GROUND}} {
      continue
    }
    if {[llength [$net getITerms]] + [llength [$net getBTerms]] < 2} {
      continue
    }
    incr signal_nets
    if {[$net getWire] eq "NULL"} {
      incr unrouted_nets
    }
  }
  puts "lth: signal_nets $signal_nets"
  puts "lth: unrouted_nets $unrouted_nets"
}

# Full worst path, for the log
report_checks -path_delay max -format full_clock_expanded -fields {slew cap fanout} \
  -digits 1
report_checks -path_delay min -format full_clock_expanded -digits 1

puts "lth: done"
exit 0
