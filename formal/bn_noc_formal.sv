module bn_noc_formal (
    clk,
    snp_valid,
    snp_mask,
    req_valid,
    req_dst,
    rsp_valid,
    rsp_dst,
    rsp_line,
    mark,
    rx_ready,
    go_start,
    pick_source,
    pick_mask
);

  parameter MESH_X = 2;
  parameter MESH_Y = 2;
  parameter MESH_Z = 2;

  // MCAST follows one multicast, DRAIN lets every node send and issues one GO
  parameter MCAST = 1;

  // REACH turns the goal of the job into the only assertion, so that its
  // failure within the bound shows the bound is deep enough (2 picks the
  // drain goal with a line body waiting in its source NI)
  parameter REACH = 0;

  // receive stall cycles allowed in the multicast job
  parameter STALL_MAX = 0;

  // the drain job also sends RSPs and follows one marked message
  parameter RSP_TRAFFIC = 0;

  `include "bn_defs.vh"
  `include "bn_mesh.vh"
  `include "bn_regs.vh"

  localparam NODE_BITS = $clog2(NODES);
  localparam MESH_PORTS = NUM_PORTS - 1;

  // zero-load delivery of a snoop: 4 cycles per hop plus 4, three hops at most
  localparam MAX_HOPS = (MESH_X - 1) + (MESH_Y - 1) + (MESH_Z - 1);
  localparam DELIVER_MAX = 4 * MAX_HOPS + 4;

  input clk;
  input [NODES-1:0] snp_valid;
  input [NODES*NODES-1:0] snp_mask;
  input [NODES-1:0] req_valid;
  input [NODES*NODE_BITS-1:0] req_dst;
  input [NODES-1:0] rsp_valid;
  input [NODES*NODE_BITS-1:0] rsp_dst;
  input [NODES-1:0] rsp_line;
  input [3*NODES-1:0] mark;
  input [NODES-1:0] rx_ready;
  input go_start;
  input [NODE_BITS-1:0] pick_source;
  input [NODES-1:0] pick_mask;

  // Reset, the sender of the followed snoop and the ties of the multicast job are driven
  // rather than assumed, so that they reach the model as constants, not as constraints.
  logic rst_n;
  logic [NODES-1:0] ready;
  logic sent;

  // agent ports
  logic [NODES-1:0] snp_tx_valid;
  wire [NODES-1:0] snp_tx_ready;
  logic [NODES*MASK_W-1:0] snp_tx_mask;
  wire [NODES-1:0] snp_rx_valid;
  wire [NODES*NODE_W-1:0] snp_rx_src;
  logic [NODES-1:0] req_tx_valid;
  wire [NODES-1:0] req_tx_ready;
  logic [NODES*NODE_W-1:0] req_tx_dst;
  wire [NODES-1:0] req_rx_valid;
  logic [NODES-1:0] rsp_tx_valid;
  wire [NODES-1:0] rsp_tx_ready;
  logic [NODES*NODE_W-1:0] rsp_tx_dst;
  wire [NODES-1:0] rsp_rx_valid;

  // tag bit 0 marks the one message that the drain job follows
  logic [NODES-1:0] req_mark;
  logic [NODES-1:0] snp_mark;
  logic [NODES-1:0] rsp_mark;
  logic [NODES*TAG_W-1:0] req_tx_tag;
  logic [NODES*TAG_W-1:0] snp_tx_tag;
  logic [NODES*TAG_W-1:0] rsp_tx_tag;
  wire [NODES*TAG_W-1:0] req_rx_tag;
  wire [NODES*TAG_W-1:0] snp_rx_tag;
  wire [NODES*TAG_W-1:0] rsp_rx_tag;

  // other payload outputs are not observed
  wire [NODES*ADDR_W-1:0] unused_addr;

  // APB master
  logic psel;
  logic penable;
  logic pwrite;
  logic [APB_ADDR_W-1:0] paddr;
  logic [APB_DATA_W-1:0] pwdata;
  wire [APB_DATA_W-1:0] prdata;
  wire pready;
  wire pslverr;

  bn_noc #(
      .MESH_X(MESH_X),
      .MESH_Y(MESH_Y),
      .MESH_Z(MESH_Z)
  ) u_noc (
      .clk(clk),
      .rst_n(rst_n),
      .psel(psel),
      .penable(penable),
      .pwrite(pwrite),
      .paddr(paddr),
      .pwdata(pwdata),
      .prdata(prdata),
      .pready(pready),
      .pslverr(pslverr),
      .req_tx_valid(req_tx_valid),
      .req_tx_ready(req_tx_ready),
      .req_tx_dst(req_tx_dst),
      .req_tx_tag(req_tx_tag),
      .req_tx_addr('0),
      .req_rx_valid(req_rx_valid),
      .req_rx_ready(ready),
      .req_rx_src(),
      .req_rx_tag(req_rx_tag),
      .req_rx_addr(),
      .snp_tx_valid(snp_tx_valid),
      .snp_tx_ready(snp_tx_ready),
      .snp_tx_mask(snp_tx_mask),
      .snp_tx_tag(snp_tx_tag),
      .snp_tx_addr('0),
      .snp_rx_valid(snp_rx_valid),
      .snp_rx_ready(ready),
      .snp_rx_src(snp_rx_src),
      .snp_rx_tag(snp_rx_tag),
      .snp_rx_addr(unused_addr),
      .rsp_tx_valid(rsp_tx_valid),
      .rsp_tx_ready(rsp_tx_ready),
      .rsp_tx_dst(rsp_tx_dst),
      .rsp_tx_tag(rsp_tx_tag),
      .rsp_tx_addr('0),
      .rsp_tx_line(rsp_line),
      .rsp_tx_data('0),
      .rsp_rx_valid(rsp_rx_valid),
      .rsp_rx_ready(ready),
      .rsp_rx_src(),
      .rsp_rx_tag(rsp_rx_tag),
      .rsp_rx_addr(),
      .rsp_rx_line(),
      .rsp_rx_data()
  );

  // reset in the first two cycles only
  reg [1:0] start_count = 2'd0;

  always @(posedge clk) begin
    if (start_count != 2'd3) start_count <= start_count + 2'd1;
  end

  assign rst_n = start_count >= 2'd2;
  assign ready = (MCAST && STALL_MAX == 0) ? '1 : rx_ready;

  // picked in the first cycle and held: the source and mask of the followed snoop, or the
  // destination node of the marked message in the drain job
  logic [NODE_BITS-1:0] source_q;
  logic [NODES-1:0] mask_q;
  wire [NODE_BITS-1:0] source = start_count == 2'd0 ? pick_source : source_q;
  wire [NODES-1:0] mask = start_count == 2'd0 ? pick_mask : mask_q;

  always_ff @(posedge clk) begin
    source_q <= source;
    mask_q   <= mask;
  end

  // senders hold valid and fields until the transfer
  logic [NODES-1:0] snp_wait;
  logic [NODES-1:0] req_wait;
  logic [NODES-1:0] rsp_wait;
  logic [NODES*NODES-1:0] snp_mask_q;
  logic [NODES*NODE_BITS-1:0] req_dst_q;
  logic [NODES*NODE_BITS-1:0] rsp_dst_q;
  logic [NODES-1:0] rsp_line_q;
  logic [3*NODES-1:0] mark_q;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      snp_wait <= '0;
      req_wait <= '0;
      rsp_wait <= '0;
    end else begin
      snp_wait <= snp_tx_valid & ~snp_tx_ready;
      req_wait <= req_tx_valid & ~req_tx_ready;
      rsp_wait <= rsp_tx_valid & ~rsp_tx_ready;
    end
    snp_mask_q <= snp_mask;
    req_dst_q  <= req_dst;
    rsp_dst_q  <= rsp_dst;
    rsp_line_q <= rsp_line;
    mark_q     <= mark;
  end

  always_comb begin
    for (int n = 0; n < NODES; n++) begin
      if (MCAST) begin
        snp_tx_valid[n] = rst_n && !sent && n == source;
        snp_tx_mask[n*MASK_W+:MASK_W] = MASK_W'(mask);
        req_tx_valid[n] = 1'b0;
        rsp_tx_valid[n] = 1'b0;
      end else begin
        snp_tx_valid[n] = snp_valid[n];
        snp_tx_mask[n*MASK_W+:MASK_W] = MASK_W'(snp_mask[n*NODES+:NODES]);
        req_tx_valid[n] = req_valid[n];
        rsp_tx_valid[n] = RSP_TRAFFIC && rsp_valid[n];
      end
      req_tx_dst[n*NODE_W+:NODE_W] = NODE_W'(req_dst[n*NODE_BITS+:NODE_BITS]);
      rsp_tx_dst[n*NODE_W+:NODE_W] = NODE_W'(rsp_dst[n*NODE_BITS+:NODE_BITS]);
      req_mark[n] = !MCAST && RSP_TRAFFIC && mark[n];
      snp_mark[n] = !MCAST && RSP_TRAFFIC && mark[NODES+n];
      rsp_mark[n] = !MCAST && RSP_TRAFFIC && mark[2*NODES+n];
      req_tx_tag[n*TAG_W+:TAG_W] = TAG_W'(req_mark[n]);
      snp_tx_tag[n*TAG_W+:TAG_W] = TAG_W'(snp_mark[n]);
      rsp_tx_tag[n*TAG_W+:TAG_W] = TAG_W'(rsp_mark[n]);
      if (snp_wait[n] && !MCAST) begin
        assume (snp_valid[n]);
        assume (snp_mask[n*NODES+:NODES] == snp_mask_q[n*NODES+:NODES]);
        assume (mark[NODES+n] == mark_q[NODES+n]);
      end
      if (req_wait[n] && !MCAST) begin
        assume (req_valid[n]);
        assume (req_dst[n*NODE_BITS+:NODE_BITS] == req_dst_q[n*NODE_BITS+:NODE_BITS]);
        assume (mark[n] == mark_q[n]);
      end
      if (rsp_wait[n] && !MCAST && RSP_TRAFFIC) begin
        assume (rsp_valid[n]);
        assume (rsp_dst[n*NODE_BITS+:NODE_BITS] == rsp_dst_q[n*NODE_BITS+:NODE_BITS]);
        assume (rsp_line[n] == rsp_line_q[n]);
        assume (mark[2*NODES+n] == mark_q[2*NODES+n]);
      end
    end
  end

  // one GO to EPOCH_CMD, as a setup and an access phase
  logic go_setup;
  logic go_access;
  logic go_done;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      go_setup  <= 1'b0;
      go_access <= 1'b0;
      go_done   <= 1'b0;
    end else if (go_setup) begin
      go_setup  <= 1'b0;
      go_access <= 1'b1;
    end else if (go_access) begin
      if (pready) begin
        go_access <= 1'b0;
        go_done   <= 1'b1;
      end
    end else if (go_start && !go_done && !MCAST) begin
      go_setup <= 1'b1;
    end
  end

  always_comb begin
    psel = go_setup || go_access;
    penable = go_access;
    pwrite = 1'b1;
    paddr = REG_EPOCH_CMD;
    pwdata = EPOCH_CMD_GO;
  end

  // tile state seen through the grid
  logic [NODES-1:0] tile_busy;
  logic [NODES-1:0] tile_switch;
  logic [NODES-1:0] link_valid;
  logic [NODES-1:0] body_busy;

  genvar gn;
  generate
    for (gn = 0; gn < NODES; gn++) begin : g_tile
      assign tile_busy[gn] = u_noc.g_node[gn].u_tile.rt_busy | u_noc.g_node[gn].u_tile.ni_busy |
          (u_noc.g_node[gn].u_tile.tl_rq_count != '0);
      assign tile_switch[gn] = u_noc.g_node[gn].u_tile.bc_switch;
      assign link_valid[gn] = |u_noc.g_node[gn].u_tile.lo_valid_lk;
      assign body_busy[gn] = u_noc.g_node[gn].u_tile.u_ni.ni_rsp_busy;
    end
  endgenerate

  generate
    if (MCAST) begin : g_mcast
      // one snoop from one source, no other traffic
      logic [5:0] age;
      logic [4:0] stalls;
      logic [4:0] stalls_sent;
      logic [NODES-1:0] got;
      logic [NODES-1:0] got_q;
      logic [NODES-1:0] extra;

      // The network is idle until the snoop is accepted, so its state at the send does not
      // depend on when the send comes. The source offers it from the end of reset on.
      always_comb begin
        assume (mask != '0);
        assume (ready == '1 || stalls < STALL_MAX);
      end

      always_ff @(posedge clk) begin
        if (!rst_n) begin
          sent <= 1'b0;
          age <= '0;
          stalls <= '0;
          stalls_sent <= '0;
          got <= '0;
          got_q <= '0;
          extra <= '0;
        end else begin
          if (snp_tx_valid[source] && snp_tx_ready[source]) sent <= 1'b1;
          if (sent && age != '1) age <= age + 1'b1;
          if (ready != '1) stalls <= stalls + 1'b1;
          if (sent && ready != '1) stalls_sent <= stalls_sent + 1'b1;
          got_q <= got;
          for (int n = 0; n < NODES; n++) begin
            if (snp_rx_valid[n] && ready[n]) begin
              got[n]   <= 1'b1;
              extra[n] <= got[n];
            end
          end
        end
      end

      logic [NODES-1:0] src_ok;

      always_comb begin
        for (int n = 0; n < NODES; n++) begin
          src_ok[n] = !snp_rx_valid[n] || snp_rx_src[n*NODE_W+:NODE_W] == NODE_W'(source);
        end
      end

      if (!REACH) begin : g_check
        fv_once :
        assert property (@(posedge clk) !rst_n || extra == '0);

        fv_only_masked :
        assert property (@(posedge clk) !rst_n || (got & ~mask) == '0);

        fv_from_source :
        assert property (@(posedge clk) !rst_n || src_ok == '1);

        fv_other_classes_quiet :
        assert property (@(posedge clk) !rst_n || (req_rx_valid == '0 && rsp_rx_valid == '0));

        // every receive stall delays the last copy by one cycle at most
        fv_all_reached :
        assert property (@(posedge clk) !rst_n || age <= DELIVER_MAX + stalls_sent || got == mask);
      end else begin : g_reach
        // with stalls the last copy must also come as late as the deadline allows
        fv_reach_broadcast :
        assert property (@(posedge clk) !rst_n ||
          !(got == '1 && mask == '1 && source == '1 && stalls_sent == STALL_MAX &&
            (STALL_MAX == 0 || (got_q != '1 && age == DELIVER_MAX + STALL_MAX))));
      end
    end else begin : g_drain
      // any node sends REQs, tree snoops and, with RSP_TRAFFIC, RSPs, and one GO drains the
      // network
      assign sent = 1'b0;

      logic drain_seen;

      // One accepted message of any class is marked and followed to the node held in source.
      // Because the choice is free, every message sent before the GO is followed in some trace.
      logic watch_sent;
      logic watch_got;
      logic [NODES-1:0] mark_taken;
      logic [NODES-1:0] mark_seen;

      always_comb begin
        assume ($countones({req_mark, snp_mark, rsp_mark}) <= 1);
        if (watch_sent) assume ({req_mark, snp_mark, rsp_mark} == '0);
        for (int n = 0; n < NODES; n++) begin
          if (req_mark[n]) assume (req_dst[n*NODE_BITS+:NODE_BITS] == source);
          if (rsp_mark[n]) assume (rsp_dst[n*NODE_BITS+:NODE_BITS] == source);
          if (snp_mark[n]) assume (snp_mask[n*NODES+source]);
          mark_taken[n] = (req_mark[n] && req_tx_valid[n] && req_tx_ready[n]) ||
              (snp_mark[n] && snp_tx_valid[n] && snp_tx_ready[n]) ||
              (rsp_mark[n] && rsp_tx_valid[n] && rsp_tx_ready[n]);
          mark_seen[n] = ready[n] &&
              ((req_rx_valid[n] && req_rx_tag[n*TAG_W]) ||
               (snp_rx_valid[n] && snp_rx_tag[n*TAG_W]) ||
               (rsp_rx_valid[n] && rsp_rx_tag[n*TAG_W]));
        end
      end

      // a line RSP whose body still waits in its source NI when the GO completes
      logic body_seen;

      always_ff @(posedge clk) begin
        if (!rst_n) begin
          drain_seen <= 1'b0;
          body_seen  <= 1'b0;
          watch_sent <= 1'b0;
          watch_got  <= 1'b0;
        end else begin
          if (go_done && tile_busy != '0) drain_seen <= 1'b1;
          if (go_access && pready && body_busy != '0) body_seen <= 1'b1;
          if (mark_taken != '0) watch_sent <= 1'b1;
          if (mark_seen[source]) watch_got <= 1'b1;
        end
      end

      if (!REACH) begin : g_check
        fv_switch_drained :
        assert property (@(posedge clk) !rst_n || tile_switch == '0 ||
          (tile_busy == '0 && link_valid == '0));

        fv_switch_together :
        assert property (@(posedge clk) !rst_n || tile_switch == '0 || tile_switch == '1);

        // seen at the agent ports, so that it does not rest on the busy terms
        if (RSP_TRAFFIC) begin : g_delivered
          fv_switch_delivered :
          assert property (@(posedge clk) !rst_n || tile_switch == '0 || !watch_sent || watch_got);
        end
      end else if (REACH == 1) begin : g_reach
        fv_reach_switch :
        assert property (@(posedge clk) !rst_n || !(tile_switch == '1 && drain_seen));
      end else begin : g_reach_body
        fv_reach_body :
        assert property (@(posedge clk) !rst_n || !(tile_switch == '1 && body_seen));
      end
    end
  endgenerate

endmodule
