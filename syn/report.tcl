# Synthesis and timing summary of one top
source $::env(SCRIPTS_DIR)/load.tcl

set top $::env(DESIGN_NAME)
set corner WC
set hold_corner BC
set setup_margin 260
set class_count 24
set endpoint_count 2000
set data_macro fakeram7_128x64
set tag_macro fakeram7_256x32
set data_macros_expected 64
set tag_macros_expected 24

proc fail {message} {
  puts "timing: FAIL $message"
  exit 1
}

proc read_report {name} {
  set file_name $::env(REPORTS_DIR)/$name
  if { ![file exists $file_name] } {
    fail "missing report $file_name"
  }
  set channel [open $file_name r]
  set text [read $channel]
  close $channel
  return $text
}

# Name the unit of a pin from its instance path
# A unit of each hart and each data bank is a unit instance of its own, and
# the tag and bank units of the arrays are laid out apart.
proc unit_of {pin} {
  set name [string map {\\ ""} [get_full_name $pin]]
  if { [regexp {^u_cache[./]u_arrays[./]g_bank\[(\d+)\][./]u_bank[./]} $name -> bank] } {
    return arrays_bank$bank
  }
  if { [regexp {^u_cache[./]u_arrays[./]u_tag[./]} $name] } {
    return arrays_tag
  }
  if { [regexp {^u_cache[./](g_hart\[(\d+)\][./])?(u_[a-z_]+)} $name -> - hart unit] } {
    return [string range $unit 2 end]$hart
  }
  if { [regexp {^u_cache[./]} $name] } {
    return cache
  }
  return port
}

# Print the worst path of every pair of start and end units
proc print_unit_pairs {paths} {
  set classes {}
  foreach path $paths {
    set start [get_property $path startpoint]
    set end [get_property $path endpoint]
    set key "[unit_of $start] -> [unit_of $end]"
    if { ![dict exists $classes $key] } {
      dict set classes $key [list [get_property $path slack] \
        [get_full_name $start] [get_full_name $end]]
    }
  }
  set shown 0
  dict for {key value} $classes {
    if { $shown == $::class_count } {
      break
    }
    lassign $value slack start end
    puts [format "timing: %8.1f  %-22s %s -> %s" $slack $key $start $end]
    incr shown
  }
}

# Count the paths with negative slack
proc count_failing {paths} {
  set failing 0
  foreach path $paths {
    if { [get_property $path slack] < 0 } {
      incr failing
    }
  }
  return $failing
}

# Read cell count, macros and area from the synthesis statistics
puts "timing: $top"
set stat [read_report synth_stat.txt]
if { ![regexp {=== design hierarchy ===(.*)$} $stat -> hierarchy] } {
  fail "synth_stat.txt has no design hierarchy section"
}
if { ![regexp {\n\s*(\d+)\s+\S+\s+cells\n} $hierarchy -> total_cells] } {
  fail "synth_stat.txt has no cell total"
}
foreach macro [list $data_macro $tag_macro] {
  if { ![regexp "\n\\s*(\\d+)\\s+\\S+\\s+$macro\n" $hierarchy -> count] } {
    fail "synth_stat.txt lists no $macro"
  }
  set macros($macro) $count
}
if { ![regexp "Chip area for top module '\\\\$top': (\[0-9.\]+)" $stat -> area] } {
  fail "synth_stat.txt has no chip area for $top"
}
set macro_total [expr { $macros($data_macro) + $macros($tag_macro) }]
puts [format "timing: standard cells %d" [expr { $total_cells - $macro_total }]]
puts [format "timing: macros %d (%d %s, %d %s)" $macro_total \
  $macros($data_macro) $data_macro $macros($tag_macro) $tag_macro]
puts [format "timing: area %.0f um2 with macros" $area]

# Every data and tag array must have become a macro, not flops
if {
  $macros($data_macro) != $data_macros_expected ||
  $macros($tag_macro) != $tag_macros_expected
} {
  fail "expected $data_macros_expected $data_macro and $tag_macros_expected $tag_macro"
}

# Time the synthesized netlist at the slow corner
# Nothing is placed yet, so nets have no wire load and high-fanout nets are
# not buffered. Paths with a few hundred ps of slack here can still fail after
# placement.
load_design 1_synth.odb 1_synth.sdc
set paths [find_timing_paths -path_delay max -corner $corner -sort_by_slack \
  -group_path_count $endpoint_count -endpoint_path_count 1]
if { [llength $paths] == 0 } {
  fail "no constrained setup path at corner $corner"
}
set worst [get_property [lindex $paths 0] slack]
if { ![string is double -strict $worst] } {
  fail "unreadable slack $worst"
}
puts [format "timing: worst setup slack %.1f ps at corner %s" $worst $corner]

puts "timing: [count_failing $paths] failing endpoints among the worst [llength $paths]"
puts "timing: worst setup path of each unit pair, slack in ps"
print_unit_pairs $paths

# Time hold at the fast corner
# The clock is still ideal, so every flop sees it at 0 ps and this run says
# nothing about the skew of a clock tree. Hold within a unit and at the ports
# is repaired and timed by the unit's own layout, so only paths between two
# unit instances fail here.
if { [sta::find_scene $hold_corner] == "NULL" } {
  fail "no corner $hold_corner loaded, CORNERS must name it"
}
set hold_paths [find_timing_paths -path_delay min -corner $hold_corner -sort_by_slack \
  -group_path_count $endpoint_count -endpoint_path_count 1]
if { [llength $hold_paths] == 0 } {
  fail "no constrained hold path at corner $hold_corner"
}
set worst_hold [get_property [lindex $hold_paths 0] slack]
if { ![string is double -strict $worst_hold] } {
  fail "unreadable hold slack $worst_hold"
}
puts [format "timing: worst hold slack %.1f ps at corner %s" $worst_hold $hold_corner]
puts "timing: worst hold path of each unit pair, slack in ps"
print_unit_pairs $hold_paths

# Collect every failing hold path between unit instances
# An endpoint keeps at most hold_path_limit failing paths in the search, so
# one that fills it could hide a path from another unit and fails the check.
set hold_path_limit 64
set hold_total_limit 200000
set violations [find_timing_paths -path_delay min -corner $hold_corner -sort_by_slack \
  -slack_max 0 -group_path_count $hold_total_limit -endpoint_path_count $hold_path_limit]
if { [llength $violations] >= $hold_total_limit } {
  fail "$hold_total_limit or more failing hold paths, too many to sort by unit"
}
set between {}
set per_endpoint {}
foreach path $violations {
  set start_unit [unit_of [get_property $path startpoint]]
  set end_unit [unit_of [get_property $path endpoint]]
  dict incr per_endpoint [get_full_name [get_property $path endpoint]]
  if { [get_property $path slack] < 0 && $start_unit != $end_unit &&
       $start_unit != "port" && $end_unit != "port" } {
    lappend between $path
  }
}
dict for {end count} $per_endpoint {
  if { $count >= $hold_path_limit } {
    fail "endpoint $end has $count or more failing hold paths, too many to sort by unit"
  }
}
puts "timing: [llength $violations] failing hold paths, [llength $between] of them between units"
if { [llength $between] > 0 } {
  puts "timing: failing hold paths between units, slack in ps"
  print_unit_pairs $between
}

# Fail on the setup margin and on hold between units
set verdict PASS
if { $worst < $setup_margin } {
  puts [format "timing: FAIL worst setup slack %.1f ps is below the %d ps margin" $worst $setup_margin]
  set verdict FAIL
}
if { [llength $between] > 0 } {
  set worst_between [get_property [lindex $between 0] slack]
  puts [format "timing: FAIL hold slack %.1f ps between units at corner %s" $worst_between $hold_corner]
  set verdict FAIL
}
if { $verdict == "FAIL" } {
  exit 1
}
puts "timing: $top PASS"
