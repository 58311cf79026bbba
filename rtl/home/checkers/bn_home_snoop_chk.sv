module bn_home_snoop_chk #(
    parameter int IDX_W = 5,
    parameter int OP_W = 3,
    parameter int MASK_W = 64,
    parameter int TAG_W = 8,
    parameter int ADDR_W = 40,
    parameter int ACK_W = 7,
    parameter int ENTRIES = 32,
    parameter int CNT_W = 6
) (
    input logic clk,
    input logic rst_n,
    input logic dr_snp_valid,
    input logic [IDX_W-1:0] dr_snp_idx,
    input logic [OP_W-1:0] dr_snp_op,
    input logic [MASK_W-1:0] dr_snp_mask,
    input logic [ADDR_W-1:0] dr_snp_addr,
    input logic snp_tx_valid,
    input logic snp_tx_ready,
    input logic [MASK_W-1:0] snp_tx_mask,
    input logic [TAG_W-1:0] snp_tx_tag,
    input logic [ADDR_W-1:0] snp_tx_addr,
    input logic sn_cnt_valid,
    input logic [IDX_W-1:0] sn_cnt_idx,
    input logic [ACK_W-1:0] sn_cnt_acks,
    input logic sn_sent,
    input logic [ACK_W-1:0] sn_targets,
    input logic queue_push,
    input logic queue_pop,
    input logic [CNT_W-1:0] queue_count
);

  initial begin
    if (TAG_W != OP_W + IDX_W || ENTRIES > (1 << IDX_W) || (1 << (ACK_W - 1)) < MASK_W) begin
      $error("bn_home_snoop_chk: bad parameters TAG_W %0d ENTRIES %0d ACK_W %0d", TAG_W, ENTRIES,
             ACK_W);
    end
  end

  logic handshake;
  logic [OP_W-1:0] tx_op;
  logic [IDX_W-1:0] tx_idx;

  assign handshake = snp_tx_valid && snp_tx_ready;
  assign tx_op = snp_tx_tag[TAG_W-1:IDX_W];
  assign tx_idx = snp_tx_tag[IDX_W-1:0];

  // known control
  a_known :
  assert property (@(posedge clk) disable iff (!rst_n) !$isunknown(
      {dr_snp_valid, snp_tx_valid, sn_cnt_valid, sn_sent}
  ))
  else $error("bn_home_snoop_chk: unknown push, valid, count or sent");

  a_known_fields :
  assert property (@(posedge clk) disable iff (!rst_n) snp_tx_valid |-> !$isunknown(
      {snp_tx_mask, snp_tx_tag, snp_tx_addr}
  ))
  else $error("bn_home_snoop_chk: unknown field with snp_tx_valid");

  // pushes
  a_push_index :
  assert property (@(posedge clk) disable iff (!rst_n) dr_snp_valid |-> int'(dr_snp_idx) < ENTRIES)
  else
    $error("bn_home_snoop_chk: snoop pushed for entry %0d of %0d", $sampled(dr_snp_idx), ENTRIES);

  a_push_mask :
  assert property (@(posedge clk) disable iff (!rst_n) dr_snp_valid |-> dr_snp_mask != '0)
  else
    $error("bn_home_snoop_chk: snoop of entry %0d pushed with an empty mask", $sampled(dr_snp_idx));

  a_no_overflow :
  assert property (@(posedge clk) disable iff (!rst_n)
      queue_push |-> int'(queue_count) < ENTRIES || queue_pop)
  else $error("bn_home_snoop_chk: push into a full snoop queue");

  // send port holds until the handshake
  a_valid_hold :
  assert property (@(posedge clk) disable iff (!rst_n)
      snp_tx_valid && !snp_tx_ready |=> snp_tx_valid)
  else $error("bn_home_snoop_chk: snp_tx_valid dropped before the handshake");

  a_fields_hold :
  assert property (@(posedge clk) disable iff (!rst_n) snp_tx_valid && !snp_tx_ready |=> $stable(
      {snp_tx_mask, snp_tx_tag, snp_tx_addr}
  ))
  else $error("bn_home_snoop_chk: snp_tx field changed before the handshake");

  // ack count and counter events, one cycle after each send
  a_count_after_send :
  assert property (@(posedge clk) disable iff (!rst_n) 1'b1 |=> sn_cnt_valid == $past(handshake))
  else $error("bn_home_snoop_chk: sn_cnt_valid is not the cycle after the send");

  a_count_index :
  assert property (@(posedge clk) disable iff (!rst_n) handshake |=> sn_cnt_idx == $past(tx_idx))
  else
    $error(
        "bn_home_snoop_chk: count for entry %0d after the send of entry %0d",
        $sampled(
            sn_cnt_idx
        ),
        $past(
            tx_idx
        )
    );

  a_count_value :
  assert property (@(posedge clk) disable iff (!rst_n)
      handshake |=> int'(sn_cnt_acks) == $countones(
      $past(snp_tx_mask)
  ))
  else
    $error(
        "bn_home_snoop_chk: count %0d for a mask of %0d targets",
        $sampled(
            sn_cnt_acks
        ),
        $countones(
            $past(snp_tx_mask)
        )
    );

  a_sent :
  assert property (@(posedge clk) disable iff (!rst_n)
      sn_sent == sn_cnt_valid && (!sn_sent || sn_targets == sn_cnt_acks))
  else $error("bn_home_snoop_chk: counter event differs from the ack count");

  // reference of pushed snoops, oldest at ref_rd
  localparam int DEPTH = 2 * ENTRIES;

  logic [OP_W-1:0] ref_op[DEPTH];
  logic [IDX_W-1:0] ref_idx[DEPTH];
  logic [MASK_W-1:0] ref_mask[DEPTH];
  logic [ADDR_W-1:0] ref_addr[DEPTH];
  logic [ENTRIES-1:0] ref_pending;
  int ref_wr;
  int ref_rd;
  int ref_count;
  logic sent_known;

  assign sent_known = handshake && ref_count != 0;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ref_wr <= 0;
      ref_rd <= 0;
      ref_count <= 0;
      ref_pending <= '0;
    end else begin
      if (dr_snp_valid) begin
        ref_op[ref_wr] <= dr_snp_op;
        ref_idx[ref_wr] <= dr_snp_idx;
        ref_mask[ref_wr] <= dr_snp_mask;
        ref_addr[ref_wr] <= dr_snp_addr;
        ref_wr <= (ref_wr + 1) % DEPTH;
      end
      if (sent_known) ref_rd <= (ref_rd + 1) % DEPTH;
      ref_count <= ref_count + int'(dr_snp_valid) - int'(sent_known);
      for (int entry = 0; entry < ENTRIES; entry++) begin
        if (dr_snp_valid && int'(dr_snp_idx) == entry) ref_pending[entry] <= 1'b1;
        else if (sent_known && int'(ref_idx[ref_rd]) == entry) ref_pending[entry] <= 1'b0;
      end
    end
  end

  a_one_per_entry :
  assert property (@(posedge clk) disable iff (!rst_n) dr_snp_valid |-> !ref_pending[dr_snp_idx])
  else
    $error(
        "bn_home_snoop_chk: second snoop of entry %0d before the first was sent",
        $sampled(
            dr_snp_idx
        )
    );

  a_sent_was_pushed :
  assert property (@(posedge clk) disable iff (!rst_n) handshake |-> ref_count != 0)
  else $error("bn_home_snoop_chk: snoop sent that was never pushed");

  // every push is sent once, in push order
  a_order :
  assert property (@(posedge clk) disable iff (!rst_n) sent_known |->
      tx_idx == ref_idx[ref_rd] && tx_op == ref_op[ref_rd] &&
      snp_tx_mask == ref_mask[ref_rd] && snp_tx_addr == ref_addr[ref_rd])
  else
    $error(
        "bn_home_snoop_chk: sent entry %0d opcode %0d, oldest pushed is entry %0d opcode %0d",
        $sampled(
            tx_idx
        ),
        $sampled(
            tx_op
        ),
        $sampled(
            ref_idx[ref_rd]
        ),
        $sampled(
            ref_op[ref_rd]
        )
    );

  // zero load, push to valid in two cycles
  a_zero_load :
  assert property (@(posedge clk) disable iff (!rst_n) dr_snp_valid && ref_count == 0 |-> ##2
      snp_tx_valid)
  else $error("bn_home_snoop_chk: snoop pushed while idle was not offered two cycles later");

endmodule

bind bn_home_snoop bn_home_snoop_chk #(
    .IDX_W  (TT_IDX_W),
    .OP_W   (OP_W),
    .MASK_W (MASK_W),
    .TAG_W  (TAG_W),
    .ADDR_W (ADDR_W),
    .ACK_W  (ACK_W),
    .ENTRIES(TT_ENTRIES),
    .CNT_W  (QUEUE_CNT_W)
) u_bn_home_snoop_chk (
    .clk(clk),
    .rst_n(rst_n),
    .dr_snp_valid(dr_snp_valid),
    .dr_snp_idx(dr_snp_idx),
    .dr_snp_op(dr_snp_op),
    .dr_snp_mask(dr_snp_mask),
    .dr_snp_addr(dr_snp_addr),
    .snp_tx_valid(snp_tx_valid),
    .snp_tx_ready(snp_tx_ready),
    .snp_tx_mask(snp_tx_mask),
    .snp_tx_tag(snp_tx_tag),
    .snp_tx_addr(snp_tx_addr),
    .sn_cnt_valid(sn_cnt_valid),
    .sn_cnt_idx(sn_cnt_idx),
    .sn_cnt_acks(sn_cnt_acks),
    .sn_sent(sn_sent),
    .sn_targets(sn_targets),
    .queue_push(sn_queue_push),
    .queue_pop(sn_queue_pop),
    .queue_count(sn_queue_count)
);
