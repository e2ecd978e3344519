# Arrays floorplan

# Round to a grid
proc arrays_snap {value pitch} {
  return [expr {round($value / $pitch) * $pitch}]
}

# Every RAM pin lies on one vertical edge of the macro, on M4, which the macro
# blocks. Each column therefore turns its pin edge to an open channel. Origins
# stay on the row and M4 track grids in y and on the site and M5 track grids
# in x, so that every macro pin lies on a track.
set arrays_row_pitch 2.16
set arrays_column_pitch 0.432

proc arrays_bank_floorplan {} {
  global arrays_row_pitch arrays_column_pitch
  set block [ord::get_db_block]
  set die [$block getDieArea]
  set die_width [ord::dbu_to_microns [$die dx]]
  set die_height [ord::dbu_to_microns [$die dy]]

  # Stand the eight way RAMs in two columns facing the middle channel, even
  # ways on the left and odd ways on the right, ways 0 and 1 at the top
  set data_width 16.72
  set data_height 21.6
  set data_gap 4.32
  set edge_gap 4.32
  set data_rows 4
  set data_stack [expr {$data_rows * $data_height + ($data_rows - 1) * $data_gap}]
  set data_bottom [arrays_snap [expr {($die_height - $data_stack) / 2}] $arrays_row_pitch]
  set data_left [arrays_snap $edge_gap $arrays_column_pitch]
  set data_right [arrays_snap [expr {$die_width - $edge_gap - $data_width}] $arrays_column_pitch]

  foreach inst [$block getInsts] {
    if {![[$inst getMaster] isBlock]} {
      continue
    }
    set name [$inst getName]
    if {![regexp {g_way\D*(\d+)\D*u_data_ram} $name -> way]} {
      continue
    }
    set row [expr {$data_rows - 1 - $way / 2}]
    set y [expr {$data_bottom + $row * ($data_height + $data_gap)}]
    if {$way % 2 == 0} {
      set location [list $data_left $y]
      set orientation MY
    } else {
      set location [list $data_right $y]
      set orientation R0
    }
    place_macro -macro_name $name -location $location -orientation $orientation
  }

  # Put the load data of ways 0 to 3 and the merge-buffer side on the top
  # edge, and the rest on the bottom edge. The database keeps these
  # constraints until the pins are placed.
  set top_ports {}
  set bottom_ports {}
  foreach bterm [$block getBTerms] {
    set name [$bterm getName]
    if {[regexp {^ld_rdata\[(\d+)\]$} $name -> bit]} {
      if {$bit < 256} {
        lappend top_ports $name
      } else {
        lappend bottom_ports $name
      }
    } elseif {[regexp {^(smb_|ld_)} $name]} {
      lappend top_ports $name
    } else {
      lappend bottom_ports $name
    }
  }
  set_io_pin_constraint -pin_names $top_ports -region top:*
  set_io_pin_constraint -pin_names $bottom_ports -region bottom:*
}

proc arrays_tag_floorplan {} {
  global arrays_row_pitch arrays_column_pitch
  set block [ord::get_db_block]
  set die [$block getDieArea]
  set die_width [ord::dbu_to_microns [$die dx]]
  set die_height [ord::dbu_to_microns [$die dy]]

  # Stand the tag RAMs back to back in the middle, way 0 facing left and
  # way 1 facing right, with the load copy at the top and the snoop copy at
  # the bottom. The line state sits on either side.
  set tag_width 8.36
  set tag_height 42.0
  set tag_pitch 47.52
  set tag_stack [expr {2 * $tag_pitch + $tag_height}]
  set tag_bottom [arrays_snap [expr {($die_height - $tag_stack) / 2}] $arrays_row_pitch]
  set tag_left [arrays_snap [expr {$die_width / 2 - $tag_width - 0.5}] $arrays_column_pitch]
  set tag_right [arrays_snap [expr {$die_width / 2 + 0.5}] $arrays_column_pitch]

  foreach inst [$block getInsts] {
    if {![[$inst getMaster] isBlock]} {
      continue
    }
    set name [$inst getName]
    if {![regexp {g_copy\D*(\d+)\D*g_way\D*(\d+)\D*u_tag_ram} $name -> copy way]} {
      continue
    }
    set y [expr {$tag_bottom + (2 - $copy) * $tag_pitch}]
    if {$way == 0} {
      set location [list $tag_left $y]
      set orientation R0
    } else {
      set location [list $tag_right $y]
      set orientation MY
    }
    place_macro -macro_name $name -location $location -orientation $orientation
  }
}

if {$::env(DESIGN_NAME) eq "rbh_arrays_bank"} {
  arrays_bank_floorplan
} else {
  arrays_tag_floorplan
}
