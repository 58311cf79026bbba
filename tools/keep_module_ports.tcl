# Sourced after the netlist is linked under link_design -hier, and again before the floorplan. No
# step may add ports to a module or move logic across one, because each routed tile is compared
# with its RTL at its own ports.
set_opt_config -keep_module_ports 1
set block [ord::get_db_block]

# Logic that drives a module port which the other side leaves unread (a tile output that the top
# drops, a tree output that no tile reads) has no load in the flat netlist, and the floorplan's
# dead logic removal, buffer removal and repairs take it out. The module would then no longer
# match its RTL, so these drivers are kept and the dead logic removal is turned off.
set drivers_kept 0
foreach net [$block getNets] {
  if {[$net getSigType] in {POWER GROUND} || [llength [$net getBTerms]] > 0} {
    continue
  }
  set drivers {}
  set loads 0
  foreach iterm [$net getITerms] {
    if {[$iterm isOutputSignal]} {
      lappend drivers [$iterm getInst]
    } else {
      incr loads
    }
  }
  if {$loads == 0} {
    foreach inst $drivers {
      $inst setDoNotTouch 1
      incr drivers_kept
    }
  }
}

proc eliminate_dead_logic {} {
  puts "dead logic kept for the checks at module ports"
}

# A net that some tiles read and others leave unread is split by buffering, and the unread tile
# inputs are left on a part without a driver. Such nets are not buffered.
set nets_kept {}
foreach instance [$block getModInsts] {
  foreach pin [$instance getModITerms] {
    set port [$pin getChildModBTerm]
    if {$port eq "NULL" || [$port getIoType] ne "INPUT"} {
      continue
    }
    set inside [$port getModNet]
    set outside [$pin getModNet]
    if {($inside ne "NULL" && [llength [$inside getITerms]] > 0) || $outside eq "NULL"} {
      continue
    }
    foreach iterm [$outside getITerms] {
      set net [$iterm getNet]
      $net setDoNotTouch 1
      dict set nets_kept [$net getName] 1
    }
  }
}
puts "kept $drivers_kept drivers and [dict size $nets_kept] nets of unread module ports"
