module bn_output_unit (
    clk,
    rst_n,
    rc_mode,
    rc_dir_here,
    rc_dir_next,
    rc_link_en,
    al_out_gnt_s2,
    al_out_in_s2,
    al_out_vc_s2,
    ou_credit_ok_s2,
    iu_st_head_s3,
    iu_st_tail_s3,
    iu_st_epoch_s3,
    iu_st_flit_s3,
    dn_credit,
    lo_valid_lk,
    lo_vc_lk,
    lo_head_lk,
    lo_tail_lk,
    lo_epoch_lk,
    lo_la_lk,
    lo_flit_lk,
    ou_busy
);

  parameter MESH_X = 4;
  parameter MESH_Y = 4;
  parameter MESH_Z = 4;
  parameter NODE_ID = 0;
  parameter PORT_ID = 1;

  `include "bn_defs.vh"
  `include "bn_mesh.vh"

  input clk;
  input rst_n;

  // both banks: mode, this column's table and the table of the column behind this port
  input [2*MODE_W-1:0] rc_mode;
  /* verilator lint_off UNUSEDSIGNAL */
  // the Local output has a constant set and sends no lookahead, so it reads no table
  input [2*DIRTAB_W-1:0] rc_dir_here;
  input [2*DIRTAB_W-1:0] rc_dir_next;
  /* verilator lint_on UNUSEDSIGNAL */

  // low on a retired vertical link: counters held full, credit pulses ignored
  input rc_link_en;

  // grant of this output
  input al_out_gnt_s2;
  input [PORT_W-1:0] al_out_in_s2;
  input [VC_W-1:0] al_out_vc_s2;

  // output VC o has a credit
  output [NUM_VC-1:0] ou_credit_ok_s2;

  // switch traversal registers of all inputs, input i at lane i
  input [NUM_PORTS-1:0] iu_st_head_s3;
  input [NUM_PORTS-1:0] iu_st_tail_s3;
  input [NUM_PORTS-1:0] iu_st_epoch_s3;
  input [NUM_PORTS*FLIT_W-1:0] iu_st_flit_s3;

  // credits from downstream, one pulse wire per VC
  /* verilator lint_off UNUSEDSIGNAL */
  // pulses for VCs without a buffer downstream are never counted
  input [NUM_VC-1:0] dn_credit;
  /* verilator lint_on UNUSEDSIGNAL */

  // output register driving the link
  output reg lo_valid_lk;
  output reg [VC_W-1:0] lo_vc_lk;
  output reg lo_head_lk;
  output reg lo_tail_lk;
  output reg lo_epoch_lk;
  output reg [NUM_PORTS-1:0] lo_la_lk;
  output reg [FLIT_W-1:0] lo_flit_lk;

  // a granted flit or the output register is valid
  output ou_busy;

  localparam NUM_BANKS = 2;
  localparam integer PORT_NUM = PORT_ID;
  localparam [PORT_W-1:0] PORT_SEL = PORT_NUM[PORT_W-1:0];
  localparam IS_LOCAL = (PORT_SEL == PORT_L);
  localparam IS_VERTICAL = (PORT_SEL == PORT_U) || (PORT_SEL == PORT_D);
  localparam integer NEXT_NODE = node_nbr(NODE_ID, PORT_ID);

  // registered grant, the input as a one-hot select
  reg ou_gnt_valid_s3;
  reg [NUM_PORTS-1:0] ou_sel_s3;
  reg [VC_W-1:0] ou_vc_s3;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ou_gnt_valid_s3 <= 1'b0;
      ou_sel_s3 <= {NUM_PORTS{1'b0}};
      ou_vc_s3 <= {VC_W{1'b0}};
    end else begin
      ou_gnt_valid_s3 <= al_out_gnt_s2;
      if (al_out_gnt_s2) begin
        ou_sel_s3 <= {{(NUM_PORTS - 1) {1'b0}}, 1'b1} << al_out_in_s2;
        ou_vc_s3  <= al_out_vc_s2;
      end
    end
  end

  // credit counters
  /* verilator lint_off UNUSEDSIGNAL */
  // flat view of the counters for the bound checker
  wire [NUM_VC*VC_CNT_W-1:0] ou_credit_cnt;
  /* verilator lint_on UNUSEDSIGNAL */

  genvar vc;
  generate
    for (vc = 0; vc < NUM_VC; vc = vc + 1) begin : g_vc
      localparam EXISTS = IS_LOCAL ? (vc < NUM_VCC) : IS_VERTICAL ? (vc >= NUM_VCC) : 1;
      localparam integer VCC_NUM = vc % NUM_VCC;
      localparam IS_RSP = (VCC_NUM[VCC_W-1:0] == VCC_RSP);
      localparam integer DEPTH = IS_LOCAL ? (IS_RSP ? EJ_DEPTH_RSP : EJ_DEPTH) :
          (IS_RSP ? VC_DEPTH_RSP : VC_DEPTH);
      localparam [VC_CNT_W-1:0] FULL = DEPTH[VC_CNT_W-1:0];

      if (EXISTS) begin : g_counter
        reg [VC_CNT_W-1:0] count_q;
        wire take = al_out_gnt_s2 & (al_out_vc_s2 == vc);
        wire give = dn_credit[vc];

        always @(posedge clk or negedge rst_n) begin
          if (!rst_n) begin
            count_q <= FULL;
          end else if (!rc_link_en) begin
            count_q <= FULL;
          end else if (take & ~give) begin
            count_q <= count_q - 1'b1;
          end else if (give & ~take) begin
            count_q <= count_q + 1'b1;
          end
        end

        assign ou_credit_cnt[vc*VC_CNT_W+:VC_CNT_W] = count_q;
        assign ou_credit_ok_s2[vc] = (count_q != {VC_CNT_W{1'b0}});
      end else begin : g_absent
        assign ou_credit_cnt[vc*VC_CNT_W+:VC_CNT_W] = {VC_CNT_W{1'b0}};
        assign ou_credit_ok_s2[vc] = 1'b0;
      end
    end
  endgenerate

  // crossbar
  reg [FLIT_W-1:0] ou_flit_s3;
  reg ou_head_s3;
  reg ou_tail_s3;
  reg ou_epoch_s3;
  integer input_idx;

  always @* begin
    ou_flit_s3  = {FLIT_W{1'b0}};
    ou_head_s3  = 1'b0;
    ou_tail_s3  = 1'b0;
    ou_epoch_s3 = 1'b0;
    for (input_idx = 0; input_idx < NUM_PORTS; input_idx = input_idx + 1) begin
      ou_flit_s3 = ou_flit_s3 |
          ({FLIT_W{ou_sel_s3[input_idx]}} & iu_st_flit_s3[input_idx*FLIT_W+:FLIT_W]);
      ou_head_s3 = ou_head_s3 | (ou_sel_s3[input_idx] & iu_st_head_s3[input_idx]);
      ou_tail_s3 = ou_tail_s3 | (ou_sel_s3[input_idx] & iu_st_tail_s3[input_idx]);
      ou_epoch_s3 = ou_epoch_s3 | (ou_sel_s3[input_idx] & iu_st_epoch_s3[input_idx]);
    end
  end

  // header fields
  wire [MASK_W-1:0] ou_mask_s3 = ou_flit_s3[HDR_MASK_HI:HDR_MASK_LO];
  wire [NODE_W-1:0] ou_contact_s3 = ou_flit_s3[HDR_CONTACT_HI:HDR_CONTACT_LO];
  wire [CLASS_W-1:0] ou_class_s3 = ou_flit_s3[HDR_CLASS_HI:HDR_CLASS_LO];
  wire ou_phase_s3 = ou_flit_s3[HDR_PHASE];
  wire [MODE_W-1:0] ou_mode_s3 = ou_epoch_s3 ? rc_mode[MODE_W+:MODE_W] : rc_mode[0+:MODE_W];

  // a column-partition phase-1 copy goes by its contact and keeps its mask
  wire ou_cp_copy_s3 = (ou_class_s3 == CLASS_SNP) & ~ou_phase_s3 & (ou_mode_s3 == MODE_CP);
  wire [MASK_W-1:0] ou_contact_mask_s3 = {{(MASK_W - 1) {1'b0}}, 1'b1} << ou_contact_s3;
  wire [MASK_W-1:0] ou_route_mask_s3 = ou_cp_copy_s3 ? ou_contact_mask_s3 : ou_mask_s3;

  // destination sets of both banks
  wire [NUM_BANKS*MASK_W-1:0] ou_here_set;
  wire [NUM_BANKS*NUM_PORTS*MASK_W-1:0] ou_pair_set;

  genvar bank;
  genvar next_port;
  generate
    for (bank = 0; bank < NUM_BANKS; bank = bank + 1) begin : g_bank
      bn_route_set #(
          .MESH_X (MESH_X),
          .MESH_Y (MESH_Y),
          .MESH_Z (MESH_Z),
          .NODE_ID(NODE_ID),
          .PORT_ID(PORT_ID)
      ) u_here (
          .rs_dir(rc_dir_here[bank*DIRTAB_W+:DIRTAB_W]),
          .rs_set(ou_here_set[bank*MASK_W+:MASK_W])
      );

      for (next_port = 0; next_port < NUM_PORTS; next_port = next_port + 1) begin : g_next
        localparam LSB = (bank * NUM_PORTS + next_port) * MASK_W;
        if (IS_LOCAL || NEXT_NODE < 0) begin : g_none
          assign ou_pair_set[LSB+:MASK_W] = {MASK_W{1'b0}};
        end else begin : g_pair
          wire [MASK_W-1:0] next_set;

          bn_route_set #(
              .MESH_X (MESH_X),
              .MESH_Y (MESH_Y),
              .MESH_Z (MESH_Z),
              .NODE_ID(NEXT_NODE),
              .PORT_ID(next_port)
          ) u_next (
              .rs_dir(rc_dir_next[bank*DIRTAB_W+:DIRTAB_W]),
              .rs_set(next_set)
          );

          assign ou_pair_set[LSB+:MASK_W] = ou_here_set[bank*MASK_W+:MASK_W] & next_set;
        end
      end
    end
  endgenerate

  // branch mask and next lookahead, by the flit's own bank
  wire [MASK_W-1:0] ou_here_s3 = ou_epoch_s3 ? ou_here_set[MASK_W+:MASK_W] : ou_here_set[0+:MASK_W];
  wire [NUM_PORTS*MASK_W-1:0] ou_pair_s3 = ou_epoch_s3 ?
      ou_pair_set[NUM_PORTS*MASK_W+:NUM_PORTS*MASK_W] : ou_pair_set[0+:NUM_PORTS*MASK_W];
  wire [MASK_W-1:0] ou_branch_s3 = ou_cp_copy_s3 ? ou_mask_s3 : (ou_mask_s3 & ou_here_s3);
  reg [NUM_PORTS-1:0] ou_la_s3;
  integer port_idx;

  always @* begin
    for (port_idx = 0; port_idx < NUM_PORTS; port_idx = port_idx + 1) begin
      ou_la_s3[port_idx] = |(ou_route_mask_s3 & ou_pair_s3[port_idx*MASK_W+:MASK_W]);
    end
  end

  // body flits pass unchanged
  wire [FLIT_W-1:0] ou_out_flit_s3 = ou_head_s3 ?
      {ou_branch_s3, ou_flit_s3[HDR_MASK_LO-1:0]} : ou_flit_s3;
  wire [NUM_PORTS-1:0] ou_out_la_s3 = ou_head_s3 ? ou_la_s3 : {NUM_PORTS{1'b0}};

  // output register
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      lo_valid_lk <= 1'b0;
      lo_vc_lk <= {VC_W{1'b0}};
      lo_head_lk <= 1'b0;
      lo_tail_lk <= 1'b0;
      lo_epoch_lk <= 1'b0;
      lo_la_lk <= {NUM_PORTS{1'b0}};
    end else begin
      lo_valid_lk <= ou_gnt_valid_s3;
      if (ou_gnt_valid_s3) begin
        lo_vc_lk <= ou_vc_s3;
        lo_head_lk <= ou_head_s3;
        lo_tail_lk <= ou_tail_s3;
        lo_epoch_lk <= ou_epoch_s3;
        lo_la_lk <= ou_out_la_s3;
      end
    end
  end

  always @(posedge clk) begin
    if (ou_gnt_valid_s3) begin
      lo_flit_lk <= ou_out_flit_s3;
    end
  end

  assign ou_busy = ou_gnt_valid_s3 | lo_valid_lk;

endmodule
