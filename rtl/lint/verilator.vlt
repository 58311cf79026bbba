`verilator_config

// Every module includes the shared constant files whole, so most of their localparams go unused in
// any one module. A -file pattern does not reach lines of an included file, so the waiver is global.
lint_off -rule UNUSEDPARAM

// The Local output register carries an empty lookahead set, and the NI has no input for it.
lint_off -rule UNUSEDSIGNAL -file "*rtl/top/bn_tile.v" -match "*'rt_lo_la_lk'*"

// The tile routes from the derived direction tables, so the raw elevator banks stay open.
lint_off -rule PINCONNECTEMPTY -file "*rtl/top/bn_tile.v" -match "*'rc_elev'*"

// Lanes of mesh-edge ports are tied low inside the router and have no reader in the grid.
lint_off -rule UNUSEDSIGNAL -file "*rtl/top/bn_noc.v" -match "*'lo_*_lk'*"
lint_off -rule UNUSEDSIGNAL -file "*rtl/top/bn_noc.v" -match "*'li_credit'*"

// Nested modules that both include the mesh functions are reported as hiding them (seen on the
// corner tile), although each copy is the same text.
lint_off -rule VARHIDDEN -file "*" -match "*upper scope: 'node_x'"
lint_off -rule VARHIDDEN -file "*" -match "*upper scope: 'node_y'"
lint_off -rule VARHIDDEN -file "*" -match "*upper scope: 'node_tier'"
lint_off -rule VARHIDDEN -file "*" -match "*upper scope: 'node_col'"
lint_off -rule VARHIDDEN -file "*" -match "*upper scope: 'node_nbr'"
lint_off -rule VARHIDDEN -file "*" -match "*upper scope: 'port_exists'"
lint_off -rule VARHIDDEN -file "*" -match "*upper scope: 'port_opposite'"
lint_off -rule VARHIDDEN -file "*" -match "*upper scope: 'col_part'"
