# ASAP7 libraries count time in picoseconds
set clk_period 2777

# An output holds its value for 1% of the period after the clock edge, and the input of the
# block that it drives assumes no more.
set hold_share 0.01

set clk_port [get_ports clk]
set rst_port [get_ports rst_n]
set data_inputs [lsearch -inline -all -not -exact [all_inputs] $clk_port]
set data_inputs [lsearch -inline -all -not -exact $data_inputs $rst_port]

create_clock -name clk -period $clk_period $clk_port

# The neighbours and agents sit on the same clock tree, so port delays count from the clock's
# arrival at one of this block's registers, ideal before CTS and the tree's latency in each corner
# after it. A virtual clock would carry one latency for both corners, but the tree is much slower
# at WC than at BC.
set reference_pin [lindex [all_registers -rise_clock clk -edge_triggered -clock_pins] 0]

set_input_delay -clock clk -reference_pin $reference_pin \
  -max [expr {0.30 * $clk_period}] $data_inputs
set_input_delay -clock clk -reference_pin $reference_pin \
  -min [expr {$hold_share * $clk_period}] $data_inputs
set_output_delay -clock clk -reference_pin $reference_pin \
  -max [expr {0.30 * $clk_period}] [all_outputs]
set_output_delay -clock clk -reference_pin $reference_pin \
  -min [expr {-$hold_share * $clk_period}] [all_outputs]

set_input_delay -clock clk -reference_pin $reference_pin \
  -max [expr {0.30 * $clk_period}] $rst_port
set_input_delay -clock clk -reference_pin $reference_pin \
  -min [expr {$hold_share * $clk_period}] $rst_port

# The reset net has no buffer tree until placement, so it is left untimed until then.
# syn/bn_time_reset.tcl removes this exception after placement.
set_false_path -from $rst_port
