module bn_noc_formal (
    clk,
    rst_n,
    snp_valid,
    snp_mask,
    req_valid,
    req_dst,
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
  // failure within the bound shows the bound is deep enough
  parameter REACH = 0;

  `include "bn_defs.vh"
  `include "bn_mesh.vh"
  `include "bn_regs.vh"

  localparam NODE_BITS = $clog2(NODES);
  localparam MESH_PORTS = NUM_PORTS - 1;

  // zero-load delivery of a snoop: 4 cycles per hop plus 4, three hops at most
  localparam MAX_HOPS = (MESH_X - 1) + (MESH_Y - 1) + (MESH_Z - 1);
  localparam DELIVER_MAX = 4 * MAX_HOPS + 4;

  input clk;
  input rst_n;
  input [NODES-1:0] snp_valid;
  input [NODES*NODES-1:0] snp_mask;
  input [NODES-1:0] req_valid;
  input [NODES*NODE_BITS-1:0] req_dst;
  input [NODES-1:0] rx_ready;
  input go_start;
  input [NODE_BITS-1:0] pick_source;
  input [NODES-1:0] pick_mask;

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
  wire [NODES-1:0] rsp_tx_ready;
  wire [NODES-1:0] rsp_rx_valid;

  // payload outputs are not observed
  wire [NODES*TAG_W-1:0] unused_tag;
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
      .req_tx_tag('0),
      .req_tx_addr('0),
      .req_rx_valid(req_rx_valid),
      .req_rx_ready(rx_ready),
      .req_rx_src(),
      .req_rx_tag(),
      .req_rx_addr(),
      .snp_tx_valid(snp_tx_valid),
      .snp_tx_ready(snp_tx_ready),
      .snp_tx_mask(snp_tx_mask),
      .snp_tx_tag('0),
      .snp_tx_addr('0),
      .snp_rx_valid(snp_rx_valid),
      .snp_rx_ready(rx_ready),
      .snp_rx_src(snp_rx_src),
      .snp_rx_tag(unused_tag),
      .snp_rx_addr(unused_addr),
      .rsp_tx_valid('0),
      .rsp_tx_ready(rsp_tx_ready),
      .rsp_tx_dst('0),
      .rsp_tx_tag('0),
      .rsp_tx_addr('0),
      .rsp_tx_line('0),
      .rsp_tx_data('0),
      .rsp_rx_valid(rsp_rx_valid),
      .rsp_rx_ready(rx_ready),
      .rsp_rx_src(),
      .rsp_rx_tag(),
      .rsp_rx_addr(),
      .rsp_rx_line(),
      .rsp_rx_data()
  );

  // reset in the first two cycles only
  reg [1:0] start_count = 2'd0;

  always @(posedge clk) begin
    if (start_count != 2'd3) start_count <= start_count + 2'd1;
  end

  always_comb begin
    assume (rst_n == (start_count >= 2'd2));
  end

  // senders hold valid and fields until the transfer
  logic [NODES-1:0] snp_wait;
  logic [NODES-1:0] req_wait;
  logic [NODES*NODES-1:0] snp_mask_q;
  logic [NODES*NODE_BITS-1:0] req_dst_q;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      snp_wait <= '0;
      req_wait <= '0;
    end else begin
      snp_wait <= snp_tx_valid & ~snp_tx_ready;
      req_wait <= req_tx_valid & ~req_tx_ready;
    end
    snp_mask_q <= snp_mask;
    req_dst_q  <= req_dst;
  end

  always_comb begin
    for (int n = 0; n < NODES; n++) begin
      snp_tx_valid[n] = snp_valid[n];
      snp_tx_mask[n*MASK_W+:MASK_W] = MASK_W'(snp_mask[n*NODES+:NODES]);
      req_tx_valid[n] = req_valid[n];
      req_tx_dst[n*NODE_W+:NODE_W] = NODE_W'(req_dst[n*NODE_BITS+:NODE_BITS]);
      if (snp_wait[n]) begin
        assume (snp_valid[n]);
        assume (snp_mask[n*NODES+:NODES] == snp_mask_q[n*NODES+:NODES]);
      end
      if (req_wait[n]) begin
        assume (req_valid[n]);
        assume (req_dst[n*NODE_BITS+:NODE_BITS] == req_dst_q[n*NODE_BITS+:NODE_BITS]);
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

  // source and mask of the followed snoop, held from the first cycle on
  logic [NODE_BITS-1:0] source_q;
  logic [NODES-1:0] mask_q;
  wire [NODE_BITS-1:0] source = pick_source;
  wire [NODES-1:0] mask = pick_mask;

  always_ff @(posedge clk) begin
    source_q <= pick_source;
    mask_q   <= pick_mask;
  end

  always_comb begin
    if (start_count != 2'd0) assume (pick_source == source_q && pick_mask == mask_q);
  end

  // tile state seen through the grid
  logic [NODES-1:0] tile_busy;
  logic [NODES-1:0] tile_switch;
  logic [NODES-1:0] link_valid;

  genvar gn;
  generate
    for (gn = 0; gn < NODES; gn++) begin : g_tile
      assign tile_busy[gn] = u_noc.g_node[gn].u_tile.rt_busy | u_noc.g_node[gn].u_tile.ni_busy |
          (u_noc.g_node[gn].u_tile.tl_rq_count != '0);
      assign tile_switch[gn] = u_noc.g_node[gn].u_tile.bc_switch;
      assign link_valid[gn] = |u_noc.g_node[gn].u_tile.lo_valid_lk;
    end
  endgenerate

  generate
    if (MCAST) begin : g_mcast
      // one snoop from one source, no other traffic
      logic sent;
      logic [5:0] age;
      logic ready_all;
      logic [NODES-1:0] got;
      logic [NODES-1:0] extra;

      always_comb begin
        assume (mask != '0);
        assume (req_valid == '0);
        assume (go_start == 1'b0);
        for (int n = 0; n < NODES; n++) begin
          if (n != source || sent)
            assume (!snp_valid[n]);
            else if (snp_valid[n]) assume (snp_mask[n*NODES+:NODES] == mask);
        end
      end

      always_ff @(posedge clk) begin
        if (!rst_n) begin
          sent <= 1'b0;
          age <= '0;
          ready_all <= 1'b1;
          got <= '0;
          extra <= '0;
        end else begin
          if (snp_tx_valid[source] && snp_tx_ready[source]) sent <= 1'b1;
          if (sent && age != '1) age <= age + 1'b1;
          if (sent && rx_ready != '1) ready_all <= 1'b0;
          for (int n = 0; n < NODES; n++) begin
            if (snp_rx_valid[n] && rx_ready[n]) begin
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

        // without receive backpressure every masked node has its copy in time
        fv_all_reached :
        assert property (@(posedge clk) !rst_n || !(ready_all && age > DELIVER_MAX) || got == mask);
      end else begin : g_reach
        fv_reach_broadcast :
        assert property (@(posedge clk) !rst_n || !(got == '1 && mask == '1 && source == '1));
      end
    end else begin : g_drain
      // any node sends REQ and tree snoops, and one GO drains the network
      logic drain_seen;

      always_ff @(posedge clk) begin
        if (!rst_n) drain_seen <= 1'b0;
        else if (go_done && tile_busy != '0) drain_seen <= 1'b1;
      end

      if (!REACH) begin : g_check
        fv_switch_drained :
        assert property (@(posedge clk) !rst_n || tile_switch == '0 ||
          (tile_busy == '0 && link_valid == '0));

        fv_switch_together :
        assert property (@(posedge clk) !rst_n || tile_switch == '0 || tile_switch == '1);
      end else begin : g_reach
        fv_reach_switch :
        assert property (@(posedge clk) !rst_n || !(tile_switch == '1 && drain_seen));
      end
    end
  endgenerate

endmodule
