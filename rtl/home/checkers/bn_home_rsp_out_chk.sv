module bn_home_rsp_out_chk #(
    parameter int IDX_W = 5,
    parameter int OP_W = 3,
    parameter int NODE_W = 6,
    parameter int TAG_W = 8,
    parameter int ADDR_W = 40,
    parameter int LINE_W = 512,
    parameter logic [OP_W-1:0] DATA_S = 3'd0,
    parameter logic [OP_W-1:0] DATA_E = 3'd1,
    parameter int DEPTH = 8
) (
    input logic clk,
    input logic rst_n,
    input logic tt_rsp_valid,
    input logic [IDX_W-1:0] tt_rsp_idx,
    input logic [OP_W-1:0] tt_rsp_op,
    input logic [NODE_W-1:0] tt_rsp_dst,
    input logic [ADDR_W-1:0] tt_rsp_addr,
    input logic ro_take,
    input logic ro_sent_valid,
    input logic [IDX_W-1:0] ro_sent_idx,
    input logic ro_lb_re,
    input logic [IDX_W-1:0] ro_lb_idx,
    input logic lb_ro_gnt,
    input logic [LINE_W-1:0] lb_rdata,
    input logic rsp_tx_valid,
    input logic rsp_tx_ready,
    input logic [NODE_W-1:0] rsp_tx_dst,
    input logic [TAG_W-1:0] rsp_tx_tag,
    input logic [ADDR_W-1:0] rsp_tx_addr,
    input logic rsp_tx_line,
    input logic [LINE_W-1:0] rsp_tx_data
);

  initial begin
    if (TAG_W != OP_W + IDX_W || DEPTH < 2) begin
      $error("bn_home_rsp_out_chk: bad parameters TAG_W %0d DEPTH %0d", TAG_W, DEPTH);
    end
  end

  logic handshake;
  logic [OP_W-1:0] tx_op;
  logic [IDX_W-1:0] tx_idx;
  logic offer_data;

  assign handshake = rsp_tx_valid && rsp_tx_ready;
  assign tx_op = rsp_tx_tag[TAG_W-1:IDX_W];
  assign tx_idx = rsp_tx_tag[IDX_W-1:0];
  assign offer_data = (tt_rsp_op == DATA_S) || (tt_rsp_op == DATA_E);

  // known control
  a_known :
  assert property (@(posedge clk) disable iff (!rst_n) !$isunknown(
      {ro_take, ro_lb_re, rsp_tx_valid, ro_sent_valid}
  ))
  else $error("bn_home_rsp_out_chk: unknown take, read, valid or sent");

  a_known_fields :
  assert property (@(posedge clk) disable iff (!rst_n) rsp_tx_valid |-> !$isunknown(
      {rsp_tx_dst, rsp_tx_tag, rsp_tx_addr, rsp_tx_line, rsp_tx_data}
  ))
  else $error("bn_home_rsp_out_chk: unknown field with rsp_tx_valid");

  // send port holds until the handshake
  a_valid_hold :
  assert property (@(posedge clk) disable iff (!rst_n)
      rsp_tx_valid && !rsp_tx_ready |=> rsp_tx_valid)
  else $error("bn_home_rsp_out_chk: rsp_tx_valid dropped before the handshake");

  a_fields_hold :
  assert property (@(posedge clk) disable iff (!rst_n) rsp_tx_valid && !rsp_tx_ready |=> $stable(
      {rsp_tx_dst, rsp_tx_tag, rsp_tx_addr, rsp_tx_line, rsp_tx_data}
  ))
  else $error("bn_home_rsp_out_chk: rsp_tx field changed before the handshake");

  // line flag and data
  a_line_flag :
  assert property (@(posedge clk) disable iff (!rst_n)
      rsp_tx_valid |-> rsp_tx_line == (tx_op == DATA_S || tx_op == DATA_E))
  else
    $error(
        "bn_home_rsp_out_chk: line flag %0d with opcode %0d", $sampled(rsp_tx_line), $sampled(tx_op)
    );

  a_data_zero :
  assert property (@(posedge clk) disable iff (!rst_n)
      rsp_tx_valid && !rsp_tx_line |-> rsp_tx_data == '0)
  else $error("bn_home_rsp_out_chk: data not zero without the line flag");

  // take and line buffer read
  a_take_offered :
  assert property (@(posedge clk) disable iff (!rst_n) ro_take |-> tt_rsp_valid)
  else $error("bn_home_rsp_out_chk: take without an offer");

  a_read_data_op :
  assert property (@(posedge clk) disable iff (!rst_n) ro_lb_re == (ro_take && offer_data))
  else
    $error(
        "bn_home_rsp_out_chk: line read %0d with take %0d of opcode %0d",
        $sampled(
            ro_lb_re
        ),
        $sampled(
            ro_take
        ),
        $sampled(
            tt_rsp_op
        )
    );

  a_read_index :
  assert property (@(posedge clk) disable iff (!rst_n) ro_lb_re |-> ro_lb_idx == tt_rsp_idx)
  else
    $error(
        "bn_home_rsp_out_chk: line read of %0d for offer %0d",
        $sampled(
            ro_lb_idx
        ),
        $sampled(
            tt_rsp_idx
        )
    );

  a_read_granted :
  assert property (@(posedge clk) disable iff (!rst_n) ro_lb_re |-> lb_ro_gnt)
  else $error("bn_home_rsp_out_chk: line read not granted");

  // sent report
  a_sent_handshake :
  assert property (@(posedge clk) disable iff (!rst_n) ro_sent_valid == handshake)
  else
    $error(
        "bn_home_rsp_out_chk: ro_sent_valid %0d at handshake %0d",
        $sampled(
            ro_sent_valid
        ),
        $sampled(
            handshake
        )
    );

  a_sent_index :
  assert property (@(posedge clk) disable iff (!rst_n) ro_sent_valid |-> ro_sent_idx == tx_idx)
  else
    $error(
        "bn_home_rsp_out_chk: ro_sent_idx %0d for tag index %0d",
        $sampled(
            ro_sent_idx
        ),
        $sampled(
            tx_idx
        )
    );

  // reference queue of taken responses, oldest at ref_rd
  logic [OP_W-1:0] ref_op[DEPTH];
  logic [IDX_W-1:0] ref_idx[DEPTH];
  logic [NODE_W-1:0] ref_dst[DEPTH];
  logic [ADDR_W-1:0] ref_addr[DEPTH];
  logic [LINE_W-1:0] ref_data[DEPTH];
  logic ref_pending[DEPTH];
  int ref_wr;
  int ref_rd;
  int ref_count;
  logic read_last;
  logic [$clog2(DEPTH)-1:0] read_slot;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ref_wr <= 0;
      ref_rd <= 0;
      ref_count <= 0;
      read_last <= 1'b0;
      read_slot <= '0;
    end else begin
      read_last <= ro_lb_re;
      read_slot <= $bits(read_slot)'(ref_wr);
      if (read_last) begin
        ref_data[read_slot] <= lb_rdata;
        ref_pending[read_slot] <= 1'b0;
      end
      if (ro_take) begin
        ref_op[ref_wr] <= tt_rsp_op;
        ref_idx[ref_wr] <= tt_rsp_idx;
        ref_dst[ref_wr] <= tt_rsp_dst;
        ref_addr[ref_wr] <= tt_rsp_addr;
        ref_data[ref_wr] <= '0;
        ref_pending[ref_wr] <= offer_data;
        ref_wr <= (ref_wr + 1) % DEPTH;
      end
      if (handshake && ref_count != 0) ref_rd <= (ref_rd + 1) % DEPTH;
      ref_count <= ref_count + int'(ro_take) - int'(handshake && ref_count != 0);
    end
  end

  a_ref_room :
  assert property (@(posedge clk) disable iff (!rst_n) ro_take |-> ref_count < DEPTH)
  else $error("bn_home_rsp_out_chk: more than %0d responses taken and not sent", DEPTH);

  a_sent_was_taken :
  assert property (@(posedge clk) disable iff (!rst_n) handshake |-> ref_count != 0)
  else $error("bn_home_rsp_out_chk: response sent that was never taken");

  // every handshake sends the oldest taken response, whole
  a_order :
  assert property (@(posedge clk) disable iff (!rst_n) handshake && ref_count != 0 |->
      tx_idx == ref_idx[ref_rd] && tx_op == ref_op[ref_rd] &&
      rsp_tx_dst == ref_dst[ref_rd] && rsp_tx_addr == ref_addr[ref_rd])
  else
    $error(
        "bn_home_rsp_out_chk: sent index %0d opcode %0d, oldest taken is index %0d opcode %0d",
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

  a_line :
  assert property (@(posedge clk) disable iff (!rst_n) handshake && ref_count != 0 |->
      !ref_pending[ref_rd] && rsp_tx_data == ref_data[ref_rd])
  else
    $error(
        "bn_home_rsp_out_chk: sent data of index %0d is not the line read for it", $sampled(tx_idx)
    );

endmodule

bind bn_home_rsp_out bn_home_rsp_out_chk #(
    .IDX_W (TT_IDX_W),
    .OP_W  (OP_W),
    .NODE_W(NODE_W),
    .TAG_W (TAG_W),
    .ADDR_W(ADDR_W),
    .LINE_W(LINE_W),
    .DATA_S(RSP_DATA_S),
    .DATA_E(RSP_DATA_E)
) u_bn_home_rsp_out_chk (
    .clk(clk),
    .rst_n(rst_n),
    .tt_rsp_valid(tt_rsp_valid),
    .tt_rsp_idx(tt_rsp_idx),
    .tt_rsp_op(tt_rsp_op),
    .tt_rsp_dst(tt_rsp_dst),
    .tt_rsp_addr(tt_rsp_addr),
    .ro_take(ro_take),
    .ro_sent_valid(ro_sent_valid),
    .ro_sent_idx(ro_sent_idx),
    .ro_lb_re(ro_lb_re),
    .ro_lb_idx(ro_lb_idx),
    .lb_ro_gnt(lb_ro_gnt),
    .lb_rdata(lb_rdata),
    .rsp_tx_valid(rsp_tx_valid),
    .rsp_tx_ready(rsp_tx_ready),
    .rsp_tx_dst(rsp_tx_dst),
    .rsp_tx_tag(rsp_tx_tag),
    .rsp_tx_addr(rsp_tx_addr),
    .rsp_tx_line(rsp_tx_line),
    .rsp_tx_data(rsp_tx_data)
);
