# Macro array and clock port of the RAM block (the flow's MACRO_PLACEMENT_TCL)

set block [ord::get_db_block]
set core [$block getCoreArea]
set dbu [[ord::get_db_tech] getDbUnitsPerMicron]
set core_left [expr {[$core xMin] / double($dbu)}]
set core_right [expr {[$core xMax] / double($dbu)}]
set core_bottom [expr {[$core yMin] / double($dbu)}]

lassign $::env(MACRO_PLACE_HALO) halo_x halo_y
set channel $::env(CHX_MACRO_CHANNEL)

# Group the macros
set ram_macros {}
set regfile_macros {}
foreach inst [$block getInsts] {
  set master [[$inst getMaster] getName]
  if {$master eq "fakeram7_256x256"} {
    lappend ram_macros [$inst getName]
  } elseif {$master eq "fakeregfile_128x64"} {
    lappend regfile_macros [$inst getName]
  }
}

# Every macro has its pins on the left edge and its clock pin at the top of that edge. Four RAM
# macros of one tag slice (banks 0 to 3) are mirrored about a shared channel, so that their
# clock pins meet at its centre and the wire from a leaf clock buffer to each is short. The long
# clock wires of a spread-out array were the cause of the hold failures at the data pins.
set ram_width 33.25
set ram_height 84.0
set cluster_width [expr {2 * $ram_width + $channel}]
set cluster_gap [expr {2 * $halo_x}]
set row_gap [expr {2 * $halo_y}]

set slices {}
foreach name $ram_macros {
  if {![regexp {g_bank\\?\[(\d+)\\?\]\.g_macro\\?\[(\d+)\\?\]} $name - bank slice]} {
    error "RAM macro $name is not named g_bank\[b\].g_macro\[m\]"
  }
  dict set slices $slice $bank $name
}
set num_slices [dict size $slices]
set array_width [expr {$num_slices * $cluster_width + ($num_slices - 1) * $cluster_gap}]
if {$array_width > $core_right - $core_left - 2 * $halo_x} {
  error "RAM array of $array_width um does not fit the core"
}
set array_left [expr {($core_left + $core_right - $array_width) / 2}]
set array_bottom [expr {$core_bottom + $halo_y}]
set upper_bottom [expr {$array_bottom + $ram_height + $row_gap}]

set slice_index 0
foreach slice [lsort -integer [dict keys $slices]] {
  set left [expr {$array_left + $slice_index * ($cluster_width + $cluster_gap)}]
  set right [expr {$left + $ram_width + $channel}]
  foreach {bank x y orientation} [list \
      0 $left $array_bottom MY \
      1 $right $array_bottom R0 \
      2 $left $upper_bottom R180 \
      3 $right $upper_bottom MX] {
    if {[dict exists $slices $slice $bank]} {
      place_macro -macro_name [dict get $slices $slice $bank] -location [list $x $y] \
        -orientation $orientation
    }
  }
  incr slice_index
}

# Register files in pairs above the RAM array, each pair around a channel with its clock pins at
# the top
set regfile_width 8.36
set pair_width [expr {2 * $regfile_width + $channel}]
set regfile_bottom [expr {$upper_bottom + $ram_height + $row_gap}]
set num_pairs [expr {([llength $regfile_macros] + 1) / 2}]
set regfile_row [expr {$num_pairs * $pair_width + ($num_pairs - 1) * $cluster_gap}]
set regfile_left [expr {($core_left + $core_right - $regfile_row) / 2}]
# The two banks' macros of one column take the same write data, so they share a channel
set regfile_order {}
foreach name $regfile_macros {
  if {[regexp {u_bank(\d+)_w(\d+)} $name - bank column]} {
    lappend regfile_order [list [format "%03d.%03d" $column $bank] $name]
  } else {
    lappend regfile_order [list $name $name]
  }
}
set index 0
foreach name [lmap entry [lsort -dictionary -index 0 $regfile_order] {lindex $entry 1}] {
  set left [expr {$regfile_left + ($index / 2) * ($pair_width + $cluster_gap)}]
  if {$index % 2 == 0} {
    place_macro -macro_name $name -location [list $left $regfile_bottom] -orientation MY
  } else {
    place_macro -macro_name $name -location [list [expr {$left + $regfile_width + $channel}] \
      $regfile_bottom] -orientation R0
  }
  incr index
}

# Clock port on the bottom edge below the channel of the middle slice, with the tag-RAM read and
# write-enable ports on either side of it. These are the only ports that reach the macros
# without a register in front, and the read request arrives late in the cycle.
set middle [expr {($num_slices - 1) / 2}]
set clock_x [expr {$array_left + $middle * ($cluster_width + $cluster_gap) + $ram_width \
  + $channel / 2.0}]
place_pin -pin_name clk -layer M5 -location [list $clock_x 0] -pin_size {0.024 0.4} \
  -force_to_die_boundary

set near_pins {}
foreach bterm [$block getBTerms] {
  if {[regexp {^(tag_)?(rd_en|rd_bank|rd_index|wr_en)(\[\d+\])?$} [$bterm getName]]} {
    lappend near_pins [$bterm getName]
  }
}
set pin_pitch 0.432
set index 0
foreach name [lsort -dictionary $near_pins] {
  set side [expr {$index % 2 == 0 ? -1 : 1}]
  set offset [expr {$side * ($index / 2 + 1) * $pin_pitch}]
  place_pin -pin_name $name -layer M5 -location [list [expr {$clock_x + $offset}] 0] \
    -pin_size {0.024 0.4} -force_to_die_boundary
  incr index
}
