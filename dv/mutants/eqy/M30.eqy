# the starting value survives only for a column outside the mesh, whose read answers pslverr
# with zero data, so the entry and the range check stay inside the read data partition

[gold]
read_verilog -sv -I gold/include gold/ctrl/bn_reconf_regs.v
chparam -set MESH_X 4 -set MESH_Y 4 -set MESH_Z 4 bn_reconf_regs
prep -top bn_reconf_regs

[gate]
read_verilog -sv -I gate/include gate/ctrl/bn_reconf_regs.v
chparam -set MESH_X 4 -set MESH_Y 4 -set MESH_Z 4 bn_reconf_regs
prep -top bn_reconf_regs

[match bn_reconf_regs]
gold-nomatch ap_elev_shadow_entry
gate-nomatch ap_elev_shadow_entry
gold-nomatch ap_elev_in_mesh
gate-nomatch ap_elev_in_mesh

[strategy sat]
use sat
depth 5
