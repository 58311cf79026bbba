module bn_router_formal (
    clk,
    rst_n,
    in_valid,
    in_vc,
    in_head,
    in_tail,
    in_epoch,
    in_mask,
    in_contact,
    in_class,
    in_phase,
    in_mark,
    dn_credit,
    bc_load,
    bc_switch,
    bc_mode,
    bc_part,
    bc_elev
);

  parameter MESH_X = 2;
  parameter MESH_Y = 2;
  parameter MESH_Z = 2;
  parameter NODE_ID = 0;

  // property groups: credit flow, routing by the own bank, the marked head
  parameter CHECK_FLOW = 1;
  parameter CHECK_BANK = 1;
  parameter CHECK_MARK = 1;

  `include "bn_defs.vh"
  `include "bn_mesh.vh"

  // free bits of a flit: the in-mesh mask, the contact, class, phase and one mark bit
  localparam FREE_MASK_W = NODES;
  localparam FREE_NODE_W = $clog2(NODES);
  localparam HDR_MARK = HDR_ADDR_LO;

  input clk;
  input rst_n;
  input [NUM_PORTS-1:0] in_valid;
  input [NUM_PORTS*VC_W-1:0] in_vc;
  input [NUM_PORTS-1:0] in_head;
  input [NUM_PORTS-1:0] in_tail;
  input [NUM_PORTS-1:0] in_epoch;
  input [NUM_PORTS*FREE_MASK_W-1:0] in_mask;
  input [NUM_PORTS*FREE_NODE_W-1:0] in_contact;
  input [NUM_PORTS*CLASS_W-1:0] in_class;
  input [NUM_PORTS-1:0] in_phase;
  input [NUM_PORTS-1:0] in_mark;
  input [NUM_PORTS*NUM_VC-1:0] dn_credit;
  input bc_load;
  input bc_switch;
  input [MODE_W-1:0] bc_mode;
  input [PART_W-1:0] bc_part;
  input [ELEV_W-1:0] bc_elev;

  function automatic integer port_built(input integer port);
    port_built = port_exists(NODE_ID, port);
  endfunction

  function automatic logic vc_buffered(input integer port, input logic [VC_W-1:0] vc);
    if (port == PORT_L) vc_buffered = !vc[VC_SET_BIT];
    else if (port == PORT_U || port == PORT_D) vc_buffered = vc[VC_SET_BIT];
    else vc_buffered = 1'b1;
  endfunction

  function automatic integer vc_depth(input integer port, input integer vc);
    logic rsp;
    rsp = (vc % NUM_VCC) == VCC_RSP;
    if (port == PORT_L) vc_depth = rsp ? EJ_DEPTH_RSP : EJ_DEPTH;
    else vc_depth = rsp ? VC_DEPTH_RSP : VC_DEPTH;
  endfunction

  function automatic [VC_W-1:0] out_vc(input [VC_W-1:0] vc, input integer port);
    if (port == PORT_L) out_vc = {1'b0, vc[VCC_W-1:0]};
    else if (port == PORT_U || port == PORT_D) out_vc = {1'b1, vc[VCC_W-1:0]};
    else out_vc = vc;
  endfunction

  // XY on the tier, else toward the elevator column of the destination, then Z
  function automatic [PORT_W-1:0] port_of(input integer here, input integer dest,
                                          input [ELEV_W-1:0] elev);
    logic [X_W-1:0] elev_x;
    logic [Y_W-1:0] elev_y;
    logic [X_W-1:0] here_x;
    logic [Y_W-1:0] here_y;
    elev_x = elev[node_col(dest)*ELEV_ENTRY_W+:X_W];
    elev_y = elev[node_col(dest)*ELEV_ENTRY_W+X_W+:Y_W];
    here_x = node_x(here);
    here_y = node_y(here);
    if (dest == here) port_of = PORT_L;
    else if (node_tier(dest) == node_tier(here)) begin
      if (node_x(dest) > node_x(here)) port_of = PORT_E;
      else if (node_x(dest) < node_x(here)) port_of = PORT_W_;
      else if (node_y(dest) > node_y(here)) port_of = PORT_N;
      else port_of = PORT_S;
    end else if (elev_x > here_x) port_of = PORT_E;
    else if (elev_x < here_x) port_of = PORT_W_;
    else if (elev_y > here_y) port_of = PORT_N;
    else if (elev_y < here_y) port_of = PORT_S;
    else if (node_tier(dest) > node_tier(here)) port_of = PORT_U;
    else port_of = PORT_D;
  endfunction

  // ports of router here that the destinations of mask leave through
  function automatic [NUM_PORTS-1:0] ports_of(input integer here, input [FREE_MASK_W-1:0] mask,
                                              input [ELEV_W-1:0] elev);
    ports_of = '0;
    for (int dest = 0; dest < NODES; dest++) begin
      if (mask[dest]) ports_of[port_of(here, dest, elev)] = 1'b1;
    end
  endfunction

  // configuration
  wire rc_epoch;
  wire [2*MODE_W-1:0] rc_mode;
  wire [2*PART_W-1:0] rc_part;
  wire [2*ELEV_W-1:0] rc_elev;
  wire [2*DIRSET_W-1:0] rc_dir;
  wire rc_link_en;
  wire gc_ok;

  bn_route_cfg #(
      .MESH_X (MESH_X),
      .MESH_Y (MESH_Y),
      .MESH_Z (MESH_Z),
      .NODE_ID(NODE_ID)
  ) u_route_cfg (
      .clk(clk),
      .rst_n(rst_n),
      .bc_load(bc_load),
      .bc_switch(bc_switch),
      .bc_mode(bc_mode),
      .bc_part(bc_part),
      .bc_elev(bc_elev),
      .rc_epoch(rc_epoch),
      .rc_mode(rc_mode),
      .rc_part(rc_part),
      .rc_elev(rc_elev),
      .rc_dir(rc_dir),
      .rc_link_en(rc_link_en)
  );

  bn_go_check #(
      .MESH_X(MESH_X),
      .MESH_Y(MESH_Y),
      .MESH_Z(MESH_Z)
  ) u_go_check (
      .gc_part(bc_part),
      .gc_elev(bc_elev),
      .gc_ok  (gc_ok)
  );

  // links into the router
  logic [NUM_PORTS-1:0] li_valid_lk;
  logic [NUM_PORTS*NUM_PORTS-1:0] li_la_lk;
  logic [NUM_PORTS*FLIT_W-1:0] li_flit_lk;
  logic [NUM_PORTS*FREE_MASK_W-1:0] in_route;
  logic [NUM_PORTS-1:0] in_cp;

  wire [NUM_PORTS*NUM_VC-1:0] rt_credit;
  wire [NUM_PORTS-1:0] lo_valid_lk;
  wire [NUM_PORTS*VC_W-1:0] lo_vc_lk;
  wire [NUM_PORTS-1:0] lo_head_lk;
  wire [NUM_PORTS-1:0] lo_tail_lk;
  wire [NUM_PORTS-1:0] lo_epoch_lk;
  wire [NUM_PORTS*NUM_PORTS-1:0] lo_la_lk;
  wire [NUM_PORTS*FLIT_W-1:0] lo_flit_lk;
  wire rt_busy;
  wire [NUM_PORTS-1:0] rt_trav;

  always_comb begin
    for (int p = 0; p < NUM_PORTS; p++) begin
      logic [FLIT_W-1:0] flit;
      logic [MODE_W-1:0] mode;
      logic [ELEV_W-1:0] elev;
      logic cp_copy;
      logic [NODE_W-1:0] contact;
      flit = '0;
      contact = '0;
      contact[FREE_NODE_W-1:0] = in_contact[p*FREE_NODE_W+:FREE_NODE_W];
      flit[HDR_MASK_LO+:FREE_MASK_W] = in_mask[p*FREE_MASK_W+:FREE_MASK_W];
      flit[HDR_CONTACT_HI:HDR_CONTACT_LO] = contact;
      flit[HDR_CLASS_HI:HDR_CLASS_LO] = in_class[p*CLASS_W+:CLASS_W];
      flit[HDR_PHASE] = in_phase[p];
      flit[HDR_EPOCH] = in_epoch[p];
      flit[HDR_MARK] = in_mark[p];
      mode = in_epoch[p] ? rc_mode[MODE_W+:MODE_W] : rc_mode[0+:MODE_W];
      elev = in_epoch[p] ? rc_elev[ELEV_W+:ELEV_W] : rc_elev[0+:ELEV_W];
      cp_copy = in_class[p*CLASS_W+:CLASS_W] == CLASS_SNP && !in_phase[p] && mode == MODE_CP;
      in_cp[p] = cp_copy;
      in_route[p*FREE_MASK_W+:FREE_MASK_W] = cp_copy ?
          FREE_MASK_W'(1) << contact[FREE_NODE_W-1:0] : in_mask[p*FREE_MASK_W+:FREE_MASK_W];
      li_valid_lk[p] = in_valid[p] && port_built(p) != 0;
      li_flit_lk[p*FLIT_W+:FLIT_W] = flit;
      li_la_lk[p*NUM_PORTS+:NUM_PORTS] =
          ports_of(NODE_ID, in_route[p*FREE_MASK_W+:FREE_MASK_W], elev);
    end
  end

  bn_router #(
      .MESH_X (MESH_X),
      .MESH_Y (MESH_Y),
      .MESH_Z (MESH_Z),
      .NODE_ID(NODE_ID)
  ) u_router (
      .clk(clk),
      .rst_n(rst_n),
      .li_valid_lk(li_valid_lk),
      .li_vc_lk(in_vc),
      .li_head_lk(in_head),
      .li_tail_lk(in_tail),
      .li_epoch_lk(in_epoch),
      .li_la_lk(li_la_lk),
      .li_flit_lk(li_flit_lk),
      .rt_credit(rt_credit),
      .lo_valid_lk(lo_valid_lk),
      .lo_vc_lk(lo_vc_lk),
      .lo_head_lk(lo_head_lk),
      .lo_tail_lk(lo_tail_lk),
      .lo_epoch_lk(lo_epoch_lk),
      .lo_la_lk(lo_la_lk),
      .lo_flit_lk(lo_flit_lk),
      .dn_credit(dn_credit),
      .rc_epoch(rc_epoch),
      .rc_mode(rc_mode),
      .rc_dir(rc_dir),
      .rc_link_en(rc_link_en),
      .rt_busy(rt_busy),
      .rt_trav(rt_trav)
  );

  // reset in the first cycle
  reg first_cycle = 1'b1;

  always @(posedge clk) begin
    first_cycle <= 1'b0;
  end

  always_comb begin
    if (first_cycle) assume (!rst_n);
  end

  // upstream credits and packet framing
  logic [2:0] up_avail[NUM_PORTS][NUM_VC];
  logic up_open[NUM_PORTS][NUM_VC];

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (int p = 0; p < NUM_PORTS; p++) begin
        for (int v = 0; v < NUM_VC; v++) begin
          up_avail[p][v] <= 3'(vc_depth(PORT_E, v));
          up_open[p][v]  <= 1'b0;
        end
      end
    end else begin
      for (int p = 0; p < NUM_PORTS; p++) begin
        for (int v = 0; v < NUM_VC; v++) begin
          logic send;
          send = li_valid_lk[p] && in_vc[p*VC_W+:VC_W] == v;
          up_avail[p][v] <= up_avail[p][v] - 3'(send) + 3'(rt_credit[p*NUM_VC+v]);
          if (send) up_open[p][v] <= !in_tail[p];
        end
      end
    end
  end

  always_comb begin
    if (rst_n) begin
      for (int p = 0; p < NUM_PORTS; p++) begin
        logic [VC_W-1:0] vc;
        logic [CLASS_W-1:0] class_bits;
        vc = in_vc[p*VC_W+:VC_W];
        class_bits = in_class[p*CLASS_W+:CLASS_W];
        if (li_valid_lk[p]) begin
          assume (vc_buffered(p, vc));
          assume (up_avail[p][vc] != 0);
          assume (in_head[p] == !up_open[p][vc]);
          case (vc[VCC_W-1:0])
            VCC_REQ:  assume (class_bits == CLASS_REQ && in_head[p] && in_tail[p]);
            VCC_SNP1: assume (class_bits == CLASS_SNP && !in_phase[p] && in_head[p] && in_tail[p]);
            VCC_SNP2: assume (class_bits == CLASS_SNP && in_phase[p] && in_head[p] && in_tail[p]);
            default:  assume (class_bits == CLASS_RSP);
          endcase
          if (in_head[p]) assume (in_route[p*FREE_MASK_W+:FREE_MASK_W] != '0);
        end
      end
    end
  end

  // downstream buffers return credits only for flits they hold
  logic [2:0] dn_held[NUM_PORTS][NUM_VC];

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (int p = 0; p < NUM_PORTS; p++) begin
        for (int v = 0; v < NUM_VC; v++) dn_held[p][v] <= '0;
      end
    end else begin
      for (int p = 0; p < NUM_PORTS; p++) begin
        for (int v = 0; v < NUM_VC; v++) begin
          dn_held[p][v] <= dn_held[p][v] + 3'(lo_valid_lk[p] && lo_vc_lk[p*VC_W+:VC_W] == v) -
              3'(dn_credit[p*NUM_VC+v]);
        end
      end
    end
  end

  always_comb begin
    for (int p = 0; p < NUM_PORTS; p++) begin
      for (int v = 0; v < NUM_VC; v++) begin
        if (dn_credit[p*NUM_VC+v]) assume (dn_held[p][v] != 0);
      end
    end
  end

  // configuration changes: both banks can carry flits, a bank loads only into an
  // empty router, and this column keeps its vertical links
  always_comb begin
    if (rst_n) begin
      assume (!(bc_load && bc_switch));
      if (bc_load) begin
        assume (gc_ok);
        assume (bc_elev[NODE_ID%COLS*ELEV_ENTRY_W+:ELEV_ENTRY_W] == NODE_ID % COLS);
        assume (bc_mode == MODE_TREE || bc_mode == MODE_CP || bc_mode == MODE_SERIAL);
        assume (!rt_busy && li_valid_lk == '0);
      end
    end
  end

  // one marked head, followed through the router
  logic m_sent;
  logic [PORT_W-1:0] m_port;
  logic [VC_W-1:0] m_vc;
  logic m_epoch;
  logic m_cp;
  logic [FREE_MASK_W-1:0] m_mask;
  logic [FREE_MASK_W-1:0] m_route;
  logic [2:0] m_ahead;
  logic [2:0] m_credits;
  logic [FREE_MASK_W-1:0] m_seen;

  logic [NUM_PORTS-1:0] send_mark;
  logic [NUM_PORTS-1:0] copy_mark;
  logic [NUM_PORTS-1:0] copy_cp;
  logic [NUM_PORTS*FREE_MASK_W-1:0] copy_route;
  logic [FREE_MASK_W-1:0] seen_now;
  logic copy_overlap;

  always_comb begin
    for (int p = 0; p < NUM_PORTS; p++) begin
      send_mark[p] = li_valid_lk[p] && in_head[p] && in_mark[p];
    end
    if (rst_n) begin
      assume ($countones(send_mark) <= 1);
      if (m_sent) assume (send_mark == '0);
    end
  end

  // what each head copy routes to, by the bank of its own epoch
  always_comb begin
    seen_now = m_seen;
    copy_overlap = 1'b0;
    for (int p = 0; p < NUM_PORTS; p++) begin
      logic [FLIT_W-1:0] flit;
      logic [MODE_W-1:0] mode;
      flit = lo_flit_lk[p*FLIT_W+:FLIT_W];
      mode = lo_epoch_lk[p] ? rc_mode[MODE_W+:MODE_W] : rc_mode[0+:MODE_W];
      copy_cp[p] = flit[HDR_CLASS_HI:HDR_CLASS_LO] == CLASS_SNP && !flit[HDR_PHASE] &&
          mode == MODE_CP;
      copy_route[p*FREE_MASK_W+:FREE_MASK_W] = copy_cp[p] ?
          FREE_MASK_W'(1) << flit[HDR_CONTACT_LO+:FREE_NODE_W] : flit[HDR_MASK_LO+:FREE_MASK_W];
      copy_mark[p] = lo_valid_lk[p] && lo_head_lk[p] && flit[HDR_MARK];
      if (copy_mark[p]) begin
        copy_overlap = copy_overlap || (seen_now & copy_route[p*FREE_MASK_W+:FREE_MASK_W]) != '0;
        seen_now = seen_now | copy_route[p*FREE_MASK_W+:FREE_MASK_W];
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      m_sent <= 1'b0;
      m_credits <= '0;
      m_seen <= '0;
    end else begin
      for (int p = 0; p < NUM_PORTS; p++) begin
        if (send_mark[p]) begin
          logic [VC_W-1:0] vc;
          vc = in_vc[p*VC_W+:VC_W];
          m_sent <= 1'b1;
          m_port <= p[PORT_W-1:0];
          m_vc <= vc;
          m_epoch <= in_epoch[p];
          m_cp <= in_cp[p];
          m_mask <= in_mask[p*FREE_MASK_W+:FREE_MASK_W];
          m_route <= in_route[p*FREE_MASK_W+:FREE_MASK_W];
          m_ahead <= 3'(vc_depth(PORT_E, vc)) - up_avail[p][vc] - 3'(rt_credit[p*NUM_VC+vc]);
        end
      end
      if (m_sent && rt_credit[m_port*NUM_VC+m_vc] && m_credits <= m_ahead) begin
        m_credits <= m_credits + 1'b1;
      end
      m_seen <= seen_now;
    end
  end

  wire m_popped = m_sent && m_credits > m_ahead;

  // properties
  genvar gp;
  genvar gv;
  generate
    for (gp = 0; gp < NUM_PORTS; gp++) begin : g_port
      if (port_exists(NODE_ID, gp) != 0) begin : g_on
        localparam integer NEXT = node_nbr(NODE_ID, gp);

        wire [FLIT_W-1:0] flit = lo_flit_lk[gp*FLIT_W+:FLIT_W];
        wire [ELEV_W-1:0] elev = lo_epoch_lk[gp] ? rc_elev[ELEV_W+:ELEV_W] : rc_elev[0+:ELEV_W];
        wire [FREE_MASK_W-1:0] route = copy_route[gp*FREE_MASK_W+:FREE_MASK_W];
        wire [NUM_PORTS-1:0] next_la = (gp == PORT_L) ? '0 : ports_of(NEXT, route, elev);
        wire [NUM_PORTS-1:0] here_ports = ports_of(NODE_ID, route, elev);
        wire [VC_W-1:0] vc = lo_vc_lk[gp*VC_W+:VC_W];

        // every head copy leaves by the bank of its epoch, with that bank's lookahead
        if (CHECK_BANK) begin : g_bank
          fv_own_bank_port :
          assert property (@(posedge clk) !rst_n || !(lo_valid_lk[gp] && lo_head_lk[gp]) ||
          (route != '0 && here_ports == (NUM_PORTS'(1) << gp)));

          fv_own_bank_la :
          assert property (@(posedge clk) !rst_n || !(lo_valid_lk[gp] && lo_head_lk[gp]) ||
          lo_la_lk[gp*NUM_PORTS+:NUM_PORTS] == next_la);
        end

        // a flit leaves only on a VC that has a buffer downstream, and never overfills it
        if (CHECK_FLOW) begin : g_flow
          fv_vc_downstream :
          assert property (@(posedge clk) !rst_n || !lo_valid_lk[gp] || vc_buffered(
              port_opposite(gp), vc
          ));

          fv_vc_granted :
          assert property (@(posedge clk) !rst_n ||
            !u_router.g_output[gp].g_unit.u_output.ou_gnt_valid_s3 ||
            vc_buffered(
              port_opposite(gp), u_router.g_output[gp].g_unit.u_output.ou_vc_s3
          ));
        end

        // marked copies
        if (CHECK_MARK) begin : g_mark
          fv_mark_epoch :
          assert property (@(posedge clk) !rst_n || !copy_mark[gp] ||
          (m_sent && lo_epoch_lk[gp] == m_epoch && lo_vc_lk[gp*VC_W+:VC_W] == out_vc(
              m_vc, gp
          )));

          fv_mark_inside :
          assert property (@(posedge clk) !rst_n || !copy_mark[gp] || (route & ~m_route) == '0);

          fv_mark_cp_mask :
          assert property (@(posedge clk) !rst_n || !copy_mark[gp] || !m_cp ||
          flit[HDR_MASK_LO+:FREE_MASK_W] == m_mask);
        end

        for (gv = 0; gv < NUM_VC; gv++) begin : g_vc
          if (CHECK_FLOW && vc_buffered(port_opposite(gp), gv)) begin : g_counter
            localparam integer FULL = vc_depth(gp, gv);
            wire [VC_CNT_W-1:0] count =
                u_router.g_output[gp].g_unit.u_output.ou_credit_cnt[gv*VC_CNT_W+:VC_CNT_W];
            wire in_s3 = u_router.g_output[gp].g_unit.u_output.ou_gnt_valid_s3 &&
                u_router.g_output[gp].g_unit.u_output.ou_vc_s3 == gv;
            wire on_link = lo_valid_lk[gp] && lo_vc_lk[gp*VC_W+:VC_W] == gv;

            fv_credit_range :
            assert property (@(posedge clk) !rst_n || count <= FULL);

            fv_credit_balance :
            assert property (@(posedge clk) !rst_n ||
              32'(count) + 32'(in_s3) + 32'(on_link) + 32'(dn_held[gp][gv]) == FULL);
          end
        end

        for (gv = 0; gv < NUM_VC; gv++) begin : g_in_vc
          if (vc_buffered(gp, gv)) begin : g_buffer
            localparam integer IDX = gp * NUM_VC + gv;

            if (CHECK_MARK) begin : g_residual
              fv_residual :
              assert property (@(posedge clk) !rst_n || !u_router.iu_front_valid_s2[IDX] ||
                u_router.iu_front_res_s2[IDX*NUM_PORTS+:NUM_PORTS] != '0);
            end

            // every upstream credit is a free slot or a flit on its way to one
            if (CHECK_FLOW) begin : g_upstream
              wire [VC_CNT_W-1:0] stored =
                  u_router.g_input[gp].g_unit.u_input.g_vc[gv].g_buf.u_buf.ff_count_q;
              wire arriving = u_router.g_input[gp].g_unit.u_input.iu_in_valid_s1 &&
                  u_router.g_input[gp].g_unit.u_input.iu_in_vc_s1 == gv;
              wire returning = u_router.g_input[gp].g_unit.u_input.iu_credit_q[gv];
              wire front_valid =
                  u_router.g_input[gp].g_unit.u_input.g_vc[gv].g_buf.u_buf.g_front.ff_valid_q;

              // the registered front valid is a state bit of its own, so induction needs its link
              // to the count
              fv_front_valid :
              assert property (@(posedge clk) !rst_n || front_valid == (stored != 0));

              fv_upstream_credit :
              assert property (@(posedge clk) !rst_n ||
                32'(up_avail[gp][gv]) + 32'(stored) + 32'(arriving) + 32'(returning) ==
                  vc_depth(
                  PORT_E, gv
              ));
            end
          end
        end
      end
    end
  endgenerate

  // this column keeps its vertical links in both banks
  generate
    if (CHECK_FLOW) begin : g_column
      localparam integer OWN_COL = NODE_ID % COLS;

      fv_own_column :
      assert property (@(posedge clk) !rst_n ||
        (rc_elev[OWN_COL*ELEV_ENTRY_W+:ELEV_ENTRY_W] == OWN_COL &&
         rc_elev[ELEV_W+OWN_COL*ELEV_ENTRY_W+:ELEV_ENTRY_W] == OWN_COL));
    end
  endgenerate

  // the copies of the marked head partition its routing mask
  generate
    if (CHECK_MARK) begin : g_mark
      fv_mark_disjoint :
      assert property (@(posedge clk) !rst_n || !copy_overlap);

      fv_mark_complete :
      assert property (@(posedge clk) !rst_n || !m_popped || seen_now == m_route);
    end
  endgenerate

  // reachability
  fv_cover_split :
  cover property (@(posedge clk) rst_n && m_popped && $countones(
      m_route
  ) > 2 && m_route[NODE_ID] && m_epoch && !m_cp);

  fv_cover_cp :
  cover property (@(posedge clk) rst_n && m_popped && m_cp && $countones(m_mask) > 1);

endmodule
