module bn_home_mem_chk #(
    parameter int ENTRIES = 32
) (
    input logic clk,
    input logic rst_n,
    input logic run,
    input logic [ENTRIES-1:0] tt_need_rd,
    input logic [ENTRIES-1:0] tt_need_wr,
    input logic [ENTRIES*40-1:0] tt_addr_all,
    input logic mi_rd_take_valid,
    input logic [4:0] mi_rd_take_idx,
    input logic mi_rd_done_valid,
    input logic [4:0] mi_rd_done_idx,
    input logic mi_wr_take_valid,
    input logic [4:0] mi_wr_take_idx,
    input logic mi_wr_done_valid,
    input logic [4:0] mi_wr_done_idx,
    input logic mi_lb_we,
    input logic [4:0] mi_lb_widx,
    input logic [511:0] mi_lb_wdata,
    input logic lb_mi_wready,
    input logic mi_lb_re,
    input logic [4:0] mi_lb_ridx,
    input logic lb_mi_rgnt,
    input logic [511:0] lb_rdata,
    input logic mi_rd_issued,
    input logic mi_wr_issued,
    input logic mem_rd_req_valid,
    input logic mem_rd_req_ready,
    input logic [39:0] mem_rd_req_addr,
    input logic [4:0] mem_rd_req_id,
    input logic mem_rd_rsp_valid,
    input logic mem_rd_rsp_ready,
    input logic [4:0] mem_rd_rsp_id,
    input logic [511:0] mem_rd_rsp_data,
    input logic mem_wr_req_valid,
    input logic mem_wr_req_ready,
    input logic [39:0] mem_wr_req_addr,
    input logic [4:0] mem_wr_req_id,
    input logic [511:0] mem_wr_req_data,
    input logic mem_wr_rsp_valid,
    input logic mem_wr_rsp_ready,
    input logic [4:0] mem_wr_rsp_id
);

  logic rd_req_fire;
  logic rd_rsp_fire;
  logic wr_req_fire;
  logic wr_rsp_fire;

  assign rd_req_fire = mem_rd_req_valid && mem_rd_req_ready;
  assign rd_rsp_fire = mem_rd_rsp_valid && mem_rd_rsp_ready;
  assign wr_req_fire = mem_wr_req_valid && mem_wr_req_ready;
  assign wr_rsp_fire = mem_wr_rsp_valid && mem_wr_rsp_ready;

  // IDs with a request outstanding, and the jobs taken and not yet sent
  logic [ENTRIES-1:0] rd_outstanding;
  logic [ENTRIES-1:0] wr_outstanding;
  logic [ENTRIES-1:0] rd_taken;
  logic [ENTRIES-1:0] wr_taken;
  logic [39:0] wr_taken_addr[ENTRIES];
  logic [39:0] rd_taken_addr[ENTRIES];
  logic [4:0] wr_line_idx;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rd_outstanding <= '0;
      wr_outstanding <= '0;
      rd_taken <= '0;
      wr_taken <= '0;
    end else begin
      if (rd_rsp_fire) rd_outstanding[mem_rd_rsp_id] <= 1'b0;
      if (rd_req_fire) rd_outstanding[mem_rd_req_id] <= 1'b1;
      if (wr_rsp_fire) wr_outstanding[mem_wr_rsp_id] <= 1'b0;
      if (wr_req_fire) wr_outstanding[mem_wr_req_id] <= 1'b1;
      if (rd_req_fire) rd_taken[mem_rd_req_id] <= 1'b0;
      if (mi_rd_take_valid) begin
        rd_taken[mi_rd_take_idx] <= 1'b1;
        rd_taken_addr[mi_rd_take_idx] <= tt_addr_all[mi_rd_take_idx*40+:40];
      end
      if (wr_req_fire) wr_taken[mem_wr_req_id] <= 1'b0;
      if (mi_wr_take_valid) begin
        wr_taken[mi_wr_take_idx] <= 1'b1;
        wr_taken_addr[mi_wr_take_idx] <= tt_addr_all[mi_wr_take_idx*40+:40];
      end
    end
  end

  // line read for the last granted write job
  always_ff @(posedge clk) begin
    if (mi_lb_re && lb_mi_rgnt) wr_line_idx <= mi_lb_ridx;
  end

  // request handshakes
  a_rd_req_held :
  assert property (@(posedge clk) disable iff (!rst_n) mem_rd_req_valid && !mem_rd_req_ready |=>
      mem_rd_req_valid && $stable(
      {mem_rd_req_addr, mem_rd_req_id}
  ))
  else $error("bn_home_mem_chk: read request dropped or changed before it was accepted");

  a_wr_req_held :
  assert property (@(posedge clk) disable iff (!rst_n) mem_wr_req_valid && !mem_wr_req_ready |=>
      mem_wr_req_valid && $stable(
      {mem_wr_req_addr, mem_wr_req_id, mem_wr_req_data}
  ))
  else $error("bn_home_mem_chk: write request dropped or changed before it was accepted");

  a_rd_one_per_id :
  assert property (@(posedge clk) disable iff (!rst_n) rd_req_fire |-> !rd_outstanding[mem_rd_req_id])
  else $error("bn_home_mem_chk: second read request with ID %0d", $sampled(mem_rd_req_id));

  a_wr_one_per_id :
  assert property (@(posedge clk) disable iff (!rst_n) wr_req_fire |-> !wr_outstanding[mem_wr_req_id])
  else $error("bn_home_mem_chk: second write request with ID %0d", $sampled(mem_wr_req_id));

  a_rd_req_of_job :
  assert property (@(posedge clk) disable iff (!rst_n) mem_rd_req_valid |->
      rd_taken[mem_rd_req_id] && mem_rd_req_addr == rd_taken_addr[mem_rd_req_id])
  else $error("bn_home_mem_chk: read request ID %0d is not a taken job", $sampled(mem_rd_req_id));

  a_wr_req_of_job :
  assert property (@(posedge clk) disable iff (!rst_n) mem_wr_req_valid |->
      wr_taken[mem_wr_req_id] && mem_wr_req_addr == wr_taken_addr[mem_wr_req_id])
  else $error("bn_home_mem_chk: write request ID %0d is not a taken job", $sampled(mem_wr_req_id));

  a_wr_req_line :
  assert property (@(posedge clk) disable iff (!rst_n) $rose(
      mem_wr_req_valid
  ) |-> mem_wr_req_id == wr_line_idx && mem_wr_req_data == $past(
      lb_rdata
  ))
  else $error("bn_home_mem_chk: write request does not carry the line read for it");

  a_lb_read_held :
  assert property (@(posedge clk) disable iff (!rst_n) mi_lb_re && !lb_mi_rgnt |=> mi_lb_re &&
      $stable(
      mi_lb_ridx
  ))
  else $error("bn_home_mem_chk: line buffer read withdrawn before its grant");

  a_issued :
  assert property (@(posedge clk) disable iff (!rst_n) mi_rd_issued == rd_req_fire &&
      mi_wr_issued == wr_req_fire)
  else $error("bn_home_mem_chk: issue events do not match the request handshakes");

  // responses, which the memory must give only for outstanding IDs
  a_env_rd_rsp_outstanding :
  assert property (@(posedge clk) disable iff (!rst_n) rd_rsp_fire |-> rd_outstanding[mem_rd_rsp_id])
  else
    $error("bn_home_mem_chk: memory gave a read response for idle ID %0d", $sampled(mem_rd_rsp_id));

  a_env_wr_rsp_outstanding :
  assert property (@(posedge clk) disable iff (!rst_n) wr_rsp_fire |-> wr_outstanding[mem_wr_rsp_id])
  else
    $error(
        "bn_home_mem_chk: memory gave a write response for idle ID %0d", $sampled(mem_wr_rsp_id)
    );

  a_rd_rsp_ready :
  assert property (@(posedge clk) disable iff (!rst_n) mem_rd_rsp_ready == (run && lb_mi_wready) &&
      mem_wr_rsp_ready == run)
  else $error("bn_home_mem_chk: response ready is not as specified");

  a_rd_done :
  assert property (@(posedge clk) disable iff (!rst_n) mi_rd_done_valid == rd_rsp_fire &&
      mi_lb_we == rd_rsp_fire && (!rd_rsp_fire || (mi_rd_done_idx == mem_rd_rsp_id &&
      mi_lb_widx == mem_rd_rsp_id && mi_lb_wdata == mem_rd_rsp_data)))
  else $error("bn_home_mem_chk: read response not written to the line buffer as received");

  a_wr_done :
  assert property (@(posedge clk) disable iff (!rst_n) mi_wr_done_valid == wr_rsp_fire &&
      (!wr_rsp_fire || mi_wr_done_idx == mem_wr_rsp_id))
  else $error("bn_home_mem_chk: write done does not match the write response");

  // job takes
  a_rd_take_of_job :
  assert property (@(posedge clk) disable iff (!rst_n) mi_rd_take_valid |-> tt_need_rd[mi_rd_take_idx])
  else $error("bn_home_mem_chk: read job %0d taken without a request", $sampled(mi_rd_take_idx));

  a_wr_take_of_job :
  assert property (@(posedge clk) disable iff (!rst_n) mi_wr_take_valid |-> tt_need_wr[mi_wr_take_idx])
  else $error("bn_home_mem_chk: write job %0d taken without a request", $sampled(mi_wr_take_idx));

  a_rd_take_prompt :
  assert property (@(posedge clk) disable iff (!rst_n) |tt_need_rd && !mem_rd_req_valid |->
      mi_rd_take_valid)
  else $error("bn_home_mem_chk: read job waits with the request register empty");

endmodule

bind bn_home_mem bn_home_mem_chk #(
    .ENTRIES(TT_ENTRIES)
) u_bn_home_mem_chk (
    .clk(clk),
    .rst_n(rst_n),
    .run(run),
    .tt_need_rd(tt_need_rd),
    .tt_need_wr(tt_need_wr),
    .tt_addr_all(tt_addr_all),
    .mi_rd_take_valid(mi_rd_take_valid),
    .mi_rd_take_idx(mi_rd_take_idx),
    .mi_rd_done_valid(mi_rd_done_valid),
    .mi_rd_done_idx(mi_rd_done_idx),
    .mi_wr_take_valid(mi_wr_take_valid),
    .mi_wr_take_idx(mi_wr_take_idx),
    .mi_wr_done_valid(mi_wr_done_valid),
    .mi_wr_done_idx(mi_wr_done_idx),
    .mi_lb_we(mi_lb_we),
    .mi_lb_widx(mi_lb_widx),
    .mi_lb_wdata(mi_lb_wdata),
    .lb_mi_wready(lb_mi_wready),
    .mi_lb_re(mi_lb_re),
    .mi_lb_ridx(mi_lb_ridx),
    .lb_mi_rgnt(lb_mi_rgnt),
    .lb_rdata(lb_rdata),
    .mi_rd_issued(mi_rd_issued),
    .mi_wr_issued(mi_wr_issued),
    .mem_rd_req_valid(mem_rd_req_valid),
    .mem_rd_req_ready(mem_rd_req_ready),
    .mem_rd_req_addr(mem_rd_req_addr),
    .mem_rd_req_id(mem_rd_req_id),
    .mem_rd_rsp_valid(mem_rd_rsp_valid),
    .mem_rd_rsp_ready(mem_rd_rsp_ready),
    .mem_rd_rsp_id(mem_rd_rsp_id),
    .mem_rd_rsp_data(mem_rd_rsp_data),
    .mem_wr_req_valid(mem_wr_req_valid),
    .mem_wr_req_ready(mem_wr_req_ready),
    .mem_wr_req_addr(mem_wr_req_addr),
    .mem_wr_req_id(mem_wr_req_id),
    .mem_wr_req_data(mem_wr_req_data),
    .mem_wr_rsp_valid(mem_wr_rsp_valid),
    .mem_wr_rsp_ready(mem_wr_rsp_ready),
    .mem_wr_rsp_id(mem_wr_rsp_id)
);
