# the extra group of the generate loop only names lanes beyond the vectors, whose assignments
# have no target, so both sides elaborate to the same logic

[gold]
read_verilog -sv -I gold/d2d/include gold/d2d/bn_d2d_lanes.v
prep -top bn_d2d_lanes

[gate]
read_verilog -sv -I gate/d2d/include gate/d2d/bn_d2d_lanes.v
prep -top bn_d2d_lanes

[partition bn_d2d_lanes]
merge *

[strategy sat]
use sat
depth 1
