# gatesyn tools/synth_router.tcl OUT_DIR NODE_ID SDC FILE_LIST LIBS DONT_USE THREADS
lassign $argv out_dir node_id sdc file_list libs dont_use threads

set_thread_count $threads

foreach lib $libs {
  read_liberty $lib
}
foreach pattern $dont_use {
  set_dont_use -quiet $pattern
}

# file list: +incdir+ lines and sources, paths from the repository root
set includes {}
set sources {}
set handle [open $file_list r]
foreach line [split [read $handle] "\n"] {
  set line [string trim $line]
  if {$line eq "" || [string match "#*" $line] || [string match "//*" $line]} {
    continue
  }
  if {[string match "+incdir+*" $line]} {
    lappend includes -include [string range $line 8 end]
  } else {
    lappend sources $line
  }
}
close $handle

read_rtl -top bn_router {*}$includes -parameter NODE_ID=$node_id {*}$sources
set_reset_inputs rst_n
link_design bn_router
read_sdc $sdc

synthesize -stages $out_dir/stages
write_verilog $out_dir/bn_router_$node_id.v

report_results
report_checks -path_count 5 -format full > $out_dir/paths.rpt
report_cell_usage > $out_dir/cells.rpt
puts "worst slack: [format %.1f [worst_slack -max]] ps"
