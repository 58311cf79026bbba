module bn_home_monitor (
    input int home,
    input var bn_home_ref_pkg::bn_home_ref model,
    input logic clk,
    input logic rst_n,

    input logic psel,
    input logic penable,
    input logic pwrite,
    input logic [11:0] paddr,
    input logic [31:0] pwdata,
    input logic [31:0] prdata,
    input logic pready,
    input logic pslverr,

    input logic req_rx_valid,
    input logic req_rx_ready,
    input logic [5:0] req_rx_src,
    input logic [7:0] req_rx_tag,
    input logic [39:0] req_rx_addr,

    input logic snp_tx_valid,
    input logic snp_tx_ready,
    input logic [63:0] snp_tx_mask,
    input logic [7:0] snp_tx_tag,
    input logic [39:0] snp_tx_addr,

    input logic rsp_tx_valid,
    input logic rsp_tx_ready,
    input logic [5:0] rsp_tx_dst,
    input logic [7:0] rsp_tx_tag,
    input logic [39:0] rsp_tx_addr,
    input logic rsp_tx_line,
    input logic [511:0] rsp_tx_data,

    input logic rsp_rx_valid,
    input logic rsp_rx_ready,
    input logic [5:0] rsp_rx_src,
    input logic [7:0] rsp_rx_tag,
    input logic [39:0] rsp_rx_addr,
    input logic rsp_rx_line,
    input logic [511:0] rsp_rx_data,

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
    input logic [4:0] mem_wr_rsp_id,

    output longint release_edge,
    output longint rules_broken
);
  timeunit 1ns; timeprecision 1ps;
  import bn_home_ref_pkg::*;

  /* verilator no_inline_module */

  longint edges = 0;
  int release_edges = 0;
  bit running;
  bit trace;

  // set by a test that sends more requests than MAX_OUT allows, to fill the intake queue
  bit intake_may_fill = 1'b0;

  longint rsp_offer_edge = -1;
  bit rsp_line_taken = 1'b0;
  longint mem_rd_rsp_wrong = 0;
  longint req_rx_low = 0;
  longint other_ready_low = 0;
  longint hold_broken = 0;
  longint reset_outputs_bad = 0;
  bit power_on_edge_seen = 1'b0;
  longint apb_start = 0;
  bit [575:0] last_snp;
  bit [575:0] last_rsp;
  bit [575:0] last_rd;
  bit [575:0] last_wr;
  bit snp_pending = 1'b0;
  bit rsp_pending = 1'b0;
  bit rd_pending = 1'b0;
  bit wr_pending = 1'b0;

  initial begin
    release_edge = -1;
    trace = $test$plusargs("TRACE");
  end

  assign rules_broken = hold_broken + reset_outputs_bad;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      release_edges <= 0;
    end else if (release_edges < 2) begin
      release_edges <= release_edges + 1;
    end
  end

  assign running = rst_n && release_edges >= 2;

  function automatic bit reset_outputs_low();
    return req_rx_ready === 1'b0 && rsp_rx_ready === 1'b0 && mem_rd_rsp_ready === 1'b0 &&
        mem_wr_rsp_ready === 1'b0 && snp_tx_valid === 1'b0 && rsp_tx_valid === 1'b0 &&
        mem_rd_req_valid === 1'b0 && mem_wr_req_valid === 1'b0 && pready === 1'b0;
  endfunction

  function automatic void report_reset_outputs(string when);
    reset_outputs_bad++;
    fail($sformatf(
         "home %0d, %s: a ready, send valid or pready is not low (%b%b%b%b %b%b%b%b %b)",
         home,
         when,
         req_rx_ready,
         rsp_rx_ready,
         mem_rd_rsp_ready,
         mem_wr_rsp_ready,
         snp_tx_valid,
         rsp_tx_valid,
         mem_rd_req_valid,
         mem_wr_req_valid,
         pready
         ));
  endfunction

  // a reset after power-on must drop the outputs at once
  always @(negedge rst_n) begin
    release_edge = -1;
    #(0.1ns);
    if (power_on_edge_seen && !reset_outputs_low()) begin
      report_reset_outputs("just after reset was asserted");
    end
    snp_pending = 1'b0;
    rsp_pending = 1'b0;
    rd_pending = 1'b0;
    wr_pending = 1'b0;
    rsp_offer_edge = -1;
    rsp_line_taken = 1'b0;
  end

  // events go to the model in the order inputs, then outputs
  always @(posedge clk) begin
    edges++;
    now = edges;

    // At power-on the outputs are low only after the first edge with rst_n low, because an
    // internal reset that starts low from a random state sees no falling edge.
    if (!running) begin
      if (power_on_edge_seen && !reset_outputs_low()) report_reset_outputs("reset");
      if (!rst_n) power_on_edge_seen = 1'b1;
    end else if (model != null) begin
      if (release_edges == 2 && release_edge < 0) begin
        release_edge = edges - 1;
        model.released(release_edge);
      end
      monitor_inputs();
      monitor_outputs();
      monitor_readies();
    end
  end

  function automatic void monitor_inputs();
    if (trace) trace_edge();
    if (req_rx_valid && req_rx_ready) model.on_req(req_rx_src, req_rx_tag, req_rx_addr);
    if (rsp_rx_valid && rsp_rx_ready) begin
      model.on_rsp_in(rsp_rx_src, rsp_rx_tag, rsp_rx_addr, rsp_rx_line, rsp_rx_data);
    end
    if (mem_rd_rsp_valid && mem_rd_rsp_ready) begin
      model.on_mem_read_data(mem_rd_rsp_id, mem_rd_rsp_data);
    end
    if (mem_wr_rsp_valid && mem_wr_rsp_ready) model.on_mem_write_done(mem_wr_rsp_id);
    if (psel && !penable) apb_start = edges - 1;
    if (psel && penable && pready) model.on_apb(pwrite, paddr, pwdata, prdata, pslverr, apb_start);
  endfunction

  // +TRACE prints every transfer at the home's ports
  function automatic void trace_edge();
    string at = $sformatf("%0d: home %0d", edges, home);
    if (req_rx_valid && req_rx_ready) begin
      $display("%s REQ  %s from %0d 0x%010h", at, req_name(req_rx_tag[7:5]), req_rx_src,
               req_rx_addr);
    end
    if (rsp_rx_valid && rsp_rx_ready) begin
      $display("%s RSP< %s.%0d from %0d 0x%010h line %0b", at, ack_name(rsp_rx_tag[7:5]),
               rsp_rx_tag[4:0], rsp_rx_src, rsp_rx_addr, rsp_rx_line);
    end
    if (snp_tx_valid && snp_tx_ready) begin
      $display("%s SNP  op %0d.%0d mask %016h 0x%010h", at, snp_tx_tag[7:5], snp_tx_tag[4:0],
               snp_tx_mask, snp_tx_addr);
    end
    if (rsp_tx_valid && rsp_tx_ready) begin
      $display("%s RSP> %s.%0d to %0d 0x%010h line %0b", at, rsp_name(rsp_tx_tag[7:5]),
               rsp_tx_tag[4:0], rsp_tx_dst, rsp_tx_addr, rsp_tx_line);
    end
    if (mem_rd_req_valid && mem_rd_req_ready) begin
      $display("%s MRD  id %0d 0x%010h", at, mem_rd_req_id, mem_rd_req_addr);
    end
    if (mem_rd_rsp_valid && mem_rd_rsp_ready) $display("%s MRD< id %0d", at, mem_rd_rsp_id);
    if (mem_wr_req_valid && mem_wr_req_ready) begin
      $display("%s MWR  id %0d 0x%010h", at, mem_wr_req_id, mem_wr_req_addr);
    end
    if (mem_wr_rsp_valid && mem_wr_rsp_ready) $display("%s MWR< id %0d", at, mem_wr_rsp_id);
  endfunction

  function automatic void check_hold(string port, bit pending, bit valid, bit [575:0] fields,
                                     bit [575:0] last);
    if (pending && !valid) begin
      hold_broken++;
      fail($sformatf("home %0d: %s valid dropped before its transfer", home, port));
    end else if (pending && fields != last) begin
      hold_broken++;
      fail($sformatf("home %0d: %s fields changed before the transfer", home, port));
    end
  endfunction

  function automatic void monitor_outputs();
    bit [575:0] fields;

    if ($isunknown({snp_tx_valid, rsp_tx_valid, mem_rd_req_valid, mem_wr_req_valid})) begin
      fail($sformatf("home %0d: a send valid is unknown", home));
    end

    fields = 576'({snp_tx_mask, snp_tx_tag, snp_tx_addr});
    check_hold("SNP send", snp_pending, snp_tx_valid, fields, last_snp);
    last_snp = fields;
    snp_pending = snp_tx_valid && !snp_tx_ready;
    if (snp_tx_valid && snp_tx_ready) model.on_snp(snp_tx_mask, snp_tx_tag, snp_tx_addr);

    // the data of an RSP without the line flag is unspecified
    fields = {
      rsp_tx_line ? rsp_tx_data : 512'd0, 64'({rsp_tx_dst, rsp_tx_tag, rsp_tx_addr, rsp_tx_line})
    };
    check_hold("RSP send", rsp_pending, rsp_tx_valid, fields, last_rsp);
    last_rsp = fields;
    if (rsp_tx_valid && rsp_offer_edge < 0) rsp_offer_edge = edges;
    if (rsp_tx_valid && rsp_tx_ready) begin
      model.on_rsp_out(rsp_tx_dst, rsp_tx_tag, rsp_tx_addr, rsp_tx_line, rsp_tx_data,
                       rsp_offer_edge);
      rsp_offer_edge = -1;
    end
    rsp_pending = rsp_tx_valid && !rsp_tx_ready;

    fields = 576'({mem_rd_req_addr, mem_rd_req_id});
    check_hold("memory read request", rd_pending, mem_rd_req_valid, fields, last_rd);
    last_rd = fields;
    rd_pending = mem_rd_req_valid && !mem_rd_req_ready;
    if (mem_rd_req_valid && mem_rd_req_ready) model.on_mem_read(mem_rd_req_addr, mem_rd_req_id);

    fields = {mem_wr_req_data, 64'({mem_wr_req_addr, mem_wr_req_id})};
    check_hold("memory write request", wr_pending, mem_wr_req_valid, fields, last_wr);
    last_wr = fields;
    wr_pending = mem_wr_req_valid && !mem_wr_req_ready;
    if (mem_wr_req_valid && mem_wr_req_ready) begin
      model.on_mem_write(mem_wr_req_addr, mem_wr_req_id, mem_wr_req_data);
    end
  endfunction

  // readies after reset: REQ receive is never full with caches that keep the rules
  function automatic void monitor_readies();
    if (req_rx_ready !== 1'b1 && !intake_may_fill) begin
      req_rx_low++;
      if (req_rx_low <= 3) begin
        fail($sformatf("home %0d: req_rx_ready low although no cache exceeds MAX_OUT", home));
      end
    end
    if (rsp_rx_ready !== 1'b1 || mem_wr_rsp_ready !== 1'b1) begin
      other_ready_low++;
      if (other_ready_low <= 3) begin
        fail($sformatf("home %0d: rsp_rx_ready or mem_wr_rsp_ready low after reset", home));
      end
    end
    if (mem_rd_rsp_ready !== !rsp_line_taken) begin
      mem_rd_rsp_wrong++;
      if (mem_rd_rsp_wrong <= 3) begin
        fail($sformatf(
             "home %0d: mem_rd_rsp_ready %b, a line RSP was %0staken at the previous edge",
             home,
             mem_rd_rsp_ready,
             rsp_line_taken ? "" : "not "
             ));
      end
    end
    rsp_line_taken = rsp_rx_valid && rsp_rx_ready && rsp_rx_line;
  endfunction

endmodule
