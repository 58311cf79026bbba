module bn_home_snoop (
    clk,
    rst_n,
    dr_snp_valid,
    dr_snp_idx,
    dr_snp_op,
    dr_snp_mask,
    dr_snp_addr,
    snp_tx_valid,
    snp_tx_ready,
    snp_tx_mask,
    snp_tx_tag,
    snp_tx_addr,
    sn_cnt_valid,
    sn_cnt_idx,
    sn_cnt_acks,
    sn_sent,
    sn_targets
);

  parameter TT_ENTRIES = 32;

  `include "bn_defs.vh"
  `include "bn_home_defs.vh"

  // queued snoop {opcode, index, address, mask}
  localparam WORD_W = OP_W + TT_IDX_W + ADDR_W + MASK_W;
  localparam QUEUE_CNT_W = $clog2(TT_ENTRIES) + 1;

  input clk;
  input rst_n;

  // push from D4
  input dr_snp_valid;
  input [TT_IDX_W-1:0] dr_snp_idx;
  input [OP_W-1:0] dr_snp_op;
  input [MASK_W-1:0] dr_snp_mask;
  input [ADDR_W-1:0] dr_snp_addr;

  // SNP send
  output snp_tx_valid;
  input snp_tx_ready;
  output [MASK_W-1:0] snp_tx_mask;
  output [TAG_W-1:0] snp_tx_tag;
  output [ADDR_W-1:0] snp_tx_addr;

  // ack count to the transaction table, counter events
  output sn_cnt_valid;
  output [TT_IDX_W-1:0] sn_cnt_idx;
  output [ACK_W-1:0] sn_cnt_acks;
  output sn_sent;
  output [ACK_W-1:0] sn_targets;

  wire sn_queue_valid;
  /* verilator lint_off UNUSEDSIGNAL */
  // the queue holds at most one snoop per entry and never fills, so only the checker reads these
  wire sn_queue_full;
  wire [QUEUE_CNT_W-1:0] sn_queue_count;
  /* verilator lint_on UNUSEDSIGNAL */
  wire [WORD_W-1:0] sn_queue_head;

  reg sn_pc_valid_q;
  reg [WORD_W-1:0] sn_pc_word_q;
  reg [ACK_W-1:0] sn_pc_acks_q;

  reg sn_tx_valid_q;
  reg [WORD_W-1:0] sn_tx_word_q;
  reg [ACK_W-1:0] sn_tx_acks_q;

  reg sn_cnt_valid_q;
  reg [TT_IDX_W-1:0] sn_cnt_idx_q;
  reg [ACK_W-1:0] sn_cnt_acks_q;

  // stage moves
  wire sn_tx_load = ~sn_tx_valid_q | snp_tx_ready;
  wire sn_tx_done = sn_tx_valid_q & snp_tx_ready;
  wire sn_pc_free = ~sn_pc_valid_q | sn_tx_load;
  wire sn_bypass = dr_snp_valid & ~sn_queue_valid & sn_pc_free;
  wire sn_queue_push = dr_snp_valid & ~sn_bypass;
  wire sn_queue_pop = sn_queue_valid & sn_pc_free;

  wire [WORD_W-1:0] sn_push_word = {dr_snp_op, dr_snp_idx, dr_snp_addr, dr_snp_mask};

  bn_fifo #(
      .WIDTH(WORD_W),
      .DEPTH(TT_ENTRIES),
      .CNT_W(QUEUE_CNT_W)
  ) u_queue (
      .clk     (clk),
      .rst_n   (rst_n),
      .ff_push (sn_queue_push),
      .ff_din  (sn_push_word),
      .ff_pop  (sn_queue_pop),
      .ff_dout (sn_queue_head),
      .ff_valid(sn_queue_valid),
      .ff_full (sn_queue_full),
      .ff_count(sn_queue_count)
  );

  // popcount stage input, the push itself while the queue is empty
  wire [WORD_W-1:0] sn_pc_in = sn_queue_valid ? sn_queue_head : sn_push_word;
  wire [MASK_W-1:0] sn_pc_mask = sn_pc_in[MASK_W-1:0];

  // mask popcount as a tree of pair sums
  wire [2*32-1:0] sn_sum2;
  wire [3*16-1:0] sn_sum4;
  wire [4*8-1:0] sn_sum8;
  wire [5*4-1:0] sn_sum16;
  wire [6*2-1:0] sn_sum32;
  wire [ACK_W-1:0] sn_pc_acks;

  genvar k;
  generate
    for (k = 0; k < 32; k = k + 1) begin : g_sum2
      assign sn_sum2[2*k+:2] = {1'b0, sn_pc_mask[2*k]} + {1'b0, sn_pc_mask[2*k+1]};
    end
    for (k = 0; k < 16; k = k + 1) begin : g_sum4
      assign sn_sum4[3*k+:3] = {1'b0, sn_sum2[4*k+:2]} + {1'b0, sn_sum2[4*k+2+:2]};
    end
    for (k = 0; k < 8; k = k + 1) begin : g_sum8
      assign sn_sum8[4*k+:4] = {1'b0, sn_sum4[6*k+:3]} + {1'b0, sn_sum4[6*k+3+:3]};
    end
    for (k = 0; k < 4; k = k + 1) begin : g_sum16
      assign sn_sum16[5*k+:5] = {1'b0, sn_sum8[8*k+:4]} + {1'b0, sn_sum8[8*k+4+:4]};
    end
    for (k = 0; k < 2; k = k + 1) begin : g_sum32
      assign sn_sum32[6*k+:6] = {1'b0, sn_sum16[10*k+:5]} + {1'b0, sn_sum16[10*k+5+:5]};
    end
  endgenerate

  assign sn_pc_acks = {1'b0, sn_sum32[5:0]} + {1'b0, sn_sum32[11:6]};

  // popcount and send registers
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      sn_pc_valid_q <= 1'b0;
      sn_tx_valid_q <= 1'b0;
    end else begin
      if (sn_pc_free) begin
        sn_pc_valid_q <= sn_bypass | sn_queue_pop;
      end
      if (sn_tx_load) begin
        sn_tx_valid_q <= sn_pc_valid_q;
      end
    end
  end

  always @(posedge clk) begin
    if (sn_bypass | sn_queue_pop) begin
      sn_pc_word_q <= sn_pc_in;
      sn_pc_acks_q <= sn_pc_acks;
    end
    if (sn_tx_load & sn_pc_valid_q) begin
      sn_tx_word_q <= sn_pc_word_q;
      sn_tx_acks_q <= sn_pc_acks_q;
    end
  end

  // The count is loaded at the edge after the send, so an SNP_ACK accepted at the edge of its own
  // send still finds no ack expected and is logged as an extra ack.
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      sn_cnt_valid_q <= 1'b0;
    end else begin
      sn_cnt_valid_q <= sn_tx_done;
    end
  end

  always @(posedge clk) begin
    if (sn_tx_done) begin
      sn_cnt_idx_q  <= sn_tx_word_q[MASK_W+ADDR_W+:TT_IDX_W];
      sn_cnt_acks_q <= sn_tx_acks_q;
    end
  end

  // send port
  assign snp_tx_valid = sn_tx_valid_q;
  assign snp_tx_mask = sn_tx_word_q[MASK_W-1:0];
  assign snp_tx_addr = sn_tx_word_q[MASK_W+:ADDR_W];
  assign snp_tx_tag = sn_tx_word_q[MASK_W+ADDR_W+:TAG_W];

  assign sn_cnt_valid = sn_cnt_valid_q;
  assign sn_cnt_idx = sn_cnt_idx_q;
  assign sn_cnt_acks = sn_cnt_acks_q;
  assign sn_sent = sn_cnt_valid_q;
  assign sn_targets = sn_cnt_acks_q;

endmodule
