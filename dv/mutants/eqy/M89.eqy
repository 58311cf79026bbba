# at every legal size the credit sum is either wider or narrower than a byte, so the two
# conditions pick the same branch; both sides elaborate to the same logic

[gold]
read_verilog -sv -I gold/d2d/include gold/d2d/bn_d2d_regs.v
prep -top bn_d2d_regs

[gate]
read_verilog -sv -I gate/d2d/include gate/d2d/bn_d2d_regs.v
prep -top bn_d2d_regs

[partition bn_d2d_regs]
merge *

[strategy sat]
use sat
depth 1
