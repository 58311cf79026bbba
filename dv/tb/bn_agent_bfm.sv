module bn_agent_bfm (
    input int node,
    input logic clk,
    input logic rst_n,
    input logic running,
    input longint cycle,

    output logic req_tx_valid,
    input logic req_tx_ready,
    output logic [5:0] req_tx_dst,
    output logic [7:0] req_tx_tag,
    output logic [39:0] req_tx_addr,
    input logic req_rx_valid,
    output logic req_rx_ready,
    input logic [5:0] req_rx_src,
    input logic [7:0] req_rx_tag,
    input logic [39:0] req_rx_addr,

    output logic snp_tx_valid,
    input logic snp_tx_ready,
    output logic [63:0] snp_tx_mask,
    output logic [7:0] snp_tx_tag,
    output logic [39:0] snp_tx_addr,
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
  import bn_ref_pkg::*;
  import bn_tb_pkg::*;

  // node is a port rather than a parameter, so the C++ model holds one copy of this module
  /* verilator no_inline_module */

  bn_agent agent;

  logic [NUM_CLASSES-1:0] tx_valid;
  logic [NUM_CLASSES-1:0] tx_ready;
  logic [NUM_CLASSES-1:0] rx_valid;
  logic [NUM_CLASSES-1:0] rx_ready;

  bit rx_waiting[NUM_CLASSES];
  message_t rx_held[NUM_CLASSES];
  longint rx_first[NUM_CLASSES];

  assign tx_ready = {rsp_tx_ready, snp_tx_ready, req_tx_ready};
  assign rx_valid = {rsp_rx_valid, snp_rx_valid, req_rx_valid};
  assign req_tx_valid = tx_valid[CLS_REQ];
  assign snp_tx_valid = tx_valid[CLS_SNP];
  assign rsp_tx_valid = tx_valid[CLS_RSP];
  assign req_rx_ready = rx_ready[CLS_REQ];
  assign snp_rx_ready = rx_ready[CLS_SNP];
  assign rsp_rx_ready = rx_ready[CLS_RSP];

  function automatic string port_name(int cls);
    return $sformatf("node %0d %s", node, class_name(cls));
  endfunction

  function automatic message_t rx_fields(int cls);
    message_t m = agent.blank(cls);
    m.dst = node;
    case (cls)
      CLS_REQ: begin
        m.src  = req_rx_src;
        m.tag  = req_rx_tag;
        m.addr = req_rx_addr;
      end
      CLS_SNP: begin
        m.src  = snp_rx_src;
        m.tag  = snp_rx_tag;
        m.addr = snp_rx_addr;
      end
      default: begin
        m.src  = rsp_rx_src;
        m.tag  = rsp_rx_tag;
        m.addr = rsp_rx_addr;
        m.line = rsp_rx_line;
        m.data = rsp_rx_line ? rsp_rx_data : '0;
      end
    endcase
    return m;
  endfunction

  function automatic bit same_fields(message_t a, message_t b);
    return a.src == b.src && a.tag == b.tag && a.addr == b.addr && a.line == b.line &&
        a.data == b.data;
  endfunction

  task automatic idle_outputs();
    tx_valid = '0;
    rx_ready = '0;
    req_tx_dst = '0;
    req_tx_tag = '0;
    req_tx_addr = '0;
    snp_tx_mask = '0;
    snp_tx_tag = '0;
    snp_tx_addr = '0;
    rsp_tx_dst = '0;
    rsp_tx_tag = '0;
    rsp_tx_addr = '0;
    rsp_tx_line = 1'b0;
    rsp_tx_data = '0;
  endtask

  task automatic present();
    message_t m;

    for (int cls = 0; cls < NUM_CLASSES; cls++) begin
      tx_valid[cls] = agent.tx_queue[cls].size() != 0;
      case (agent.rx_mode[cls])
        RX_READY:  rx_ready[cls] = 1'b1;
        RX_RANDOM: rx_ready[cls] = $urandom_range(99) < agent.rx_percent[cls];
        default:   rx_ready[cls] = 1'b0;
      endcase
    end

    if (tx_valid[CLS_REQ]) begin
      m = agent.tx_queue[CLS_REQ][0];
      req_tx_dst = 6'(m.dst);
      req_tx_tag = m.tag;
      req_tx_addr = m.addr;
    end
    if (tx_valid[CLS_SNP]) begin
      m = agent.tx_queue[CLS_SNP][0];
      snp_tx_mask = m.mask;
      snp_tx_tag = m.tag;
      snp_tx_addr = m.addr;
    end
    if (tx_valid[CLS_RSP]) begin
      m = agent.tx_queue[CLS_RSP][0];
      rsp_tx_dst = 6'(m.dst);
      rsp_tx_tag = m.tag;
      rsp_tx_addr = m.addr;
      rsp_tx_line = m.line;
      rsp_tx_data = m.data;
    end
  endtask

  // drive at the falling edge so that the block samples settled values
  initial begin
    int seed;
    idle_outputs();
    @(negedge clk);
    if (!$value$plusargs("SEED=%d", seed)) seed = 1;
    void'($urandom(seed * 193 + node * 7 + 11));
    agent = agent_of(node);
    forever begin
      @(negedge clk or negedge rst_n);
      if (!rst_n) idle_outputs();
      else present();
    end
  end

  task automatic take_send(int cls);
    message_t m;
    if (agent.tx_queue[cls].size() == 0) begin
      fail({port_name(cls), " send accepted while nothing was offered"});
      return;
    end
    m = agent.tx_queue[cls].pop_front();
    m.accept_cycle = cycle;
    agent.tx_flits += flits_of(m);
    agent.tx_messages[cls]++;
    if (agent.logging) agent.tx_log.push_back(m);
    scoreboard.sent(cls, node, m.mask, m.dst, m.tag, m.addr, m.line, m.data, cycle);
  endtask

  task automatic watch_receive(int cls);
    message_t m = rx_fields(cls);

    if (!rx_valid[cls]) begin
      if (rx_waiting[cls]) begin
        fail({port_name(cls), " receive valid dropped before the transfer"});
        rx_waiting[cls] = 1'b0;
      end
      return;
    end

    if (!rx_waiting[cls]) begin
      rx_waiting[cls] = 1'b1;
      rx_first[cls] = cycle;
      rx_held[cls] = m;
    end else if (!same_fields(m, rx_held[cls])) begin
      fail($sformatf("%s fields changed while valid", port_name(cls)));
      rx_held[cls] = m;
    end

    if (rx_ready[cls]) begin
      m.valid_cycle   = rx_first[cls];
      m.accept_cycle  = cycle;
      rx_waiting[cls] = 1'b0;
      agent.rx_flits += flits_of(m);
      agent.rx_messages[cls]++;
      if (agent.logging) agent.rx_log.push_back(m);
      scoreboard.received(cls, node, m.src, m.tag, m.addr, m.line, m.data, rx_first[cls]);
    end
  endtask

  function automatic bit fields_unknown(int cls);
    case (cls)
      CLS_REQ: return $isunknown({req_rx_src, req_rx_tag, req_rx_addr});
      CLS_SNP: return $isunknown({snp_rx_src, snp_rx_tag, snp_rx_addr});
      default: begin
        if (rsp_rx_line === 1'b1 && $isunknown(rsp_rx_data)) return 1'b1;
        return $isunknown({rsp_rx_src, rsp_rx_tag, rsp_rx_addr, rsp_rx_line});
      end
    endcase
  endfunction

  // sample at the rising edge, as the block does
  always @(posedge clk) begin
    if (!rst_n) begin
      for (int cls = 0; cls < NUM_CLASSES; cls++) rx_waiting[cls] = 1'b0;
    end

    if (reset_checks && $isunknown({tx_ready, rx_valid})) begin
      fail($sformatf("node %0d: ready %b or valid %b unknown", node, tx_ready, rx_valid));
    end else if (!running) begin
      if (reset_checks && (tx_ready != '0 || rx_valid != '0)) begin
        fail($sformatf("node %0d: ready %b or valid %b before E2", node, tx_ready, rx_valid));
      end
    end else begin
      for (int cls = 0; cls < NUM_CLASSES; cls++) begin
        if (tx_valid[cls] && tx_ready[cls]) take_send(cls);
      end
      for (int cls = 0; cls < NUM_CLASSES; cls++) begin
        if (rx_valid[cls] && fields_unknown(cls)) begin
          fail({port_name(cls), " receive fields unknown while valid"});
        end
        watch_receive(cls);
      end
    end
  end

endmodule
