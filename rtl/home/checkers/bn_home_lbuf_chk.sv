module bn_home_lbuf_chk #(
    parameter int ENTRIES = 32
) (
    input logic clk,
    input logic rst_n,
    input logic ri_lb_claim,
    input logic ri_lb_we,
    input logic [4:0] ri_lb_idx,
    input logic [511:0] ri_lb_data,
    input logic mi_lb_we,
    input logic [4:0] mi_lb_widx,
    input logic [511:0] mi_lb_wdata,
    input logic lb_mi_wready,
    input logic ro_lb_re,
    input logic [4:0] ro_lb_idx,
    input logic lb_ro_gnt,
    input logic mi_lb_re,
    input logic [4:0] mi_lb_ridx,
    input logic lb_mi_rgnt,
    input logic [511:0] lb_rdata
);

  logic write;
  logic [4:0] write_idx;
  logic [511:0] write_data;
  logic read;
  logic [4:0] read_idx;

  assign write = ri_lb_we || mi_lb_we;
  assign write_idx = ri_lb_we ? ri_lb_idx : mi_lb_widx;
  assign write_data = ri_lb_we ? ri_lb_data : mi_lb_wdata;
  assign read = lb_ro_gnt || lb_mi_rgnt;
  assign read_idx = lb_ro_gnt ? ro_lb_idx : mi_lb_ridx;

  // write port
  a_one_write :
  assert property (@(posedge clk) disable iff (!rst_n) !(ri_lb_we && mi_lb_we))
  else $error("bn_home_lbuf_chk: two writes in one cycle");

  a_wready :
  assert property (@(posedge clk) disable iff (!rst_n) lb_mi_wready == !ri_lb_claim)
  else $error("bn_home_lbuf_chk: memory write ready is not the inverse of the claim");

  a_mi_write_ready :
  assert property (@(posedge clk) disable iff (!rst_n) mi_lb_we |-> lb_mi_wready)
  else $error("bn_home_lbuf_chk: memory interface writes without the write port");

  a_ri_write_claimed :
  assert property (@(posedge clk) disable iff (!rst_n) ri_lb_we |-> ri_lb_claim)
  else $error("bn_home_lbuf_chk: response intake writes without its claim");

  // read port
  a_ro_grant :
  assert property (@(posedge clk) disable iff (!rst_n) lb_ro_gnt == ro_lb_re)
  else $error("bn_home_lbuf_chk: response sender grant does not follow its read");

  a_mi_grant :
  assert property (@(posedge clk) disable iff (!rst_n) lb_mi_rgnt == (mi_lb_re && !ro_lb_re))
  else $error("bn_home_lbuf_chk: memory interface grant is not given when the sender is idle");

  a_no_read_of_write :
  assert property (@(posedge clk) disable iff (!rst_n) read && write |-> read_idx != write_idx)
  else $error("bn_home_lbuf_chk: line %0d read while it is written", $sampled(read_idx));

  // reference copy of the lines
  logic [511:0] lines[ENTRIES];
  logic [ENTRIES-1:0] known;
  logic expect_line;
  logic [4:0] expect_idx;
  logic [511:0] expect_data;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      known <= '0;
      expect_line <= 1'b0;
    end else begin
      if (write) begin
        lines[write_idx] <= write_data;
        known[write_idx] <= 1'b1;
      end
      expect_line <= read && known[read_idx];
      expect_idx  <= read_idx;
      expect_data <= lines[read_idx];
    end
  end

  a_read_data :
  assert property (@(posedge clk) disable iff (!rst_n) expect_line |-> lb_rdata === expect_data)
  else $error("bn_home_lbuf_chk: line %0d read back wrong", $sampled(expect_idx));

endmodule

bind bn_home_lbuf bn_home_lbuf_chk #(
    .ENTRIES(TT_ENTRIES)
) u_bn_home_lbuf_chk (
    .clk(clk),
    .rst_n(rst_n),
    .ri_lb_claim(ri_lb_claim),
    .ri_lb_we(ri_lb_we),
    .ri_lb_idx(ri_lb_idx),
    .ri_lb_data(ri_lb_data),
    .mi_lb_we(mi_lb_we),
    .mi_lb_widx(mi_lb_widx),
    .mi_lb_wdata(mi_lb_wdata),
    .lb_mi_wready(lb_mi_wready),
    .ro_lb_re(ro_lb_re),
    .ro_lb_idx(ro_lb_idx),
    .lb_ro_gnt(lb_ro_gnt),
    .mi_lb_re(mi_lb_re),
    .mi_lb_ridx(mi_lb_ridx),
    .lb_mi_rgnt(lb_mi_rgnt),
    .lb_rdata(lb_rdata)
);
