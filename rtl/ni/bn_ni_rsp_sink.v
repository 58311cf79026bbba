module bn_ni_rsp_sink (
    clk,
    rst_n,
    ni_arrive,
    ni_arrive_tail,
    ni_arrive_flit,
    rsp_rx_valid,
    rsp_rx_ready,
    rsp_rx_src,
    rsp_rx_tag,
    rsp_rx_addr,
    rsp_rx_line,
    rsp_rx_data,
    ni_count,
    ni_credit
);

  `include "bn_defs.vh"

  localparam DEPTH = EJ_DEPTH_RSP;
  localparam PTR_W = 3;
  localparam PACKET = LINE_FLITS + 1;
  localparam [PTR_W-1:0] STEP_ONE = 1;

  input clk;
  input rst_n;

  // RSP flit in the router's Local output register
  input ni_arrive;
  input ni_arrive_tail;
  input [FLIT_W-1:0] ni_arrive_flit;

  output rsp_rx_valid;
  input rsp_rx_ready;
  output [NODE_W-1:0] rsp_rx_src;
  output [TAG_W-1:0] rsp_rx_tag;
  output [ADDR_W-1:0] rsp_rx_addr;
  output rsp_rx_line;
  output [LINE_W-1:0] rsp_rx_data;

  output [PTR_W-1:0] ni_count;
  output ni_credit;

  function automatic [PTR_W-1:0] wrap_add;
    input [PTR_W-1:0] ptr;
    input [PTR_W-1:0] step;
    reg [PTR_W:0] sum;
    begin
      sum = {1'b0, ptr} + {1'b0, step};
      wrap_add = (sum >= DEPTH) ? sum[PTR_W-1:0] - DEPTH[PTR_W-1:0] : sum[PTR_W-1:0];
    end
  endfunction

  reg [FLIT_W-1:0] ni_flit_q[0:DEPTH-1];
  reg [DEPTH-1:0] ni_tail_q;
  reg [PTR_W-1:0] ni_rd_q;
  reg [PTR_W-1:0] ni_wr_q;
  reg [PTR_W-1:0] ni_count_q;
  reg [PTR_W-1:0] ni_pending_q;

  // front entry, selected over the built entries only
  reg [FLIT_W-1:0] ni_front_flit;
  reg ni_front_tail_sel;
  integer entry;

  always @(*) begin
    ni_front_flit = {FLIT_W{1'b0}};
    ni_front_tail_sel = 1'b0;
    for (entry = 0; entry < DEPTH; entry = entry + 1) begin
      if (ni_rd_q == entry[PTR_W-1:0]) begin
        ni_front_flit = ni_flit_q[entry];
        ni_front_tail_sel = ni_tail_q[entry];
      end
    end
  end

  // front message, completed by the arriving tail where it can be
  wire ni_empty = ni_count_q == {PTR_W{1'b0}};
  wire ni_front_tail = ni_front_tail_sel;
  wire ni_line = ~ni_empty & ~ni_front_tail;
  wire ni_tail_waits = ni_count_q == LINE_FLITS[PTR_W-1:0];
  wire ni_line_whole = ni_count_q >= PACKET[PTR_W-1:0];
  wire ni_bypass = ni_empty | (ni_line & ni_tail_waits);
  wire [FLIT_W-1:0] ni_head = ni_empty ? ni_arrive_flit : ni_front_flit;
  wire ni_unused_head = |ni_head[HDR_MASK_HI:HDR_TAG_HI+1];

  assign rsp_rx_valid = ni_empty ? (ni_arrive & ni_arrive_tail) :
      ~ni_line | ni_line_whole | (ni_tail_waits & ni_arrive);
  assign rsp_rx_src = ni_head[HDR_SRC_HI:HDR_SRC_LO];
  assign rsp_rx_tag = ni_head[HDR_TAG_HI:HDR_TAG_LO];
  assign rsp_rx_addr = ni_head[HDR_ADDR_HI:HDR_ADDR_LO];
  assign rsp_rx_line = ni_line;

  genvar k;
  generate
    for (k = 1; k <= LINE_FLITS; k = k + 1) begin : g_body
      localparam [PTR_W-1:0] BACK = DEPTH - k;
      wire [FLIT_W-1:0] body;
      reg [FLIT_W-1:0] stored;
      integer slot;

      // entry k places after the front, over the built entries only
      always @(*) begin
        stored = {FLIT_W{1'b0}};
        for (slot = 0; slot < DEPTH; slot = slot + 1) begin
          if (ni_rd_q == wrap_add(slot[PTR_W-1:0], BACK)) begin
            stored = ni_flit_q[slot];
          end
        end
      end

      if (k == LINE_FLITS) begin : g_tail
        assign body = ni_line_whole ? stored : ni_arrive_flit;
      end else begin : g_inner
        assign body = stored;
      end
      assign rsp_rx_data[(k-1)*FLIT_W+:FLIT_W] = ni_line ? body : {FLIT_W{1'b0}};
    end
  endgenerate

  // buffer update
  wire ni_take = rsp_rx_valid & rsp_rx_ready;
  wire ni_used_arrival = ni_take & ni_bypass;
  wire ni_push = ni_arrive & ~ni_used_arrival;
  reg [PTR_W-1:0] ni_pop_count;
  reg [PTR_W-1:0] ni_freed;

  always @* begin
    ni_pop_count = {PTR_W{1'b0}};
    ni_freed = {PTR_W{1'b0}};
    if (ni_take) begin
      ni_freed = ni_line ? PACKET[PTR_W-1:0] : {{(PTR_W - 1) {1'b0}}, 1'b1};
      ni_pop_count = ni_freed - {{(PTR_W - 1) {1'b0}}, ni_bypass};
    end
  end

  always @(posedge clk) begin
    if (ni_push) ni_flit_q[ni_wr_q] <= ni_arrive_flit;
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ni_tail_q <= {DEPTH{1'b0}};
      ni_rd_q <= {PTR_W{1'b0}};
      ni_wr_q <= {PTR_W{1'b0}};
      ni_count_q <= {PTR_W{1'b0}};
    end else begin
      if (ni_push) begin
        ni_tail_q[ni_wr_q] <= ni_arrive_tail;
        ni_wr_q <= wrap_add(ni_wr_q, STEP_ONE);
      end
      ni_rd_q <= wrap_add(ni_rd_q, ni_pop_count);
      ni_count_q <= ni_count_q + {{(PTR_W - 1) {1'b0}}, ni_push} - ni_pop_count;
    end
  end

  // a line frees five slots at once, and they go back one credit per cycle
  assign ni_credit = ni_pending_q != {PTR_W{1'b0}};

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) ni_pending_q <= {PTR_W{1'b0}};
    else ni_pending_q <= ni_pending_q - {{(PTR_W - 1) {1'b0}}, ni_credit} + ni_freed;
  end

  assign ni_count = ni_count_q;

endmodule
