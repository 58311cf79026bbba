module bn_home_intake (
    clk,
    rst_n,
    run,
    req_rx_valid,
    req_rx_ready,
    req_rx_src,
    req_rx_tag,
    req_rx_addr,
    rg_slice_mask,
    rg_slice_id,
    tt_alloc_ready,
    iq_valid,
    iq_src,
    iq_op,
    iq_addr,
    iq_bad,
    iq_count,
    iq_acc_valid,
    iq_acc_op,
    iq_err_valid,
    iq_err_kind,
    iq_err_src,
    iq_err_op,
    iq_err_addr
);

  parameter MAX_OUT = 2;
  parameter SET_W = 8;

  `include "bn_defs.vh"
  `include "bn_home_defs.vh"

  localparam IQ_DEPTH = MASK_W * MAX_OUT;
  localparam IQ_CNT_W = $clog2(IQ_DEPTH) + 1;
  localparam PTR_W = $clog2(IQ_DEPTH);
  localparam ENTRY_W = NODE_W + OP_W + ADDR_W + 1;

  localparam integer LAST_INDEX = IQ_DEPTH - 1;
  localparam [PTR_W-1:0] PTR_LAST = LAST_INDEX[PTR_W-1:0];
  localparam [PTR_W-1:0] PTR_FIRST = 0;
  localparam [IQ_CNT_W-1:0] CNT_ZERO = 0;
  localparam [IQ_CNT_W-1:0] CNT_ONE = 1;
  localparam [IQ_CNT_W-1:0] CNT_FULL = IQ_DEPTH[IQ_CNT_W-1:0];

  input clk;
  input rst_n;
  input run;

  // REQ receive
  input req_rx_valid;
  output req_rx_ready;
  input [NODE_W-1:0] req_rx_src;
  /* verilator lint_off UNUSEDSIGNAL */
  // the index field of a REQ carries nothing
  input [TAG_W-1:0] req_rx_tag;
  /* verilator lint_on UNUSEDSIGNAL */
  input [ADDR_W-1:0] req_rx_addr;

  // slice configuration
  input [SLICE_W-1:0] rg_slice_mask;
  input [SLICE_W-1:0] rg_slice_id;

  // head of the queue to the transaction table
  input tt_alloc_ready;
  output iq_valid;
  output [NODE_W-1:0] iq_src;
  output [OP_W-1:0] iq_op;
  output [ADDR_W-1:0] iq_addr;
  output iq_bad;
  output [IQ_CNT_W-1:0] iq_count;

  // counter and error events
  output iq_acc_valid;
  output [OP_W-1:0] iq_acc_op;
  output iq_err_valid;
  output [HERR_W-1:0] iq_err_kind;
  output [NODE_W-1:0] iq_err_src;
  output [OP_W-1:0] iq_err_op;
  output [ADDR_W-1:0] iq_err_addr;

  reg [IQ_CNT_W-1:0] iq_count_q;
  reg iq_full_q;
  reg iq_head_valid_q;
  reg [ENTRY_W-1:0] iq_head_q;
  reg iq_next_valid_q;
  reg iq_next_ram_q;
  reg [ENTRY_W-1:0] iq_next_q;
  reg [IQ_CNT_W-1:0] iq_ram_count_q;
  reg [PTR_W-1:0] iq_wr_ptr_q;
  reg [PTR_W-1:0] iq_rd_ptr_q;
  reg iq_acc_valid_q;
  reg [OP_W-1:0] iq_acc_op_q;
  reg iq_err_valid_q;
  reg [HERR_W-1:0] iq_err_kind_q;
  reg [NODE_W-1:0] iq_err_src_q;
  reg [OP_W-1:0] iq_err_op_q;
  reg [ADDR_W-1:0] iq_err_addr_q;

  wire iq_push;
  wire [OP_W-1:0] iq_in_op;
  wire [SLICE_W-1:0] iq_in_slice;
  wire iq_in_op_bad;
  wire iq_in_slice_bad;
  wire iq_in_bad;
  wire [ENTRY_W-1:0] iq_in_entry;
  wire iq_take;
  wire iq_head_free;
  wire iq_head_from_next;
  wire iq_head_from_in;
  wire iq_next_free;
  wire iq_ram_empty;
  wire iq_ram_re;
  wire iq_next_from_in;
  wire iq_ram_we;
  wire [ENTRY_W-1:0] iq_ram_rdata;
  wire [ENTRY_W-1:0] iq_next_entry;
  wire [IQ_CNT_W-1:0] iq_count_next;

  // request checks
  assign iq_push = req_rx_valid & req_rx_ready;
  assign iq_in_op = req_rx_tag[TAG_OP_HI:TAG_OP_LO];
  assign iq_in_slice = req_rx_addr[SET_W+SLICE_W-1:SET_W];
  assign iq_in_op_bad = (iq_in_op >= NUM_REQ_OPS[OP_W-1:0]);
  assign iq_in_slice_bad = |((iq_in_slice ^ rg_slice_id) & rg_slice_mask);
  assign iq_in_bad = iq_in_op_bad | iq_in_slice_bad;
  assign iq_in_entry = {req_rx_src, iq_in_op, req_rx_addr, iq_in_bad};

  // The queue is the head register, one entry behind it and the RAM, in that order. A request
  // goes to the first free place when the places after it are empty, so the RAM is never read
  // at the address being written and a request into an empty queue shows in the next cycle.
  assign iq_take = iq_head_valid_q & tt_alloc_ready;
  assign iq_head_free = ~iq_head_valid_q | tt_alloc_ready;
  assign iq_head_from_next = iq_head_free & iq_next_valid_q;
  assign iq_head_from_in = iq_head_free & ~iq_next_valid_q & iq_push;
  assign iq_next_free = ~iq_next_valid_q | iq_head_from_next;
  assign iq_ram_empty = (iq_ram_count_q == CNT_ZERO);
  assign iq_ram_re = iq_next_free & ~iq_ram_empty;
  assign iq_next_from_in = iq_next_free & iq_ram_empty & iq_push & ~iq_head_from_in;
  assign iq_ram_we = iq_push & ~iq_head_from_in & ~iq_next_from_in;
  assign iq_next_entry = iq_next_ram_q ? iq_ram_rdata : iq_next_q;

  assign iq_count_next = iq_count_q + {{(IQ_CNT_W - 1) {1'b0}}, iq_push} -
      {{(IQ_CNT_W - 1) {1'b0}}, iq_take};

  // occupancy
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      iq_count_q <= CNT_ZERO;
      iq_full_q  <= 1'b0;
    end else begin
      iq_count_q <= iq_count_next;
      iq_full_q  <= (iq_count_next == CNT_FULL);
    end
  end

  // head register
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      iq_head_valid_q <= 1'b0;
      iq_head_q <= {ENTRY_W{1'b0}};
    end else if (iq_head_free) begin
      iq_head_valid_q <= iq_next_valid_q | iq_push;
      if (iq_head_from_next) begin
        iq_head_q <= iq_next_entry;
      end else if (iq_head_from_in) begin
        iq_head_q <= iq_in_entry;
      end
    end
  end

  // entry behind the head, held in the RAM's output or in its own register
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      iq_next_valid_q <= 1'b0;
      iq_next_ram_q   <= 1'b0;
    end else if (iq_next_free) begin
      iq_next_valid_q <= iq_ram_re | iq_next_from_in;
      iq_next_ram_q   <= iq_ram_re;
    end
  end

  always @(posedge clk) begin
    if (iq_next_from_in) begin
      iq_next_q <= iq_in_entry;
    end
  end

  // RAM pointers
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      iq_wr_ptr_q <= PTR_FIRST;
      iq_rd_ptr_q <= PTR_FIRST;
      iq_ram_count_q <= CNT_ZERO;
    end else begin
      if (iq_ram_we) begin
        iq_wr_ptr_q <= (iq_wr_ptr_q == PTR_LAST) ? PTR_FIRST : iq_wr_ptr_q + 1'b1;
      end

      if (iq_ram_re) begin
        iq_rd_ptr_q <= (iq_rd_ptr_q == PTR_LAST) ? PTR_FIRST : iq_rd_ptr_q + 1'b1;
      end

      if (iq_ram_we & ~iq_ram_re) begin
        iq_ram_count_q <= iq_ram_count_q + CNT_ONE;
      end else if (iq_ram_re & ~iq_ram_we) begin
        iq_ram_count_q <= iq_ram_count_q - CNT_ONE;
      end
    end
  end

  bn_ram_1r1w #(
      .DEPTH(IQ_DEPTH),
      .WIDTH(ENTRY_W)
  ) u_ram (
      .clk      (clk),
      .ram_we   (iq_ram_we),
      .ram_waddr(iq_wr_ptr_q),
      .ram_wdata(iq_in_entry),
      .ram_re   (iq_ram_re),
      .ram_raddr(iq_rd_ptr_q),
      .ram_rdata(iq_ram_rdata)
  );

  // counter and error events
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      iq_acc_valid_q <= 1'b0;
      iq_acc_op_q <= {OP_W{1'b0}};
      iq_err_valid_q <= 1'b0;
      iq_err_kind_q <= HERR_REQ_OPCODE;
      iq_err_src_q <= {NODE_W{1'b0}};
      iq_err_op_q <= {OP_W{1'b0}};
      iq_err_addr_q <= {ADDR_W{1'b0}};
    end else begin
      iq_acc_valid_q <= iq_push;
      iq_err_valid_q <= iq_push & iq_in_bad;
      if (iq_push) begin
        iq_acc_op_q <= iq_in_op;
      end
      if (iq_push & iq_in_bad) begin
        iq_err_kind_q <= iq_in_op_bad ? HERR_REQ_OPCODE : HERR_REQ_SLICE;
        iq_err_src_q  <= req_rx_src;
        iq_err_op_q   <= iq_in_op;
        iq_err_addr_q <= req_rx_addr;
      end
    end
  end

  assign req_rx_ready = run & ~iq_full_q;
  assign iq_valid = iq_head_valid_q;
  assign {iq_src, iq_op, iq_addr, iq_bad} = iq_head_q;
  assign iq_count = iq_count_q;
  assign iq_acc_valid = iq_acc_valid_q;
  assign iq_acc_op = iq_acc_op_q;
  assign iq_err_valid = iq_err_valid_q;
  assign iq_err_kind = iq_err_kind_q;
  assign iq_err_src = iq_err_src_q;
  assign iq_err_op = iq_err_op_q;
  assign iq_err_addr = iq_err_addr_q;

endmodule
