module bn_home_chk #(
    parameter int MAX_OUT = 2,
    parameter int ENTRIES = 32,
    parameter int IDX_W = 5,
    parameter int ACK_W = 7,
    parameter logic [2:0] SNP_ACK = 3'd0
) (
    input logic clk,
    input logic rst_n,
    input logic run,
    input logic req_rx_valid,
    input logic req_rx_ready,
    input logic [5:0] req_rx_src,
    input logic snp_tx_valid,
    input logic snp_tx_ready,
    input logic [63:0] snp_tx_mask,
    input logic [IDX_W-1:0] snp_tx_idx,
    input logic [39:0] snp_tx_addr,
    input logic rsp_tx_valid,
    input logic rsp_tx_ready,
    input logic [5:0] rsp_tx_dst,
    input logic rsp_rx_valid,
    input logic rsp_rx_ready,
    input logic [2:0] rsp_rx_op,
    input logic [IDX_W-1:0] rsp_rx_idx,
    input logic [39:0] rsp_rx_addr,
    input logic mem_rd_req_valid,
    input logic mem_rd_req_ready,
    input logic [IDX_W-1:0] mem_rd_req_id,
    input logic mem_rd_rsp_valid,
    input logic mem_rd_rsp_ready,
    input logic [IDX_W-1:0] mem_rd_rsp_id,
    input logic mem_wr_req_valid,
    input logic mem_wr_req_ready,
    input logic [IDX_W-1:0] mem_wr_req_id,
    input logic mem_wr_rsp_valid,
    input logic mem_wr_rsp_ready,
    input logic [IDX_W-1:0] mem_wr_rsp_id,
    input logic dr_snp_valid,
    input logic [IDX_W-1:0] dr_snp_idx,
    input logic [ENTRIES-1:0] tt_live,
    input logic [ENTRIES*ACK_W-1:0] tt_acks_all
);

  localparam int NODES = 64;

  // requests outstanding per cache, from the REQ transfer to the RSP send to it
  logic req_fire;
  logic rsp_sent;
  int owed[NODES];
  logic within_limit;

  assign req_fire = req_rx_valid && req_rx_ready;
  assign rsp_sent = rsp_tx_valid && rsp_tx_ready;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (int node = 0; node < NODES; node++) owed[node] <= 0;
    end else begin
      for (int node = 0; node < NODES; node++) begin
        owed[node] <= owed[node] + int'(req_fire && int'(req_rx_src) == node) -
            int'(rsp_sent && int'(rsp_tx_dst) == node && owed[node] > 0);
      end
    end
  end

  always_comb begin
    within_limit = 1'b1;
    for (int node = 0; node < NODES; node++) begin
      if (owed[node] > MAX_OUT) within_limit = 1'b0;
    end
  end

  // intake room
  a_room :
  assert property (@(posedge clk) disable iff (!rst_n) run && within_limit |-> req_rx_ready)
  else $error("bn_home_chk: REQ receive not ready while every cache keeps its limit");

  a_rsp_owed :
  assert property (@(posedge clk) disable iff (!rst_n)
      rsp_sent |-> owed[rsp_tx_dst] > 0)
  else $error("bn_home_chk: RSP to node %0d, which has no request outstanding",
              $sampled(rsp_tx_dst));

  // one request per ID across both memory ports
  logic [(1<<IDX_W)-1:0] rd_open;
  logic [(1<<IDX_W)-1:0] wr_open;
  logic rd_issue;
  logic wr_issue;

  assign rd_issue = mem_rd_req_valid && mem_rd_req_ready;
  assign wr_issue = mem_wr_req_valid && mem_wr_req_ready;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rd_open <= '0;
      wr_open <= '0;
    end else begin
      if (mem_rd_rsp_valid && mem_rd_rsp_ready) rd_open[mem_rd_rsp_id] <= 1'b0;
      if (mem_wr_rsp_valid && mem_wr_rsp_ready) wr_open[mem_wr_rsp_id] <= 1'b0;
      if (rd_issue) rd_open[mem_rd_req_id] <= 1'b1;
      if (wr_issue) wr_open[mem_wr_req_id] <= 1'b1;
    end
  end

  a_mem_id_free :
  assert property (@(posedge clk) disable iff (!rst_n)
      (!rd_issue || (int'(mem_rd_req_id) < ENTRIES && !rd_open[mem_rd_req_id] &&
                     !wr_open[mem_rd_req_id])) &&
      (!wr_issue || (int'(mem_wr_req_id) < ENTRIES && !wr_open[mem_wr_req_id] &&
                     !rd_open[mem_wr_req_id])) &&
      !(rd_issue && wr_issue && mem_rd_req_id == mem_wr_req_id))
  else $error("bn_home_chk: memory ID reused while a request with it is outstanding");

  // acks counted per transaction at the ports
  logic snp_sent;
  logic rsp_fire;
  logic [ENTRIES-1:0] pushed;
  logic [ENTRIES-1:0] sent;
  logic [ACK_W-1:0] targets[ENTRIES];
  logic [ACK_W-1:0] got[ENTRIES];
  logic [39:0] line[ENTRIES];
  logic [ENTRIES-1:0] ends;
  logic [ENTRIES-1:0] counted;
  logic [ENTRIES-1:0] loaded;
  logic [ENTRIES-1:0] in_flight;

  assign snp_sent = snp_tx_valid && snp_tx_ready;
  assign rsp_fire = rsp_rx_valid && rsp_rx_ready;

  // An entry ends when its live flag falls, which happens only at completion.
  logic [ENTRIES-1:0] live_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) live_q <= '0;
    else live_q <= tt_live;
  end

  assign ends = live_q & ~tt_live;

  always_comb begin
    for (int entry = 0; entry < ENTRIES; entry++) begin
      counted[entry] = rsp_fire && rsp_rx_op == SNP_ACK && int'(rsp_rx_idx) == entry &&
          sent[entry] && got[entry] < targets[entry] && rsp_rx_addr == line[entry];
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pushed <= '0;
      sent <= '0;
      loaded <= '0;
      in_flight <= '0;
      for (int entry = 0; entry < ENTRIES; entry++) begin
        targets[entry] <= '0;
        got[entry] <= '0;
        line[entry] <= '0;
      end
    end else begin
      for (int entry = 0; entry < ENTRIES; entry++) begin
        if (ends[entry]) begin
          pushed[entry] <= 1'b0;
          sent[entry] <= 1'b0;
          loaded[entry] <= 1'b0;
          in_flight[entry] <= 1'b0;
          got[entry] <= '0;
        end else begin
          loaded[entry] <= sent[entry];
          in_flight[entry] <= counted[entry];
          if (dr_snp_valid && int'(dr_snp_idx) == entry) pushed[entry] <= 1'b1;
          if (snp_sent && int'(snp_tx_idx) == entry) begin
            sent[entry] <= 1'b1;
            targets[entry] <= ACK_W'($countones(snp_tx_mask));
            line[entry] <= snp_tx_addr;
          end
          if (counted[entry]) got[entry] <= got[entry] + 1'b1;
        end
      end
    end
  end

  for (genvar entry = 0; entry < ENTRIES; entry++) begin : g_entry
    // the table applies an ack two cycles after it is accepted
    a_ack_count :
    assert property (@(posedge clk) disable iff (!rst_n)
        loaded[entry] |-> tt_acks_all[entry*ACK_W+:ACK_W] ==
        targets[entry] - got[entry] + ACK_W'(in_flight[entry]))
    else
      $error(
          "bn_home_chk: entry %0d counts %0d acks, %0d of %0d are owed",
          entry,
          $sampled(
              tt_acks_all[entry*ACK_W+:ACK_W]
          ),
          $sampled(
              targets[entry] - got[entry] + ACK_W'(in_flight[entry])
          ),
          $sampled(
              targets[entry]
          )
      );

    a_acks_in :
    assert property (@(posedge clk) disable iff (!rst_n)
        ends[entry] |-> pushed[entry] == sent[entry] &&
        (!sent[entry] || got[entry] == targets[entry]))
    else
      $error(
          "bn_home_chk: entry %0d completed with %0d of %0d acks, snoop pushed %b sent %b",
          entry,
          $sampled(
              got[entry]
          ),
          $sampled(
              targets[entry]
          ),
          $sampled(
              pushed[entry]
          ),
          $sampled(
              sent[entry]
          )
      );
  end

endmodule

bind bn_home bn_home_chk #(
    .MAX_OUT(MAX_OUT),
    .ENTRIES(TT_ENTRIES),
    .IDX_W  (TT_IDX_W),
    .ACK_W  (ACK_W),
    .SNP_ACK(RSP_SNP_ACK)
) u_bn_home_chk (
    .clk(clk),
    .rst_n(rst_n),
    .run(rs_run),
    .req_rx_valid(req_rx_valid),
    .req_rx_ready(req_rx_ready),
    .req_rx_src(req_rx_src),
    .snp_tx_valid(snp_tx_valid),
    .snp_tx_ready(snp_tx_ready),
    .snp_tx_mask(snp_tx_mask),
    .snp_tx_idx(snp_tx_tag[TAG_IDX_HI:TAG_IDX_LO]),
    .snp_tx_addr(snp_tx_addr),
    .rsp_tx_valid(rsp_tx_valid),
    .rsp_tx_ready(rsp_tx_ready),
    .rsp_tx_dst(rsp_tx_dst),
    .rsp_rx_valid(rsp_rx_valid),
    .rsp_rx_ready(rsp_rx_ready),
    .rsp_rx_op(rsp_rx_tag[TAG_OP_HI:TAG_OP_LO]),
    .rsp_rx_idx(rsp_rx_tag[TAG_IDX_HI:TAG_IDX_LO]),
    .rsp_rx_addr(rsp_rx_addr),
    .mem_rd_req_valid(mem_rd_req_valid),
    .mem_rd_req_ready(mem_rd_req_ready),
    .mem_rd_req_id(mem_rd_req_id),
    .mem_rd_rsp_valid(mem_rd_rsp_valid),
    .mem_rd_rsp_ready(mem_rd_rsp_ready),
    .mem_rd_rsp_id(mem_rd_rsp_id),
    .mem_wr_req_valid(mem_wr_req_valid),
    .mem_wr_req_ready(mem_wr_req_ready),
    .mem_wr_req_id(mem_wr_req_id),
    .mem_wr_rsp_valid(mem_wr_rsp_valid),
    .mem_wr_rsp_ready(mem_wr_rsp_ready),
    .mem_wr_rsp_id(mem_wr_rsp_id),
    .dr_snp_valid(dr_snp_valid),
    .dr_snp_idx(dr_snp_idx),
    .tt_live(tt_live),
    .tt_acks_all(u_tt.tt_acks_all)
);
