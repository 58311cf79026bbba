module bn_home_intake_chk #(
    parameter int MAX_OUT = 2,
    parameter int SET_W   = 8
) (
    input logic clk,
    input logic rst_n,
    input logic run,
    input logic req_rx_valid,
    input logic req_rx_ready,
    input logic [5:0] req_rx_src,
    input logic [2:0] req_rx_op,
    input logic [39:0] req_rx_addr,
    input logic [2:0] rg_slice_mask,
    input logic [2:0] rg_slice_id,
    input logic tt_alloc_ready,
    input logic iq_valid,
    input logic [5:0] iq_src,
    input logic [2:0] iq_op,
    input logic [39:0] iq_addr,
    input logic iq_bad,
    input logic [$clog2(64*MAX_OUT):0] iq_count,
    input logic iq_acc_valid,
    input logic [2:0] iq_acc_op,
    input logic iq_err_valid,
    input logic [2:0] iq_err_kind,
    input logic [5:0] iq_err_src,
    input logic [2:0] iq_err_op,
    input logic [39:0] iq_err_addr,
    input logic ram_we,
    input logic [$clog2(64*MAX_OUT)-1:0] ram_waddr,
    input logic ram_re,
    input logic [$clog2(64*MAX_OUT)-1:0] ram_raddr,
    input logic [$clog2(64*MAX_OUT):0] ram_count
);

  // the shared definitions are wider than this checker needs
  /* verilator lint_off UNUSEDPARAM */
  `include "bn_home_defs.vh"
  /* verilator lint_on UNUSEDPARAM */

  localparam int DEPTH = 64 * MAX_OUT;

  typedef struct packed {
    logic [5:0]  src;
    logic [2:0]  op;
    logic [39:0] addr;
    logic        bad;
  } request_t;

  logic push;
  logic take;
  logic [2:0] in_op;
  logic op_bad;
  logic slice_bad;
  request_t in_request;
  request_t expected[$];

  assign push = req_rx_valid && req_rx_ready;
  assign take = iq_valid && tt_alloc_ready;
  assign in_op = req_rx_op;
  assign op_bad = int'(in_op) >= NUM_REQ_OPS;
  assign slice_bad = ((req_rx_addr[SET_W+:3] ^ rg_slice_id) & rg_slice_mask) != 3'd0;
  assign in_request.src = req_rx_src;
  assign in_request.op = in_op;
  assign in_request.addr = req_rx_addr;
  assign in_request.bad = op_bad || slice_bad;

  // reference queue in acceptance order
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      expected.delete();
    end else begin
      if (take && expected.size() > 0) void'(expected.pop_front());
      if (push) expected.push_back(in_request);
    end
  end

  // REQ receive
  a_ready_unless_full :
  assert property (@(posedge clk) disable iff (!rst_n) run && int'(iq_count) < DEPTH |->
      req_rx_ready)
  else $error("bn_home_intake_chk: ready low with %0d of %0d held", $sampled(iq_count), DEPTH);

  a_no_ready_when_full :
  assert property (@(posedge clk) disable iff (!rst_n) int'(iq_count) >= DEPTH |-> !req_rx_ready)
  else $error("bn_home_intake_chk: ready high with the queue full");

  a_no_ready_in_reset :
  assert property (@(posedge clk) disable iff (!rst_n) !run |-> !req_rx_ready)
  else $error("bn_home_intake_chk: ready high before the block runs");

  // head register
  a_head_held :
  assert property (@(posedge clk) disable iff (!rst_n) iq_valid && !tt_alloc_ready |=>
      iq_valid && $stable(
      {iq_src, iq_op, iq_addr, iq_bad}
  ))
  else $error("bn_home_intake_chk: head changed or dropped before it was taken");

  a_head_shown :
  assert property (@(posedge clk) disable iff (!rst_n) expected.size() > 0 |-> iq_valid)
  else $error("bn_home_intake_chk: %0d requests held and no head", expected.size());

  a_take_of_held :
  assert property (@(posedge clk) disable iff (!rst_n) take |-> expected.size() > 0)
  else $error("bn_home_intake_chk: head taken with no request held");

  a_head_order :
  assert property (@(posedge clk) disable iff (!rst_n) iq_valid && expected.size() > 0 |->
      {iq_src, iq_op, iq_addr, iq_bad} === expected[0])
  else
    $error(
        "bn_home_intake_chk: head src %0d op %0d addr %h bad %0d, expected %p",
        $sampled(
            iq_src
        ),
        $sampled(
            iq_op
        ),
        $sampled(
            iq_addr
        ),
        $sampled(
            iq_bad
        ),
        expected[0]
    );

  // occupancy
  a_count_matches :
  assert property (@(posedge clk) disable iff (!rst_n) int'(iq_count) == expected.size())
  else
    $error("bn_home_intake_chk: count %0d, %0d requests held", $sampled(iq_count), expected.size());

  a_count_bound :
  assert property (@(posedge clk) disable iff (!rst_n) int'(iq_count) <= DEPTH)
  else $error("bn_home_intake_chk: count %0d above %0d", $sampled(iq_count), DEPTH);

  // RAM use
  a_ram_no_underflow :
  assert property (@(posedge clk) disable iff (!rst_n) ram_re |-> ram_count != 0)
  else $error("bn_home_intake_chk: RAM read with no entry stored");

  a_ram_no_overflow :
  assert property (@(posedge clk) disable iff (!rst_n) ram_we |-> int'(ram_count) < DEPTH)
  else $error("bn_home_intake_chk: RAM write with every entry stored");

  a_ram_no_read_of_write :
  assert property (@(posedge clk) disable iff (!rst_n) ram_re && ram_we |-> ram_raddr != ram_waddr)
  else
    $error("bn_home_intake_chk: RAM read of address %0d while it is written", $sampled(ram_raddr));

  // events
  a_acc_pulse :
  assert property (@(posedge clk) disable iff (!rst_n) 1'b1 |=> iq_acc_valid == $past(
      push
  ) && (!iq_acc_valid || iq_acc_op == $past(
      in_op
  )))
  else $error("bn_home_intake_chk: accept event does not follow the accepted REQ");

  a_err_pulse :
  assert property (@(posedge clk) disable iff (!rst_n) 1'b1 |=> iq_err_valid == $past(
      push && in_request.bad
  ))
  else $error("bn_home_intake_chk: error event does not follow a failed check");

  a_err_fields :
  assert property (@(posedge clk) disable iff (!rst_n) push && in_request.bad |=>
      iq_err_kind == $past(
      op_bad ? HERR_REQ_OPCODE : HERR_REQ_SLICE
  ) && iq_err_src == $past(
      req_rx_src
  ) && iq_err_op == $past(
      in_op
  ) && iq_err_addr == $past(
      req_rx_addr
  ))
  else $error("bn_home_intake_chk: error event fields do not match the failed REQ");

endmodule

bind bn_home_intake bn_home_intake_chk #(
    .MAX_OUT(MAX_OUT),
    .SET_W  (SET_W)
) u_bn_home_intake_chk (
    .clk(clk),
    .rst_n(rst_n),
    .run(run),
    .req_rx_valid(req_rx_valid),
    .req_rx_ready(req_rx_ready),
    .req_rx_src(req_rx_src),
    .req_rx_op(req_rx_tag[TAG_OP_HI:TAG_OP_LO]),
    .req_rx_addr(req_rx_addr),
    .rg_slice_mask(rg_slice_mask),
    .rg_slice_id(rg_slice_id),
    .tt_alloc_ready(tt_alloc_ready),
    .iq_valid(iq_valid),
    .iq_src(iq_src),
    .iq_op(iq_op),
    .iq_addr(iq_addr),
    .iq_bad(iq_bad),
    .iq_count(iq_count),
    .iq_acc_valid(iq_acc_valid),
    .iq_acc_op(iq_acc_op),
    .iq_err_valid(iq_err_valid),
    .iq_err_kind(iq_err_kind),
    .iq_err_src(iq_err_src),
    .iq_err_op(iq_err_op),
    .iq_err_addr(iq_err_addr),
    .ram_we(iq_ram_we),
    .ram_waddr(iq_wr_ptr_q),
    .ram_re(iq_ram_re),
    .ram_raddr(iq_rd_ptr_q),
    .ram_count(iq_ram_count_q)
);
