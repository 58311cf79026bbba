module bn_route_cfg (
    clk,
    rst_n,
    bc_load,
    bc_switch,
    bc_mode,
    bc_part,
    bc_elev,
    rc_epoch,
    rc_mode,
    rc_part,
    rc_elev,
    rc_dir,
    rc_link_en
);

  parameter MESH_X = 4;
  parameter MESH_Y = 4;
  parameter MESH_Z = 4;
  parameter NODE_ID = 0;

  `include "bn_defs.vh"
  `include "bn_mesh.vh"

  input clk;
  input rst_n;

  // load writes the bank that is not running, switch flips the running epoch
  input bc_load;
  input bc_switch;
  input [MODE_W-1:0] bc_mode;
  input [PART_W-1:0] bc_part;
  input [ELEV_W-1:0] bc_elev;

  // running epoch, and both banks indexed by epoch
  output rc_epoch;
  output [2*MODE_W-1:0] rc_mode;
  output [2*PART_W-1:0] rc_part;
  output [2*ELEV_W-1:0] rc_elev;

  // direction tables per bank for this column (table 0) and the columns
  // east, west, north and south of it (tables 1 to 4); bank b table t at
  // [(b * NUM_DIR_TABLES + t) * DIRTAB_W +: DIRTAB_W], column c at [c * DIR_W +: DIR_W]
  output [2*DIRSET_W-1:0] rc_dir;

  // this column keeps its vertical links under the running bank
  output rc_link_en;

  localparam NUM_BANKS = 2;
  localparam integer OWN_COL = NODE_ID % COLS;
  localparam [ELEV_ENTRY_W-1:0] OWN_ENTRY = OWN_COL[ELEV_ENTRY_W-1:0];

  // elevator entry to direction, seen from the column at (at_x, at_y)
  function [DIR_W-1:0] dir_entry;
    input [COL_W-1:0] elev_entry;
    input [X_W-1:0] at_x;
    input [Y_W-1:0] at_y;
    begin
      if (elev_entry[X_W-1:0] > at_x) dir_entry = PORT_E;
      else if (elev_entry[X_W-1:0] < at_x) dir_entry = PORT_W_;
      else if (elev_entry[X_W+:Y_W] > at_y) dir_entry = PORT_N;
      else if (elev_entry[X_W+:Y_W] < at_y) dir_entry = PORT_S;
      else dir_entry = DIR_Z;
    end
  endfunction

  // no coverage: the reset map and its direction tables are localparams
  /* verilator coverage_off */
  function [ELEV_W-1:0] identity_elev;
    input integer cols;
    integer col;
    begin
      identity_elev = {ELEV_W{1'b0}};
      for (col = 0; col < cols; col = col + 1) begin
        identity_elev[col*ELEV_ENTRY_W+:ELEV_ENTRY_W] = col[ELEV_ENTRY_W-1:0];
      end
    end
  endfunction

  localparam [ELEV_W-1:0] RESET_ELEV = identity_elev(COLS);

  // tables of the reset map, where every column is its own elevator
  function [DIRSET_W-1:0] reset_tables;
    input integer node;
    integer table_id;
    integer col;
    integer at_node;
    begin
      reset_tables = {DIRSET_W{1'b0}};
      for (table_id = 0; table_id < NUM_DIR_TABLES; table_id = table_id + 1) begin
        at_node = (table_id == 0) ? node : node_nbr(node, table_id);
        for (col = 0; col < COLS; col = col + 1) begin
          if (at_node < 0) reset_tables[(table_id*COLS+col)*DIR_W+:DIR_W] = {DIR_W{1'b0}};
          else if (node_x(col) > node_x(at_node))
            reset_tables[(table_id*COLS+col)*DIR_W+:DIR_W] = PORT_E;
          else if (node_x(col) < node_x(at_node))
            reset_tables[(table_id*COLS+col)*DIR_W+:DIR_W] = PORT_W_;
          else if (node_y(col) > node_y(at_node))
            reset_tables[(table_id*COLS+col)*DIR_W+:DIR_W] = PORT_N;
          else if (node_y(col) < node_y(at_node))
            reset_tables[(table_id*COLS+col)*DIR_W+:DIR_W] = PORT_S;
          else reset_tables[(table_id*COLS+col)*DIR_W+:DIR_W] = DIR_Z;
        end
      end
    end
  endfunction
  /* verilator coverage_on */

  localparam [DIRSET_W-1:0] RESET_DIR = reset_tables(NODE_ID);

  // direction tables from the broadcast map
  wire [DIRSET_W-1:0] rc_load_dir;

  genvar table_idx;
  genvar col_idx;
  genvar bank;
  generate
    for (table_idx = 0; table_idx < NUM_DIR_TABLES; table_idx = table_idx + 1) begin : g_table
      localparam integer AT_NODE = (table_idx == 0) ? NODE_ID : node_nbr(NODE_ID, table_idx);
      localparam integer AT_X = node_x(AT_NODE);
      localparam integer AT_Y = node_y(AT_NODE);
      for (col_idx = 0; col_idx < COLS; col_idx = col_idx + 1) begin : g_col
        localparam integer LSB = (table_idx * COLS + col_idx) * DIR_W;
        if (AT_NODE < 0) begin : g_edge
          assign rc_load_dir[LSB+:DIR_W] = {DIR_W{1'b0}};
        end else begin : g_entry
          assign rc_load_dir[LSB+:DIR_W] = dir_entry(
              bc_elev[col_idx*ELEV_ENTRY_W+:COL_W], AT_X[X_W-1:0], AT_Y[Y_W-1:0]
          );
        end
      end
    end
  endgenerate

  // running epoch
  reg rc_epoch_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rc_epoch_q <= 1'b0;
    end else if (bc_switch) begin
      rc_epoch_q <= ~rc_epoch_q;
    end
  end

  assign rc_epoch = rc_epoch_q;

  // configuration banks
  generate
    for (bank = 0; bank < NUM_BANKS; bank = bank + 1) begin : g_bank
      reg [MODE_W-1:0] mode_q;
      reg [PART_W-1:0] part_q;
      reg [ELEV_W-1:0] elev_q;
      reg [DIRSET_W-1:0] dir_q;
      wire load = bc_load & (rc_epoch_q != bank);

      always @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          mode_q <= MODE_TREE;
          part_q <= PART_QUAD;
          elev_q <= RESET_ELEV;
          dir_q  <= RESET_DIR;
        end else if (load) begin
          mode_q <= bc_mode;
          part_q <= bc_part;
          elev_q <= bc_elev;
          dir_q  <= rc_load_dir;
        end
      end

      assign rc_mode[bank*MODE_W+:MODE_W] = mode_q;
      assign rc_part[bank*PART_W+:PART_W] = part_q;
      assign rc_elev[bank*ELEV_W+:ELEV_W] = elev_q;
      assign rc_dir[bank*DIRSET_W+:DIRSET_W] = dir_q;
    end
  endgenerate

  // own elevator entry in the running bank
  wire [ELEV_ENTRY_W-1:0] rc_own_elev = rc_epoch_q ?
      rc_elev[ELEV_W+OWN_COL*ELEV_ENTRY_W+:ELEV_ENTRY_W] :
      rc_elev[OWN_COL*ELEV_ENTRY_W+:ELEV_ENTRY_W];

  assign rc_link_en = (rc_own_elev == OWN_ENTRY);

endmodule
