// derived from the MESH_X, MESH_Y and MESH_Z parameters of the including module
localparam NODES = MESH_X * MESH_Y * MESH_Z;
localparam COLS = MESH_X * MESH_Y;
localparam X_W = (MESH_X > 2) ? 2 : 1;
localparam Y_W = (MESH_Y > 2) ? 2 : 1;
localparam Z_W = (MESH_Z > 2) ? 2 : 1;
localparam COL_W = X_W + Y_W;
localparam ELEV_W = COLS * ELEV_ENTRY_W;
localparam DIRTAB_W = COLS * DIR_W;
localparam DIRSET_W = NUM_DIR_TABLES * DIRTAB_W;

// no coverage: called only with parameters and genvars, so fixed at elaboration
/* verilator coverage_off */

// node n = COLS * tier + MESH_X * y + x, with power-of-two sizes
function integer node_x;
  input integer n;
  node_x = n % MESH_X;
endfunction

function integer node_y;
  input integer n;
  node_y = (n / MESH_X) % MESH_Y;
endfunction

function integer node_tier;
  input integer n;
  node_tier = n / COLS;
endfunction

function integer node_col;
  input integer n;
  node_col = n % COLS;
endfunction

// neighbour through port p, or -1 at the mesh edge
function integer node_nbr;
  input integer n;
  input integer p;
  begin
    node_nbr = -1;
    case (p)
      0: node_nbr = n;
      1: if (node_x(n) < MESH_X - 1) node_nbr = n + 1;
      2: if (node_x(n) > 0) node_nbr = n - 1;
      3: if (node_y(n) < MESH_Y - 1) node_nbr = n + MESH_X;
      4: if (node_y(n) > 0) node_nbr = n - MESH_X;
      5: if (node_tier(n) < MESH_Z - 1) node_nbr = n + COLS;
      6: if (node_tier(n) > 0) node_nbr = n - COLS;
      default: node_nbr = -1;
    endcase
  end
endfunction

function integer port_exists;
  input integer n;
  input integer p;
  port_exists = (node_nbr(n, p) >= 0) ? 1 : 0;
endfunction

// port of the receiving router that faces port p of the sender
function integer port_opposite;
  input integer p;
  begin
    case (p)
      1: port_opposite = 2;
      2: port_opposite = 1;
      3: port_opposite = 4;
      4: port_opposite = 3;
      5: port_opposite = 6;
      6: port_opposite = 5;
      default: port_opposite = 0;
    endcase
  end
endfunction

// partition of column c: ONE 0, HALF x >= X/2, QUAD 2 * (y >= Y/2) + (x >= X/2)
function integer col_part;
  input integer c;
  input integer part_mode;
  begin
    case (part_mode)
      1: col_part = ((c % MESH_X) >= MESH_X / 2) ? 1 : 0;
      2: col_part = (((c / MESH_X) >= MESH_Y / 2) ? 2 : 0) + (((c % MESH_X) >= MESH_X / 2) ? 1 : 0);
      default: col_part = 0;
    endcase
  end
endfunction
/* verilator coverage_on */
