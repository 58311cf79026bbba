module bn_home_net #(
    parameter int NODES = 64,
    parameter int STREAM_NODE = 45
) (
    input logic clk,
    input logic rst_n,

    input logic [NODES-1:0] req_tx_valid,
    output logic [NODES-1:0] req_tx_ready,
    input logic [NODES*6-1:0] req_tx_dst,
    input logic [NODES*8-1:0] req_tx_tag,
    input logic [NODES*40-1:0] req_tx_addr,
    output logic [NODES-1:0] req_rx_valid,
    input logic [NODES-1:0] req_rx_ready,
    output logic [NODES*6-1:0] req_rx_src,
    output logic [NODES*8-1:0] req_rx_tag,
    output logic [NODES*40-1:0] req_rx_addr,

    input logic [NODES-1:0] snp_tx_valid,
    output logic [NODES-1:0] snp_tx_ready,
    input logic [NODES*64-1:0] snp_tx_mask,
    input logic [NODES*8-1:0] snp_tx_tag,
    input logic [NODES*40-1:0] snp_tx_addr,
    output logic [NODES-1:0] snp_rx_valid,
    input logic [NODES-1:0] snp_rx_ready,
    output logic [NODES*6-1:0] snp_rx_src,
    output logic [NODES*8-1:0] snp_rx_tag,
    output logic [NODES*40-1:0] snp_rx_addr,

    input logic [NODES-1:0] rsp_tx_valid,
    output logic [NODES-1:0] rsp_tx_ready,
    input logic [NODES*6-1:0] rsp_tx_dst,
    input logic [NODES*8-1:0] rsp_tx_tag,
    input logic [NODES*40-1:0] rsp_tx_addr,
    input logic [NODES-1:0] rsp_tx_line,
    input logic [NODES*512-1:0] rsp_tx_data,
    output logic [NODES-1:0] rsp_rx_valid,
    input logic [NODES-1:0] rsp_rx_ready,
    output logic [NODES*6-1:0] rsp_rx_src,
    output logic [NODES*8-1:0] rsp_rx_tag,
    output logic [NODES*40-1:0] rsp_rx_addr,
    output logic [NODES-1:0] rsp_rx_line,
    output logic [NODES*512-1:0] rsp_rx_data
);
  import bn_home_ref_pkg::*;
  import bn_home_tb_pkg::*;

  hmsg_t inbox[NUM_CLASSES][NODES][$];
  bit showing[NUM_CLASSES][NODES];
  logic [NODES-1:0] req_ready_q;
  logic [NODES-1:0] snp_ready_q;
  logic [NODES-1:0] rsp_ready_q;
  int release_edges;
  longint edges;

  // one flit per cycle for SNP and RSP together on the streaming node
  bit stream_on;
  int stream_busy;
  bit stream_prefer_rsp;
  logic stream_snp_ready;
  logic stream_rsp_ready;

  assign stream_snp_ready = stream_busy == 0 && !(rsp_tx_valid[STREAM_NODE] && stream_prefer_rsp);
  assign stream_rsp_ready = stream_busy == 0 && !(snp_tx_valid[STREAM_NODE] && !stream_prefer_rsp);

  assign req_tx_ready = req_ready_q;
  for (genvar n = 0; n < NODES; n++) begin : lane
    if (n == STREAM_NODE) begin : stream
      assign snp_tx_ready[n] = stream_on ? stream_snp_ready : snp_ready_q[n];
      assign rsp_tx_ready[n] = stream_on ? stream_rsp_ready : rsp_ready_q[n];
    end else begin : plain
      assign snp_tx_ready[n] = snp_ready_q[n];
      assign rsp_tx_ready[n] = rsp_ready_q[n];
    end
  end

  function automatic bit idle();
    for (int c = 0; c < NUM_CLASSES; c++) begin
      for (int n = 0; n < NODES; n++) if (showing[c][n] || inbox[c][n].size() != 0) return 1'b0;
    end
    return 1'b1;
  endfunction

  function automatic void enqueue(hmsg_t m);
    m.due   = edges + net_ctl.delay();
    m.stamp = edges;
    inbox[m.cls][m.dst].push_back(m);
    net_ctl.accepted[m.cls]++;
    net_ctl.in_flight++;
  endfunction

  function automatic void accept_req(int n);
    hmsg_t m = make_msg(CLS_REQ, n, req_tx_dst[n*6+:6], req_tx_tag[n*8+:8], req_tx_addr[n*40+:40]);
    if (!system.home_nodes[m.dst]) begin
      fail($sformatf("net: REQ from node %0d to node %0d, which has no home", n, m.dst));
      return;
    end
    enqueue(m);
  endfunction

  function automatic void accept_snp(int n);
    bit [63:0] mask = snp_tx_mask[n*64+:64];
    hmsg_t m = make_msg(CLS_SNP, n, 0, snp_tx_tag[n*8+:8], snp_tx_addr[n*40+:40]);
    if (mask == 0) fail($sformatf("net: snoop from node %0d with an empty mask", n));
    for (int d = 0; d < NODES; d++) begin
      if (!mask[d]) continue;
      if (!system.cache_nodes[d]) begin
        fail($sformatf("net: snoop copy from node %0d to node %0d, which has no cache", n, d));
        continue;
      end
      m.dst  = d;
      m.mask = mask;
      enqueue(m);
    end
  endfunction

  function automatic void accept_rsp(int n);
    hmsg_t m = make_msg(
        CLS_RSP,
        n,
        rsp_tx_dst[n*6+:6],
        rsp_tx_tag[n*8+:8],
        rsp_tx_addr[n*40+:40],
        rsp_tx_line[n],
        rsp_tx_data[n*512+:512]
    );
    if (!system.cache_nodes[m.dst] && !system.home_nodes[m.dst]) begin
      fail($sformatf("net: RSP from node %0d to node %0d, which has no agent", n, m.dst));
      return;
    end
    enqueue(m);
  endfunction

  // REQ and RSP keep the order of each source; snoop copies go in any order
  function automatic int pick(int cls, int dst);
    int eligible[$];
    bit seen[NODES];
    foreach (inbox[cls][dst][i]) begin
      hmsg_t m = inbox[cls][dst][i];
      if (cls != CLS_SNP) begin
        if (seen[m.src]) continue;
        seen[m.src] = 1'b1;
      end
      if (m.due > edges || net_ctl.held[cls][m.src][dst]) continue;
      eligible.push_back(i);
      if (eligible.size() >= 6) break;
    end
    if (eligible.size() == 0) return -1;
    return eligible[$urandom_range(eligible.size()-1)];
  endfunction

  function automatic bit ready_draw(int n);
    int percent = system.home_nodes[n] ? net_ctl.home_send_ready_percent :
        net_ctl.send_ready_percent;
    return net_ctl.zero_delay || $urandom_range(99) < percent;
  endfunction

  always @(posedge clk or negedge rst_n) begin
    int chosen;
    hmsg_t m;
    if (!rst_n) begin
      release_edges <= 0;
      for (int c = 0; c < NUM_CLASSES; c++) begin
        for (int n = 0; n < NODES; n++) begin
          inbox[c][n].delete();
          showing[c][n] = 1'b0;
        end
      end
      if (net_ctl != null) net_ctl.in_flight = 0;
      req_rx_valid <= '0;
      snp_rx_valid <= '0;
      rsp_rx_valid <= '0;
      req_ready_q <= '0;
      snp_ready_q <= '0;
      rsp_ready_q <= '0;
      stream_busy <= 0;
      stream_on <= 1'b0;
    end else begin
      edges++;
      if (release_edges < 2) release_edges <= release_edges + 1;
      if (release_edges >= 1) begin

        // messages placed during reset are offered from the cycle after E2
        while (net_ctl.preload.size() != 0) begin
          m = net_ctl.preload.pop_front();
          inbox[m.cls][m.dst].push_back(m);
          net_ctl.accepted[m.cls]++;
          net_ctl.in_flight++;
        end

        // deliveries taken
        for (int n = 0; n < NODES; n++) begin
          if (req_rx_valid[n] && req_rx_ready[n]) showing[CLS_REQ][n] = 1'b0;
          if (snp_rx_valid[n] && snp_rx_ready[n]) showing[CLS_SNP][n] = 1'b0;
          if (rsp_rx_valid[n] && rsp_rx_ready[n]) showing[CLS_RSP][n] = 1'b0;
        end

        // sends accepted
        for (int n = 0; n < NODES; n++) begin
          if (req_tx_valid[n] && req_tx_ready[n]) accept_req(n);
          if (snp_tx_valid[n] && snp_tx_ready[n]) accept_snp(n);
          if (rsp_tx_valid[n] && rsp_tx_ready[n]) accept_rsp(n);
        end
        if (stream_on) begin
          if (rsp_tx_valid[STREAM_NODE] && rsp_tx_ready[STREAM_NODE] && rsp_tx_line[STREAM_NODE]) begin
            stream_busy <= 4;
          end else if (stream_busy > 0) begin
            stream_busy <= stream_busy - 1;
          end
          if ((rsp_tx_valid[STREAM_NODE] && rsp_tx_ready[STREAM_NODE]) ||
              (snp_tx_valid[STREAM_NODE] && snp_tx_ready[STREAM_NODE])) begin
            stream_prefer_rsp <= !stream_prefer_rsp;
          end
        end
        stream_on <= net_ctl.streaming;

        // deliveries offered
        for (int c = 0; c < NUM_CLASSES; c++) begin
          for (int n = 0; n < NODES; n++) begin
            if (showing[c][n]) continue;
            chosen = pick(c, n);
            if (chosen < 0) begin
              case (c)
                CLS_REQ: req_rx_valid[n] <= 1'b0;
                CLS_SNP: snp_rx_valid[n] <= 1'b0;
                default: rsp_rx_valid[n] <= 1'b0;
              endcase
              continue;
            end
            m = inbox[c][n][chosen];
            inbox[c][n].delete(chosen);
            showing[c][n] = 1'b1;
            net_ctl.delivered[c]++;
            net_ctl.in_flight--;
            case (c)
              CLS_REQ: begin
                req_rx_valid[n] <= 1'b1;
                req_rx_src[n*6+:6] <= 6'(m.src);
                req_rx_tag[n*8+:8] <= m.tag;
                req_rx_addr[n*40+:40] <= m.addr;
              end
              CLS_SNP: begin
                snp_rx_valid[n] <= 1'b1;
                snp_rx_src[n*6+:6] <= 6'(m.src);
                snp_rx_tag[n*8+:8] <= m.tag;
                snp_rx_addr[n*40+:40] <= m.addr;
              end
              default: begin
                rsp_rx_valid[n] <= 1'b1;
                rsp_rx_src[n*6+:6] <= 6'(m.src);
                rsp_rx_tag[n*8+:8] <= m.tag;
                rsp_rx_addr[n*40+:40] <= m.addr;
                rsp_rx_line[n] <= m.line;
                rsp_rx_data[n*512+:512] <= m.data;
              end
            endcase
          end
        end

        // send readies for the next cycle
        for (int n = 0; n < NODES; n++) begin
          req_ready_q[n] <= ready_draw(n);
          snp_ready_q[n] <= ready_draw(n);
          rsp_ready_q[n] <= ready_draw(n) && !net_ctl.rsp_send_stalled[n];
        end
      end
    end
  end

endmodule
