module bn_link_counters (
    clk,
    rst_n,
    lc_trav,
    lc_clear,
    lc_index,
    lc_mapped,
    lc_rdata
);

  parameter MESH_X = 4;
  parameter MESH_Y = 4;
  parameter MESH_Z = 4;

  `include "bn_defs.vh"
  `include "bn_mesh.vh"
  `include "bn_regs.vh"

  localparam LC_INDEX_W = 9;
  localparam SLOTS = NODES * LINK_CNT_PORT_SLOTS;
  localparam GROUP_NODES = 8;
  localparam GROUP_SLOTS = GROUP_NODES * LINK_CNT_PORT_SLOTS;
  localparam GROUPS = NODES / GROUP_NODES;
  localparam GROUP_SEL_W = 6;
  localparam INDEX_SLOTS = 1 << LC_INDEX_W;

  input clk;
  input rst_n;

  // pipelined traversal pulses, node n port p at [n * NUM_PORTS + p]
  input [NODES*NUM_PORTS-1:0] lc_trav;
  input lc_clear;

  // counter slot 8 * node + port; the data follows two edges later
  input [LC_INDEX_W-1:0] lc_index;
  output lc_mapped;
  output [LINK_CNT_W-1:0] lc_rdata;

  wire [SLOTS*LINK_CNT_W-1:0] lc_count;
  wire [INDEX_SLOTS-1:0] lc_exists;

  genvar node;
  genvar port;
  generate
    for (node = 0; node < NODES; node = node + 1) begin : g_node
      for (port = 0; port < LINK_CNT_PORT_SLOTS; port = port + 1) begin : g_port
        localparam SLOT = node * LINK_CNT_PORT_SLOTS + port;

        if (port < NUM_PORTS && port_exists(node, port) != 0) begin : g_counter
          reg [LINK_CNT_W-1:0] lc_count_q;

          // saturating count, and a clear beats a pulse in the same cycle
          always @(posedge clk or negedge rst_n) begin
            if (!rst_n) begin
              lc_count_q <= {LINK_CNT_W{1'b0}};
            end else if (lc_clear) begin
              lc_count_q <= {LINK_CNT_W{1'b0}};
            end else if (lc_trav[node*NUM_PORTS+port] && !(&lc_count_q)) begin
              lc_count_q <= lc_count_q + 1'b1;
            end
          end

          assign lc_count[SLOT*LINK_CNT_W+:LINK_CNT_W] = lc_count_q;
          assign lc_exists[SLOT] = 1'b1;
        end else begin : g_absent
          if (port < NUM_PORTS) begin : g_edge
            wire lc_unused_trav = lc_trav[node*NUM_PORTS+port];
          end
          assign lc_count[SLOT*LINK_CNT_W+:LINK_CNT_W] = {LINK_CNT_W{1'b0}};
          assign lc_exists[SLOT] = 1'b0;
        end
      end
    end
    if (SLOTS < INDEX_SLOTS) begin : g_beyond
      assign lc_exists[INDEX_SLOTS-1:SLOTS] = {(INDEX_SLOTS - SLOTS) {1'b0}};
    end
  endgenerate

  assign lc_mapped = lc_exists[lc_index];

  // read mux in two registered steps: a slot within each group of eight nodes, then the group
  localparam GROUP_SEL_SLOTS = 1 << (LC_INDEX_W - GROUP_SEL_W);

  wire [GROUP_SEL_W-1:0] lc_group_slot = lc_index[GROUP_SEL_W-1:0];
  wire [LC_INDEX_W-GROUP_SEL_W-1:0] lc_group_sel = lc_index[LC_INDEX_W-1:GROUP_SEL_W];
  wire [LINK_CNT_W-1:0] lc_group_word[0:GROUP_SEL_SLOTS-1];
  reg [LINK_CNT_W-1:0] lc_rdata_q;

  genvar group;
  genvar slot;
  generate
    for (group = 0; group < GROUP_SEL_SLOTS; group = group + 1) begin : g_group
      if (group < GROUPS) begin : g_used
        wire [LINK_CNT_W-1:0] lc_slot_word[0:GROUP_SLOTS-1];
        reg  [LINK_CNT_W-1:0] lc_group_q;

        for (slot = 0; slot < GROUP_SLOTS; slot = slot + 1) begin : g_slot
          assign lc_slot_word[slot] = lc_count[(group*GROUP_SLOTS+slot)*LINK_CNT_W+:LINK_CNT_W];
        end

        always @(posedge clk or negedge rst_n) begin
          if (!rst_n) begin
            lc_group_q <= {LINK_CNT_W{1'b0}};
          end else begin
            lc_group_q <= lc_slot_word[lc_group_slot];
          end
        end

        assign lc_group_word[group] = lc_group_q;
      end else begin : g_empty
        assign lc_group_word[group] = {LINK_CNT_W{1'b0}};
      end
    end
  endgenerate

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      lc_rdata_q <= {LINK_CNT_W{1'b0}};
    end else begin
      lc_rdata_q <= lc_group_word[lc_group_sel];
    end
  end

  assign lc_rdata = lc_rdata_q;

endmodule
