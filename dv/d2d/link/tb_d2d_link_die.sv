`timescale 1ns / 1ps

module tb_d2d_link_die #(
    parameter int NODE_ID = 21,
    parameter int FAR_NODE = 37,
    parameter int LINK_PORT = 5,
    parameter int LANES = 184,
    parameter string NAME = "lower"
) (
    input logic clk,
    input logic rst_n,
    output logic [LANES-1:0] tx_lane,
    input logic [LANES-1:0] rx_lane,
    output logic running,
    output logic link_up,
    output logic link_down,
    output logic [1:0] epoch_held,
    output logic link_out_valid,
    output tb_d2d_link_pkg::link_t link_out,
    output logic [7:0] link_out_credit,
    output logic link_in_valid,
    output tb_d2d_link_pkg::link_t link_in,
    output logic [7:0] link_in_credit
);
  import tb_d2d_link_pkg::*;

  localparam int MESH_X = 4;
  localparam int MESH_Y = 4;
  localparam int MESH_Z = 4;
  localparam int ELEV_W = 16 * ELEV_ENTRY_W;
  localparam int DIRSET_W = NUM_DIR_TABLES * 16 * DIR_W;

  // router, its configuration and its adapter
  wire router_rst_n;
  wire [NUM_PORTS-1:0] li_valid_lk;
  wire [NUM_PORTS*VC_W-1:0] li_vc_lk;
  wire [NUM_PORTS-1:0] li_head_lk;
  wire [NUM_PORTS-1:0] li_tail_lk;
  wire [NUM_PORTS-1:0] li_epoch_lk;
  wire [NUM_PORTS*NUM_PORTS-1:0] li_la_lk;
  wire [NUM_PORTS*FLIT_W-1:0] li_flit_lk;
  wire [NUM_PORTS*NUM_VC-1:0] rt_credit;
  wire [NUM_PORTS-1:0] lo_valid_lk;
  wire [NUM_PORTS*VC_W-1:0] lo_vc_lk;
  wire [NUM_PORTS-1:0] lo_head_lk;
  wire [NUM_PORTS-1:0] lo_tail_lk;
  wire [NUM_PORTS-1:0] lo_epoch_lk;
  wire [NUM_PORTS*NUM_PORTS-1:0] lo_la_lk;
  wire [NUM_PORTS*FLIT_W-1:0] lo_flit_lk;
  wire [NUM_PORTS*NUM_VC-1:0] dn_credit;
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

  wire psel;
  wire penable;
  wire pwrite;
  wire [11:0] paddr;
  wire [31:0] pwdata;
  wire [31:0] prdata;
  wire pready;
  wire pslverr;

  wire fo_valid;
  wire [VC_W-1:0] fo_vc;
  wire fo_head;
  wire fo_tail;
  wire fo_epoch;
  wire [NUM_PORTS-1:0] fo_la;
  wire [FLIT_W-1:0] fo_flit;
  wire [NUM_VC-1:0] co_credit;
  wire st_link_up;
  wire st_link_down;
  wire [1:0] st_epoch_held;

  // the Local input lane and the credits the testbench returns on its outputs
  logic inject_valid;
  link_t inject_link;
  logic [NUM_PORTS*NUM_VC-1:0] bench_credit;

  // edges with rst_n low (A1, A2, ...) and high (E1, E2), and whether the adapter runs, which at
  // power-on is judged from the third edge with rst_n low
  int low_edges = 0;
  int high_edges = 0;
  bit powered = 1'b0;
  bit reset_reported = 1'b0;
  realtime rise_time = 0;
  wire adapter_running = low_edges < (powered ? 2 : 3);

  // the router leaves reset through the same two-stage synchronizer as the adapter
  bn_reset_sync u_reset (
      .clk(clk),
      .rst_n(rst_n),
      .rs_rst_n(router_rst_n),
      .rs_run(running)
  );

  bn_route_cfg #(
      .MESH_X (MESH_X),
      .MESH_Y (MESH_Y),
      .MESH_Z (MESH_Z),
      .NODE_ID(NODE_ID)
  ) u_cfg (
      .clk(clk),
      .rst_n(router_rst_n),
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
  ) u_router (
      .clk(clk),
      .rst_n(router_rst_n),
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

  bn_d2d #(
      .LANES(LANES)
  ) u_adapter (
      .clk(clk),
      .rst_n(rst_n),
      .psel(psel),
      .penable(penable),
      .pwrite(pwrite),
      .paddr(paddr),
      .pwdata(pwdata),
      .prdata(prdata),
      .pready(pready),
      .pslverr(pslverr),
      .fi_valid(lo_valid_lk[LINK_PORT]),
      .fi_vc(lo_vc_lk[LINK_PORT*VC_W+:VC_W]),
      .fi_head(lo_head_lk[LINK_PORT]),
      .fi_tail(lo_tail_lk[LINK_PORT]),
      .fi_epoch(lo_epoch_lk[LINK_PORT]),
      .fi_la(lo_la_lk[LINK_PORT*NUM_PORTS+:NUM_PORTS]),
      .fi_flit(lo_flit_lk[LINK_PORT*FLIT_W+:FLIT_W]),
      .co_credit(co_credit),
      .fo_valid(fo_valid),
      .fo_vc(fo_vc),
      .fo_head(fo_head),
      .fo_tail(fo_tail),
      .fo_epoch(fo_epoch),
      .fo_la(fo_la),
      .fo_flit(fo_flit),
      .ci_credit(rt_credit[LINK_PORT*NUM_VC+:NUM_VC]),
      .tx_lane(tx_lane),
      .rx_lane(rx_lane),
      .st_link_up(st_link_up),
      .st_link_down(st_link_down),
      .st_epoch_held(st_epoch_held)
  );

  tb_d2d_link_apb #(
      .NAME({NAME, " adapter"})
  ) u_apb (
      .clk(clk),
      .running(adapter_running),
      .psel(psel),
      .penable(penable),
      .pwrite(pwrite),
      .paddr(paddr),
      .pwdata(pwdata),
      .prdata(prdata),
      .pready(pready),
      .pslverr(pslverr)
  );

  // router input lanes, Local from the testbench and the link port from the adapter
  for (genvar port = 0; port < NUM_PORTS; port++) begin : g_lane
    if (port == 0) begin : g_local
      assign li_valid_lk[port] = inject_valid;
      assign li_vc_lk[port*VC_W+:VC_W] = inject_link.vc;
      assign li_head_lk[port] = inject_link.head;
      assign li_tail_lk[port] = inject_link.tail;
      assign li_epoch_lk[port] = inject_link.epoch;
      assign li_la_lk[port*NUM_PORTS+:NUM_PORTS] = inject_link.la;
      assign li_flit_lk[port*FLIT_W+:FLIT_W] = inject_link.flit;
      assign dn_credit[port*NUM_VC+:NUM_VC] = bench_credit[port*NUM_VC+:NUM_VC];
    end else if (port == LINK_PORT) begin : g_link
      assign li_valid_lk[port] = fo_valid;
      assign li_vc_lk[port*VC_W+:VC_W] = fo_vc;
      assign li_head_lk[port] = fo_head;
      assign li_tail_lk[port] = fo_tail;
      assign li_epoch_lk[port] = fo_epoch;
      assign li_la_lk[port*NUM_PORTS+:NUM_PORTS] = fo_la;
      assign li_flit_lk[port*FLIT_W+:FLIT_W] = fo_flit;
      assign dn_credit[port*NUM_VC+:NUM_VC] = co_credit;
    end else begin : g_edge
      assign li_valid_lk[port] = 1'b0;
      assign li_vc_lk[port*VC_W+:VC_W] = '0;
      assign li_head_lk[port] = 1'b0;
      assign li_tail_lk[port] = 1'b0;
      assign li_epoch_lk[port] = 1'b0;
      assign li_la_lk[port*NUM_PORTS+:NUM_PORTS] = '0;
      assign li_flit_lk[port*FLIT_W+:FLIT_W] = '0;
      assign dn_credit[port*NUM_VC+:NUM_VC] = bench_credit[port*NUM_VC+:NUM_VC];
    end
  end

  // taps for the link monitors and the tests
  assign link_up = st_link_up;
  assign link_down = st_link_down;
  assign epoch_held = st_epoch_held;
  assign link_out_valid = lo_valid_lk[LINK_PORT];
  assign link_out.vc = lo_vc_lk[LINK_PORT*VC_W+:VC_W];
  assign link_out.head = lo_head_lk[LINK_PORT];
  assign link_out.tail = lo_tail_lk[LINK_PORT];
  assign link_out.epoch = lo_epoch_lk[LINK_PORT];
  assign link_out.la = lo_la_lk[LINK_PORT*NUM_PORTS+:NUM_PORTS];
  assign link_out.flit = lo_flit_lk[LINK_PORT*FLIT_W+:FLIT_W];
  assign link_out_credit = co_credit;
  assign link_in_valid = fo_valid;
  assign link_in.vc = fo_vc;
  assign link_in.head = fo_head;
  assign link_in.tail = fo_tail;
  assign link_in.epoch = fo_epoch;
  assign link_in.la = fo_la;
  assign link_in.flit = fo_flit;
  assign link_in_credit = rt_credit[LINK_PORT*NUM_VC+:NUM_VC];

  // testbench state
  link_t send_q[NUM_VCC][$];
  int local_credit[NUM_VCC];
  int held[NUM_PORTS][NUM_VC];
  int release_pct;
  int inject_pct;
  int next_vc;

  function automatic int depth_of(int vc);
    return vc_class(vc) == int'(VCC_RSP) ? VC_DEPTH_RSP : VC_DEPTH;
  endfunction

  function automatic int exit_depth(int port, int vc);
    if (port == int'(PORT_L)) return vc_class(vc) == int'(VCC_RSP) ? EJ_DEPTH_RSP : EJ_DEPTH;
    return depth_of(vc);
  endfunction

  function automatic void clear();
    for (int vcc = 0; vcc < NUM_VCC; vcc++) begin
      send_q[vcc].delete();
      local_credit[vcc] = depth_of(vcc);
    end
    for (int port = 0; port < NUM_PORTS; port++) begin
      for (int vc = 0; vc < NUM_VC; vc++) held[port][vc] = 0;
    end
    next_vc = 0;
  endfunction

  initial begin
    inject_valid = 1'b0;
    inject_link = '0;
    bench_credit = '0;
    bc_load = 1'b0;
    bc_switch = 1'b0;
    bc_mode = MODE_TREE;
    bc_part = PART_QUAD;
    bc_elev = '0;
    release_pct = 100;
    inject_pct = 100;
    clear();
  end

  // The adapter takes rst_n through two stages at both of its edges. It runs as usual up to A2,
  // its outputs are low in every cycle after A2 until E2, and its lanes from A3.
  always @(posedge clk) begin
    rise_time = $realtime;
    if (rst_n === 1'b0) begin
      if (low_edges < 3) low_edges <= low_edges + 1;
      high_edges <= 0;
    end else begin
      if (high_edges < 2) high_edges <= high_edges + 1;
      if (high_edges == 1) begin
        low_edges <= 0;
        powered   <= 1'b1;
      end
    end
    if (adapter_running) begin
      reset_reported <= 1'b0;
    end else if (!reset_reported) begin
      if (fo_valid !== 1'b0 || co_credit !== '0 || st_link_up !== 1'b0 || st_link_down !== 1'b0 ||
          st_epoch_held !== '0 || (low_edges >= 3 && tx_lane !== '0)) begin
        fail($sformatf("%s adapter: lanes, flit out, credits or status not zero in reset", NAME));
        reset_reported <= 1'b1;
      end
    end
  end

  // the lanes come from a register
  always @(tx_lane) begin
    if ($realtime > 0 && $realtime != rise_time) begin
      fail($sformatf("%s adapter: tx_lane changed at %0.3f ns, between edges of clk", NAME,
                     $realtime));
    end
  end

  always @(posedge rst_n) begin
    if ($realtime > 0 && low_edges < 3) begin
      fail($sformatf("%s adapter: reset released after %0d edges, three are needed", NAME,
                     low_edges));
    end
  end

  // Local injection, one flit per cycle from the VCs with a credit in turn
  always @(posedge clk) begin
    inject_valid <= 1'b0;
    if (running !== 1'b1) begin
      clear();
    end else begin
      for (int vcc = 0; vcc < NUM_VCC; vcc++) begin
        if (rt_credit[vcc]) begin
          if (local_credit[vcc] >= depth_of(vcc)) begin
            fail($sformatf("%s router: Local input credit for VC %0d beyond its depth", NAME, vcc));
          end else begin
            local_credit[vcc]++;
          end
        end
      end
      if (($urandom % 100) < inject_pct) begin
        for (int turn = 0; turn < NUM_VCC; turn++) begin
          int vcc;
          vcc = (next_vc + turn) % NUM_VCC;
          if (send_q[vcc].size() > 0 && local_credit[vcc] > 0) begin
            inject_link  <= send_q[vcc].pop_front();
            inject_valid <= 1'b1;
            local_credit[vcc]--;
            next_vc = (vcc + 1) % NUM_VCC;
            break;
          end
        end
      end
    end
  end

  // outputs the testbench consumes, every port but the link, with random credit return
  always @(posedge clk) begin
    bench_credit <= '0;
    if (running === 1'b1) begin
      for (int port = 0; port < NUM_PORTS; port++) begin
        if (port == LINK_PORT) continue;
        for (int vc = 0; vc < NUM_VC; vc++) begin
          if (rt_credit[port*NUM_VC+vc] && (port != 0 || vc >= NUM_VCC)) begin
            fail($sformatf(
                 "%s router: credit from input %0d VC %0d, which was sent nothing", NAME, port, vc
                 ));
          end
        end
        if (lo_valid_lk[port]) begin
          link_t got;
          int vc;
          got.vc = lo_vc_lk[port*VC_W+:VC_W];
          got.head = lo_head_lk[port];
          got.tail = lo_tail_lk[port];
          got.epoch = lo_epoch_lk[port];
          got.la = lo_la_lk[port*NUM_PORTS+:NUM_PORTS];
          got.flit = lo_flit_lk[port*FLIT_W+:FLIT_W];
          vc = int'(got.vc);
          if (held[port][vc] >= exit_depth(port, vc)) begin
            fail($sformatf(
                 "%s router: output %0d VC %0d sent past its %0d credits",
                 NAME,
                 port,
                 vc,
                 exit_depth(
                     port, vc
                 )
                 ));
          end
          held[port][vc]++;
          check_exit(NODE_ID, port, got);
        end
        for (int vc = 0; vc < NUM_VC; vc++) begin
          if (held[port][vc] > 0 && ($urandom % 100) < release_pct) begin
            held[port][vc]--;
            bench_credit[port*NUM_VC+vc] <= 1'b1;
          end
        end
      end
    end
  end

  // traffic
  task automatic send_packet(int dest, int vcc, bit line);  /*verilator no_inline_task*/
    link_t head = make_head(NODE_ID, dest, vcc, !line);
    expect_flit(head, NODE_ID, dest);
    send_q[vcc].push_back(head);
    if (line) begin
      for (int beat = 1; beat < bn_ref_pkg::LINE_FLITS; beat++) begin
        link_t body = make_body(vcc, beat == bn_ref_pkg::LINE_FLITS - 1);
        expect_flit(body, NODE_ID, dest);
        send_q[vcc].push_back(body);
      end
    end
  endtask

  // mostly the far router, also other nodes of its tier and the column's other tiers
  function automatic int random_dest();
    int pick = $urandom % 100;
    int far_tier = FAR_NODE / 16;
    int column = NODE_ID % 16;
    if (pick < 55) return FAR_NODE;
    if (pick < 85) return far_tier * 16 + int'($urandom % 16);
    if (pick < 95) return ($urandom % 2) ? column : 48 + column;
    return (NODE_ID / 16) * 16 + int'($urandom % 16);
  endfunction

  task automatic send_random();  /*verilator no_inline_task*/
    int pick = $urandom % 100;
    int dest = random_dest();
    if (pick < 30) send_packet(dest, VCC_REQ, 1'b0);
    else if (pick < 50) send_packet(dest, VCC_SNP1, 1'b0);
    else if (pick < 60) send_packet(dest, VCC_SNP2, 1'b0);
    else if (pick < 80) send_packet(dest, VCC_RSP, 1'b0);
    else send_packet(dest, VCC_RSP, 1'b1);
  endtask

  function automatic int queued();
    int total = 0;
    for (int vcc = 0; vcc < NUM_VCC; vcc++) total += send_q[vcc].size();
    return total;
  endfunction

  function automatic bit idle();
    if (queued() != 0) return 1'b0;
    for (int port = 0; port < NUM_PORTS; port++) begin
      for (int vc = 0; vc < NUM_VC; vc++) if (held[port][vc] != 0) return 1'b0;
    end
    return 1'b1;
  endfunction

  // every Local credit back at idle
  function automatic void check_credits(string what);
    for (int vcc = 0; vcc < NUM_VCC; vcc++) begin
      check_value(local_credit[vcc], depth_of(vcc), $sformatf(
                  "%s: %s router Local input VC %0d credits", what, NAME, vcc));
    end
  endfunction

  task automatic set_backpressure(int release_percent);  /*verilator no_inline_task*/
    release_pct = release_percent;
  endtask

  task automatic set_inject_rate(int percent);  /*verilator no_inline_task*/
    inject_pct = percent;
  endtask

  // a new configuration into the idle bank, then the switch, as a change does in the mesh
  task automatic load_bank(bn_ref_pkg::cfg_t c);  /*verilator no_inline_task*/
    @(negedge clk);
    bc_load = 1'b1;
    bc_mode = MODE_W'(c.mode);
    bc_part = PART_W'(c.part);
    bc_elev = elev_bits(c);
    @(negedge clk);
    bc_load = 1'b0;
  endtask

  task automatic switch_epoch();  /*verilator no_inline_task*/
    @(negedge clk);
    bc_switch = 1'b1;
    @(negedge clk);
    bc_switch = 1'b0;
  endtask

  function automatic int epoch();
    return int'(rc_epoch);
  endfunction

endmodule
