# Synthesis and timing summary of one top
source $::env(SCRIPTS_DIR)/load.tcl

set top $::env(DESIGN_NAME)
set corner WC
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

# Fail below the setup margin
# Hold is not timed here. The netlist has no hold buffers and an ideal clock,
# and each unit layout holds its outputs and inputs to budgets that compose
# (Synthesis and layout, section Port budgets).
if { $worst < $setup_margin } {
  fail [format "worst setup slack %.1f ps is below the %d ps margin" $worst $setup_margin]
}
puts "timing: $top PASS"
