module bn_home_snoop_formal (
    clk,
    push_valid,
    push_entry,
    push_op,
    push_mask,
    push_line,
    tx_ready
);

  parameter TT_ENTRIES = 4;
  parameter FREE_W = 2;
  parameter MASK_FREE = 64;

  // property groups: snoops carried to the send port and the count, and the popcount stage
  parameter CHECK_FLOW = 1;
  parameter CHECK_POPCOUNT = 1;
  parameter REACH = 0;

  `include "bn_defs.vh"
  `include "bn_home_defs.vh"

  localparam ENTRY_W = $clog2(TT_ENTRIES);
  localparam QUEUE_CNT_W = $clog2(TT_ENTRIES) + 1;

  input clk;
  input push_valid;
  input [ENTRY_W-1:0] push_entry;
  input push_op;
  input [MASK_FREE-1:0] push_mask;
  input [FREE_W-1:0] push_line;
  input tx_ready;

  reg first_cycle = 1'b1;

  always @(posedge clk) begin
    first_cycle <= 1'b0;
  end

  wire rst_n = !first_cycle;

  wire [TT_IDX_W-1:0] push_idx = TT_IDX_W'(push_entry);
  wire [OP_W-1:0] push_opcode = push_op ? SNP_SHARE : SNP_INV;
  wire [ADDR_W-1:0] push_addr = ADDR_W'(push_line);
  wire [MASK_W-1:0] push_targets = MASK_W'(push_mask);

  wire snp_tx_valid;
  wire [MASK_W-1:0] snp_tx_mask;
  wire [TAG_W-1:0] snp_tx_tag;
  wire [ADDR_W-1:0] snp_tx_addr;
  wire sn_cnt_valid;
  wire [TT_IDX_W-1:0] sn_cnt_idx;
  wire [ACK_W-1:0] sn_cnt_acks;
  wire sn_sent;
  wire [ACK_W-1:0] sn_targets;

  bn_home_snoop #(
      .TT_ENTRIES(TT_ENTRIES)
  ) u_snoop (
      .clk         (clk),
      .rst_n       (rst_n),
      .dr_snp_valid(push_valid),
      .dr_snp_idx  (push_idx),
      .dr_snp_op   (push_opcode),
      .dr_snp_mask (push_targets),
      .dr_snp_addr (push_addr),
      .snp_tx_valid(snp_tx_valid),
      .snp_tx_ready(tx_ready),
      .snp_tx_mask (snp_tx_mask),
      .snp_tx_tag  (snp_tx_tag),
      .snp_tx_addr (snp_tx_addr),
      .sn_cnt_valid(sn_cnt_valid),
      .sn_cnt_idx  (sn_cnt_idx),
      .sn_cnt_acks (sn_cnt_acks),
      .sn_sent     (sn_sent),
      .sn_targets  (sn_targets)
  );

  // D4 pushes one snoop per entry with a non-empty mask, and the next only after its count
  reg [TT_ENTRIES-1:0] queued;
  reg [TT_ENTRIES-1:0] sent;
  reg [TT_ENTRIES-1:0][MASK_W-1:0] mask_of;
  reg [TT_ENTRIES-1:0][OP_W-1:0] op_of;
  reg [TT_ENTRIES-1:0][ADDR_W-1:0] addr_of;
  reg [TT_ENTRIES-1:0][ACK_W-1:0] acks_of;

  always_comb begin
    if (push_valid) assume (rst_n && !queued[push_entry] && push_mask != '0);
  end

  wire handshake = snp_tx_valid && tx_ready;

  // The popcount stage is checked on its own, so the flow takes its sum as loaded and follows it.
  wire pc_load = u_snoop.sn_bypass || u_snoop.sn_queue_pop;
  wire [ENTRY_W-1:0] pc_entry = u_snoop.sn_pc_in[MASK_W+ADDR_W+:ENTRY_W];
  wire [ENTRY_W-1:0] tx_entry = snp_tx_tag[ENTRY_W-1:0];
  wire [ENTRY_W-1:0] cnt_entry = sn_cnt_idx[ENTRY_W-1:0];

  always @(posedge clk) begin
    if (!rst_n) begin
      queued <= '0;
      sent   <= '0;
    end else begin
      if (push_valid) begin
        queued[push_entry]  <= 1'b1;
        mask_of[push_entry] <= push_targets;
        op_of[push_entry]   <= push_opcode;
        addr_of[push_entry] <= push_addr;
      end
      if (pc_load) acks_of[pc_entry] <= u_snoop.sn_pc_acks;
      if (handshake) sent[tx_entry] <= 1'b1;
      if (sn_cnt_valid) begin
        queued[cnt_entry] <= 1'b0;
        sent[cnt_entry]   <= 1'b0;
      end
    end
  end

  wire tx_known = snp_tx_tag[TAG_IDX_HI:ENTRY_W] == '0 && queued[tx_entry] && !sent[tx_entry];

  // ack count, once per send, in the cycle after it
  reg handshake_q;
  reg [ENTRY_W-1:0] handshake_entry_q;

  always @(posedge clk) begin
    handshake_q <= rst_n && handshake;
    handshake_entry_q <= tx_entry;
  end

  // every entry's snoop held by the sender at once, the last one pushed followed
  wire [QUEUE_CNT_W:0] in_sender = u_snoop.sn_queue_count + u_snoop.sn_pc_valid_q +
      u_snoop.sn_tx_valid_q;
  reg [ENTRY_W-1:0] last_pushed;
  reg filled;
  reg [ENTRY_W-1:0] filled_entry;

  always @(posedge clk) begin
    if (push_valid) last_pushed <= push_entry;
    if (!rst_n) begin
      filled <= 1'b0;
    end else if (!filled && in_sender == TT_ENTRIES) begin
      filled <= 1'b1;
      filled_entry <= last_pushed;
    end
  end

  generate
    if (CHECK_FLOW && !REACH) begin : g_flow
      // send port
      fv_send_queued :
      assert property (@(posedge clk) !rst_n || !snp_tx_valid || tx_known);

      fv_send_fields :
      assert property (@(posedge clk) !rst_n || !snp_tx_valid ||
        (snp_tx_mask == mask_of[tx_entry] && snp_tx_addr == addr_of[tx_entry] &&
         snp_tx_tag[TAG_OP_HI:TAG_OP_LO] == op_of[tx_entry]));

      // ack count
      fv_count_after_send :
      assert property (@(posedge clk) !rst_n || sn_cnt_valid == handshake_q);

      fv_count_value :
      assert property (@(posedge clk) !rst_n || !sn_cnt_valid ||
        (cnt_entry == handshake_entry_q && sn_cnt_idx[TAG_IDX_HI:ENTRY_W] == '0 &&
         sent[cnt_entry] && sn_cnt_acks == acks_of[cnt_entry]));

      fv_popcount_input :
      assert property (@(posedge clk) !rst_n || !pc_load ||
        (u_snoop.sn_pc_in[MASK_W+ADDR_W+ENTRY_W+:TT_IDX_W-ENTRY_W] == '0 &&
         (u_snoop.sn_bypass ? pc_entry == push_entry && u_snoop.sn_pc_mask == push_targets :
          queued[pc_entry] && u_snoop.sn_pc_mask == mask_of[pc_entry])));

      // the queue never overflows
      fv_queue_room :
      assert property (@(posedge clk) !rst_n || !u_snoop.sn_queue_push || !u_snoop.sn_queue_full);
    end

    // must fail: the last snoop of a full sender reaches its count
    if (REACH) begin : g_reach
      fv_reach_filled :
      assert property (@(posedge clk) !rst_n ||
        !(filled && sn_cnt_valid && cnt_entry == filled_entry));
    end

    // the tree sum against a plain count, for any mask entering the stage
    if (CHECK_POPCOUNT) begin : g_popcount
      fv_popcount :
      assert property (@(posedge clk) u_snoop.sn_pc_acks == ACK_W'($countones(u_snoop.sn_pc_mask)));
    end
  endgenerate

endmodule
