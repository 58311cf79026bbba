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

# neighbours launch from their own link and credit registers
set_input_delay -clock clk -max [expr {0.30 * $clk_period}] $data_inputs
set_input_delay -clock clk -min [expr {$hold_share * $clk_period}] $data_inputs
set_output_delay -clock clk -max [expr {0.30 * $clk_period}] [all_outputs]
set_output_delay -clock clk -min [expr {-$hold_share * $clk_period}] [all_outputs]

set_input_delay -clock clk -max [expr {0.30 * $clk_period}] $rst_port
set_input_delay -clock clk -min [expr {$hold_share * $clk_period}] $rst_port

# The reset net is left unbuffered until placement builds its tree, so it is not timed before then.
set_false_path -from $rst_port
