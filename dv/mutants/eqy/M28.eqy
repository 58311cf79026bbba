# the timer is loaded on every way out of IDLE, so its reset value is never read
# both sides start from their own reset state, and only the ports are matched so that one
# partition holds the whole state machine

[gold]
read_verilog -sv -I gold/include gold/ctrl/bn_reconf_fsm.v
prep -top bn_reconf_fsm
sim -clock clk -resetn rst_n -rstlen 4 -n 2 -w bn_reconf_fsm

[gate]
read_verilog -sv -I gate/include gate/ctrl/bn_reconf_fsm.v
prep -top bn_reconf_fsm
sim -clock clk -resetn rst_n -rstlen 4 -n 2 -w bn_reconf_fsm

[match bn_reconf_fsm]
nodefault
gold-match clk
gold-match rst_n
gold-match fs_go
gold-match dr_flag
gold-match dr_rq_sum
gold-match fs_state
gold-match fs_done
gold-match ct_stop
gold-match ct_load
gold-match ct_switch
gold-match ct_sweep

[partition bn_reconf_fsm]
merge *

[strategy pdr]
use sby
engine abc pdr
