# ASAP7 libraries count time in picoseconds
set clk_period 2777

# An output holds its value for 1% of the period after the clock edge, and the input of the
# block that it drives assumes no more.
set hold_share 0.01

set clk_port [get_ports clk]
set rst_port [get_ports rst_n]

create_clock -name clk -period $clk_period $clk_port

# agent ports, to and from the NI of the home's node
set agent_inputs [get_ports -filter "direction == input" {req_* snp_* rsp_*}]
set agent_outputs [get_ports -filter "direction == output" {req_* snp_* rsp_*}]

# memory ports, to and from a memory controller
set memory_inputs [get_ports -filter "direction == input" mem_*]
set memory_outputs [get_ports -filter "direction == output" mem_*]

# APB, from and to the configuration bus
set apb_inputs [get_ports {psel penable pwrite paddr* pwdata*}]
set apb_outputs [get_ports {prdata* pready pslverr}]

# port budgets
set data_inputs [concat $agent_inputs $memory_inputs $apb_inputs]
set data_outputs [concat $agent_outputs $memory_outputs $apb_outputs]

set_input_delay -clock clk -max [expr {0.30 * $clk_period}] $data_inputs
set_input_delay -clock clk -min [expr {$hold_share * $clk_period}] $data_inputs
set_output_delay -clock clk -max [expr {0.30 * $clk_period}] $data_outputs
set_output_delay -clock clk -min [expr {-$hold_share * $clk_period}] $data_outputs

set_input_delay -clock clk -max [expr {0.30 * $clk_period}] $rst_port
set_input_delay -clock clk -min [expr {$hold_share * $clk_period}] $rst_port

# The reset net is left unbuffered until placement builds its tree, so it is not timed before then.
set_false_path -from $rst_port
