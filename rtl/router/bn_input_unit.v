module bn_input_unit (
    clk,
    rst_n,
    rc_link_en,
    li_valid_lk,
    li_vc_lk,
    li_head_lk,
    li_tail_lk,
    li_epoch_lk,
    li_la_lk,
    li_flit_lk,
    iu_credit,
    iu_front_valid_s2,
    iu_front_res_s2,
    iu_front_head_s2,
    iu_front_tail_s2,
    al_in_gnt_s2,
    al_in_vc_s2,
    al_in_ports_s2,
    iu_st_valid_s3,
    iu_st_vc_s3,
    iu_st_head_s3,
    iu_st_tail_s3,
    iu_st_epoch_s3,
    iu_st_flit_s3,
    iu_busy
);

  // PORT_ID selects the VCs that get buffers: Local the pre-vertical set,
  // Up and Down the post-vertical set, the horizontal ports all eight
  parameter PORT_ID = 1;

  // the shared definitions are wider than this unit needs
  /* verilator lint_off UNUSEDPARAM */
  `include "bn_defs.vh"
  /* verilator lint_on UNUSEDPARAM */

  input clk;
  input rst_n;

  // low ignores the link (unused or retired port): valid is dropped
  input rc_link_en;

  // link into the input register
  input li_valid_lk;
  input [VC_W-1:0] li_vc_lk;
  input li_head_lk;
  input li_tail_lk;
  input li_epoch_lk;
  input [NUM_PORTS-1:0] li_la_lk;
  input [FLIT_W-1:0] li_flit_lk;

  // one registered pulse per VC for every flit that leaves its buffer
  output [NUM_VC-1:0] iu_credit;

  // front of each VC buffer, with its residual port set
  output [NUM_VC-1:0] iu_front_valid_s2;
  output [NUM_VC*NUM_PORTS-1:0] iu_front_res_s2;
  output [NUM_VC-1:0] iu_front_head_s2;
  output [NUM_VC-1:0] iu_front_tail_s2;

  // grant of this input: one VC, and the ports it won
  input al_in_gnt_s2;
  input [VC_W-1:0] al_in_vc_s2;
  input [NUM_PORTS-1:0] al_in_ports_s2;

  // switch traversal register
  output iu_st_valid_s3;
  output [VC_W-1:0] iu_st_vc_s3;
  output iu_st_head_s3;
  output iu_st_tail_s3;
  output iu_st_epoch_s3;
  output [FLIT_W-1:0] iu_st_flit_s3;

  // any flit in the input register, the buffers or the traversal register
  output iu_busy;

  // buffer entry fields
  localparam ENTRY_HEAD = 0;
  localparam ENTRY_TAIL = 1;
  localparam ENTRY_EPOCH = 2;
  localparam ENTRY_LA_LO = 3;
  localparam ENTRY_LA_HI = ENTRY_LA_LO + NUM_PORTS - 1;
  localparam ENTRY_FLIT_LO = ENTRY_LA_HI + 1;
  localparam ENTRY_FLIT_HI = ENTRY_FLIT_LO + FLIT_W - 1;
  localparam ENTRY_W = ENTRY_FLIT_HI + 1;

  // VCs with a buffer at this port
  localparam [NUM_VC-1:0] VC_SET_PRE = {{(NUM_VC - NUM_VCC) {1'b0}}, {NUM_VCC{1'b1}}};
  localparam integer PORT_INDEX = PORT_ID;
  localparam [PORT_W-1:0] IU_PORT = PORT_INDEX[PORT_W-1:0];
  localparam [NUM_VC-1:0] VC_BUILT = (IU_PORT == PORT_L) ? VC_SET_PRE :
      ((IU_PORT == PORT_U) || (IU_PORT == PORT_D)) ? ~VC_SET_PRE : {NUM_VC{1'b1}};
  localparam integer RSP_CLASS = {{(32 - VCC_W) {1'b0}}, VCC_RSP};

  // input register
  reg iu_in_valid_s1;
  reg [VC_W-1:0] iu_in_vc_s1;
  reg iu_in_head_s1;
  reg iu_in_tail_s1;
  reg iu_in_epoch_s1;
  reg [NUM_PORTS-1:0] iu_in_la_s1;
  reg [FLIT_W-1:0] iu_in_flit_s1;

  wire iu_in_load_lk;

  assign iu_in_load_lk = li_valid_lk & rc_link_en;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      iu_in_valid_s1 <= 1'b0;
    end else begin
      iu_in_valid_s1 <= iu_in_load_lk;
    end
  end

  always @(posedge clk) begin
    if (iu_in_load_lk) begin
      iu_in_vc_s1 <= li_vc_lk;
      iu_in_head_s1 <= li_head_lk;
      iu_in_tail_s1 <= li_tail_lk;
      iu_in_epoch_s1 <= li_epoch_lk;
      iu_in_la_s1 <= li_la_lk;
      iu_in_flit_s1 <= li_flit_lk;
    end
  end

  // per-VC buffers and residuals
  wire [ NUM_VC-1:0] iu_pop_s2;
  wire [ENTRY_W-1:0] iu_front_entry_s2[0:NUM_VC-1];

  genvar v;
  generate
    for (v = 0; v < NUM_VC; v = v + 1) begin : g_vc
      if (VC_BUILT[v]) begin : g_buf
        reg [NUM_PORTS-1:0] iu_held_la_q;
        reg [NUM_PORTS-1:0] iu_cleared_q;
        wire [NUM_PORTS-1:0] iu_entry_la_s1;
        wire [ENTRY_W-1:0] iu_entry_s1;
        wire [ENTRY_W-1:0] iu_front_s2;
        wire iu_valid_s2;
        wire [NUM_PORTS-1:0] iu_res_s2;
        wire iu_gnt_s2;
        wire iu_push_s1;

        assign iu_push_s1 = iu_in_valid_s1 & (iu_in_vc_s1 == v);

        // body flits follow the port set of their head
        assign iu_entry_la_s1 = iu_in_head_s1 ? iu_in_la_s1 : iu_held_la_q;
        assign iu_entry_s1[ENTRY_HEAD] = iu_in_head_s1;
        assign iu_entry_s1[ENTRY_TAIL] = iu_in_tail_s1;
        assign iu_entry_s1[ENTRY_EPOCH] = iu_in_epoch_s1;
        assign iu_entry_s1[ENTRY_LA_HI:ENTRY_LA_LO] = iu_entry_la_s1;
        assign iu_entry_s1[ENTRY_FLIT_HI:ENTRY_FLIT_LO] = iu_in_flit_s1;

        always @(posedge clk or negedge rst_n) begin
          if (!rst_n) begin
            iu_held_la_q <= {NUM_PORTS{1'b0}};
          end else if (iu_push_s1 & iu_in_head_s1) begin
            iu_held_la_q <= iu_in_la_s1;
          end
        end

        /* verilator lint_off PINCONNECTEMPTY */
        // occupancy is bounded by the upstream credits, so full and count stay open
        // head, tail, epoch and lookahead sit in front flops, so allocation starts from registers
        bn_fifo #(
            .WIDTH  (ENTRY_W),
            .DEPTH  ((v % NUM_VCC == RSP_CLASS) ? VC_DEPTH_RSP : VC_DEPTH),
            .CNT_W  (VC_CNT_W),
            .FRONT_W(ENTRY_LA_HI + 1)
        ) u_buf (
            .clk(clk),
            .rst_n(rst_n),
            .ff_push(iu_push_s1),
            .ff_din(iu_entry_s1),
            .ff_pop(iu_pop_s2[v]),
            .ff_dout(iu_front_s2),
            .ff_valid(iu_valid_s2),
            .ff_full(),
            .ff_count()
        );
        /* verilator lint_on PINCONNECTEMPTY */

        // residual is the front port set less the ports granted so far
        assign iu_res_s2 = iu_front_s2[ENTRY_LA_HI:ENTRY_LA_LO] & ~iu_cleared_q;
        assign iu_gnt_s2 = al_in_gnt_s2 & (al_in_vc_s2 == v) & iu_valid_s2;
        assign iu_pop_s2[v] = iu_gnt_s2 & ~(|(iu_res_s2 & ~al_in_ports_s2));

        always @(posedge clk or negedge rst_n) begin
          if (!rst_n) begin
            iu_cleared_q <= {NUM_PORTS{1'b0}};
          end else if (iu_pop_s2[v]) begin
            iu_cleared_q <= {NUM_PORTS{1'b0}};
          end else if (iu_gnt_s2) begin
            iu_cleared_q <= iu_cleared_q | al_in_ports_s2;
          end
        end

        assign iu_front_entry_s2[v] = iu_front_s2;
        assign iu_front_valid_s2[v] = iu_valid_s2;
        assign iu_front_res_s2[v*NUM_PORTS+:NUM_PORTS] = iu_res_s2;
        assign iu_front_head_s2[v] = iu_front_s2[ENTRY_HEAD];
        assign iu_front_tail_s2[v] = iu_front_s2[ENTRY_TAIL];
      end else begin : g_none
        assign iu_pop_s2[v] = 1'b0;
        assign iu_front_entry_s2[v] = {ENTRY_W{1'b0}};
        assign iu_front_valid_s2[v] = 1'b0;
        assign iu_front_res_s2[v*NUM_PORTS+:NUM_PORTS] = {NUM_PORTS{1'b0}};
        assign iu_front_head_s2[v] = 1'b0;
        assign iu_front_tail_s2[v] = 1'b0;
      end
    end
  endgenerate

  // switch traversal register
  reg iu_st_valid_q;
  reg [VC_W-1:0] iu_st_vc_q;
  reg [ENTRY_W-1:0] iu_st_entry_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      iu_st_valid_q <= 1'b0;
    end else begin
      iu_st_valid_q <= al_in_gnt_s2;
    end
  end

  always @(posedge clk) begin
    if (al_in_gnt_s2) begin
      iu_st_vc_q <= al_in_vc_s2;
      iu_st_entry_q <= iu_front_entry_s2[al_in_vc_s2];
    end
  end

  assign iu_st_valid_s3 = iu_st_valid_q;
  assign iu_st_vc_s3 = iu_st_vc_q;
  assign iu_st_head_s3 = iu_st_entry_q[ENTRY_HEAD];
  assign iu_st_tail_s3 = iu_st_entry_q[ENTRY_TAIL];
  assign iu_st_epoch_s3 = iu_st_entry_q[ENTRY_EPOCH];
  assign iu_st_flit_s3 = iu_st_entry_q[ENTRY_FLIT_HI:ENTRY_FLIT_LO];

  // credit return
  reg [NUM_VC-1:0] iu_credit_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      iu_credit_q <= {NUM_VC{1'b0}};
    end else begin
      iu_credit_q <= iu_pop_s2;
    end
  end

  assign iu_credit = iu_credit_q;

  assign iu_busy   = iu_in_valid_s1 | (|iu_front_valid_s2) | iu_st_valid_q;

endmodule
