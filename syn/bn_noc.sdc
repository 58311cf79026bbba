# ASAP7 libraries count time in picoseconds
set clk_period 2777

# Tiles are synthesized on their own against syn/bn_tile.sdc and are boxes here. Every path
# between a tile and the trees is split at the tile pin with the same shares as in that file: the
# sender gets 30% of the period for its clock-to-output delay and the wire, the receiver the rest.
# A port's output holds its value for 1% of the period after the clock edge, and the input of
# the block that it drives assumes no more.
set sender_share 0.30
set hold_share 0.01

set clk_port [get_ports clk]
create_clock -name clk -period $clk_period $clk_port

# APB and agents
set block_inputs [get_ports -filter "direction == input" {p* req_* snp_* rsp_*}]
set block_outputs [all_outputs]
set_input_delay -clock clk -max [expr {0.30 * $clk_period}] $block_inputs
set_input_delay -clock clk -min [expr {$hold_share * $clk_period}] $block_inputs
set_output_delay -clock clk -max [expr {0.30 * $clk_period}] $block_outputs
set_output_delay -clock clk -min [expr {-$hold_share * $clk_period}] $block_outputs

# tree registers to and from the tile pins
set tile_inputs [get_pins {g_node\[*\].u_tile/bc_* g_node\[*\].u_tile/run}]
set tile_outputs [get_pins {g_node\[*\].u_tile/tl_*}]
set_max_delay [expr {$sender_share * $clk_period}] -to $tile_inputs
set_max_delay [expr {(1.0 - $sender_share) * $clk_period}] -from $tile_outputs

# The reset net is left unbuffered until placement builds its tree, so it is not timed before then.
set_false_path -from [get_ports rst_n]
