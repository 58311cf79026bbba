# Run after the netlist is linked with its hierarchy. Layout must add no port to a unit and move no
# logic across one, because each routed unit is compared with its RTL at its own ports.
set_opt_config -keep_module_ports 1

# Global placement rebuilds cones of logic inside the transaction table that then differ from
# its RTL when the unit is checked alone, so no step may rebuild logic or swap pins.
set_opt_config -keep_logic 1

# The dead-logic sweep of floorplan removes a cell whose only load is a unit input that nothing
# reads (the lb_ro_gnt buffer of bn_home_lbuf), which leaves that unit's output undriven in the
# written netlist. Such cells are kept.
foreach unit [get_cells -filter "is_hierarchical == 1" *] {
  foreach port [get_pins -of_objects $unit -filter "direction == output"] {
    set inner [get_nets -quiet [get_full_name $port]]
    foreach driver [get_pins -quiet -of_objects $inner -filter "direction == output"] {
      set ends [get_fanout -from $driver -endpoints_only]
      if {[llength $ends] == 1 && [get_full_name [lindex $ends 0]] eq [get_full_name $driver]} {
        set cell [get_cells -of_objects $driver]
        puts "keeping [get_full_name $cell], which drives [get_full_name $port] and nothing else"
        set_dont_touch $cell
      }
    }
  }
}
