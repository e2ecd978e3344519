# Arrays floorplan

# Round to a grid
proc arrays_snap {value pitch} {
  return [expr {round($value / $pitch) * $pitch}]
}

# List the ports of one data bank
proc arrays_bank_ports {bank} {
  set names {}
  foreach bus {smb_wdata smb_rdata line_rdata} {
    for {set bit 0} {$bit < 64} {incr bit} {
      lappend names "$bus\[[expr {$bank * 64 + $bit}]\]"
    }
  }
  foreach bus {smb_rd_set smb_wr_set} {
    for {set bit 0} {$bit < 7} {incr bit} {
      lappend names "$bus\[[expr {$bank * 7 + $bit}]\]"
    }
  }
  foreach bus {smb_aged smb_rd_req smb_rd_way smb_rd_gnt smb_wr_req smb_wr_way smb_wr_gnt} {
    lappend names "$bus\[$bank\]"
  }
  return $names
}

proc arrays_floorplan {} {
  # Every RAM pin lies on one vertical edge of the macro, on M4, which the
  # macro blocks. Each column therefore turns its pin edge to an open channel.
  # The data banks face the left and right die edges, where their ports and
  # data muxes sit. The tag RAMs stand back to back in the middle and face the
  # line-state logic on either side. The port constraints are set here too,
  # because they follow the RAM rows. The database keeps them until the pins
  # are placed.
  set block [ord::get_db_block]
  set die [$block getDieArea]
  set die_width [ord::dbu_to_microns [$die dx]]
  set die_height [ord::dbu_to_microns [$die dy]]

  # Keep origins on the row and M4 track grids in y and on the site and M5
  # track grids in x, so that every macro pin lies on a track
  set row_pitch 2.16
  set column_pitch 0.432

  # Stack the data RAMs by bank, way 0 above way 1, with bank 0 at the top left
  # and bank 4 at the top right
  set data_width 16.72
  set data_height 21.6
  set data_gap 4.32
  set edge_channel 38.0
  set data_rows 8
  set data_stack [expr {$data_rows * $data_height + ($data_rows - 1) * $data_gap}]
  set data_bottom [arrays_snap [expr {($die_height - $data_stack) / 2}] $row_pitch]
  set data_left [arrays_snap $edge_channel $column_pitch]
  set data_right [arrays_snap [expr {$die_width - $edge_channel - $data_width}] $column_pitch]

  for {set bank 0} {$bank < 8} {incr bank} {
    foreach way {0 1} {
      set row [expr {7 - 2 * ($bank % 4) - $way}]
      set data_y($bank,$way) [expr {$data_bottom + $row * ($data_height + $data_gap)}]
    }
  }

  # Stack the tag RAMs by copy, loads at the top and snoops at the bottom
  set tag_width 8.36
  set tag_height 42.0
  set tag_pitch 47.52
  set tag_stack [expr {2 * $tag_pitch + $tag_height}]
  set tag_bottom [arrays_snap [expr {($die_height - $tag_stack) / 2}] $row_pitch]
  set tag_left [arrays_snap [expr {$die_width / 2 - $tag_width - 0.5}] $column_pitch]
  set tag_right [arrays_snap [expr {$die_width / 2 + 0.5}] $column_pitch]

  # Place the RAMs
  foreach inst [$block getInsts] {
    if {![[$inst getMaster] isBlock]} {
      continue
    }
    set name [$inst getName]
    if {[regexp {g_bank\D*(\d+)\D*g_way\D*(\d+)\D*u_data_ram} $name -> bank way]} {
      if {$bank < 4} {
        set location [list $data_left $data_y($bank,$way)]
        set orientation R0
      } else {
        set location [list $data_right $data_y($bank,$way)]
        set orientation MY
      }
    } elseif {[regexp {g_copy\D*(\d+)\D*g_way\D*(\d+)\D*u_tag_ram} $name -> copy way]} {
      set y [expr {$tag_bottom + (2 - $copy) * $tag_pitch}]
      if {$way == 0} {
        set location [list $tag_left $y]
        set orientation R0
      } else {
        set location [list $tag_right $y]
        set orientation MY
      }
    } else {
      continue
    }
    place_macro -macro_name $name -location $location -orientation $orientation
  }

  # Keep each bank's ports on its die edge beside its two RAMs
  set bank_ports {}
  for {set bank 0} {$bank < 8} {incr bank} {
    set low $data_y($bank,1)
    set high [expr {$data_y($bank,0) + $data_height}]
    set side [expr {$bank < 4 ? "left" : "right"}]
    set names [arrays_bank_ports $bank]
    set_io_pin_constraint -pin_names $names -region $side:$low-$high
    set bank_ports [concat $bank_ports $names]
  }

  # Put the load side and the upper refill half on the top edge, and the snoop
  # side, tag writes, line state and the lower refill half on the bottom edge
  set top_ports {}
  set bottom_ports {}
  foreach bterm [$block getBTerms] {
    set name [$bterm getName]
    if {$name eq "clk" || [lsearch -exact $bank_ports $name] >= 0} {
      continue
    }
    if {[regexp {^rf_wdata\[(\d+)\]$} $name -> bit]} {
      if {$bit < 128} {
        lappend top_ports $name
      } else {
        lappend bottom_ports $name
      }
    } elseif {[regexp {^(ld_bank_|ld_tag_|vt_|st_tag_)} $name]} {
      lappend top_ports $name
    } else {
      lappend bottom_ports $name
    }
  }
  set_io_pin_constraint -pin_names $top_ports -region top:*
  set_io_pin_constraint -pin_names $bottom_ports -region bottom:*
}

arrays_floorplan
