module bn_router_chk (
    clk,
    rst_n,
    rc_mode,
    rc_dir,
    iu_front_res_s2,
    al_in_gnt_s2,
    al_in_vc_s2,
    al_in_ports_s2,
    al_out_gnt_s2,
    al_out_in_s2,
    iu_st_valid_s3,
    iu_st_vc_s3,
    iu_st_head_s3,
    iu_st_epoch_s3,
    iu_st_flit_s3,
    lo_valid_lk,
    lo_vc_lk,
    lo_head_lk,
    lo_epoch_lk,
    lo_la_lk,
    lo_flit_lk
);

  parameter int MESH_X = 4;
  parameter int MESH_Y = 4;
  parameter int MESH_Z = 4;
  parameter int NODE_ID = 0;

  `include "bn_defs.vh"
  `include "bn_mesh.vh"

  input logic clk;
  input logic rst_n;
  input logic [2*MODE_W-1:0] rc_mode;
  input logic [2*DIRSET_W-1:0] rc_dir;
  input logic [NUM_PORTS*NUM_VC*NUM_PORTS-1:0] iu_front_res_s2;
  input logic [NUM_PORTS-1:0] al_in_gnt_s2;
  input logic [NUM_PORTS*VC_W-1:0] al_in_vc_s2;
  input logic [NUM_PORTS*NUM_PORTS-1:0] al_in_ports_s2;
  input logic [NUM_PORTS-1:0] al_out_gnt_s2;
  input logic [NUM_PORTS*PORT_W-1:0] al_out_in_s2;
  input logic [NUM_PORTS-1:0] iu_st_valid_s3;
  input logic [NUM_PORTS*VC_W-1:0] iu_st_vc_s3;
  input logic [NUM_PORTS-1:0] iu_st_head_s3;
  input logic [NUM_PORTS-1:0] iu_st_epoch_s3;
  input logic [NUM_PORTS*FLIT_W-1:0] iu_st_flit_s3;
  input logic [NUM_PORTS-1:0] lo_valid_lk;
  input logic [NUM_PORTS*VC_W-1:0] lo_vc_lk;
  input logic [NUM_PORTS-1:0] lo_head_lk;
  input logic [NUM_PORTS-1:0] lo_epoch_lk;
  input logic [NUM_PORTS*NUM_PORTS-1:0] lo_la_lk;
  input logic [NUM_PORTS*FLIT_W-1:0] lo_flit_lk;

  // port of router here for destination dest, from the table of here's column
  function automatic int port_at(input int here, input int dest,
                                 input logic [DIRTAB_W-1:0] table_bits);
    logic [DIR_W-1:0] entry;
    if (dest == here) return int'(PORT_L);
    if (node_tier(dest) == node_tier(here)) begin
      if (node_x(dest) > node_x(here)) return int'(PORT_E);
      if (node_x(dest) < node_x(here)) return int'(PORT_W_);
      if (node_y(dest) > node_y(here)) return int'(PORT_N);
      return int'(PORT_S);
    end
    entry = table_bits[node_col(dest)*DIR_W+:DIR_W];
    if (entry == DIR_Z) return (node_tier(dest) > node_tier(here)) ? int'(PORT_U) : int'(PORT_D);
    return int'(entry);
  endfunction

  function automatic logic [DIRTAB_W-1:0] dir_table(input int bank, input int table_idx);
    return rc_dir[(bank*NUM_DIR_TABLES+table_idx)*DIRTAB_W+:DIRTAB_W];
  endfunction

  function automatic int vc_out(input int vc, input int port);
    if (port == int'(PORT_L)) return vc % NUM_VCC;
    if (port == int'(PORT_U) || port == int'(PORT_D)) return NUM_VCC + vc % NUM_VCC;
    return vc;
  endfunction

  // S2: grants, and whether each granted front leaves its buffer
  logic [NUM_PORTS-1:0] pop_s2;

  always_comb begin
    for (int in = 0; in < NUM_PORTS; in++) begin
      int vc;
      vc = int'(al_in_vc_s2[in*VC_W+:VC_W]);
      pop_s2[in] = al_in_gnt_s2[in] &&
          (iu_front_res_s2[(in*NUM_VC+vc)*NUM_PORTS+:NUM_PORTS] &
           ~al_in_ports_s2[in*NUM_PORTS+:NUM_PORTS]) == '0;
    end
  end

  logic [NUM_PORTS-1:0] pop_q;
  logic [NUM_PORTS-1:0] out_gnt_q;
  int out_in_q[NUM_PORTS];
  int in_vc_q[NUM_PORTS];

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pop_q     <= '0;
      out_gnt_q <= '0;
    end else begin
      pop_q     <= pop_s2;
      out_gnt_q <= al_out_gnt_s2;
    end
    for (int port = 0; port < NUM_PORTS; port++) begin
      out_in_q[port] <= int'(al_out_in_s2[port*PORT_W+:PORT_W]);
      in_vc_q[port]  <= int'(al_in_vc_s2[port*VC_W+:VC_W]);
    end
  end

  // S3: the copy each granted output must load, by the bank of the flit's epoch
  logic [MASK_W-1:0] exp_mask_s3[NUM_PORTS];
  logic [NUM_PORTS-1:0] exp_la_s3[NUM_PORTS];
  logic [MASK_W-1:0] route_mask_s3[NUM_PORTS];
  logic [NUM_PORTS-1:0] cp_copy_s3;
  logic [NUM_PORTS-1:0] st_ok_s3;
  logic [NUM_PORTS-1:0] port_used_s3;

  always_comb begin
    for (int port = 0; port < NUM_PORTS; port++) begin
      int in;
      int bank;
      int next;
      int next_table;
      logic [FLIT_W-1:0] flit;
      logic [MASK_W-1:0] mask;
      logic cp_copy;
      in = out_in_q[port];
      flit = iu_st_flit_s3[in*FLIT_W+:FLIT_W];
      bank = int'(iu_st_epoch_s3[in]);
      mask = flit[HDR_MASK_HI:HDR_MASK_LO];
      cp_copy = flit[HDR_CLASS_HI:HDR_CLASS_LO] == CLASS_SNP && !flit[HDR_PHASE] &&
          rc_mode[bank*MODE_W+:MODE_W] == MODE_CP;
      cp_copy_s3[port] = cp_copy;
      next = node_nbr(NODE_ID, port);
      next_table = (port >= int'(PORT_E) && port <= int'(PORT_S)) ? port : 0;
      st_ok_s3[port] = iu_st_valid_s3[in] && int'(iu_st_vc_s3[in*VC_W+:VC_W]) == in_vc_q[in];
      exp_mask_s3[port] = '0;
      exp_la_s3[port] = '0;
      route_mask_s3[port] = '0;
      port_used_s3[port] = 1'b0;
      for (int dest = 0; dest < NODES; dest++) begin
        logic routed;
        routed = cp_copy ? dest == int'(flit[HDR_CONTACT_HI:HDR_CONTACT_LO]) : mask[dest];
        if (routed) route_mask_s3[port][dest] = 1'b1;
        if (routed && port_at(NODE_ID, dest, dir_table(bank, 0)) == port) begin
          exp_mask_s3[port][dest] = 1'b1;
          port_used_s3[port] = 1'b1;
          if (port != int'(PORT_L) && next >= 0) begin
            exp_la_s3[port][port_at(next, dest, dir_table(bank, next_table))] = 1'b1;
          end
        end
      end
      if (cp_copy) exp_mask_s3[port] = mask;
    end
  end

  logic [NUM_PORTS-1:0] check_q;
  logic [NUM_PORTS-1:0] head_q;
  logic [NUM_PORTS-1:0] cp_copy_q;
  logic [NUM_PORTS-1:0] epoch_q;
  logic [FLIT_W-1:0] flit_q[NUM_PORTS];
  logic [MASK_W-1:0] exp_mask_q[NUM_PORTS];
  logic [NUM_PORTS-1:0] exp_la_q[NUM_PORTS];
  logic [MASK_W-1:0] route_mask_q[NUM_PORTS];
  int src_q[NUM_PORTS];
  int src_vc_q[NUM_PORTS];
  logic [NUM_PORTS-1:0] src_pop_q;
  logic [NUM_PORTS-1:0] port_used_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      check_q <= '0;
    end else begin
      check_q <= out_gnt_q;
    end
    for (int port = 0; port < NUM_PORTS; port++) begin
      int in;
      in = out_in_q[port];
      head_q[port] <= iu_st_head_s3[in];
      epoch_q[port] <= iu_st_epoch_s3[in];
      flit_q[port] <= iu_st_flit_s3[in*FLIT_W+:FLIT_W];
      cp_copy_q[port] <= cp_copy_s3[port];
      exp_mask_q[port] <= exp_mask_s3[port];
      exp_la_q[port] <= exp_la_s3[port];
      route_mask_q[port] <= route_mask_s3[port];
      src_q[port] <= in;
      src_vc_q[port] <= in_vc_q[in];
      src_pop_q[port] <= pop_q[in];
      port_used_q[port] <= port_used_s3[port];
    end
  end

  // S3 inputs
  for (genvar port = 0; port < NUM_PORTS; port++) begin : g_st
    a_st_loaded :
    assert property (@(posedge clk) disable iff (!rst_n) out_gnt_q[port] |-> st_ok_s3[port])
    else
      $error(
          "bn_router_chk: node %0d output %0d selects an empty traversal register", NODE_ID, port
      );
  end

  // copies in the output registers
  logic [NUM_PORTS-1:0] copy_ok;
  logic [NUM_PORTS-1:0] bank_ok;

  always_comb begin
    for (int port = 0; port < NUM_PORTS; port++) begin
      logic [FLIT_W-1:0] out_flit;
      out_flit = lo_flit_lk[port*FLIT_W+:FLIT_W];
      copy_ok[port] = lo_valid_lk[port] && lo_head_lk[port] == head_q[port] &&
          lo_epoch_lk[port] == epoch_q[port] &&
          int'(lo_vc_lk[port*VC_W+:VC_W]) == vc_out(src_vc_q[port], port);
      if (head_q[port]) begin
        copy_ok[port] = copy_ok[port] && out_flit[HDR_MASK_LO-1:0] == flit_q[port][HDR_MASK_LO-1:0];
        bank_ok[port] = out_flit[HDR_MASK_HI:HDR_MASK_LO] == exp_mask_q[port] &&
            lo_la_lk[port*NUM_PORTS+:NUM_PORTS] == exp_la_q[port];
      end else begin
        copy_ok[port] = copy_ok[port] && out_flit == flit_q[port];
        bank_ok[port] = 1'b1;
      end
    end
  end

  for (genvar port = 0; port < NUM_PORTS; port++) begin : g_copy
    a_copy_fields :
    assert property (@(posedge clk) disable iff (!rst_n) check_q[port] |-> copy_ok[port])
    else $error("bn_router_chk: node %0d output %0d copy differs from its parent", NODE_ID, port);

    a_own_bank :
    assert property (@(posedge clk) disable iff (!rst_n) check_q[port] |-> bank_ok[port])
    else
      $error(
          "bn_router_chk: node %0d output %0d mask %h la %b, bank %0d gives %h %b",
          NODE_ID,
          port,
          lo_flit_lk[port*FLIT_W+HDR_MASK_LO+:MASK_W],
          lo_la_lk[port*NUM_PORTS+:NUM_PORTS],
          epoch_q[port],
          exp_mask_q[port],
          exp_la_q[port]
      );

    // a head copy leaves only by a port that one of its destinations takes under its own bank
    a_own_port :
    assert property (@(posedge clk) disable iff (!rst_n)
      check_q[port] && head_q[port] |-> port_used_q[port])
    else
      $error(
          "bn_router_chk: node %0d output %0d head copy without a destination there in bank %0d",
          NODE_ID,
          port,
          $sampled(
              epoch_q[port]
          )
      );

    a_no_stray_copy :
    assert property (@(posedge clk) disable iff (!rst_n) lo_valid_lk[port] |-> check_q[port])
    else $error("bn_router_chk: node %0d output %0d valid without a grant", NODE_ID, port);
  end

  // branch masks of one head partition its routing mask, over all its grants
  logic [MASK_W-1:0] taken_q[NUM_PORTS][NUM_VC];
  logic [NUM_PORTS-1:0] split_ok;
  logic [NUM_PORTS-1:0] union_ok;
  logic [NUM_PORTS-1:0] head_done;
  logic [MASK_W-1:0] taken_next[NUM_PORTS];
  logic [MASK_W-1:0] whole_mask[NUM_PORTS];
  int head_vc[NUM_PORTS];

  always_comb begin
    int src;
    logic [MASK_W-1:0] branch;
    src = 0;
    branch = '0;
    for (int in = 0; in < NUM_PORTS; in++) begin
      split_ok[in] = 1'b1;
      union_ok[in] = 1'b1;
      head_done[in] = 1'b0;
      taken_next[in] = '0;
      whole_mask[in] = '0;
      head_vc[in] = 0;
    end
    for (int port = 0; port < NUM_PORTS; port++) begin
      if (check_q[port] && head_q[port] && !cp_copy_q[port]) begin
        src = src_q[port];
        head_vc[src] = src_vc_q[port];
        whole_mask[src] = route_mask_q[port];
        branch = lo_flit_lk[port*FLIT_W+HDR_MASK_LO+:MASK_W];
        if (((taken_q[src][head_vc[src]] | taken_next[src]) & branch) != '0) split_ok[src] = 1'b0;
        taken_next[src] = taken_next[src] | branch;
        if (src_pop_q[port]) head_done[src] = 1'b1;
      end
    end
    for (int in = 0; in < NUM_PORTS; in++) begin
      if (head_done[in]) begin
        union_ok[in] = (taken_q[in][head_vc[in]] | taken_next[in]) == whole_mask[in];
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (int in = 0; in < NUM_PORTS; in++) begin
        for (int vc = 0; vc < NUM_VC; vc++) taken_q[in][vc] <= '0;
      end
    end else begin
      for (int in = 0; in < NUM_PORTS; in++) begin
        if (head_done[in]) taken_q[in][head_vc[in]] <= '0;
        else taken_q[in][head_vc[in]] <= taken_q[in][head_vc[in]] | taken_next[in];
      end
    end
  end

  for (genvar in = 0; in < NUM_PORTS; in++) begin : g_split
    a_branches_disjoint :
    assert property (@(posedge clk) disable iff (!rst_n) split_ok[in])
    else $error("bn_router_chk: node %0d input %0d branch masks overlap", NODE_ID, in);

    a_branches_cover :
    assert property (@(posedge clk) disable iff (!rst_n) union_ok[in])
    else
      $error(
          "bn_router_chk: node %0d input %0d branch masks miss part of the routing mask",
          NODE_ID,
          in
      );
  end

endmodule

bind bn_router bn_router_chk #(
    .MESH_X (MESH_X),
    .MESH_Y (MESH_Y),
    .MESH_Z (MESH_Z),
    .NODE_ID(NODE_ID)
) u_bn_router_chk (
    .clk(clk),
    .rst_n(rst_n),
    .rc_mode(rc_mode),
    .rc_dir(rc_dir),
    .iu_front_res_s2(iu_front_res_s2),
    .al_in_gnt_s2(al_in_gnt_s2),
    .al_in_vc_s2(al_in_vc_s2),
    .al_in_ports_s2(al_in_ports_s2),
    .al_out_gnt_s2(al_out_gnt_s2),
    .al_out_in_s2(al_out_in_s2),
    .iu_st_valid_s3(iu_st_valid_s3),
    .iu_st_vc_s3(iu_st_vc_s3),
    .iu_st_head_s3(iu_st_head_s3),
    .iu_st_epoch_s3(iu_st_epoch_s3),
    .iu_st_flit_s3(iu_st_flit_s3),
    .lo_valid_lk(lo_valid_lk),
    .lo_vc_lk(lo_vc_lk),
    .lo_head_lk(lo_head_lk),
    .lo_epoch_lk(lo_epoch_lk),
    .lo_la_lk(lo_la_lk),
    .lo_flit_lk(lo_flit_lk)
);
