module bn_home_rsp_out (
    clk,
    rst_n,
    tt_rsp_valid,
    tt_rsp_idx,
    tt_rsp_op,
    tt_rsp_dst,
    tt_rsp_addr,
    ro_take,
    ro_sent_valid,
    ro_sent_idx,
    ro_lb_re,
    ro_lb_idx,
    lb_ro_gnt,
    lb_rdata,
    rsp_tx_valid,
    rsp_tx_ready,
    rsp_tx_dst,
    rsp_tx_tag,
    rsp_tx_addr,
    rsp_tx_line,
    rsp_tx_data
);

  `include "bn_defs.vh"
  `include "bn_home_defs.vh"

  // held message {line, opcode, index, destination, address, data}
  localparam HDR_W = 1 + OP_W + TT_IDX_W + NODE_W + ADDR_W;
  localparam WORD_W = HDR_W + LINE_W;
  localparam HELD_W = 2;
  localparam [HELD_W-1:0] HELD_ZERO = 2'd0;
  localparam [HELD_W-1:0] HELD_ONE = 2'd1;
  localparam [HELD_W-1:0] HELD_TWO = 2'd2;

  input clk;
  input rst_n;

  // offer from the transaction table
  input tt_rsp_valid;
  input [TT_IDX_W-1:0] tt_rsp_idx;
  input [OP_W-1:0] tt_rsp_op;
  input [NODE_W-1:0] tt_rsp_dst;
  input [ADDR_W-1:0] tt_rsp_addr;
  output ro_take;
  output ro_sent_valid;
  output [TT_IDX_W-1:0] ro_sent_idx;

  // line buffer read port
  output ro_lb_re;
  output [TT_IDX_W-1:0] ro_lb_idx;
  /* verilator lint_off UNUSEDSIGNAL */
  // the sender reads first, so the grant always follows the enable and only the checker reads it
  input lb_ro_gnt;
  /* verilator lint_on UNUSEDSIGNAL */
  input [LINE_W-1:0] lb_rdata;

  // RSP send
  output rsp_tx_valid;
  input rsp_tx_ready;
  output [NODE_W-1:0] rsp_tx_dst;
  output [TAG_W-1:0] rsp_tx_tag;
  output [ADDR_W-1:0] rsp_tx_addr;
  output rsp_tx_line;
  output [LINE_W-1:0] rsp_tx_data;

  reg ro_room_q;

  reg ro_rd_valid_q;
  reg ro_rd_line_q;
  reg [OP_W-1:0] ro_rd_op_q;
  reg [TT_IDX_W-1:0] ro_rd_idx_q;
  reg [NODE_W-1:0] ro_rd_dst_q;
  reg [ADDR_W-1:0] ro_rd_addr_q;

  reg [WORD_W-1:0] ro_skid_q[0:1];
  reg ro_skid_wr_q;
  reg ro_skid_rd_q;
  reg [HELD_W-1:0] ro_skid_count_q;

  reg ro_out_valid_q;
  reg [WORD_W-1:0] ro_out_q;

  // take
  wire ro_data_op = (tt_rsp_op == RSP_DATA_S) | (tt_rsp_op == RSP_DATA_E);

  assign ro_take   = tt_rsp_valid & ro_room_q;
  assign ro_lb_re  = ro_take & ro_data_op;
  assign ro_lb_idx = tt_rsp_idx;

  // read stage
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ro_rd_valid_q <= 1'b0;
    end else begin
      ro_rd_valid_q <= ro_take;
    end
  end

  always @(posedge clk) begin
    if (ro_take) begin
      ro_rd_line_q <= ro_data_op;
      ro_rd_op_q   <= tt_rsp_op;
      ro_rd_idx_q  <= tt_rsp_idx;
      ro_rd_dst_q  <= tt_rsp_dst;
      ro_rd_addr_q <= tt_rsp_addr;
    end
  end

  // line buffer data joins the header one cycle after the read
  wire [LINE_W-1:0] ro_rd_data = lb_rdata & {LINE_W{ro_rd_line_q}};
  wire [WORD_W-1:0] ro_rd_word = {
    ro_rd_line_q, ro_rd_op_q, ro_rd_idx_q, ro_rd_dst_q, ro_rd_addr_q, ro_rd_data
  };

  // output register and skid
  wire ro_skid_any = ro_skid_count_q != HELD_ZERO;
  wire [WORD_W-1:0] ro_skid_head = ro_skid_rd_q ? ro_skid_q[1] : ro_skid_q[0];

  // A take is decided from flops and may land while the output register and the read stage are
  // both full, so the skid holds two words.
  wire ro_out_load = ~ro_out_valid_q | rsp_tx_ready;
  wire ro_skid_pop = ro_out_load & ro_skid_any;
  wire ro_skid_push = ro_rd_valid_q & (ro_skid_any | ~ro_out_load);
  wire ro_out_next = ro_out_load ? (ro_skid_any | ro_rd_valid_q) : 1'b1;

  reg [HELD_W-1:0] ro_skid_count_next;

  always @(*) begin
    ro_skid_count_next = ro_skid_count_q;
    if (ro_skid_push & ~ro_skid_pop) begin
      ro_skid_count_next = ro_skid_count_q + HELD_ONE;
    end else if (ro_skid_pop & ~ro_skid_push) begin
      ro_skid_count_next = ro_skid_count_q - HELD_ONE;
    end
  end

  // Room for a take counts the word in the read stage, the output register and the skid after
  // this edge, and leaves one place for the take itself.
  wire ro_room_next = ~ro_out_next | (~ro_take & (ro_skid_count_next != HELD_TWO)) |
      (ro_skid_count_next == HELD_ZERO);

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ro_room_q <= 1'b1;
      ro_out_valid_q <= 1'b0;
      ro_skid_wr_q <= 1'b0;
      ro_skid_rd_q <= 1'b0;
      ro_skid_count_q <= HELD_ZERO;
    end else begin
      ro_room_q <= ro_room_next;
      ro_out_valid_q <= ro_out_next;
      ro_skid_count_q <= ro_skid_count_next;
      if (ro_skid_push) begin
        ro_skid_wr_q <= ~ro_skid_wr_q;
      end
      if (ro_skid_pop) begin
        ro_skid_rd_q <= ~ro_skid_rd_q;
      end
    end
  end

  // The read stage holds a word only while at least one skid slot is free, so the slot under the
  // write pointer is written on every arrival and rsp_tx_ready steers only the pointer.
  always @(posedge clk) begin
    if (ro_rd_valid_q) begin
      ro_skid_q[ro_skid_wr_q] <= ro_rd_word;
    end
    if (ro_out_load) begin
      ro_out_q <= ro_skid_any ? ro_skid_head : ro_rd_word;
    end
  end

  // send port
  assign rsp_tx_valid = ro_out_valid_q;
  assign rsp_tx_data = ro_out_q[LINE_W-1:0];
  assign rsp_tx_addr = ro_out_q[LINE_W+:ADDR_W];
  assign rsp_tx_dst = ro_out_q[LINE_W+ADDR_W+:NODE_W];
  assign rsp_tx_tag = ro_out_q[LINE_W+ADDR_W+NODE_W+:TAG_W];
  assign rsp_tx_line = ro_out_q[WORD_W-1];

  assign ro_sent_valid = ro_out_valid_q & rsp_tx_ready;
  assign ro_sent_idx = ro_out_q[LINE_W+ADDR_W+NODE_W+:TT_IDX_W];

endmodule
