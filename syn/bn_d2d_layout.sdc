# ASAP7 libraries count time in picoseconds
set clk_period 2777

# An output holds its value for 1% of the period after the clock edge, and the input of the
# block that it drives assumes no more.
set hold_share 0.01

set clk_port [get_ports clk]
set rst_port [get_ports rst_n]

create_clock -name clk -period $clk_period $clk_port

# router link, APB and status ports
set link_inputs [get_ports {fi_* ci_credit*}]
set link_outputs [get_ports {fo_* co_credit*}]
set apb_inputs [get_ports {psel penable pwrite paddr* pwdata*}]
set apb_outputs [get_ports {prdata* pready pslverr}]
set status_outputs [get_ports st_*]

set data_inputs [concat $link_inputs $apb_inputs]
set data_outputs [concat $link_outputs $apb_outputs $status_outputs]

# bond lanes
set lane_inputs [get_ports rx_lane*]
set lane_outputs [get_ports tx_lane*]

# The router and the far die's adapter sit on the same clock tree, so port delays count from the
# clock's arrival at one of this block's registers, ideal before CTS and the tree's latency in
# each corner after it.
set reference_pin [lindex [all_registers -rise_clock clk -edge_triggered -clock_pins] 0]

set_input_delay -clock clk -reference_pin $reference_pin \
  -max [expr {0.30 * $clk_period}] $data_inputs
set_input_delay -clock clk -reference_pin $reference_pin \
  -min [expr {$hold_share * $clk_period}] $data_inputs
set_output_delay -clock clk -reference_pin $reference_pin \
  -max [expr {0.30 * $clk_period}] $data_outputs
set_output_delay -clock clk -reference_pin $reference_pin \
  -min [expr {-$hold_share * $clk_period}] $data_outputs

# A lane leaves a register here and enters one on the far die in the next cycle, so the bond
# takes most of the cycle and this block keeps 40% of it on each side.
set_input_delay -clock clk -reference_pin $reference_pin \
  -max [expr {0.60 * $clk_period}] $lane_inputs
set_input_delay -clock clk -reference_pin $reference_pin \
  -min [expr {$hold_share * $clk_period}] $lane_inputs
set_output_delay -clock clk -reference_pin $reference_pin \
  -max [expr {0.60 * $clk_period}] $lane_outputs
set_output_delay -clock clk -reference_pin $reference_pin \
  -min [expr {-$hold_share * $clk_period}] $lane_outputs

set_input_delay -clock clk -reference_pin $reference_pin \
  -max [expr {0.30 * $clk_period}] $rst_port
set_input_delay -clock clk -reference_pin $reference_pin \
  -min [expr {$hold_share * $clk_period}] $rst_port

# The reset net has no buffer tree until placement, so it is left untimed until then.
# syn/bn_time_reset.tcl removes this exception after placement.
set_false_path -from $rst_port
