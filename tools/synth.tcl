# gatesyn tools/synth.tcl OUT_DIR TOP PARAMETERS SDC FILE_LIST LIBS DONT_USE THREADS [KEEP [BOXES]]
# PARAMETERS is a list of NAME=VALUE, possibly empty; KEEP and BOXES are lists of module names
lassign $argv out_dir top parameters sdc file_list libs dont_use threads keep boxes

set_thread_count $threads

foreach lib $libs {
  read_liberty $lib
}
foreach pattern $dont_use {
  set_dont_use -quiet $pattern
}

# file list: +incdir+ lines, nested -f lists and sources, paths from the repository root
proc read_file_list {path} {
  set entries {}
  set handle [open $path r]
  foreach line [split [read $handle] "\n"] {
    set line [string trim $line]
    if {$line eq "" || [string match "#*" $line] || [string match "//*" $line]} {
      continue
    }
    if {[string match "+incdir+*" $line]} {
      lappend entries -include [string range $line 8 end]
    } elseif {[string match "-f *" $line]} {
      lappend entries {*}[read_file_list [string trim [string range $line 2 end]]]
    } else {
      lappend entries $line
    }
  }
  close $handle
  return $entries
}

set options {}
foreach parameter $parameters {
  lappend options -parameter $parameter
}

foreach box $boxes {
  lappend options -blackbox $box
}

read_rtl -top $top {*}$options {*}[read_file_list $file_list]
if {[llength $keep] > 0} {
  set_keep_hierarchy {*}$keep
}
set_reset_inputs rst_n
link_design $top
read_sdc $sdc

synthesize -stages $out_dir/stages
write_verilog $out_dir/$top.v

report_results
report_checks -path_count 5 -format full > $out_dir/paths.rpt
report_cell_usage > $out_dir/cells.rpt
puts "worst slack: [format %.1f [worst_slack -max]] ps"
