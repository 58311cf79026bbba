# ASAP7 libraries count time in picoseconds
set clk_period 2777

# An output holds its value for 1% of the period after the clock edge, and the input of the
# block that it drives assumes no more.
set hold_share 0.01

set clk_port [get_ports clk]
set rst_port [get_ports rst_n]

create_clock -name clk -period $clk_period $clk_port

# router link ports, to and from the registers of the local router's port
set link_inputs [get_ports {fi_* ci_credit*}]
set link_outputs [get_ports {fo_* co_credit*}]

# bond lanes, registered on both dies; the crossing leaves most of the cycle to the bond itself
set lane_inputs [get_ports rx_lane*]
set lane_outputs [get_ports tx_lane*]

# APB and status
set apb_inputs [get_ports {psel penable pwrite paddr* pwdata*}]
set apb_outputs [get_ports {prdata* pready pslverr}]
set status_outputs [get_ports st_*]

set data_inputs [concat $link_inputs $apb_inputs]
set data_outputs [concat $link_outputs $apb_outputs $status_outputs]

set_input_delay -clock clk -max [expr {0.30 * $clk_period}] $data_inputs
set_input_delay -clock clk -min [expr {$hold_share * $clk_period}] $data_inputs
set_output_delay -clock clk -max [expr {0.30 * $clk_period}] $data_outputs
set_output_delay -clock clk -min [expr {-$hold_share * $clk_period}] $data_outputs

set_input_delay -clock clk -max [expr {0.60 * $clk_period}] $lane_inputs
set_input_delay -clock clk -min [expr {$hold_share * $clk_period}] $lane_inputs
set_output_delay -clock clk -max [expr {0.60 * $clk_period}] $lane_outputs
set_output_delay -clock clk -min [expr {-$hold_share * $clk_period}] $lane_outputs

set_input_delay -clock clk -max [expr {0.30 * $clk_period}] $rst_port
set_input_delay -clock clk -min [expr {$hold_share * $clk_period}] $rst_port

# The reset net is left unbuffered until placement builds its tree, so it is not timed before then.
set_false_path -from $rst_port
