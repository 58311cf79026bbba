# ELEV_W is COLS entries wide, so the loop overwrites every bit of the starting value

[gold]
read_verilog -sv -I gold/include gold/ctrl/bn_reconf_regs.v
chparam -set MESH_X 4 -set MESH_Y 4 -set MESH_Z 4 bn_reconf_regs
prep -top bn_reconf_regs

[gate]
read_verilog -sv -I gate/include gate/ctrl/bn_reconf_regs.v
chparam -set MESH_X 4 -set MESH_Y 4 -set MESH_Z 4 bn_reconf_regs
prep -top bn_reconf_regs

[strategy sat]
use sat
depth 5
