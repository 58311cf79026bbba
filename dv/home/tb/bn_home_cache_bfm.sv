module bn_home_cache_bfm (
    input int   node,
    input logic clk,
    input logic rst_n,

    output logic req_tx_valid,
    input logic req_tx_ready,
    output logic [5:0] req_tx_dst,
    output logic [7:0] req_tx_tag,
    output logic [39:0] req_tx_addr,

    input logic snp_rx_valid,
    output logic snp_rx_ready,
    input logic [5:0] snp_rx_src,
    input logic [7:0] snp_rx_tag,
    input logic [39:0] snp_rx_addr,

    output logic rsp_tx_valid,
    input logic rsp_tx_ready,
    output logic [5:0] rsp_tx_dst,
    output logic [7:0] rsp_tx_tag,
    output logic [39:0] rsp_tx_addr,
    output logic rsp_tx_line,
    output logic [511:0] rsp_tx_data,

    input logic rsp_rx_valid,
    output logic rsp_rx_ready,
    input logic [5:0] rsp_rx_src,
    input logic [7:0] rsp_rx_tag,
    input logic [39:0] rsp_rx_addr,
    input logic rsp_rx_line,
    input logic [511:0] rsp_rx_data
);
  import bn_home_ref_pkg::*;
  import bn_home_tb_pkg::*;

  // node is a port rather than a parameter, so the C++ model holds one copy of this module
  /* verilator no_inline_module */

  bn_home_cache cache;
  int release_edges;
  hmsg_t head;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      release_edges <= 0;
      req_tx_valid  <= 1'b0;
      rsp_tx_valid  <= 1'b0;
      snp_rx_ready  <= 1'b0;
      rsp_rx_ready  <= 1'b0;
    end else begin
      if (cache == null) cache = caches[node];
      if (release_edges < 2) release_edges <= release_edges + 1;

      // drives from E2 on, so the first send is offered in the cycle after it
      if (release_edges >= 1 && cache != null) begin

        // receives
        if (snp_rx_valid && snp_rx_ready) begin
          if ($isunknown({snp_rx_src, snp_rx_tag, snp_rx_addr})) begin
            fail($sformatf("cache %0d: unknown snoop fields", node));
          end else begin
            cache.on_snoop(snp_rx_src, snp_rx_tag, snp_rx_addr);
          end
        end
        if (rsp_rx_valid && rsp_rx_ready) begin
          if ($isunknown(
                  {rsp_rx_src, rsp_rx_tag, rsp_rx_addr, rsp_rx_line}
              ) || (rsp_rx_line && $isunknown(
                  rsp_rx_data
              ))) begin
            fail($sformatf("cache %0d: unknown response fields", node));
          end else begin
            cache.on_response(rsp_rx_src, rsp_rx_tag, rsp_rx_addr, rsp_rx_line, rsp_rx_data);
          end
        end

        // sends accepted
        if (req_tx_valid && req_tx_ready) void'(cache.req_queue.pop_front());
        if (rsp_tx_valid && rsp_tx_ready) void'(cache.rsp_queue.pop_front());

        cache.step();

        // the head of each queue stays on the port until it is taken
        req_tx_valid <= cache.req_queue.size() != 0;
        if (cache.req_queue.size() != 0) begin
          head = cache.req_queue[0];
          req_tx_dst  <= 6'(head.dst);
          req_tx_tag  <= head.tag;
          req_tx_addr <= head.addr;
        end
        rsp_tx_valid <= cache.rsp_queue.size() != 0;
        if (cache.rsp_queue.size() != 0) begin
          head = cache.rsp_queue[0];
          rsp_tx_dst  <= 6'(head.dst);
          rsp_tx_tag  <= head.tag;
          rsp_tx_addr <= head.addr;
          rsp_tx_line <= head.line;
          rsp_tx_data <= head.data;
        end

        snp_rx_ready <= $urandom_range(99) < cache.snp_ready_percent;
        rsp_rx_ready <= $urandom_range(99) < cache.rsp_ready_percent;
      end
    end
  end

endmodule
