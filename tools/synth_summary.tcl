# gatesyn tools/synth_summary.tcl OUT_FILE RUN_DIR..
# sums the groups.rpt of each run into one table per run and one per group of paths

set out_file [lindex $argv 0]
set runs [lrange $argv 1 end]

# instance names below bn_tile and bn_noc
set names {
  u_router router
  u_ni NI
  u_route_cfg {route configuration}
  u_reconf controller
  u_cfg_bcast {broadcast tree}
  u_drain_tree {drain tree}
  u_reset_sync {reset synchronizer}
}

proc group_name {run group} {
  global names
  set level [expr {[string match *tile_* $run] ? "tile" : "top"}]
  if {[dict exists $names $group]} {
    return [dict get $names $group]
  } elseif {$group eq "top"} {
    return "$level level"
  }
  return "$level $group"
}

proc slack_min {a b} {
  if {$a eq "untimed"} {
    return $b
  } elseif {$b eq "untimed" || $a < $b} {
    return $a
  }
  return $b
}

set order {}
set totals [dict create]
set run_rows {}
set mesh_cells 0
set mesh_area 0.0
set mesh_slack untimed

foreach run $runs {
  set handle [open $run/groups.rpt r]
  set lines [lrange [split [string trim [read $handle]] "\n"] 1 end]
  close $handle
  set run_cells 0
  set run_area 0.0
  set run_slack untimed
  foreach line $lines {
    lassign $line group cells area slack
    set name [group_name $run $group]
    if {![dict exists $totals $name]} {
      lappend order $name
      dict set totals $name [list 0 0 0.0 untimed]
    }
    lassign [dict get $totals $name] count sum_cells sum_area worst
    incr count
    if {$cells ne "-"} {
      incr sum_cells $cells
      set sum_area [expr {$sum_area + $area}]
      incr run_cells $cells
      set run_area [expr {$run_area + $area}]
    }
    set worst [slack_min $worst $slack]
    set run_slack [slack_min $run_slack $slack]
    dict set totals $name [list $count $sum_cells $sum_area $worst]
  }
  lappend run_rows [list [file tail $run] $run_cells $run_area $run_slack]
  incr mesh_cells $run_cells
  set mesh_area [expr {$mesh_area + $run_area}]
  set mesh_slack [slack_min $mesh_slack $run_slack]
}

set result [open $out_file w]
set line "%-22s %5s %10s %12s %10s"
puts $result [format $line run - cells area slack]
foreach row $run_rows {
  lassign $row run cells area slack
  puts $result [format $line $run - $cells [format %.1f $area] $slack]
}
puts $result ""
puts $result [format $line group runs cells area slack]
foreach name $order {
  lassign [dict get $totals $name] count cells area slack
  if {[string match *:* $name]} {
    puts $result [format $line $name $count - - $slack]
  } else {
    puts $result [format $line $name $count $cells [format %.1f $area] $slack]
  }
}
puts $result [format $line total [llength $runs] $mesh_cells [format %.1f $mesh_area] $mesh_slack]
close $result

if {$mesh_slack eq "untimed" || $mesh_slack < 0} {
  puts "negative or missing slack: $mesh_slack"
  exit 1
}
