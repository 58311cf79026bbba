module bn_err_status (
    clk,
    rst_n,
    er_pulse,
    er_w1c,
    er_w1c_bits,
    er_bits,
    er_node
);

  parameter MESH_X = 4;
  parameter MESH_Y = 4;
  parameter MESH_Z = 4;

  `include "bn_defs.vh"
  `include "bn_mesh.vh"

  input clk;
  input rst_n;

  // pipelined tile errors, node n at [n * NUM_ERR +: NUM_ERR]
  input [NODES*NUM_ERR-1:0] er_pulse;

  // write-1-to-clear at the completing edge of an ERR_STATUS write
  input er_w1c;
  input [NUM_ERR-1:0] er_w1c_bits;

  output [NUM_ERR-1:0] er_bits;
  output [NODE_W-1:0] er_node;

  reg [NUM_ERR-1:0] er_bits_q;
  reg [ NODE_W-1:0] er_node_q;

  localparam GROUP = 8;
  localparam GROUPS = NODES / GROUP;
  localparam GROUP_W = 3;

  reg [NUM_ERR-1:0] er_new_bits;
  reg [NODE_W-1:0] er_first_node;
  reg [NUM_ERR-1:0] er_kept_bits;
  reg [GROUPS-1:0] er_group_any;
  reg [GROUP_W-1:0] er_group_first[0:GROUPS-1];

  integer node;
  integer group;
  integer member;

  // lowest offending node of this cycle, found per group of eight and then across groups
  always @(*) begin
    er_new_bits = {NUM_ERR{1'b0}};
    for (node = 0; node < NODES; node = node + 1) begin
      er_new_bits = er_new_bits | er_pulse[node*NUM_ERR+:NUM_ERR];
    end
  end

  always @(*) begin
    for (group = 0; group < GROUPS; group = group + 1) begin
      er_group_any[group]   = 1'b0;
      er_group_first[group] = {GROUP_W{1'b0}};
      for (member = GROUP - 1; member >= 0; member = member - 1) begin
        if (|er_pulse[(group*GROUP+member)*NUM_ERR+:NUM_ERR]) begin
          er_group_any[group]   = 1'b1;
          er_group_first[group] = member[GROUP_W-1:0];
        end
      end
    end
  end

  always @(*) begin
    er_first_node = {NODE_W{1'b0}};
    for (group = GROUPS - 1; group >= 0; group = group - 1) begin
      if (er_group_any[group]) begin
        er_first_node = group[NODE_W-1:0] * GROUP[NODE_W-1:0] + {{(NODE_W - GROUP_W) {1'b0}}, er_group_first[group]};
      end
    end
  end

  always @(*) begin
    er_kept_bits = er_w1c ? er_bits_q & ~er_w1c_bits : er_bits_q;
  end

  // a new error wins over a clear of the same bit
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      er_bits_q <= {NUM_ERR{1'b0}};
      er_node_q <= {NODE_W{1'b0}};
    end else begin
      er_bits_q <= er_kept_bits | er_new_bits;
      if (er_kept_bits == {NUM_ERR{1'b0}}) begin
        er_node_q <= er_first_node;
      end
    end
  end

  assign er_bits = er_bits_q;
  assign er_node = er_node_q;

endmodule
