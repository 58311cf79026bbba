module bn_home_mem (
    clk,
    rst_n,
    run,
    tt_need_rd,
    tt_need_wr,
    tt_addr_all,
    mi_rd_take_valid,
    mi_rd_take_idx,
    mi_rd_done_valid,
    mi_rd_done_idx,
    mi_wr_take_valid,
    mi_wr_take_idx,
    mi_wr_done_valid,
    mi_wr_done_idx,
    mi_lb_we,
    mi_lb_widx,
    mi_lb_wdata,
    lb_mi_wready,
    mi_lb_re,
    mi_lb_ridx,
    lb_mi_rgnt,
    lb_rdata,
    mi_rd_issued,
    mi_wr_issued,
    mem_rd_req_valid,
    mem_rd_req_ready,
    mem_rd_req_addr,
    mem_rd_req_id,
    mem_rd_rsp_valid,
    mem_rd_rsp_ready,
    mem_rd_rsp_id,
    mem_rd_rsp_data,
    mem_wr_req_valid,
    mem_wr_req_ready,
    mem_wr_req_addr,
    mem_wr_req_id,
    mem_wr_req_data,
    mem_wr_rsp_valid,
    mem_wr_rsp_ready,
    mem_wr_rsp_id
);

  parameter TT_ENTRIES = 32;

  `include "bn_defs.vh"
  `include "bn_home_defs.vh"

  input clk;
  input rst_n;
  input run;

  // jobs from the transaction table
  input [TT_ENTRIES-1:0] tt_need_rd;
  input [TT_ENTRIES-1:0] tt_need_wr;
  input [TT_ENTRIES*ADDR_W-1:0] tt_addr_all;
  output mi_rd_take_valid;
  output [TT_IDX_W-1:0] mi_rd_take_idx;
  output mi_rd_done_valid;
  output [TT_IDX_W-1:0] mi_rd_done_idx;
  output mi_wr_take_valid;
  output [TT_IDX_W-1:0] mi_wr_take_idx;
  output mi_wr_done_valid;
  output [TT_IDX_W-1:0] mi_wr_done_idx;

  // line buffer
  output mi_lb_we;
  output [TT_IDX_W-1:0] mi_lb_widx;
  output [LINE_W-1:0] mi_lb_wdata;
  input lb_mi_wready;
  output mi_lb_re;
  output [TT_IDX_W-1:0] mi_lb_ridx;
  input lb_mi_rgnt;
  input [LINE_W-1:0] lb_rdata;

  // counter events
  output mi_rd_issued;
  output mi_wr_issued;

  // memory
  output mem_rd_req_valid;
  input mem_rd_req_ready;
  output [ADDR_W-1:0] mem_rd_req_addr;
  output [TT_IDX_W-1:0] mem_rd_req_id;
  input mem_rd_rsp_valid;
  output mem_rd_rsp_ready;
  input [TT_IDX_W-1:0] mem_rd_rsp_id;
  input [LINE_W-1:0] mem_rd_rsp_data;
  output mem_wr_req_valid;
  input mem_wr_req_ready;
  output [ADDR_W-1:0] mem_wr_req_addr;
  output [TT_IDX_W-1:0] mem_wr_req_id;
  output [LINE_W-1:0] mem_wr_req_data;
  input mem_wr_rsp_valid;
  output mem_wr_rsp_ready;
  input [TT_IDX_W-1:0] mem_wr_rsp_id;

  reg mi_rd_req_valid_q;
  reg [ADDR_W-1:0] mi_rd_req_addr_q;
  reg [TT_IDX_W-1:0] mi_rd_req_id_q;
  reg mi_fetch_valid_q;
  reg [ADDR_W-1:0] mi_fetch_addr_q;
  reg [TT_IDX_W-1:0] mi_fetch_idx_q;
  reg mi_capture_q;
  reg mi_wr_req_valid_q;
  reg [ADDR_W-1:0] mi_wr_req_addr_q;
  reg [TT_IDX_W-1:0] mi_wr_req_id_q;
  reg [LINE_W-1:0] mi_wr_req_data_q;

  reg [TT_IDX_W-1:0] mi_rd_pick_idx;
  reg [ADDR_W-1:0] mi_rd_pick_addr;
  reg [TT_IDX_W-1:0] mi_wr_pick_idx;
  reg [ADDR_W-1:0] mi_wr_pick_addr;
  integer entry;

  wire [TT_ENTRIES-1:0] mi_rd_gnt;
  wire [TT_ENTRIES-1:0] mi_wr_gnt;
  wire mi_rd_free;
  wire mi_rd_load;
  wire mi_rd_rsp_fire;
  wire mi_fetch_free;
  wire mi_wr_load;
  wire mi_lb_read;

  // job picks
  bn_rr_arb #(
      .N(TT_ENTRIES)
  ) u_rd_arb (
      .clk    (clk),
      .rst_n  (rst_n),
      .arb_req(tt_need_rd),
      .arb_adv(mi_rd_load),
      .arb_gnt(mi_rd_gnt)
  );

  bn_rr_arb #(
      .N(TT_ENTRIES)
  ) u_wr_arb (
      .clk    (clk),
      .rst_n  (rst_n),
      .arb_req(tt_need_wr),
      .arb_adv(mi_wr_load),
      .arb_gnt(mi_wr_gnt)
  );

  // the grants are one-hot, so the index and address are ORs of the granted lanes
  always @(*) begin
    mi_rd_pick_idx  = {TT_IDX_W{1'b0}};
    mi_rd_pick_addr = {ADDR_W{1'b0}};
    mi_wr_pick_idx  = {TT_IDX_W{1'b0}};
    mi_wr_pick_addr = {ADDR_W{1'b0}};
    for (entry = 0; entry < TT_ENTRIES; entry = entry + 1) begin
      mi_rd_pick_idx = mi_rd_pick_idx | ({TT_IDX_W{mi_rd_gnt[entry]}} & entry[TT_IDX_W-1:0]);
      mi_rd_pick_addr = mi_rd_pick_addr |
          ({ADDR_W{mi_rd_gnt[entry]}} & tt_addr_all[entry*ADDR_W+:ADDR_W]);
      mi_wr_pick_idx = mi_wr_pick_idx | ({TT_IDX_W{mi_wr_gnt[entry]}} & entry[TT_IDX_W-1:0]);
      mi_wr_pick_addr = mi_wr_pick_addr |
          ({ADDR_W{mi_wr_gnt[entry]}} & tt_addr_all[entry*ADDR_W+:ADDR_W]);
    end
  end

  // read request register
  assign mi_rd_free = ~mi_rd_req_valid_q | mem_rd_req_ready;
  assign mi_rd_load = mi_rd_free & (|tt_need_rd);

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      mi_rd_req_valid_q <= 1'b0;
      mi_rd_req_addr_q  <= {ADDR_W{1'b0}};
      mi_rd_req_id_q    <= {TT_IDX_W{1'b0}};
    end else if (mi_rd_free) begin
      mi_rd_req_valid_q <= mi_rd_load;
      if (mi_rd_load) begin
        mi_rd_req_addr_q <= mi_rd_pick_addr;
        mi_rd_req_id_q   <= mi_rd_pick_idx;
      end
    end
  end

  // read data straight into the line buffer
  assign mem_rd_rsp_ready = run & lb_mi_wready;
  assign mi_rd_rsp_fire = mem_rd_rsp_valid & mem_rd_rsp_ready;

  // Write jobs wait in the fetch register for a line buffer read. The read is made only while
  // the request register is empty, because the buffer output holds the line for one cycle only
  // and the memory's ready is kept off the buffer's read enable.
  assign mi_lb_read = mi_fetch_valid_q & ~mi_capture_q & ~mi_wr_req_valid_q;
  assign mi_fetch_free = ~mi_fetch_valid_q | (mi_lb_read & lb_mi_rgnt);
  assign mi_wr_load = mi_fetch_free & (|tt_need_wr);

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      mi_fetch_valid_q <= 1'b0;
      mi_fetch_addr_q  <= {ADDR_W{1'b0}};
      mi_fetch_idx_q   <= {TT_IDX_W{1'b0}};
    end else if (mi_fetch_free) begin
      mi_fetch_valid_q <= mi_wr_load;
      if (mi_wr_load) begin
        mi_fetch_addr_q <= mi_wr_pick_addr;
        mi_fetch_idx_q  <= mi_wr_pick_idx;
      end
    end
  end

  // write request register, loaded with the line in the cycle after the grant
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      mi_capture_q <= 1'b0;
      mi_wr_req_valid_q <= 1'b0;
      mi_wr_req_addr_q <= {ADDR_W{1'b0}};
      mi_wr_req_id_q <= {TT_IDX_W{1'b0}};
    end else begin
      mi_capture_q <= mi_lb_read & lb_mi_rgnt;
      if (mi_lb_read & lb_mi_rgnt) begin
        mi_wr_req_addr_q <= mi_fetch_addr_q;
        mi_wr_req_id_q   <= mi_fetch_idx_q;
      end

      if (mi_capture_q) begin
        mi_wr_req_valid_q <= 1'b1;
      end else if (mem_wr_req_ready) begin
        mi_wr_req_valid_q <= 1'b0;
      end
    end
  end

  always @(posedge clk) begin
    if (mi_capture_q) begin
      mi_wr_req_data_q <= lb_rdata;
    end
  end

  // outputs
  assign mi_rd_take_valid = mi_rd_load;
  assign mi_rd_take_idx = mi_rd_pick_idx;
  assign mi_rd_done_valid = mi_rd_rsp_fire;
  assign mi_rd_done_idx = mem_rd_rsp_id;
  assign mi_wr_take_valid = mi_wr_load;
  assign mi_wr_take_idx = mi_wr_pick_idx;
  assign mi_wr_done_valid = mem_wr_rsp_valid & run;
  assign mi_wr_done_idx = mem_wr_rsp_id;

  assign mi_lb_we = mi_rd_rsp_fire;
  assign mi_lb_widx = mem_rd_rsp_id;
  assign mi_lb_wdata = mem_rd_rsp_data;
  assign mi_lb_re = mi_lb_read;
  assign mi_lb_ridx = mi_fetch_idx_q;

  assign mi_rd_issued = mi_rd_req_valid_q & mem_rd_req_ready;
  assign mi_wr_issued = mi_wr_req_valid_q & mem_wr_req_ready;

  assign mem_rd_req_valid = mi_rd_req_valid_q;
  assign mem_rd_req_addr = mi_rd_req_addr_q;
  assign mem_rd_req_id = mi_rd_req_id_q;
  assign mem_wr_req_valid = mi_wr_req_valid_q;
  assign mem_wr_req_addr = mi_wr_req_addr_q;
  assign mem_wr_req_id = mi_wr_req_id_q;
  assign mem_wr_req_data = mi_wr_req_data_q;
  assign mem_wr_rsp_ready = run;

endmodule
