module bn_reconf (
    clk,
    rst_n,
    run,
    psel,
    penable,
    pwrite,
    paddr,
    pwdata,
    prdata,
    pready,
    pslverr,
    ct_stop,
    ct_load,
    ct_switch,
    ct_sweep,
    ct_mode,
    ct_part,
    ct_elev,
    dr_flag,
    dr_rq_sum,
    tl_err,
    tl_trav
);

  parameter MESH_X = 4;
  parameter MESH_Y = 4;
  parameter MESH_Z = 4;

  `include "bn_defs.vh"
  `include "bn_mesh.vh"
  `include "bn_regs.vh"
  `include "bn_sideband.vh"

  localparam RQ_SUM_W = 9;

  input clk;
  input rst_n;
  input run;

  // APB slave
  input psel;
  input penable;
  input pwrite;
  input [APB_ADDR_W-1:0] paddr;
  input [APB_DATA_W-1:0] pwdata;
  output [APB_DATA_W-1:0] prdata;
  output pready;
  output pslverr;

  // commands into the broadcast tree; mode, partition and elevator map carry the shadow
  output ct_stop;
  output ct_load;
  output ct_switch;
  output ct_sweep;
  output [MODE_W-1:0] ct_mode;
  output [PART_W-1:0] ct_part;
  output [ELEV_W-1:0] ct_elev;

  // results of the drain reduction tree
  input dr_flag;
  input [RQ_SUM_W-1:0] dr_rq_sum;

  // raw tile pulses: errors (node n at [n * NUM_ERR +: NUM_ERR]) and link traversals
  // (node n port p at [n * NUM_PORTS + p]); the controller pipelines them
  input [NODES*NUM_ERR-1:0] tl_err;
  input [NODES*NUM_PORTS-1:0] tl_trav;

  localparam LC_INDEX_W = 9;

  wire gc_ok;
  wire rg_go;
  wire [MODE_W-1:0] rg_mode_shadow;
  wire [PART_W-1:0] rg_part_shadow;
  wire [ELEV_W-1:0] rg_elev_shadow;
  wire [ST_W-1:0] fs_state;
  wire fs_done;
  wire [NODES*NUM_ERR-1:0] ev_err;
  wire [NODES*NUM_PORTS-1:0] ev_trav;
  wire [NUM_ERR-1:0] er_bits;
  wire [NODE_W-1:0] er_node;
  wire er_w1c;
  wire [NUM_ERR-1:0] er_w1c_bits;
  wire [LC_INDEX_W-1:0] lc_index;
  wire lc_mapped;
  wire [LINK_CNT_W-1:0] lc_rdata;
  wire lc_clear;

  bn_reconf_regs #(
      .MESH_X(MESH_X),
      .MESH_Y(MESH_Y),
      .MESH_Z(MESH_Z)
  ) u_regs (
      .clk(clk),
      .rst_n(rst_n),
      .run(run),
      .psel(psel),
      .penable(penable),
      .pwrite(pwrite),
      .paddr(paddr),
      .pwdata(pwdata),
      .prdata(prdata),
      .pready(pready),
      .pslverr(pslverr),
      .gc_ok(gc_ok),
      .fs_state(fs_state),
      .fs_done(fs_done),
      .rg_go(rg_go),
      .rg_mode_shadow(rg_mode_shadow),
      .rg_part_shadow(rg_part_shadow),
      .rg_elev_shadow(rg_elev_shadow),
      .er_bits(er_bits),
      .er_node(er_node),
      .er_w1c(er_w1c),
      .er_w1c_bits(er_w1c_bits),
      .lc_index(lc_index),
      .lc_mapped(lc_mapped),
      .lc_rdata(lc_rdata),
      .lc_clear(lc_clear)
  );

  bn_go_check #(
      .MESH_X(MESH_X),
      .MESH_Y(MESH_Y),
      .MESH_Z(MESH_Z)
  ) u_go_check (
      .gc_part(rg_part_shadow),
      .gc_elev(rg_elev_shadow),
      .gc_ok  (gc_ok)
  );

  bn_reconf_fsm u_fsm (
      .clk(clk),
      .rst_n(rst_n),
      .fs_go(rg_go),
      .dr_flag(dr_flag),
      .dr_rq_sum(dr_rq_sum),
      .fs_state(fs_state),
      .fs_done(fs_done),
      .ct_stop(ct_stop),
      .ct_load(ct_load),
      .ct_switch(ct_switch),
      .ct_sweep(ct_sweep)
  );

  // the broadcast carries the shadow, which stays fixed from GO to the switch
  assign ct_mode = rg_mode_shadow;
  assign ct_part = rg_part_shadow;
  assign ct_elev = rg_elev_shadow;

  // tile pulses, equal latency for every node
  bn_ev_pipe #(
      .WIDTH (NODES * NUM_ERR),
      .STAGES(EV_STAGES)
  ) u_err_pipe (
      .clk(clk),
      .rst_n(rst_n),
      .ev_in(tl_err),
      .ev_out(ev_err)
  );

  bn_ev_pipe #(
      .WIDTH (NODES * NUM_PORTS),
      .STAGES(EV_STAGES)
  ) u_trav_pipe (
      .clk(clk),
      .rst_n(rst_n),
      .ev_in(tl_trav),
      .ev_out(ev_trav)
  );

  bn_err_status #(
      .MESH_X(MESH_X),
      .MESH_Y(MESH_Y),
      .MESH_Z(MESH_Z)
  ) u_err_status (
      .clk(clk),
      .rst_n(rst_n),
      .er_pulse(ev_err),
      .er_w1c(er_w1c),
      .er_w1c_bits(er_w1c_bits),
      .er_bits(er_bits),
      .er_node(er_node)
  );

  bn_link_counters #(
      .MESH_X(MESH_X),
      .MESH_Y(MESH_Y),
      .MESH_Z(MESH_Z)
  ) u_link_counters (
      .clk(clk),
      .rst_n(rst_n),
      .lc_trav(ev_trav),
      .lc_clear(lc_clear),
      .lc_index(lc_index),
      .lc_mapped(lc_mapped),
      .lc_rdata(lc_rdata)
  );

endmodule
