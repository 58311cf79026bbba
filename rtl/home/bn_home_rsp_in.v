module bn_home_rsp_in (
    clk,
    rst_n,
    run,
    rsp_rx_valid,
    rsp_rx_ready,
    rsp_rx_src,
    rsp_rx_tag,
    rsp_rx_addr,
    rsp_rx_line,
    rsp_rx_data,
    tt_addr_all,
    tt_src_all,
    tt_live,
    tt_exp_ack,
    tt_exp_data,
    tt_exp_cack,
    tt_exp_wbd,
    tt_wbd_keep,
    tt_binv,
    ri_ev_valid,
    ri_ev_idx,
    ri_ev_kind,
    ri_ev_data,
    ri_lb_claim,
    ri_lb_we,
    ri_lb_idx,
    ri_lb_data,
    ri_err_valid,
    ri_err_kind,
    ri_err_src,
    ri_err_op,
    ri_err_addr
);

  parameter TT_ENTRIES = 32;

  `include "bn_defs.vh"
  `include "bn_home_defs.vh"

  input clk;
  input rst_n;
  input run;

  // RSP receive
  input rsp_rx_valid;
  output rsp_rx_ready;
  input [NODE_W-1:0] rsp_rx_src;
  input [TAG_W-1:0] rsp_rx_tag;
  input [ADDR_W-1:0] rsp_rx_addr;
  input rsp_rx_line;
  input [LINE_W-1:0] rsp_rx_data;

  // entry state from the transaction table
  input [TT_ENTRIES*ADDR_W-1:0] tt_addr_all;
  input [TT_ENTRIES*NODE_W-1:0] tt_src_all;
  input [TT_ENTRIES-1:0] tt_live;
  input [TT_ENTRIES-1:0] tt_exp_ack;
  input [TT_ENTRIES-1:0] tt_exp_data;
  input [TT_ENTRIES-1:0] tt_exp_cack;
  input [TT_ENTRIES-1:0] tt_exp_wbd;
  input [TT_ENTRIES-1:0] tt_wbd_keep;
  input [TT_ENTRIES-1:0] tt_binv;

  // event to the transaction table
  output ri_ev_valid;
  output [TT_IDX_W-1:0] ri_ev_idx;
  output [RI_EV_W-1:0] ri_ev_kind;
  output ri_ev_data;

  // line buffer write port
  output ri_lb_claim;
  output ri_lb_we;
  output [TT_IDX_W-1:0] ri_lb_idx;
  output [LINE_W-1:0] ri_lb_data;

  // error log
  output ri_err_valid;
  output [HERR_W-1:0] ri_err_kind;
  output [NODE_W-1:0] ri_err_src;
  output [OP_W-1:0] ri_err_op;
  output [ADDR_W-1:0] ri_err_addr;

  reg ri_r1_valid_q;
  reg ri_r1_line_q;
  reg [TT_ENTRIES-1:0] ri_r1_sel_q;
  reg [TT_IDX_W-1:0] ri_r1_idx_q;
  reg [OP_W-1:0] ri_r1_op_q;
  reg [NODE_W-1:0] ri_r1_src_q;
  reg [ADDR_W-1:0] ri_r1_addr_q;
  reg [LINE_W-1:0] ri_r1_data_q;

  reg [ADDR_W-1:0] ri_entry_addr;
  reg [NODE_W-1:0] ri_entry_src;
  reg [HERR_W-1:0] ri_drop_kind;
  reg [RI_EV_W-1:0] ri_kind;
  integer entry;

  wire ri_take = rsp_rx_valid & run;
  wire [TT_IDX_W-1:0] ri_rx_idx = rsp_rx_tag[TAG_IDX_HI:TAG_IDX_LO];

  assign rsp_rx_ready = run;

  // R0 capture
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ri_r1_valid_q <= 1'b0;
      ri_r1_line_q  <= 1'b0;
    end else begin
      ri_r1_valid_q <= ri_take;
      ri_r1_line_q  <= ri_take & rsp_rx_line;
    end
  end

  // the index is also kept one-hot, so the entry selects in R1 start from flops
  always @(posedge clk) begin
    if (ri_take) begin
      for (entry = 0; entry < TT_ENTRIES; entry = entry + 1) begin
        ri_r1_sel_q[entry] <= (ri_rx_idx == entry[TT_IDX_W-1:0]);
      end
      ri_r1_idx_q  <= ri_rx_idx;
      ri_r1_op_q   <= rsp_rx_tag[TAG_OP_HI:TAG_OP_LO];
      ri_r1_src_q  <= rsp_rx_src;
      ri_r1_addr_q <= rsp_rx_addr;
    end
    if (ri_take & rsp_rx_line) begin
      ri_r1_data_q <= rsp_rx_data;
    end
  end

  // R1 entry select
  always @(*) begin
    ri_entry_addr = {ADDR_W{1'b0}};
    ri_entry_src  = {NODE_W{1'b0}};
    for (entry = 0; entry < TT_ENTRIES; entry = entry + 1) begin
      ri_entry_addr = ri_entry_addr |
          ({ADDR_W{ri_r1_sel_q[entry]}} & tt_addr_all[entry*ADDR_W+:ADDR_W]);
      ri_entry_src = ri_entry_src |
          ({NODE_W{ri_r1_sel_q[entry]}} & tt_src_all[entry*NODE_W+:NODE_W]);
    end
  end

  wire ri_live = |(ri_r1_sel_q & tt_live);
  wire ri_exp_ack = |(ri_r1_sel_q & tt_exp_ack);
  wire ri_exp_data = |(ri_r1_sel_q & tt_exp_data);
  wire ri_exp_cack = |(ri_r1_sel_q & tt_exp_cack);
  wire ri_exp_wbd = |(ri_r1_sel_q & tt_exp_wbd);
  wire ri_keep = |(ri_r1_sel_q & tt_wbd_keep);
  wire ri_binv = |(ri_r1_sel_q & tt_binv);

  // checks, in the order of the error kinds
  wire ri_snp_ack = ri_r1_op_q == RSP_SNP_ACK;
  wire ri_comp_ack = ri_r1_op_q == RSP_COMP_ACK;
  wire ri_wb_data = ri_r1_op_q == RSP_WB_DATA;

  wire ri_bad_op = ~(ri_snp_ack | ri_comp_ack | ri_wb_data);
  wire ri_idle = ~ri_live;
  // a back-invalidation has no requester, so every COMP_ACK or WB_DATA naming it mismatches
  wire ri_mismatch = (ri_entry_addr != ri_r1_addr_q) |
      ((ri_comp_ack | ri_wb_data) & (ri_binv | (ri_entry_src != ri_r1_src_q)));
  wire ri_unexpected = (ri_comp_ack & ~ri_exp_cack) | (ri_wb_data & ~ri_exp_wbd);
  wire ri_extra_ack = ri_snp_ack & ~ri_exp_ack;

  wire ri_drop = ri_bad_op | ri_idle | ri_mismatch | ri_unexpected | ri_extra_ack;

  always @(*) begin
    if (ri_bad_op) begin
      ri_drop_kind = HERR_RSP_OPCODE;
    end else if (ri_idle) begin
      ri_drop_kind = HERR_RSP_IDLE;
    end else if (ri_mismatch) begin
      ri_drop_kind = HERR_RSP_MISMATCH;
    end else if (ri_unexpected) begin
      ri_drop_kind = HERR_RSP_UNEXPECTED;
    end else begin
      ri_drop_kind = HERR_RSP_EXTRA_ACK;
    end
  end

  // A line that no one waits for (an ack to a shared line, a write-back by a non-owner, a COMP_ACK
  // with the line flag) still counts, but its data is dropped and logged as unexpected.
  wire ri_pass = ri_r1_valid_q & ~ri_drop;
  wire ri_write = ri_pass & ri_r1_line_q & ((ri_snp_ack & ri_exp_data) | (ri_wb_data & ri_keep));
  wire ri_spare_line = ri_pass & ri_r1_line_q & ~ri_write;

  always @(*) begin
    case (ri_r1_op_q)
      RSP_COMP_ACK: ri_kind = RI_EV_COMP_ACK;
      RSP_WB_DATA: ri_kind = RI_EV_WB_DATA;
      default: ri_kind = RI_EV_ACK;
    endcase
  end

  // outputs
  assign ri_ev_valid = ri_pass;
  assign ri_ev_idx = ri_r1_idx_q;
  assign ri_ev_kind = ri_kind;
  assign ri_ev_data = ri_write;

  assign ri_lb_claim = ri_r1_line_q;
  assign ri_lb_we = ri_write;
  assign ri_lb_idx = ri_r1_idx_q;
  assign ri_lb_data = ri_r1_data_q;

  assign ri_err_valid = (ri_r1_valid_q & ri_drop) | ri_spare_line;
  assign ri_err_kind = ri_drop ? ri_drop_kind : HERR_RSP_UNEXPECTED;
  assign ri_err_src = ri_r1_src_q;
  assign ri_err_op = ri_r1_op_q;
  assign ri_err_addr = ri_r1_addr_q;

endmodule
