// Delivery at the switch, seen at the agent ports: every message accepted before the tables switch
// has reached its destination's receive port by then. Copies are counted per class, a snoop once
// for each node of its mask inside the mesh, and malformed sends, which are dropped, not at all.
module bn_deliver_chk (
    clk,
    rs_rst_n,
    bc_switch,
    req_tx_valid,
    req_tx_ready,
    req_tx_dst,
    snp_tx_valid,
    snp_tx_ready,
    snp_tx_mask,
    rsp_tx_valid,
    rsp_tx_ready,
    rsp_tx_dst,
    req_rx_valid,
    req_rx_ready,
    snp_rx_valid,
    snp_rx_ready,
    rsp_rx_valid,
    rsp_rx_ready
);

  parameter int MESH_X = 4;
  parameter int MESH_Y = 4;
  parameter int MESH_Z = 4;

  /* verilator lint_off UNUSEDPARAM */
  `include "bn_defs.vh"
  `include "bn_mesh.vh"
  /* verilator lint_on UNUSEDPARAM */

  localparam logic [MASK_W-1:0] IN_MESH = {MASK_W{1'b1}} >> (MASK_W - NODES);

  input logic clk;
  input logic rs_rst_n;
  input logic [NODES-1:0] bc_switch;
  input logic [NODES-1:0] req_tx_valid;
  input logic [NODES-1:0] req_tx_ready;
  input logic [NODES*NODE_W-1:0] req_tx_dst;
  input logic [NODES-1:0] snp_tx_valid;
  input logic [NODES-1:0] snp_tx_ready;
  input logic [NODES*MASK_W-1:0] snp_tx_mask;
  input logic [NODES-1:0] rsp_tx_valid;
  input logic [NODES-1:0] rsp_tx_ready;
  input logic [NODES*NODE_W-1:0] rsp_tx_dst;
  input logic [NODES-1:0] req_rx_valid;
  input logic [NODES-1:0] req_rx_ready;
  input logic [NODES-1:0] snp_rx_valid;
  input logic [NODES-1:0] snp_rx_ready;
  input logic [NODES-1:0] rsp_rx_valid;
  input logic [NODES-1:0] rsp_rx_ready;

  // copies accepted at the send ports and taken at the receive ports in this cycle, and messages
  // waiting at a receive port now
  int req_sent, snp_sent, rsp_sent;
  int req_taken, snp_taken, rsp_taken;
  int req_shown, snp_shown, rsp_shown;

  always_comb begin
    req_sent = 0;
    snp_sent = 0;
    rsp_sent = 0;
    for (int n = 0; n < NODES; n++) begin
      if (req_tx_valid[n] && req_tx_ready[n] && int'(req_tx_dst[n*NODE_W+:NODE_W]) < NODES)
        req_sent++;
      if (snp_tx_valid[n] && snp_tx_ready[n])
        snp_sent += $countones(snp_tx_mask[n*MASK_W+:MASK_W] & IN_MESH);
      if (rsp_tx_valid[n] && rsp_tx_ready[n] && int'(rsp_tx_dst[n*NODE_W+:NODE_W]) < NODES)
        rsp_sent++;
    end
    req_taken = $countones(req_rx_valid & req_rx_ready);
    snp_taken = $countones(snp_rx_valid & snp_rx_ready);
    rsp_taken = $countones(rsp_rx_valid & rsp_rx_ready);
    req_shown = $countones(req_rx_valid);
    snp_shown = $countones(snp_rx_valid);
    rsp_shown = $countones(rsp_rx_valid);
  end

  // copies accepted and not yet taken, up to the last cycle
  int req_open, snp_open, rsp_open;

  always_ff @(posedge clk or negedge rs_rst_n) begin
    if (!rs_rst_n) begin
      req_open <= 0;
      snp_open <= 0;
      rsp_open <= 0;
    end else begin
      req_open <= req_open + req_sent - req_taken;
      snp_open <= snp_open + snp_sent - snp_taken;
      rsp_open <= rsp_open + rsp_sent - rsp_taken;
    end
  end

  // nothing is taken that was not sent
  a_deliver_no_extra :
  assert property (@(posedge clk) disable iff (!rs_rst_n)
      req_shown <= req_open && snp_shown <= snp_open && rsp_shown <= rsp_open)
  else
    $error(
        "bn_deliver_chk: more messages at the receive ports than were sent (REQ %0d of %0d, SNP %0d of %0d, RSP %0d of %0d)",
        req_shown,
        req_open,
        snp_shown,
        snp_open,
        rsp_shown,
        rsp_open
    );

  // every message accepted before the switch waits at, or has passed, its receive port
  a_deliver_at_switch :
  assert property (@(posedge clk) disable iff (!rs_rst_n)
      bc_switch != '0 |-> req_open == req_shown && snp_open == snp_shown && rsp_open == rsp_shown)
  else
    $error(
        "bn_deliver_chk: tables switch with messages on their way (REQ %0d, SNP %0d, RSP %0d)",
        req_open - req_shown,
        snp_open - snp_shown,
        rsp_open - rsp_shown
    );

endmodule

bind bn_noc bn_deliver_chk #(
    .MESH_X(MESH_X),
    .MESH_Y(MESH_Y),
    .MESH_Z(MESH_Z)
) u_deliver_chk (
    .clk         (clk),
    .rs_rst_n    (rs_rst_n),
    .bc_switch   (bc_switch),
    .req_tx_valid(req_tx_valid),
    .req_tx_ready(req_tx_ready),
    .req_tx_dst  (req_tx_dst),
    .snp_tx_valid(snp_tx_valid),
    .snp_tx_ready(snp_tx_ready),
    .snp_tx_mask (snp_tx_mask),
    .rsp_tx_valid(rsp_tx_valid),
    .rsp_tx_ready(rsp_tx_ready),
    .rsp_tx_dst  (rsp_tx_dst),
    .req_rx_valid(req_rx_valid),
    .req_rx_ready(req_rx_ready),
    .snp_rx_valid(snp_rx_valid),
    .snp_rx_ready(snp_rx_ready),
    .rsp_rx_valid(rsp_rx_valid),
    .rsp_rx_ready(rsp_rx_ready)
);
