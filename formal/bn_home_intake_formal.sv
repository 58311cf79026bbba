module bn_home_intake_formal (
    clk,
    req_valid,
    req_src,
    req_op,
    req_line,
    slice_mask,
    slice_id,
    alloc_ready
);

  parameter MAX_OUT = 1;
  parameter SET_W = 1;
  parameter FREE_W = 4;

  `include "bn_defs.vh"
  `include "bn_home_defs.vh"

  localparam DEPTH = MASK_W * MAX_OUT;
  localparam CNT_W = $clog2(DEPTH) + 1;
  localparam PTR_W = $clog2(DEPTH);

  input clk;
  input req_valid;
  input [NODE_W-1:0] req_src;
  input [OP_W-1:0] req_op;
  input [FREE_W-1:0] req_line;
  input [SLICE_W-1:0] slice_mask;
  input [SLICE_W-1:0] slice_id;
  input alloc_ready;

  // reset in the first cycle, run from the second edge
  reg first_cycle = 1'b1;
  reg run_q = 1'b0;

  always @(posedge clk) begin
    first_cycle <= 1'b0;
    run_q <= !first_cycle;
  end

  wire rst_n = !first_cycle;
  wire run = run_q;

  wire [ADDR_W-1:0] req_addr = {{(ADDR_W - FREE_W) {1'b0}}, req_line};
  wire [TAG_W-1:0] req_tag = {req_op, {TT_IDX_W{1'b0}}};

  wire req_ready;
  wire iq_valid;
  wire [NODE_W-1:0] iq_src;
  wire [OP_W-1:0] iq_op;
  wire [ADDR_W-1:0] iq_addr;
  wire iq_bad;
  wire [CNT_W-1:0] iq_count;
  wire iq_acc_valid;
  wire [OP_W-1:0] iq_acc_op;
  wire iq_err_valid;
  wire [HERR_W-1:0] iq_err_kind;
  wire [NODE_W-1:0] iq_err_src;
  wire [OP_W-1:0] iq_err_op;
  wire [ADDR_W-1:0] iq_err_addr;

  bn_home_intake #(
      .MAX_OUT(MAX_OUT),
      .SET_W  (SET_W)
  ) u_intake (
      .clk           (clk),
      .rst_n         (rst_n),
      .run           (run),
      .req_rx_valid  (req_valid),
      .req_rx_ready  (req_ready),
      .req_rx_src    (req_src),
      .req_rx_tag    (req_tag),
      .req_rx_addr   (req_addr),
      .rg_slice_mask (slice_mask),
      .rg_slice_id   (slice_id),
      .tt_alloc_ready(alloc_ready),
      .iq_valid      (iq_valid),
      .iq_src        (iq_src),
      .iq_op         (iq_op),
      .iq_addr       (iq_addr),
      .iq_bad        (iq_bad),
      .iq_count      (iq_count),
      .iq_acc_valid  (iq_acc_valid),
      .iq_acc_op     (iq_acc_op),
      .iq_err_valid  (iq_err_valid),
      .iq_err_kind   (iq_err_kind),
      .iq_err_src    (iq_err_src),
      .iq_err_op     (iq_err_op),
      .iq_err_addr   (iq_err_addr)
  );

  // REQ receive holds valid and fields until the transfer
  reg req_wait_q;
  reg [NODE_W-1:0] req_src_q;
  reg [OP_W-1:0] req_op_q;
  reg [FREE_W-1:0] req_line_q;

  always @(posedge clk) begin
    req_wait_q <= rst_n && req_valid && !req_ready;
    req_src_q  <= req_src;
    req_op_q   <= req_op;
    req_line_q <= req_line;
  end

  always_comb begin
    if (req_wait_q)
      assume (req_valid && req_src == req_src_q && req_op == req_op_q && req_line == req_line_q);
  end

  // reference occupancy
  wire push = req_valid && req_ready;
  wire take = iq_valid && alloc_ready;

  reg [CNT_W-1:0] held;

  always @(posedge clk) begin
    if (!rst_n) held <= '0;
    else held <= held + CNT_W'(push) - CNT_W'(take && held != '0);
  end

  // where the held requests sit: head, the place behind it, and the RAM
  wire [CNT_W-1:0] ram_count = u_intake.iq_ram_count_q;
  wire [PTR_W-1:0] ram_span = u_intake.iq_wr_ptr_q - u_intake.iq_rd_ptr_q;

  // occupancy and RAM use
  fv_count :
  assert property (@(posedge clk) !rst_n || iq_count == held);

  fv_ready :
  assert property (@(posedge clk) !rst_n || req_ready == (run && held < DEPTH[CNT_W-1:0]));

  fv_head_shown :
  assert property (@(posedge clk) !rst_n || iq_valid == (held != '0));

  // induction helpers
  fv_split :
  assert property (@(posedge clk) !rst_n || iq_count ==
    CNT_W'(u_intake.iq_head_valid_q) + CNT_W'(u_intake.iq_next_valid_q) + ram_count);

  fv_span :
  assert property (@(posedge clk) !rst_n || ram_count <= DEPTH[CNT_W-1:0] &&
    ram_span == ram_count[PTR_W-1:0]);

  fv_next_behind :
  assert property (@(posedge clk) !rst_n ||
    (!u_intake.iq_next_valid_q || u_intake.iq_head_valid_q) &&
    (ram_count == '0 || u_intake.iq_next_valid_q));

  fv_full_flag :
  assert property (@(posedge clk) !rst_n || u_intake.iq_full_q == (iq_count == DEPTH[CNT_W-1:0]));

  fv_ram_room :
  assert property (@(posedge clk) !rst_n || !u_intake.iq_ram_we ||
    u_intake.iq_ram_count_q < DEPTH[CNT_W-1:0]);

  fv_ram_held :
  assert property (@(posedge clk) !rst_n || !u_intake.iq_ram_re || u_intake.iq_ram_count_q != '0);

  fv_ram_apart :
  assert property (@(posedge clk) !rst_n || !(u_intake.iq_ram_re && u_intake.iq_ram_we) ||
    u_intake.iq_rd_ptr_q != u_intake.iq_wr_ptr_q);

endmodule
