# Layout figures of one routed design
source $::env(SCRIPTS_DIR)/load.tcl

# Load the routed design, or with LAYOUT_STAGE the last stage of a stopped run
set stage 6_final
if { [info exists ::env(LAYOUT_STAGE)] } {
  set stage $::env(LAYOUT_STAGE)
}
load_design $stage.odb $stage.sdc
if { $stage eq "6_final" } {
  read_spef $::env(RESULTS_DIR)/6_final.spef
} else {
  estimate_parasitics -placement
}
set_propagated_clock [all_clocks]

set block [ord::get_db_block]
puts "layout: design $::env(DESIGN_NAME) at stage $stage"

# Count placed cells, macros and their area
set cells 0
set area 0.0
set macros 0
set macro_area 0.0
foreach inst [$block getInsts] {
  set master [$inst getMaster]
  if { [$master isCore] && ![$master isFiller] && ![$master isEndCap] } {
    if { [string match "TAPCELL*" [$master getName]] || [string match "DECAP*" [$master getName]] } {
      continue
    }
    incr cells
    set area [expr { $area + [ord::dbu_to_microns [$master getWidth]] * \
      [ord::dbu_to_microns [$master getHeight]] }]
  } elseif { [$master isBlock] } {
    incr macros
    set macro_area [expr { $macro_area + [ord::dbu_to_microns [$master getWidth]] * \
      [ord::dbu_to_microns [$master getHeight]] }]
  }
}
puts [format "layout: placed cells %d" $cells]
puts [format "layout: cell area %.1f um2" $area]
puts [format "layout: macros %d, area %.1f um2" $macros $macro_area]
set die [$block getDieArea]
puts [format "layout: die %.1f x %.1f um" [ord::dbu_to_microns [$die dx]] \
  [ord::dbu_to_microns [$die dy]]]

# Compare the cell and macro area with the core
set core [$block getCoreArea]
set core_area [expr { [ord::dbu_to_microns [$core dx]] * [ord::dbu_to_microns [$core dy]] }]
puts [format "layout: utilization %.1f %%" [expr { 100.0 * ($area + $macro_area) / $core_area }]]

# Find signal nets with pins to connect but no routed wire
set unrouted 0
set routed 0
foreach net [$block getNets] {
  if { [$net getSigType] ne "SIGNAL" } {
    continue
  }
  set pins [expr { [llength [$net getITerms]] + [llength [$net getBTerms]] }]
  if { $pins > 1 && [$net getWire] ne "NULL" } {
    incr routed
  }
  if { $pins > 1 && [$net getWire] eq "NULL" } {
    incr unrouted
    if { $unrouted <= 10 } {
      puts "layout: unrouted net [$net getName]"
    }
  }
}
puts "layout: routed nets $routed"
puts "layout: unrouted nets $unrouted"

# Report setup and hold at each corner
foreach corner $::env(CORNERS) {
  foreach {check delay} {setup max hold min} {
    set paths [find_timing_paths -path_delay $delay -corner $corner -sort_by_slack \
      -group_path_count 1]
    if { [llength $paths] == 0 } {
      puts "layout: no $check path at corner $corner"
      continue
    }

    # Read the path before the next query, which frees it
    set path [lindex $paths 0]
    set slack [get_property $path slack]
    set start [get_full_name [get_property $path startpoint]]
    set end [get_full_name [get_property $path endpoint]]
    set worst [sta::worst_slack -corner $corner -$delay]
    set tns [sta::total_negative_slack -corner $corner -$delay]
    puts [format "layout: %s %s worst slack %.1f ps tns %.1f ps" $check $corner $worst $tns]
    puts [format "layout: %s %s worst path %.1f ps %s -> %s" $check $corner $slack $start $end]
  }
}
