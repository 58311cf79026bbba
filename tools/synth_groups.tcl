# gatesyn tools/synth_groups.tcl OUT_DIR TOP PARAMETERS SDC FILE_LIST LIBS DONT_USE THREADS KEEP BOXES
# runs synth.tcl, then writes cells, area and worst setup slack per instance below the top to
# groups.rpt; the top's own cells form the group "top", and ports are grouped by name up to the
# first underscore and by direction (in:li_*)
source [file join [file dirname [info script]] synth.tcl]

set scratch $out_dir/group_path.rpt

proc worst_through {option objects} {
  global scratch
  if {[llength $objects] == 0} {
    return untimed
  }
  report_checks -path_count 1 -format end $option $objects > $scratch
  set handle [open $scratch r]
  set text [read $handle]
  close $handle
  if {[regexp {slack (-?[0-9.]+)} $text -> slack]} {
    return [format %.1f $slack]
  }
  return untimed
}

# cells by the instance below the top, boxes apart
set members [dict create]
set area [dict create]
foreach cell [get_cells *] {
  if {[lsearch -exact $boxes [get_property $cell ref_name]] >= 0} {
    continue
  }
  set name [get_full_name $cell]
  set slash [string first / $name]
  set group [expr {$slash < 0 ? "top" : [string range $name 0 [expr {$slash - 1}]]}]
  dict lappend members $group $cell
  if {![dict exists $area $group]} {
    dict set area $group 0.0
  }
  dict set area $group [expr {[dict get $area $group] + [get_property $cell area]}]
}

proc port_group {port direction} {
  regsub {\[.*} [get_full_name $port] {} name
  regsub {_.*} $name {_*} name
  return "$direction:$name"
}

# ports by name prefix and direction
set inputs [dict create]
foreach port [all_inputs] {
  set name [get_full_name $port]
  if {[lsearch -exact {clk rst_n} $name] < 0} {
    dict lappend inputs [port_group $port in] $port
  }
}
set outputs [dict create]
foreach port [all_outputs] {
  dict lappend outputs [port_group $port out] $port
}

set result [open $out_dir/groups.rpt w]
set line "%-20s %9s %12s %10s"
puts $result [format $line group cells area slack]
foreach group [lsort [dict keys $members]] {
  set cells [dict get $members $group]
  puts $result [format $line $group [llength $cells] [format %.3f [dict get $area $group]] \
    [worst_through -through $cells]]
}
foreach group [lsort [dict keys $inputs]] {
  puts $result [format $line $group - - [worst_through -from [dict get $inputs $group]]]
}
foreach group [lsort [dict keys $outputs]] {
  puts $result [format $line $group - - [worst_through -to [dict get $outputs $group]]]
}
close $result
