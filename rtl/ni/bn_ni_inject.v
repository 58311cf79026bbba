module bn_ni_inject (
    clk,
    rst_n,
    rc_epoch,
    ni_dir_bank0,
    ni_dir_bank1,
    ni_req_valid,
    ni_req_grant,
    ni_req_dst,
    ni_req_tag,
    ni_req_addr,
    ni_snp_valid,
    ni_snp_grant,
    ni_snp_void,
    ni_snp_mask,
    ni_snp_route,
    ni_snp_contact,
    ni_snp_epoch,
    ni_snp_tag,
    ni_snp_addr,
    ni_recycle_valid,
    ni_recycle_grant,
    ni_recycle_flit,
    ni_recycle_epoch,
    ni_rsp_valid,
    ni_rsp_grant,
    ni_rsp_dst,
    ni_rsp_tag,
    ni_rsp_addr,
    ni_rsp_line,
    ni_rsp_data,
    ni_rsp_busy,
    rt_credit,
    ni_valid_lk,
    ni_vc_lk,
    ni_head_lk,
    ni_tail_lk,
    ni_epoch_lk,
    ni_la_lk,
    ni_flit_lk
);

  parameter MESH_X = 4;
  parameter MESH_Y = 4;
  parameter MESH_Z = 4;
  parameter NODE_ID = 0;

  `include "bn_defs.vh"
  `include "bn_mesh.vh"

  input clk;
  input rst_n;
  input rc_epoch;

  // table 0 of each bank: this router's own column
  input [DIRTAB_W-1:0] ni_dir_bank0;
  input [DIRTAB_W-1:0] ni_dir_bank1;

  // unicast request
  input ni_req_valid;
  output ni_req_grant;
  input [NODE_W-1:0] ni_req_dst;
  input [TAG_W-1:0] ni_req_tag;
  input [ADDR_W-1:0] ni_req_addr;

  // snoop: tree flit, serial copy or phase-1 copy
  input ni_snp_valid;
  output ni_snp_grant;
  // the granted snoop has no destination: it is taken and no flit is sent
  input ni_snp_void;
  input [MASK_W-1:0] ni_snp_mask;
  input [MASK_W-1:0] ni_snp_route;
  input [NODE_W-1:0] ni_snp_contact;
  input ni_snp_epoch;
  input [TAG_W-1:0] ni_snp_tag;
  input [ADDR_W-1:0] ni_snp_addr;

  // recycle queue front
  input ni_recycle_valid;
  output ni_recycle_grant;
  input [FLIT_W-1:0] ni_recycle_flit;
  input ni_recycle_epoch;

  // response head; a line keeps the port busy until its last body flit
  input ni_rsp_valid;
  output ni_rsp_grant;
  input [NODE_W-1:0] ni_rsp_dst;
  input [TAG_W-1:0] ni_rsp_tag;
  input [ADDR_W-1:0] ni_rsp_addr;
  input ni_rsp_line;
  input [LINE_W-1:0] ni_rsp_data;
  output ni_rsp_busy;

  input [NUM_VCC-1:0] rt_credit;

  output ni_valid_lk;
  output [VC_W-1:0] ni_vc_lk;
  output ni_head_lk;
  output ni_tail_lk;
  output ni_epoch_lk;
  output [NUM_PORTS-1:0] ni_la_lk;
  output [FLIT_W-1:0] ni_flit_lk;

  localparam integer NODE_NUM = NODE_ID;
  localparam [NODE_W-1:0] SELF = NODE_NUM[NODE_W-1:0];
  localparam [MASK_W-1:0] ONE_BIT = {{(MASK_W - 1) {1'b0}}, 1'b1};
  localparam BODY_W = 2;
  localparam integer LAST_BODY_NUM = LINE_FLITS - 1;
  localparam [BODY_W-1:0] LAST_BODY = LAST_BODY_NUM[BODY_W-1:0];


  // credits of the Local input VCs
  reg  [VC_CNT_W-1:0] ni_credit_q  [0:NUM_VCC-1];
  wire [ NUM_VCC-1:0] ni_credit_ok;
  wire [ NUM_VCC-1:0] ni_grant;
  wire [ NUM_VCC-1:0] ni_sent;

  genvar v;
  generate
    for (v = 0; v < NUM_VCC; v = v + 1) begin : g_credit
      localparam [VC_CNT_W-1:0] FULL = (v == VCC_RSP) ? VC_DEPTH_RSP : VC_DEPTH;
      assign ni_credit_ok[v] = ni_credit_q[v] != {VC_CNT_W{1'b0}};
      always @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          ni_credit_q[v] <= FULL;
        end else if (ni_sent[v] != rt_credit[v]) begin
          ni_credit_q[v] <= ni_sent[v] ? ni_credit_q[v] - 1'b1 : ni_credit_q[v] + 1'b1;
        end
      end
    end
  endgenerate

  // line packetizer
  reg ni_body_busy_q;
  reg [BODY_W-1:0] ni_body_index_q;
  reg [LINE_W-1:0] ni_body_data_q;
  reg ni_body_epoch_q;
  reg [NUM_PORTS-1:0] ni_body_la_q;
  wire ni_body_last = ni_body_index_q == LAST_BODY;
  wire [FLIT_W-1:0] ni_body_flit = ni_body_data_q[ni_body_index_q*FLIT_W+:FLIT_W];

  // arbitration, the requester index is the VC class
  wire [NUM_VCC-1:0] ni_request;
  assign ni_request[VCC_REQ]  = ni_req_valid & ni_credit_ok[VCC_REQ];
  assign ni_request[VCC_SNP1] = ni_snp_valid & ni_credit_ok[VCC_SNP1];
  assign ni_request[VCC_SNP2] = ni_recycle_valid & ni_credit_ok[VCC_SNP2];
  assign ni_request[VCC_RSP]  = (ni_body_busy_q | ni_rsp_valid) & ni_credit_ok[VCC_RSP];

  bn_rr_arb #(
      .N(NUM_VCC)
  ) u_arb (
      .clk    (clk),
      .rst_n  (rst_n),
      .arb_req(ni_request),
      .arb_adv(1'b1),
      .arb_gnt(ni_grant)
  );

  assign ni_req_grant = ni_grant[VCC_REQ];
  assign ni_snp_grant = ni_grant[VCC_SNP1];
  assign ni_recycle_grant = ni_grant[VCC_SNP2];
  assign ni_rsp_grant = ni_grant[VCC_RSP] & ~ni_body_busy_q;
  assign ni_rsp_busy = ni_body_busy_q;
  assign ni_sent = ni_grant & ~({{(NUM_VCC - 1) {1'b0}}, ni_snp_void} << VCC_SNP1);
  wire ni_body_grant = ni_grant[VCC_RSP] & ni_body_busy_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ni_body_busy_q  <= 1'b0;
      ni_body_index_q <= {BODY_W{1'b0}};
    end else if (ni_rsp_grant) begin
      ni_body_busy_q  <= ni_rsp_line;
      ni_body_index_q <= {BODY_W{1'b0}};
    end else if (ni_body_grant) begin
      ni_body_busy_q  <= ~ni_body_last;
      ni_body_index_q <= ni_body_index_q + 1'b1;
    end
  end

  // header flits
  wire [MASK_W-1:0] ni_req_mask = ONE_BIT << ni_req_dst;
  wire [MASK_W-1:0] ni_rsp_mask = ONE_BIT << ni_rsp_dst;
  wire [FLIT_W-1:0] ni_req_flit = {
    ni_req_mask, SELF, ni_req_dst, CLASS_REQ, 1'b0, rc_epoch, ni_req_tag, ni_req_addr
  };
  wire [FLIT_W-1:0] ni_snp_flit = {
    ni_snp_mask, SELF, ni_snp_contact, CLASS_SNP, 1'b0, ni_snp_epoch, ni_snp_tag, ni_snp_addr
  };
  wire [FLIT_W-1:0] ni_rsp_flit = {
    ni_rsp_mask, SELF, ni_rsp_dst, CLASS_RSP, 1'b0, rc_epoch, ni_rsp_tag, ni_rsp_addr
  };
  reg [FLIT_W-1:0] ni_phase2_flit;
  always @* begin
    ni_phase2_flit = ni_recycle_flit;
    ni_phase2_flit[HDR_PHASE] = 1'b1;
  end

  // lookahead at this router, each requester with its own epoch's table
  wire [NUM_VCC*MASK_W-1:0] ni_route_mask = {
    ni_rsp_mask, ni_recycle_flit[HDR_MASK_HI:HDR_MASK_LO], ni_snp_route, ni_req_mask
  };
  wire [NUM_VCC-1:0] ni_route_epoch = {rc_epoch, ni_recycle_epoch, ni_snp_epoch, rc_epoch};
  wire [NUM_VCC*NUM_PORTS-1:0] ni_route_la;

  generate
    for (v = 0; v < NUM_VCC; v = v + 1) begin : g_la
      bn_route_la #(
          .MESH_X (MESH_X),
          .MESH_Y (MESH_Y),
          .MESH_Z (MESH_Z),
          .NODE_ID(NODE_ID)
      ) u_la (
          .rl_mask(ni_route_mask[v*MASK_W+:MASK_W]),
          .rl_dir (ni_route_epoch[v] ? ni_dir_bank1 : ni_dir_bank0),
          .rl_la  (ni_route_la[v*NUM_PORTS+:NUM_PORTS])
      );
    end
  endgenerate

  wire [NUM_PORTS-1:0] ni_req_la = ni_route_la[VCC_REQ*NUM_PORTS+:NUM_PORTS];
  wire [NUM_PORTS-1:0] ni_snp_la = ni_route_la[VCC_SNP1*NUM_PORTS+:NUM_PORTS];
  wire [NUM_PORTS-1:0] ni_recycle_la = ni_route_la[VCC_SNP2*NUM_PORTS+:NUM_PORTS];
  wire [NUM_PORTS-1:0] ni_rsp_la = ni_route_la[VCC_RSP*NUM_PORTS+:NUM_PORTS];

  always @(posedge clk) begin
    if (ni_rsp_grant && ni_rsp_line) begin
      ni_body_data_q <= ni_rsp_data;
      ni_body_epoch_q <= rc_epoch;
      ni_body_la_q <= ni_rsp_la;
    end
  end

  // injection register, driven on its D side
  wire ni_rsp_head = ni_rsp_grant;
  assign ni_valid_lk = |ni_sent;
  assign ni_vc_lk = {
    1'b0, ni_grant[VCC_SNP2] | ni_grant[VCC_RSP], ni_grant[VCC_SNP1] | ni_grant[VCC_RSP]
  };
  assign ni_head_lk = ni_valid_lk & ~ni_body_grant;
  assign ni_tail_lk = ni_valid_lk & ~(ni_rsp_head & ni_rsp_line) & ~(ni_body_grant & ~ni_body_last);
  assign ni_epoch_lk = (ni_grant[VCC_REQ] & rc_epoch) | (ni_grant[VCC_SNP1] & ni_snp_epoch) |
      (ni_grant[VCC_SNP2] & ni_recycle_epoch) | (ni_rsp_head & rc_epoch) |
      (ni_body_grant & ni_body_epoch_q);
  assign ni_la_lk = ({NUM_PORTS{ni_grant[VCC_REQ]}} & ni_req_la) |
      ({NUM_PORTS{ni_grant[VCC_SNP1]}} & ni_snp_la) |
      ({NUM_PORTS{ni_grant[VCC_SNP2]}} & ni_recycle_la) |
      ({NUM_PORTS{ni_rsp_head}} & ni_rsp_la) | ({NUM_PORTS{ni_body_grant}} & ni_body_la_q);
  assign ni_flit_lk = ({FLIT_W{ni_grant[VCC_REQ]}} & ni_req_flit) |
      ({FLIT_W{ni_grant[VCC_SNP1]}} & ni_snp_flit) |
      ({FLIT_W{ni_grant[VCC_SNP2]}} & ni_phase2_flit) | ({FLIT_W{ni_rsp_head}} & ni_rsp_flit) |
      ({FLIT_W{ni_body_grant}} & ni_body_flit);

endmodule
