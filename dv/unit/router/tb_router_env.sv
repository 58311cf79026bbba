module tb_router_env (
    clk,
    start,
    done,
    tests_passed,
    tests_failed,
    errors_outside
);

  parameter int MESH_X = 4;
  parameter int MESH_Y = 4;
  parameter int MESH_Z = 4;
  parameter int NODE_ID = 21;

  `include "bn_defs.vh"
  `include "bn_mesh.vh"

  input logic clk;
  input logic start;
  output logic done;
  output logic [31:0] tests_passed;
  output logic [31:0] tests_failed;
  output logic [31:0] errors_outside;

  typedef struct packed {
    logic [VC_W-1:0] vc;
    logic head;
    logic tail;
    logic epoch;
    logic [NUM_PORTS-1:0] la;
    logic [FLIT_W-1:0] flit;
  } link_t;

  // a flit to send, and the output ports whose copies must meet zero-load timing
  typedef struct packed {
    link_t link;
    logic [NUM_PORTS-1:0] timed;
  } send_t;

  // a copy the router owes on one output; due < 0 when not timed
  typedef struct packed {
    link_t link;
    int in_port;
    int in_vc;
    int due;
    int sent;
    int order;
  } expect_t;

  localparam int NONE = -1;
  localparam int KEY_W = 32;
  localparam int HOP = 5;

  // DUT and configuration
  logic rst_n;
  logic [NUM_PORTS-1:0] li_valid_lk;
  logic [NUM_PORTS*VC_W-1:0] li_vc_lk;
  logic [NUM_PORTS-1:0] li_head_lk;
  logic [NUM_PORTS-1:0] li_tail_lk;
  logic [NUM_PORTS-1:0] li_epoch_lk;
  logic [NUM_PORTS*NUM_PORTS-1:0] li_la_lk;
  logic [NUM_PORTS*FLIT_W-1:0] li_flit_lk;
  wire [NUM_PORTS*NUM_VC-1:0] rt_credit;
  wire [NUM_PORTS-1:0] lo_valid_lk;
  wire [NUM_PORTS*VC_W-1:0] lo_vc_lk;
  wire [NUM_PORTS-1:0] lo_head_lk;
  wire [NUM_PORTS-1:0] lo_tail_lk;
  wire [NUM_PORTS-1:0] lo_epoch_lk;
  wire [NUM_PORTS*NUM_PORTS-1:0] lo_la_lk;
  wire [NUM_PORTS*FLIT_W-1:0] lo_flit_lk;
  logic [NUM_PORTS*NUM_VC-1:0] dn_credit;
  wire rt_busy;
  wire [NUM_PORTS-1:0] rt_trav;

  logic bc_load;
  logic bc_switch;
  logic [MODE_W-1:0] bc_mode;
  logic [PART_W-1:0] bc_part;
  logic [ELEV_W-1:0] bc_elev;
  wire rc_epoch;
  wire [2*MODE_W-1:0] rc_mode;
  wire [2*PART_W-1:0] rc_part;
  wire [2*ELEV_W-1:0] rc_elev;
  wire [2*DIRSET_W-1:0] rc_dir;
  wire rc_link_en;

  bn_route_cfg #(
      .MESH_X (MESH_X),
      .MESH_Y (MESH_Y),
      .MESH_Z (MESH_Z),
      .NODE_ID(NODE_ID)
  ) u_cfg (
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

  bn_router #(
      .MESH_X (MESH_X),
      .MESH_Y (MESH_Y),
      .MESH_Z (MESH_Z),
      .NODE_ID(NODE_ID)
  ) u_dut (
      .clk(clk),
      .rst_n(rst_n),
      .li_valid_lk(li_valid_lk),
      .li_vc_lk(li_vc_lk),
      .li_head_lk(li_head_lk),
      .li_tail_lk(li_tail_lk),
      .li_epoch_lk(li_epoch_lk),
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

  // testbench state
  int cycle;
  send_t send_q[NUM_PORTS][$];
  expect_t expect_q[NUM_PORTS][$];
  int up_credit[NUM_PORTS][NUM_VC];
  int down_count[NUM_PORTS][NUM_VC];
  int open_source[NUM_PORTS][NUM_VC];
  int packet_port[NUM_PORTS][NUM_VC];
  bit down_block[NUM_PORTS];
  bit drive_hold;
  int release_pct;
  int order_count;
  int key_count;
  int check_errors;
  int test_errors;
  bit in_test;
  string test_name;
  bit reset_seen;
  wire judging = reset_seen && rst_n === 1'b1;

  // configuration the testbench loaded, per bank
  int bank_mode[2];
  logic [ELEV_W-1:0] bank_elev[2];
  int run_epoch;

  always @(posedge clk) cycle <= cycle + 1;

  // The router leaves its random power-on state at the first rising edge with rst_n low, not when
  // rst_n falls at time 0. The monitors judge nothing before that edge and nothing in reset.
  always @(posedge clk) if (rst_n === 1'b0) reset_seen <= 1'b1;

  function automatic void fail(string msg);
    check_errors++;
    if (!in_test) errors_outside++;
    $display("ERROR node %0d %s cycle %0d: %s", NODE_ID, test_name, cycle, msg);
  endfunction

  // ports, VCs and depths
  function automatic bit port_here(int port);
    return port_exists(NODE_ID, port) != 0;
  endfunction

  function automatic bit vertical(int port);
    return port == int'(PORT_U) || port == int'(PORT_D);
  endfunction

  function automatic bit in_vc_legal(int port, int vc);
    if (port == int'(PORT_L)) return vc < NUM_VCC;
    if (vertical(port)) return vc >= NUM_VCC;
    return 1'b1;
  endfunction

  function automatic bit is_rsp_vc(int vc);
    return (vc % NUM_VCC) == int'(VCC_RSP);
  endfunction

  function automatic int in_depth(int vc);
    return is_rsp_vc(vc) ? VC_DEPTH_RSP : VC_DEPTH;
  endfunction

  function automatic int out_depth(int port, int vc);
    if (port == int'(PORT_L)) return is_rsp_vc(vc) ? EJ_DEPTH_RSP : EJ_DEPTH;
    return is_rsp_vc(vc) ? VC_DEPTH_RSP : VC_DEPTH;
  endfunction

  function automatic int out_vc(int vc, int port);
    if (port == int'(PORT_L)) return vc % NUM_VCC;
    if (vertical(port)) return NUM_VCC + vc % NUM_VCC;
    return vc;
  endfunction

  // routing model: X then Y on the tier, else toward the elevator of the destination column
  // the routing model is called from many unrolled loops, so it stays out of line and pure
  function automatic int route_by(int here, int dest, logic [ELEV_W-1:0] map);
    /* verilator no_inline_task */
    int elev;
    int elev_x;
    int elev_y;
    if (dest == here) return PORT_L;
    if (node_tier(dest) != node_tier(here)) begin
      elev   = int'(map[node_col(dest)*ELEV_ENTRY_W+:ELEV_ENTRY_W]);
      elev_x = elev % MESH_X;
      elev_y = elev / MESH_X;
      if (elev_x > node_x(here)) return PORT_E;
      if (elev_x < node_x(here)) return PORT_W_;
      if (elev_y > node_y(here)) return PORT_N;
      if (elev_y < node_y(here)) return PORT_S;
      return (node_tier(dest) > node_tier(here)) ? PORT_U : PORT_D;
    end
    if (node_x(dest) > node_x(here)) return PORT_E;
    if (node_x(dest) < node_x(here)) return PORT_W_;
    if (node_y(dest) > node_y(here)) return PORT_N;
    return PORT_S;
  endfunction

  function automatic logic [NUM_PORTS-1:0] ports_by(int here, logic [MASK_W-1:0] mask,
                                                    logic [ELEV_W-1:0] map);
    /* verilator no_inline_task */
    logic [NUM_PORTS-1:0] ports = '0;
    for (int dest = 0; dest < NODES; dest++) begin
      if (mask[dest]) ports[route_by(here, dest, map)] = 1'b1;
    end
    return ports;
  endfunction

  function automatic int route(int here, int dest, int bank);
    return route_by(here, dest, bank_elev[bank]);
  endfunction

  function automatic logic [NUM_PORTS-1:0] ports_for(int here, logic [MASK_W-1:0] mask, int bank);
    return ports_by(here, mask, bank_elev[bank]);
  endfunction

  function automatic logic [MASK_W-1:0] onehot(int node);
    logic [MASK_W-1:0] mask = '0;
    mask[node] = 1'b1;
    return mask;
  endfunction

  function automatic bit is_cp_copy(link_t link);
    return link.flit[HDR_CLASS_HI:HDR_CLASS_LO] == CLASS_SNP && !link.flit[HDR_PHASE] &&
        bank_mode[int'(link.epoch)] == int'(MODE_CP);
  endfunction

  function automatic logic [MASK_W-1:0] route_mask(link_t link);
    if (is_cp_copy(link)) return onehot(int'(link.flit[HDR_CONTACT_HI:HDR_CONTACT_LO]));
    return link.flit[HDR_MASK_HI:HDR_MASK_LO];
  endfunction

  function automatic logic [MASK_W-1:0] mesh_mask();
    logic [MASK_W-1:0] mask = '0;
    for (int node = 0; node < NODES; node++) mask[node] = 1'b1;
    return mask;
  endfunction

  function automatic logic [MASK_W-1:0] random_mask(int density);
    logic [MASK_W-1:0] mask = '0;
    for (int node = 0; node < NODES; node++) mask[node] = ($urandom % 100) < density;
    if (mask == '0) mask[$urandom%NODES] = 1'b1;
    return mask;
  endfunction

  // a destination that leaves through port, or NONE
  function automatic int dest_via(int port, int bank, int pick);
    int found = 0;
    for (int dest = 0; dest < NODES; dest++) begin
      if (route(NODE_ID, dest, bank) == port) begin
        if (found == pick) return dest;
        found++;
      end
    end
    return NONE;
  endfunction

  // flits: every flit carries a unique key in bits [31:0]
  function automatic link_t make_head(int vc, int epoch, logic [MASK_W-1:0] mask, int contact,
                                      bit tail);
    link_t link;
    int vcc = vc % NUM_VCC;
    link.flit = {$urandom, $urandom, $urandom, $urandom};
    link.flit[HDR_MASK_HI:HDR_MASK_LO] = mask;
    link.flit[HDR_CONTACT_HI:HDR_CONTACT_LO] = contact[NODE_W-1:0];
    link.flit[HDR_CLASS_HI:HDR_CLASS_LO] = (vcc == int'(VCC_REQ)) ? CLASS_REQ :
        (vcc == int'(VCC_RSP)) ? CLASS_RSP : CLASS_SNP;
    link.flit[HDR_PHASE] = vcc == int'(VCC_SNP2);
    link.flit[HDR_EPOCH] = epoch[0];
    link.flit[KEY_W-1:0] = key_count++;
    link.vc = vc[VC_W-1:0];
    link.head = 1'b1;
    link.tail = tail;
    link.epoch = epoch[0];
    link.la = ports_for(NODE_ID, route_mask(link), epoch);
    return link;
  endfunction

  function automatic link_t make_body(int vc, int epoch, bit tail);
    link_t link;
    link.flit = {$urandom, $urandom, $urandom, $urandom};
    link.flit[KEY_W-1:0] = key_count++;
    link.vc = vc[VC_W-1:0];
    link.head = 1'b0;
    link.tail = tail;
    link.epoch = epoch[0];
    link.la = $urandom;
    return link;
  endfunction

  function automatic link_t make_unicast(int vc, int epoch, int dest);
    return make_head(vc, epoch, onehot(dest), dest, 1'b1);
  endfunction

  // copies the router owes for a flit entering on in_port
  function automatic void expect_copies(send_t item, int in_port, int due);
    link_t link = item.link;
    int bank = int'(link.epoch);
    int vc = int'(link.vc);
    expect_t entry;
    entry.in_port = in_port;
    entry.in_vc = vc;
    entry.order = order_count++;
    entry.sent = cycle;
    if (!link.head) begin
      int port = packet_port[in_port][vc];
      entry.link = link;
      entry.link.vc = out_vc(vc, port);
      entry.link.la = '0;
      entry.due = item.timed[port] ? due : NONE;
      expect_q[port].push_back(entry);
      return;
    end
    for (int port = 0; port < NUM_PORTS; port++) begin
      logic [MASK_W-1:0] branch;
      logic [MASK_W-1:0] next_mask;
      logic [MASK_W-1:0] mask;
      branch = '0;
      next_mask = '0;
      mask = link.flit[HDR_MASK_HI:HDR_MASK_LO];
      if (is_cp_copy(link)) begin
        int contact = int'(link.flit[HDR_CONTACT_HI:HDR_CONTACT_LO]);
        if (route(NODE_ID, contact, bank) == port) begin
          branch = mask;
          next_mask = onehot(contact);
        end
      end else begin
        for (int dest = 0; dest < NODES; dest++) begin
          if (mask[dest] && route(NODE_ID, dest, bank) == port) branch[dest] = 1'b1;
        end
        next_mask = branch;
      end
      if (next_mask != '0) begin
        entry.link = link;
        entry.link.vc = out_vc(vc, port);
        entry.link.flit[HDR_MASK_HI:HDR_MASK_LO] = branch;
        entry.link.la = (port == int'(PORT_L)) ? '0 :
            ports_for(node_nbr(NODE_ID, port), next_mask, bank);
        entry.due = item.timed[port] ? due : NONE;
        expect_q[port].push_back(entry);
        packet_port[in_port][vc] = port;
      end
    end
  endfunction

  // upstream links and their credits
  always @(posedge clk) begin
    for (int port = 0; port < NUM_PORTS; port++) begin
      for (int vc = 0; vc < NUM_VC; vc++) begin
        if (judging && rt_credit[port*NUM_VC+vc]) begin
          if (!port_here(
                  port
              ) || !in_vc_legal(
                  port, vc
              ) || up_credit[port][vc] >= in_depth(
                  vc
              )) begin
            fail($sformatf("credit beyond the buffer depth on input %0d VC %0d", port, vc));
          end else begin
            up_credit[port][vc]++;
          end
        end
      end
    end
    li_valid_lk <= '0;
    for (int port = 0; port < NUM_PORTS; port++) begin
      if (!drive_hold && send_q[port].size() > 0) begin
        send_t item;
        int vc;
        item = send_q[port][0];
        vc   = int'(item.link.vc);
        if (up_credit[port][vc] > 0) begin
          void'(send_q[port].pop_front());
          up_credit[port][vc]--;
          li_valid_lk[port] <= 1'b1;
          li_vc_lk[port*VC_W+:VC_W] <= item.link.vc;
          li_head_lk[port] <= item.link.head;
          li_tail_lk[port] <= item.link.tail;
          li_epoch_lk[port] <= item.link.epoch;
          li_la_lk[port*NUM_PORTS+:NUM_PORTS] <= item.link.la;
          li_flit_lk[port*FLIT_W+:FLIT_W] <= item.link.flit;
          expect_copies(item, port, cycle + HOP);
        end
      end
    end
  end

  // downstream receivers: check every copy, return credits
  function automatic void receive(int port, link_t got);
    int vc = int'(got.vc);
    int index = NONE;
    expect_t entry;
    int source;
    if (port == int'(PORT_L) ? vc >= NUM_VCC : vertical(port) && vc < NUM_VCC) begin
      fail($sformatf("output %0d flit on VC %0d, which has no buffer there", port, vc));
      return;
    end
    down_count[port][vc]++;
    if (down_count[port][vc] > out_depth(port, vc)) begin
      fail($sformatf("output %0d VC %0d overflows its downstream buffer", port, vc));
    end
    for (int i = 0; i < expect_q[port].size(); i++) begin
      if (expect_q[port][i].link.flit[KEY_W-1:0] == got.flit[KEY_W-1:0] &&
          expect_q[port][i].link.head == got.head) begin
        index = i;
        break;
      end
    end
    if (index == NONE) begin
      fail($sformatf(
           "output %0d unexpected %s key %0d mask %h",
           port,
           got.head ? "head" : "body",
           got.flit[KEY_W-1:0],
           got.flit[HDR_MASK_HI:HDR_MASK_LO]
           ));
      return;
    end
    entry = expect_q[port][index];
    expect_q[port].delete(index);
    if (got.vc != entry.link.vc || got.tail != entry.link.tail || got.epoch != entry.link.epoch) begin
      fail($sformatf(
           "output %0d key %0d vc/tail/epoch %0d/%0d/%0d, expected %0d/%0d/%0d",
           port,
           got.flit[KEY_W-1:0],
           got.vc,
           got.tail,
           got.epoch,
           entry.link.vc,
           entry.link.tail,
           entry.link.epoch
           ));
    end
    if (got.flit != entry.link.flit) begin
      fail($sformatf(
           "output %0d key %0d flit %h, expected %h",
           port,
           got.flit[KEY_W-1:0],
           got.flit,
           entry.link.flit
           ));
    end
    if (got.head && got.la != entry.link.la) begin
      fail($sformatf(
           "output %0d key %0d lookahead %b, expected %b",
           port,
           got.flit[KEY_W-1:0],
           got.la,
           entry.link.la
           ));
    end
    if (entry.due != NONE && cycle != entry.due) begin
      fail($sformatf(
           "output %0d key %0d left %0d cycles late", port, got.flit[KEY_W-1:0], cycle - entry.due
           ));
    end
    for (int i = 0; i < expect_q[port].size(); i++) begin
      if (expect_q[port][i].in_port == entry.in_port && expect_q[port][i].in_vc == entry.in_vc &&
          expect_q[port][i].order < entry.order) begin
        fail($sformatf(
             "output %0d key %0d overtook key %0d of the same input VC",
             port,
             got.flit[KEY_W-1:0],
             expect_q[port][i].link.flit[KEY_W-1:0]
             ));
        break;
      end
    end
    source = entry.in_port * NUM_VC + entry.in_vc;
    if (got.head) begin
      if (open_source[port][vc] != NONE) begin
        fail($sformatf(
             "output %0d VC %0d head key %0d inside another packet", port, vc, got.flit[KEY_W-1:0]
             ));
      end
      open_source[port][vc] = got.tail ? NONE : source;
    end else begin
      if (open_source[port][vc] != source) begin
        fail($sformatf(
             "output %0d VC %0d body key %0d outside its packet", port, vc, got.flit[KEY_W-1:0]));
      end
      if (got.tail) open_source[port][vc] = NONE;
    end
  endfunction

  // no copy is owed for a flit sent before this edge
  function automatic bit drained();
    for (int port = 0; port < NUM_PORTS; port++) begin
      for (int i = 0; i < expect_q[port].size(); i++)
      if (expect_q[port][i].sent < cycle) return 1'b0;
    end
    return 1'b1;
  endfunction

  always @(posedge clk) begin
    dn_credit <= '0;
    if (judging) begin
      if (rt_trav !== lo_valid_lk) fail("traversal pulses differ from the output valids");
      if (!rt_busy && li_valid_lk == '0 && !drained())
        fail("router reports idle while it holds a flit");
      for (int port = 0; port < NUM_PORTS; port++) begin
        if (lo_valid_lk[port]) begin
          link_t got;
          got.vc = lo_vc_lk[port*VC_W+:VC_W];
          got.head = lo_head_lk[port];
          got.tail = lo_tail_lk[port];
          got.epoch = lo_epoch_lk[port];
          got.la = lo_la_lk[port*NUM_PORTS+:NUM_PORTS];
          got.flit = lo_flit_lk[port*FLIT_W+:FLIT_W];
          if (!port_here(port)) fail($sformatf("flit on output %0d at the mesh edge", port));
          else receive(port, got);
        end
      end
      for (int port = 0; port < NUM_PORTS; port++) begin
        for (int vc = 0; vc < NUM_VC; vc++) begin
          if (down_count[port][vc] > 0 && !down_block[port] && ($urandom % 100) < release_pct) begin
            down_count[port][vc]--;
            dn_credit[port*NUM_VC+vc] <= 1'b1;
          end
        end
      end
    end
  end

  // sequencing helpers, all acting at the falling edge
  task automatic step(int count);
    repeat (count) @(negedge clk);
  endtask

  task automatic send(int port, link_t link, logic [NUM_PORTS-1:0] timed);
    send_t item;
    item.link  = link;
    item.timed = timed;
    send_q[port].push_back(item);
  endtask

  function automatic bit quiet();
    for (int port = 0; port < NUM_PORTS; port++) begin
      if (send_q[port].size() != 0 || expect_q[port].size() != 0) return 1'b0;
      for (int vc = 0; vc < NUM_VC; vc++) if (down_count[port][vc] != 0) return 1'b0;
    end
    return !rt_busy && !li_valid_lk;
  endfunction

  task automatic wait_idle(int limit);
    int waited = 0;
    while (!quiet() && waited < limit) begin
      step(1);
      waited++;
    end
    step(4);
    if (!quiet()) begin
      fail("traffic did not drain");
      for (int port = 0; port < NUM_PORTS; port++) begin
        for (int i = 0; i < expect_q[port].size(); i++) begin
          fail($sformatf(
               "output %0d never sent key %0d", port, expect_q[port][i].link.flit[KEY_W-1:0]));
        end
        expect_q[port].delete();
        send_q[port].delete();
      end
    end
    for (int port = 0; port < NUM_PORTS; port++) begin
      for (int vc = 0; vc < NUM_VC; vc++) begin
        if (port_here(port) && in_vc_legal(port, vc) && up_credit[port][vc] != in_depth(vc)) begin
          fail($sformatf(
               "input %0d VC %0d holds %0d of %0d credits at idle",
               port,
               vc,
               up_credit[port][vc],
               in_depth(
                   vc
               )
               ));
        end
      end
    end
  endtask

  task automatic clear_state();
    for (int port = 0; port < NUM_PORTS; port++) begin
      send_q[port].delete();
      expect_q[port].delete();
      down_block[port] = 1'b0;
      for (int vc = 0; vc < NUM_VC; vc++) begin
        up_credit[port][vc]   = in_depth(vc);
        down_count[port][vc]  = 0;
        open_source[port][vc] = NONE;
        packet_port[port][vc] = 0;
      end
    end
    bank_mode[0] = MODE_TREE;
    bank_mode[1] = MODE_TREE;
    for (int col = 0; col < COLS; col++) begin
      bank_elev[0][col*ELEV_ENTRY_W+:ELEV_ENTRY_W] = col[ELEV_ENTRY_W-1:0];
      bank_elev[1][col*ELEV_ENTRY_W+:ELEV_ENTRY_W] = col[ELEV_ENTRY_W-1:0];
    end
    run_epoch = 0;
  endtask

  task automatic apply_reset();
    rst_n = 1'b0;
    bc_load = 1'b0;
    bc_switch = 1'b0;
    drive_hold = 1'b0;
    clear_state();
    step(3);
    rst_n = 1'b1;
  endtask

  task automatic load_bank(int mode, int part, logic [ELEV_W-1:0] elev);
    bc_load = 1'b1;
    bc_mode = mode[MODE_W-1:0];
    bc_part = part[PART_W-1:0];
    bc_elev = elev;
    step(1);
    bc_load = 1'b0;
    bank_mode[1-run_epoch] = mode;
    bank_elev[1-run_epoch] = elev;
  endtask

  task automatic switch_epoch();
    bc_switch = 1'b1;
    step(1);
    bc_switch = 1'b0;
    run_epoch = 1 - run_epoch;
  endtask

  // configuration outputs against the banks the testbench loaded
  task automatic check_config(int part0, int part1);
    int own = NODE_ID % COLS;
    if (int'(rc_epoch) != run_epoch) fail("running epoch differs");
    for (int bank = 0; bank < 2; bank++) begin
      if (int'(rc_mode[bank*MODE_W+:MODE_W]) != bank_mode[bank])
        fail($sformatf("bank %0d mode", bank));
      if (rc_elev[bank*ELEV_W+:ELEV_W] != bank_elev[bank])
        fail($sformatf("bank %0d elevator map", bank));
    end
    if (int'(rc_part[0+:PART_W]) != part0 || int'(rc_part[PART_W+:PART_W]) != part1) begin
      fail("partition modes differ");
    end
    if (rc_link_en != (int'(bank_elev[run_epoch][own*ELEV_ENTRY_W+:ELEV_ENTRY_W]) == own)) begin
      fail("vertical link enable differs");
    end
  endtask

  task automatic begin_test(string name);
    test_name   = name;
    test_errors = check_errors;
    in_test     = 1'b1;
    release_pct = 100;
  endtask

  task automatic end_test();
    wait_idle(20000);
    if (check_errors == test_errors) begin
      tests_passed++;
      $display("node %0d %s: pass", NODE_ID, test_name);
    end else begin
      tests_failed++;
      $display("node %0d %s: FAIL (%0d errors)", NODE_ID, test_name, check_errors - test_errors);
    end
    in_test   = 1'b0;
    test_name = "outside a test";
  endtask

  // a random legal flit or packet on port
  task automatic send_random(int port, int epoch, int density, logic [NUM_PORTS-1:0] timed);
    int vc;
    int vcc;
    do vc = $urandom % NUM_VC; while (!in_vc_legal(port, vc));
    vcc = vc % NUM_VCC;
    if (vcc == int'(VCC_REQ)) begin
      send(port, make_unicast(vc, epoch, $urandom % NODES), timed);
    end else if (vcc == int'(VCC_RSP)) begin
      bit line = $urandom % 2;
      send(port, make_head(vc, epoch, onehot($urandom % NODES), 0, !line), timed);
      if (line) begin
        for (int beat = 1; beat <= LINE_FLITS; beat++) begin
          send(port, make_body(vc, epoch, beat == LINE_FLITS), timed);
        end
      end
    end else begin
      send(port, make_head(vc, epoch, random_mask(density), $urandom % NODES, 1'b1), timed);
    end
  endtask

  // elevator map used for the second bank: four columns lose their vertical links
  function automatic logic [ELEV_W-1:0] moved_map();
    logic [ELEV_W-1:0] elev;
    for (int col = 0; col < COLS; col++)
    elev[col*ELEV_ENTRY_W+:ELEV_ENTRY_W] = col[ELEV_ENTRY_W-1:0];
    elev[0*ELEV_ENTRY_W+:ELEV_ENTRY_W]  = 4'd3;
    elev[5*ELEV_ENTRY_W+:ELEV_ENTRY_W]  = 4'd6;
    elev[9*ELEV_ENTRY_W+:ELEV_ENTRY_W]  = 4'd10;
    elev[12*ELEV_ENTRY_W+:ELEV_ENTRY_W] = 4'd15;
    return elev;
  endfunction

  localparam logic [NUM_PORTS-1:0] ALL_TIMED = '1;

  // tests
  task automatic test_reset_first_cycle();
    int far = (NODE_ID == 0) ? NODES - 1 : 0;
    begin_test("reset and first cycle");
    rst_n = 1'b0;
    clear_state();
    step(2);
    if (lo_valid_lk != '0 || rt_credit != '0 || rt_busy) fail("outputs active in reset");
    check_config(PART_QUAD, PART_QUAD);
    send(PORT_L, make_unicast(VCC_REQ, 0, far), ALL_TIMED);
    step(1);
    rst_n = 1'b1;
    end_test();
  endtask

  task automatic test_unicast_all();
    begin_test("unicast to every node at zero load");
    for (int port = 0; port < NUM_PORTS; port++) begin
      if (!port_here(port)) continue;
      for (int dest = 0; dest < NODES; dest++) begin
        int vc;
        do vc = $urandom % NUM_VC; while (!in_vc_legal(port, vc));
        send(port, make_unicast(vc, 0, dest), ALL_TIMED);
        step(2);
      end
    end
    end_test();
  endtask

  task automatic test_multicast_split();
    begin_test("multicast branch masks and lookahead");
    send(PORT_L, make_head(VCC_SNP1, 0, mesh_mask(), 0, 1'b1), ALL_TIMED);
    step(3);
    for (int round = 0; round < 40; round++) begin
      for (int port = 0; port < NUM_PORTS; port++) begin
        int vc;
        if (!port_here(port)) continue;
        vc = (port == int'(PORT_L)) ? VCC_SNP1 : NUM_VCC + VCC_SNP2;
        if (round % 2 == 1 && !vertical(port)) vc = VCC_SNP1;
        send(port, make_head(vc, 0, random_mask(5 + round * 2), 0, 1'b1), ALL_TIMED);
        step(3);
      end
    end
    end_test();
  endtask

  task automatic test_line_rsp();
    begin_test("line response bodies follow their head");
    for (int port = 0; port < NUM_PORTS; port++) begin
      int vc;
      if (!port_here(port)) continue;
      vc = vertical(port) ? NUM_VCC + VCC_RSP : VCC_RSP;
      send(port, make_head(vc, 0, onehot($urandom % NODES), 0, 1'b0), ALL_TIMED);
      for (int beat = 1; beat <= LINE_FLITS; beat++)
      send(port, make_body(vc, 0, beat == LINE_FLITS), ALL_TIMED);
      step(8);
    end
    wait_idle(2000);
    // two packets queued in one VC behind a blocked output, and two inputs on one output VC
    down_block[PORT_L] = 1'b1;
    for (int packet = 0; packet < 2; packet++) begin
      send(PORT_L, make_head(VCC_RSP, 0, onehot(NODE_ID), 0, 1'b0), '0);
      for (int beat = 1; beat <= LINE_FLITS; beat++)
      send(PORT_L, make_body(VCC_RSP, 0, beat == LINE_FLITS), '0);
    end
    for (int port = 1; port < NUM_PORTS; port++) begin
      int vc;
      if (!port_here(port)) continue;
      vc = vertical(port) ? NUM_VCC + VCC_RSP : VCC_RSP;
      send(port, make_head(vc, 0, onehot(NODE_ID), 0, 1'b0), '0);
      for (int beat = 1; beat <= LINE_FLITS; beat++)
      send(port, make_body(vc, 0, beat == LINE_FLITS), '0);
    end
    step(40);
    down_block[PORT_L] = 1'b0;
    release_pct = 30;
    end_test();
  endtask

  task automatic test_blocked_branch();
    int east = dest_via(PORT_E, 0, 0);
    logic [MASK_W-1:0] mask;
    logic [NUM_PORTS-1:0] timed;
    begin_test("blocked branch does not hold the others");
    down_block[PORT_E] = 1'b1;
    for (int fill = 0; fill < VC_DEPTH; fill++)
      send(PORT_L, make_head(VCC_SNP1, 0, onehot(east), east, 1'b1), '0);
    step(12);
    mask = random_mask(50);
    mask[east] = 1'b1;
    timed = ~(1 << PORT_E);
    send(PORT_L, make_head(VCC_SNP1, 0, mask, 0, 1'b1), timed);
    step(20);
    for (int port = 0; port < NUM_PORTS; port++) begin
      if (port != int'(PORT_E) && expect_q[port].size() != 0)
        fail($sformatf("branch on output %0d waits for the blocked one", port));
    end
    if (expect_q[PORT_E].size() != 1) fail("blocked output holds the wrong number of copies");
    down_block[PORT_E] = 1'b0;
    end_test();
  endtask

  task automatic test_back_to_back();
    int east = dest_via(PORT_E, 0, 0);
    begin_test("back-to-back multicasts behind a blocked branch");
    down_block[PORT_E] = 1'b1;
    for (int fill = 0; fill < VC_DEPTH; fill++)
      send(PORT_L, make_head(VCC_SNP1, 0, onehot(east), east, 1'b1), '0);
    step(12);
    for (int burst = 0; burst < 2 * VC_DEPTH; burst++) begin
      logic [MASK_W-1:0] mask = random_mask(30);
      if (burst % 2 == 0) mask[east] = 1'b1;
      send(PORT_L, make_head(VCC_SNP1, 0, mask, 0, 1'b1), '0);
    end
    step(60);
    down_block[PORT_E] = 1'b0;
    step(3);
    down_block[PORT_N] = 1'b1;
    step(10);
    down_block[PORT_N] = 1'b0;
    end_test();
  endtask

  task automatic test_credit_return();
    begin_test("credits return under backpressure");
    release_pct = 20;
    for (int count = 0; count < 300; count++) begin
      int port;
      do port = $urandom % NUM_PORTS; while (!port_here(port));
      send_random(port, 0, 10, '0);
      if (count % 3 == 0) step(1);
    end
    end_test();
  endtask

  // a blocked output takes exactly as many flits as its downstream buffer holds
  task automatic test_credit_depth();
    begin_test("credit counters start at the downstream depth");
    for (int port = 0; port < NUM_PORTS; port++) begin
      int dest;
      if (!port_here(port)) continue;
      dest = dest_via(port, 0, 0);
      for (int vc_out = 0; vc_out < NUM_VC; vc_out++) begin
        int source = NONE;
        int vc_in = vc_out;
        if (port == int'(PORT_L) ? vc_out >= NUM_VCC : vertical(port) && vc_out < NUM_VCC) continue;
        if (vertical(port)) vc_in = vc_out - NUM_VCC;
        for (int in = 0; in < NUM_PORTS; in++) begin
          if (source == NONE && in != port && port_here(in) && in_vc_legal(in, vc_in)) source = in;
        end
        if (source == NONE) continue;
        down_block[port] = 1'b1;
        for (int count = 0; count <= out_depth(port, vc_out); count++) begin
          send(source, make_unicast(vc_in, 0, dest), '0);
        end
        step(40);
        if (down_count[port][vc_out] != out_depth(port, vc_out) || expect_q[port].size() != 1) begin
          fail($sformatf(
               "output %0d VC %0d took %0d flits, its downstream holds %0d",
               port,
               vc_out,
               down_count[port][vc_out],
               out_depth(
                   port, vc_out
               )
               ));
        end
        down_block[port] = 1'b0;
        wait_idle(200);
      end
    end
    end_test();
  endtask

  task automatic test_epoch_banks();
    logic [ELEV_W-1:0] moved = moved_map();
    begin_test("each flit routed by its own bank");
    load_bank(MODE_CP, PART_ONE, moved);
    step(2);
    check_config(PART_QUAD, PART_ONE);
    for (int round = 0; round < 30; round++) begin
      for (int port = 0; port < NUM_PORTS; port++) begin
        int epoch = (round + port) % 2;
        int vc;
        if (!port_here(port)) continue;
        vc = vertical(port) ? NUM_VCC + VCC_SNP1 : VCC_SNP1;
        send(port, make_head(vc, epoch, random_mask(20), $urandom % NODES, 1'b1), ALL_TIMED);
        step(3);
        vc = vertical(port) ? NUM_VCC + VCC_REQ : VCC_REQ;
        send(port, make_unicast(vc, epoch, $urandom % NODES), ALL_TIMED);
        step(3);
      end
    end
    end_test();
  endtask

  task automatic test_retired_link();
    int up = node_nbr(NODE_ID, PORT_U);
    int vc_in_up = NUM_VCC + VCC_REQ;
    begin_test("retired vertical links");
    switch_epoch();
    step(2);
    check_config(PART_QUAD, PART_ONE);
    if (rc_link_en) fail("column keeps its vertical links under the moved map");
    // valid on Up and Down is ignored, and so are credits for their outputs
    for (int port = int'(PORT_U); port <= int'(PORT_D); port++) begin
      if (!port_here(port)) continue;
      drive_hold = 1'b1;
      step(1);
      li_valid_lk[port] = 1'b1;
      li_vc_lk[port*VC_W+:VC_W] = vc_in_up[VC_W-1:0];
      li_head_lk[port] = 1'b1;
      li_tail_lk[port] = 1'b1;
      li_epoch_lk[port] = 1'b1;
      li_la_lk[port*NUM_PORTS+:NUM_PORTS] = 1 << PORT_L;
      li_flit_lk[port*FLIT_W+:FLIT_W] = make_unicast(vc_in_up, 1, NODE_ID).flit;
      dn_credit[port*NUM_VC+:NUM_VC] = '1;
      step(1);
      li_valid_lk[port] = 1'b0;
      drive_hold = 1'b0;
      step(10);
    end
    if (rt_busy) fail("router took a flit from a retired link");
    // traffic of the running epoch never uses the vertical ports
    for (int count = 0; count < 60; count++) begin
      int port;
      do port = $urandom % NUM_PORTS; while (!port_here(port) || vertical(port));
      send_random(port, 1, 20, '0);
    end
    wait_idle(5000);
    // back on the identity map the counters are full and no more
    switch_epoch();
    step(2);
    if (!rc_link_en) fail("vertical links stay retired");
    if (up != NONE) begin
      down_block[PORT_U] = 1'b1;
      for (int count = 0; count <= VC_DEPTH_RSP; count++)
      send(PORT_L, make_unicast(VCC_RSP, 0, up), '0);
      step(40);
      if (down_count[PORT_U][NUM_VCC+VCC_RSP] != VC_DEPTH_RSP) begin
        fail($sformatf(
             "Up output sent %0d flits into a blocked %0d-flit buffer",
             down_count[PORT_U][NUM_VCC+VCC_RSP],
             VC_DEPTH_RSP
             ));
      end
      down_block[PORT_U] = 1'b0;
    end
    end_test();
  endtask

  task automatic test_random(int count);
    begin_test("random traffic, both epochs, random backpressure");
    for (int sent = 0; sent < count; sent++) begin
      int port;
      do port = $urandom % NUM_PORTS; while (!port_here(port));
      send_random(port, $urandom % 2, $urandom % 40, '0);
      if (sent % 50 == 0) begin
        release_pct = 10 + $urandom % 90;
        for (int out = 0; out < NUM_PORTS; out++) down_block[out] = ($urandom % 8) == 0;
      end
      if (sent % 50 == 25) begin
        for (int out = 0; out < NUM_PORTS; out++) down_block[out] = 1'b0;
      end
      if ($urandom % 2) step(1);
    end
    for (int out = 0; out < NUM_PORTS; out++) down_block[out] = 1'b0;
    end_test();
  endtask

  task automatic test_reset_mid_traffic();
    int far = (NODE_ID == 0) ? NODES - 1 : 0;
    begin_test("reset in mid-traffic");
    release_pct = 50;
    for (int count = 0; count < 80; count++) begin
      int port;
      do port = $urandom % NUM_PORTS; while (!port_here(port));
      send_random(port, 0, 20, '0);
    end
    step(25);
    if (!rt_busy) fail("router idle in mid-traffic");
    rst_n = 1'b0;
    drive_hold = 1'b1;
    step(1);
    if (lo_valid_lk != '0 || rt_credit != '0 || rt_busy) fail("outputs active in reset");
    clear_state();
    step(2);
    drive_hold = 1'b0;
    send(PORT_L, make_unicast(VCC_REQ, 0, far), ALL_TIMED);
    step(1);
    rst_n = 1'b1;
    end_test();
  endtask

  initial begin
    done = 1'b0;
    tests_passed = 0;
    tests_failed = 0;
    check_errors = 0;
    errors_outside = 0;
    in_test = 1'b0;
    test_name = "outside a test";
    order_count = 0;
    key_count = 0;
    cycle = 0;
    release_pct = 100;
    li_valid_lk = '0;
    dn_credit = '0;
    bc_mode = MODE_TREE;
    bc_part = PART_QUAD;
    bc_elev = '0;
    apply_reset();
    wait (start);
    step(2);
    test_reset_first_cycle();
    test_unicast_all();
    test_multicast_split();
    test_line_rsp();
    test_blocked_branch();
    test_back_to_back();
    test_credit_return();
    test_credit_depth();
    test_epoch_banks();
    test_retired_link();
    test_random(1500);
    test_reset_mid_traffic();
    done = 1'b1;
  end

endmodule
