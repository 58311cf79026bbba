# ASAP7 libraries count time in picoseconds
set clk_period 2777

# A link or sideband path starts at a register of one tile, or of the controller's trees, and ends
# at a register of another. The sender gets 30% of the period for its clock-to-output delay and the
# wire, and the receiver the remaining 70%, so the two sides of every such path add up to one
# period. The sender's output may not change before 1% of the period, which the receiver's hold
# check assumes.
set sender_share 0.30
set hold_share 0.01

set clk_port [get_ports clk]
create_clock -name clk -period $clk_period $clk_port

set link_inputs [get_ports {li_valid_lk* li_vc_lk* li_head_lk* li_tail_lk* li_epoch_lk* li_la_lk*
  li_flit_lk* lo_credit* bc_* run}]
set link_outputs [get_ports {lo_valid_lk* lo_vc_lk* lo_head_lk* lo_tail_lk* lo_epoch_lk* lo_la_lk*
  lo_flit_lk* li_credit* tl_*}]
set agent_inputs [get_ports -filter "direction == input" {req_* snp_* rsp_*}]
set agent_outputs [get_ports -filter "direction == output" {req_* snp_* rsp_*}]

# neighbours and trees
set_input_delay -clock clk -max [expr {$sender_share * $clk_period}] $link_inputs
set_input_delay -clock clk -min [expr {$hold_share * $clk_period}] $link_inputs
set_output_delay -clock clk -max [expr {(1.0 - $sender_share) * $clk_period}] $link_outputs
set_output_delay -clock clk -min [expr {-$hold_share * $clk_period}] $link_outputs

# agents, as at the ports of the block
set_input_delay -clock clk -max [expr {0.30 * $clk_period}] $agent_inputs
set_input_delay -clock clk -min [expr {$hold_share * $clk_period}] $agent_inputs
set_output_delay -clock clk -max [expr {0.30 * $clk_period}] $agent_outputs
set_output_delay -clock clk -min [expr {-$hold_share * $clk_period}] $agent_outputs

# The reset net is left unbuffered until placement builds its tree, so it is not timed before then.
set_false_path -from [get_ports rst_n]
