module bn_mcast_chk (
    clk,
    rs_rst_n,
    bc_switch,
    snp_tx_valid,
    snp_tx_ready,
    snp_tx_mask,
    snp_tx_tag,
    snp_tx_addr,
    snp_rx_valid,
    snp_rx_ready,
    snp_rx_src,
    snp_rx_tag,
    snp_rx_addr
);

  parameter int MESH_X = 4;
  parameter int MESH_Y = 4;
  parameter int MESH_Z = 4;

  /* verilator lint_off UNUSEDPARAM */
  `include "bn_defs.vh"
  `include "bn_mesh.vh"
  /* verilator lint_on UNUSEDPARAM */

  localparam int NODE_BITS = $clog2(NODES);
  localparam logic [MASK_W-1:0] IN_MESH = {MASK_W{1'b1}} >> (MASK_W - NODES);

  input logic clk;
  input logic rs_rst_n;
  input logic [NODES-1:0] bc_switch;
  input logic [NODES-1:0] snp_tx_valid;
  input logic [NODES-1:0] snp_tx_ready;
  input logic [NODES*MASK_W-1:0] snp_tx_mask;
  input logic [NODES*TAG_W-1:0] snp_tx_tag;
  input logic [NODES*ADDR_W-1:0] snp_tx_addr;
  input logic [NODES-1:0] snp_rx_valid;
  input logic [NODES-1:0] snp_rx_ready;
  input logic [NODES*NODE_W-1:0] snp_rx_src;
  input logic [NODES*TAG_W-1:0] snp_rx_tag;
  input logic [NODES*ADDR_W-1:0] snp_rx_addr;

  // no flit anywhere in the mesh, the network interfaces included
  logic [NODES-1:0] tile_busy;

  for (genvar n = 0; n < NODES; n++) begin : g_tile
    assign tile_busy[n] = g_node[n].u_tile.rt_busy || g_node[n].u_tile.ni_busy ||
        g_node[n].u_tile.tl_rq_count != '0;
  end

  wire idle = tile_busy == '0;

  // One snoop is followed at a time, picked in turn among the sources. It is told apart by source,
  // tag and address, so a second send of the same three from its source ends the follow.
  logic tracking;
  logic [NODE_W-1:0] track_src;
  logic [MASK_W-1:0] track_mask;
  logic [TAG_W-1:0] track_tag;
  logic [ADDR_W-1:0] track_addr;
  logic [MASK_W-1:0] got;

  // once every masked node has its copy, a late duplicate is looked for until the mesh is idle
  logic watching;
  logic [NODE_W-1:0] watch_src;
  logic [TAG_W-1:0] watch_tag;
  logic [ADDR_W-1:0] watch_addr;

  logic [NODE_BITS-1:0] turn;
  logic pick;
  logic [NODE_BITS-1:0] pick_node;
  logic resend;
  logic watch_resend;
  logic [NODES-1:0] arrive;
  logic [NODES-1:0] arrive_late;

  always_comb begin
    pick = 1'b0;
    pick_node = '0;
    for (int k = NODES - 1; k >= 0; k--) begin
      logic [NODE_BITS-1:0] node;
      node = turn + NODE_BITS'(k);
      if (snp_tx_valid[node] && snp_tx_ready[node] &&
          (snp_tx_mask[node*MASK_W+:MASK_W] & IN_MESH) != '0) begin
        pick = 1'b1;
        pick_node = node;
      end
    end

    resend = tracking && snp_tx_valid[track_src] && snp_tx_ready[track_src] &&
        snp_tx_tag[track_src*TAG_W+:TAG_W] == track_tag &&
        snp_tx_addr[track_src*ADDR_W+:ADDR_W] == track_addr;
    watch_resend = watching && snp_tx_valid[watch_src] && snp_tx_ready[watch_src] &&
        snp_tx_tag[watch_src*TAG_W+:TAG_W] == watch_tag &&
        snp_tx_addr[watch_src*ADDR_W+:ADDR_W] == watch_addr;

    for (int n = 0; n < NODES; n++) begin
      logic take;
      logic [NODE_W-1:0] src;
      logic [TAG_W-1:0] tag;
      logic [ADDR_W-1:0] addr;
      take = snp_rx_valid[n] && snp_rx_ready[n];
      src = snp_rx_src[n*NODE_W+:NODE_W];
      tag = snp_rx_tag[n*TAG_W+:TAG_W];
      addr = snp_rx_addr[n*ADDR_W+:ADDR_W];
      arrive[n] = tracking && take && src == track_src && tag == track_tag && addr == track_addr;
      arrive_late[n] = watching && take && src == watch_src && tag == watch_tag &&
          addr == watch_addr;
    end
  end

  wire [MASK_W-1:0] arrive_mask = MASK_W'(arrive);
  wire [MASK_W-1:0] got_next = got | arrive_mask;
  wire complete = tracking && got_next == track_mask;

  always_ff @(posedge clk or negedge rs_rst_n) begin
    if (!rs_rst_n) begin
      tracking <= 1'b0;
      watching <= 1'b0;
      got <= '0;
      turn <= '0;
    end else begin
      got <= got_next;
      if (complete) begin
        watching   <= 1'b1;
        watch_src  <= track_src;
        watch_tag  <= track_tag;
        watch_addr <= track_addr;
      end else if (idle || watch_resend) begin
        watching <= 1'b0;
      end

      if (!tracking && pick) begin
        tracking <= 1'b1;
        track_src <= NODE_W'(pick_node);
        track_mask <= snp_tx_mask[pick_node*MASK_W+:MASK_W] & IN_MESH;
        track_tag <= snp_tx_tag[pick_node*TAG_W+:TAG_W];
        track_addr <= snp_tx_addr[pick_node*ADDR_W+:ADDR_W];
        got <= '0;
        turn <= pick_node + 1'b1;
      end else if (complete || resend || (tracking && idle)) begin
        tracking <= 1'b0;
      end
    end
  end

  // first node at fault, for the messages
  function automatic int first_set(input logic [NODES-1:0] bits);
    for (int n = 0; n < NODES; n++) begin
      if (bits[n]) return n;
    end
    return -1;
  endfunction

  wire [NODES-1:0] outside = arrive & ~track_mask[NODES-1:0];
  wire [NODES-1:0] again = (arrive & got[NODES-1:0]) | arrive_late;
  wire [NODES-1:0] missing = track_mask[NODES-1:0] & ~got[NODES-1:0];

  a_mcast_only_masked :
  assert property (@(posedge clk) disable iff (!rs_rst_n) outside == '0)
  else
    $error(
        "bn_mcast_chk: node %0d got snoop tag %h from node %0d outside its mask %h",
        first_set(
            $sampled(outside)
        ),
        $sampled(
            track_tag
        ),
        $sampled(
            track_src
        ),
        $sampled(
            track_mask
        )
    );

  a_mcast_once :
  assert property (@(posedge clk) disable iff (!rs_rst_n) again == '0)
  else
    $error(
        "bn_mcast_chk: node %0d got a second copy of a snoop from node %0d",
        first_set(
            $sampled(again)
        ),
        $sampled(
            arrive_late != '0 ? watch_src : track_src
        )
    );

  // once the mesh holds no flit every masked node has its copy
  a_mcast_all_reached :
  assert property (@(posedge clk) disable iff (!rs_rst_n) !(tracking && idle) || missing == '0)
  else
    $error(
        "bn_mcast_chk: mesh idle, snoop tag %h from node %0d missing at nodes %h",
        $sampled(
            track_tag
        ),
        $sampled(
            track_src
        ),
        $sampled(
            missing
        )
    );

  // a followed snoop is released once complete, so none is left when the tables switch
  a_mcast_done_at_switch :
  assert property (@(posedge clk) disable iff (!rs_rst_n) !(tracking && bc_switch != '0))
  else
    $error(
        "bn_mcast_chk: tables switch before snoop tag %h from node %0d reached nodes %h",
        $sampled(
            track_tag
        ),
        $sampled(
            track_src
        ),
        $sampled(
            missing
        )
    );

endmodule

bind bn_noc bn_mcast_chk #(
    .MESH_X(MESH_X),
    .MESH_Y(MESH_Y),
    .MESH_Z(MESH_Z)
) u_mcast_chk (
    .clk         (clk),
    .rs_rst_n    (rs_rst_n),
    .bc_switch   (bc_switch),
    .snp_tx_valid(snp_tx_valid),
    .snp_tx_ready(snp_tx_ready),
    .snp_tx_mask (snp_tx_mask),
    .snp_tx_tag  (snp_tx_tag),
    .snp_tx_addr (snp_tx_addr),
    .snp_rx_valid(snp_rx_valid),
    .snp_rx_ready(snp_rx_ready),
    .snp_rx_src  (snp_rx_src),
    .snp_rx_tag  (snp_rx_tag),
    .snp_rx_addr (snp_rx_addr)
);
