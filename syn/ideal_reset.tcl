# Ideal reset network for timing before placement
#
# rst_n reaches thousands of pins through inverters and buffers that the flow only sizes and
# splits at placement, so before placement we time that tree as an ideal net: each inverter or
# buffer fed from the port alone gets zero delay and zero output slew. Every other cell that
# rst_n reaches, and every path through it, is timed as usual.
proc chx_ideal_reset {port} {
  set frontier [get_ports $port]
  set count 0
  while {[llength $frontier] > 0} {
    set next {}
    foreach cell [get_fanout -from $frontier -levels 1 -flat -only_cells] {
      set name [get_full_name $cell]
      if {[info exists seen($name)]} {
        continue
      }
      set seen($name) 1
      set ref [get_property $cell ref_name]
      if {![string match -nocase {BUF*} $ref] && ![string match -nocase {INV*} $ref] \
          && ![string match -nocase {HB*} $ref]} {
        continue
      }
      set in_pin [get_pins -of_objects $cell -filter "direction == input"]
      set out_pin [get_pins -of_objects $cell -filter "direction == output"]
      if {[llength $in_pin] != 1 || [llength $out_pin] != 1} {
        continue
      }
      set_assigned_delay -cell -from $in_pin -to $out_pin 0
      set_assigned_transition 0 $out_pin
      lappend next $out_pin
      incr count
    }
    set frontier $next
  }
  puts "Ideal reset network: $count inverters and buffers from $port"
}
