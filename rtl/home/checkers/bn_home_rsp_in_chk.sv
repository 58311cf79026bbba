module bn_home_rsp_in_chk #(
    parameter int ENTRIES = 32,
    parameter int IDX_W = 5,
    parameter int OP_W = 3,
    parameter int NODE_W = 6,
    parameter int TAG_W = 8,
    parameter int ADDR_W = 40,
    parameter int LINE_W = 512,
    parameter int EV_W = 2,
    parameter int KIND_W = 3,
    parameter logic [OP_W-1:0] SNP_ACK = 3'd0,
    parameter logic [OP_W-1:0] COMP_ACK = 3'd1,
    parameter logic [OP_W-1:0] WB_DATA = 3'd2,
    parameter logic [EV_W-1:0] EV_ACK = 2'd0,
    parameter logic [EV_W-1:0] EV_COMP_ACK = 2'd1,
    parameter logic [EV_W-1:0] EV_WB_DATA = 2'd2,
    parameter logic [KIND_W-1:0] ERR_OPCODE = 3'd3,
    parameter logic [KIND_W-1:0] ERR_IDLE = 3'd4,
    parameter logic [KIND_W-1:0] ERR_MISMATCH = 3'd5,
    parameter logic [KIND_W-1:0] ERR_UNEXPECTED = 3'd6,
    parameter logic [KIND_W-1:0] ERR_EXTRA_ACK = 3'd7
) (
    input logic clk,
    input logic rst_n,
    input logic run,
    input logic rsp_rx_valid,
    input logic rsp_rx_ready,
    input logic [NODE_W-1:0] rsp_rx_src,
    input logic [TAG_W-1:0] rsp_rx_tag,
    input logic [ADDR_W-1:0] rsp_rx_addr,
    input logic rsp_rx_line,
    input logic [LINE_W-1:0] rsp_rx_data,
    input logic [ENTRIES*ADDR_W-1:0] tt_addr_all,
    input logic [ENTRIES*NODE_W-1:0] tt_src_all,
    input logic [ENTRIES-1:0] tt_live,
    input logic [ENTRIES-1:0] tt_exp_ack,
    input logic [ENTRIES-1:0] tt_exp_data,
    input logic [ENTRIES-1:0] tt_exp_cack,
    input logic [ENTRIES-1:0] tt_exp_wbd,
    input logic [ENTRIES-1:0] tt_wbd_keep,
    input logic [ENTRIES-1:0] tt_binv,
    input logic ri_ev_valid,
    input logic [IDX_W-1:0] ri_ev_idx,
    input logic [EV_W-1:0] ri_ev_kind,
    input logic ri_ev_data,
    input logic ri_lb_claim,
    input logic ri_lb_we,
    input logic [IDX_W-1:0] ri_lb_idx,
    input logic [LINE_W-1:0] ri_lb_data,
    input logic ri_err_valid,
    input logic [KIND_W-1:0] ri_err_kind,
    input logic [NODE_W-1:0] ri_err_src,
    input logic [OP_W-1:0] ri_err_op,
    input logic [ADDR_W-1:0] ri_err_addr
);

  initial begin
    if (TAG_W != OP_W + IDX_W || ENTRIES > (1 << IDX_W)) begin
      $error("bn_home_rsp_in_chk: bad parameters TAG_W %0d ENTRIES %0d", TAG_W, ENTRIES);
    end
  end

  // the RSP accepted at the last edge
  logic held;
  logic held_line;
  logic [IDX_W-1:0] held_idx;
  logic [OP_W-1:0] held_op;
  logic [NODE_W-1:0] held_src;
  logic [ADDR_W-1:0] held_addr;
  logic [LINE_W-1:0] held_data;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      held <= 1'b0;
      held_line <= 1'b0;
    end else begin
      held <= rsp_rx_valid && rsp_rx_ready;
      held_line <= rsp_rx_valid && rsp_rx_ready && rsp_rx_line;
    end
  end

  always_ff @(posedge clk) begin
    if (rsp_rx_valid && rsp_rx_ready) begin
      held_idx  <= rsp_rx_tag[IDX_W-1:0];
      held_op   <= rsp_rx_tag[TAG_W-1:IDX_W];
      held_src  <= rsp_rx_src;
      held_addr <= rsp_rx_addr;
      held_data <= rsp_rx_data;
    end
  end

  // expected outcome from the entry state in this cycle
  logic answer;
  logic bad_op;
  logic in_table;
  logic idle;
  logic mismatch;
  logic unexpected;
  logic extra_ack;
  logic dropped;
  logic [KIND_W-1:0] drop_kind;
  logic data_wanted;
  logic [EV_W-1:0] held_kind;

  assign answer = held_op == COMP_ACK || held_op == WB_DATA;
  assign bad_op = !(held_op == SNP_ACK || answer);
  // an index beyond the table names no transaction
  assign in_table = int'(held_idx) < ENTRIES;
  assign idle = !in_table || !tt_live[held_idx];
  assign mismatch = tt_addr_all[held_idx*ADDR_W+:ADDR_W] != held_addr ||
      (answer && (tt_binv[held_idx] || tt_src_all[held_idx*NODE_W+:NODE_W] != held_src));
  assign unexpected = (held_op == COMP_ACK && !tt_exp_cack[held_idx]) ||
      (held_op == WB_DATA && !tt_exp_wbd[held_idx]);
  assign extra_ack = held_op == SNP_ACK && !tt_exp_ack[held_idx];
  assign dropped = bad_op || idle || mismatch || unexpected || extra_ack;
  assign drop_kind = bad_op ? ERR_OPCODE : idle ? ERR_IDLE : mismatch ? ERR_MISMATCH :
      unexpected ? ERR_UNEXPECTED : ERR_EXTRA_ACK;
  assign data_wanted = (held_op == SNP_ACK && tt_exp_data[held_idx]) ||
      (held_op == WB_DATA && tt_wbd_keep[held_idx]);
  assign held_kind = held_op == COMP_ACK ? EV_COMP_ACK : held_op == WB_DATA ? EV_WB_DATA : EV_ACK;

  // receive port
  a_ready_run :
  assert property (@(posedge clk) disable iff (!rst_n) rsp_rx_ready == run)
  else
    $error(
        "bn_home_rsp_in_chk: rsp_rx_ready %0d with run %0d", $sampled(rsp_rx_ready), $sampled(run)
    );

  a_known :
  assert property (@(posedge clk) disable iff (!rst_n) !$isunknown(
      {rsp_rx_ready, ri_ev_valid, ri_err_valid, ri_lb_claim, ri_lb_we}
  ))
  else $error("bn_home_rsp_in_chk: unknown ready, event, error, claim or write");

  // one outcome per accepted RSP, in the cycle after its acceptance
  a_outcome :
  assert property (@(posedge clk) disable iff (!rst_n) (ri_ev_valid || ri_err_valid) == held)
  else
    $error(
        "bn_home_rsp_in_chk: event %0d error %0d with RSP held %0d",
        $sampled(
            ri_ev_valid
        ),
        $sampled(
            ri_err_valid
        ),
        $sampled(
            held
        )
    );

  a_event_or_drop :
  assert property (@(posedge clk) disable iff (!rst_n) held |-> ri_ev_valid == !dropped)
  else
    $error(
        "bn_home_rsp_in_chk: opcode %0d to entry %0d, event %0d, expected drop %0d",
        $sampled(
            held_op
        ),
        $sampled(
            held_idx
        ),
        $sampled(
            ri_ev_valid
        ),
        $sampled(
            dropped
        )
    );

  a_drop_kind :
  assert property (@(posedge clk) disable iff (!rst_n)
      held && dropped |-> ri_err_valid && ri_err_kind == drop_kind)
  else
    $error(
        "bn_home_rsp_in_chk: drop of opcode %0d to entry %0d logged %0d kind %0d, expected %0d",
        $sampled(
            held_op
        ),
        $sampled(
            held_idx
        ),
        $sampled(
            ri_err_valid
        ),
        $sampled(
            ri_err_kind
        ),
        $sampled(
            drop_kind
        )
    );

  a_spare_line :
  assert property (@(posedge clk) disable iff (!rst_n) held && !dropped |->
      ri_err_valid == (held_line && !data_wanted) &&
      (!ri_err_valid || ri_err_kind == ERR_UNEXPECTED))
  else
    $error(
        "bn_home_rsp_in_chk: line flag %0d, data wanted %0d, error %0d kind %0d",
        $sampled(
            held_line
        ),
        $sampled(
            data_wanted
        ),
        $sampled(
            ri_err_valid
        ),
        $sampled(
            ri_err_kind
        )
    );

  // event contents
  a_event_fields :
  assert property (@(posedge clk) disable iff (!rst_n)
      ri_ev_valid |-> ri_ev_idx == held_idx && ri_ev_kind == held_kind)
  else
    $error(
        "bn_home_rsp_in_chk: event entry %0d kind %0d for opcode %0d to entry %0d",
        $sampled(
            ri_ev_idx
        ),
        $sampled(
            ri_ev_kind
        ),
        $sampled(
            held_op
        ),
        $sampled(
            held_idx
        )
    );

  a_event_live :
  assert property (@(posedge clk) disable iff (!rst_n) ri_ev_valid |-> tt_live[ri_ev_idx] &&
      (ri_ev_kind != EV_ACK || tt_exp_ack[ri_ev_idx]) &&
      (ri_ev_kind != EV_COMP_ACK || tt_exp_cack[ri_ev_idx]) &&
      (ri_ev_kind != EV_WB_DATA || tt_exp_wbd[ri_ev_idx]))
  else
    $error(
        "bn_home_rsp_in_chk: event kind %0d for entry %0d that does not expect it",
        $sampled(
            ri_ev_kind
        ),
        $sampled(
            ri_ev_idx
        )
    );

  a_event_data :
  assert property (@(posedge clk) disable iff (!rst_n)
      ri_ev_valid |-> ri_ev_data == (held_line && data_wanted))
  else
    $error(
        "bn_home_rsp_in_chk: event data %0d with line %0d and data wanted %0d",
        $sampled(
            ri_ev_data
        ),
        $sampled(
            held_line
        ),
        $sampled(
            data_wanted
        )
    );

  // line buffer write port
  a_claim :
  assert property (@(posedge clk) disable iff (!rst_n) ri_lb_claim == held_line)
  else
    $error(
        "bn_home_rsp_in_chk: claim %0d for a held line %0d",
        $sampled(
            ri_lb_claim
        ),
        $sampled(
            held_line
        )
    );

  a_write_claimed :
  assert property (@(posedge clk) disable iff (!rst_n)
      ri_lb_we |-> ri_lb_claim && ri_ev_valid && ri_ev_data)
  else $error("bn_home_rsp_in_chk: line write without its claim or an event with data");

  a_write_with_data :
  assert property (@(posedge clk) disable iff (!rst_n) ri_ev_valid && ri_ev_data |-> ri_lb_we)
  else $error("bn_home_rsp_in_chk: event with data but no line write");

  a_write_fields :
  assert property (@(posedge clk) disable iff (!rst_n)
      ri_lb_we |-> ri_lb_idx == held_idx && ri_lb_data == held_data)
  else
    $error(
        "bn_home_rsp_in_chk: line write to entry %0d is not the held RSP of entry %0d",
        $sampled(
            ri_lb_idx
        ),
        $sampled(
            held_idx
        )
    );

  // error fields
  a_error_fields :
  assert property (@(posedge clk) disable iff (!rst_n) ri_err_valid |->
      ri_err_src == held_src && ri_err_op == held_op && ri_err_addr == held_addr)
  else $error("bn_home_rsp_in_chk: error fields are not those of the held RSP");

endmodule

bind bn_home_rsp_in bn_home_rsp_in_chk #(
    .ENTRIES       (TT_ENTRIES),
    .IDX_W         (TT_IDX_W),
    .OP_W          (OP_W),
    .NODE_W        (NODE_W),
    .TAG_W         (TAG_W),
    .ADDR_W        (ADDR_W),
    .LINE_W        (LINE_W),
    .EV_W          (RI_EV_W),
    .KIND_W        (HERR_W),
    .SNP_ACK       (RSP_SNP_ACK),
    .COMP_ACK      (RSP_COMP_ACK),
    .WB_DATA       (RSP_WB_DATA),
    .EV_ACK        (RI_EV_ACK),
    .EV_COMP_ACK   (RI_EV_COMP_ACK),
    .EV_WB_DATA    (RI_EV_WB_DATA),
    .ERR_OPCODE    (HERR_RSP_OPCODE),
    .ERR_IDLE      (HERR_RSP_IDLE),
    .ERR_MISMATCH  (HERR_RSP_MISMATCH),
    .ERR_UNEXPECTED(HERR_RSP_UNEXPECTED),
    .ERR_EXTRA_ACK (HERR_RSP_EXTRA_ACK)
) u_bn_home_rsp_in_chk (
    .clk(clk),
    .rst_n(rst_n),
    .run(run),
    .rsp_rx_valid(rsp_rx_valid),
    .rsp_rx_ready(rsp_rx_ready),
    .rsp_rx_src(rsp_rx_src),
    .rsp_rx_tag(rsp_rx_tag),
    .rsp_rx_addr(rsp_rx_addr),
    .rsp_rx_line(rsp_rx_line),
    .rsp_rx_data(rsp_rx_data),
    .tt_addr_all(tt_addr_all),
    .tt_src_all(tt_src_all),
    .tt_live(tt_live),
    .tt_exp_ack(tt_exp_ack),
    .tt_exp_data(tt_exp_data),
    .tt_exp_cack(tt_exp_cack),
    .tt_exp_wbd(tt_exp_wbd),
    .tt_wbd_keep(tt_wbd_keep),
    .tt_binv(tt_binv),
    .ri_ev_valid(ri_ev_valid),
    .ri_ev_idx(ri_ev_idx),
    .ri_ev_kind(ri_ev_kind),
    .ri_ev_data(ri_ev_data),
    .ri_lb_claim(ri_lb_claim),
    .ri_lb_we(ri_lb_we),
    .ri_lb_idx(ri_lb_idx),
    .ri_lb_data(ri_lb_data),
    .ri_err_valid(ri_err_valid),
    .ri_err_kind(ri_err_kind),
    .ri_err_src(ri_err_src),
    .ri_err_op(ri_err_op),
    .ri_err_addr(ri_err_addr)
);
