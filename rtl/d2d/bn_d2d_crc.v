module bn_d2d_crc (
    crc_data,
    crc_value
);

  parameter FLIT_W = 128;
  parameter SEQ_W = 6;
  parameter LANES = 184;
  parameter LANE_GROUPS = 4;
  parameter GROUP_SPARES = 2;

  `include "bn_d2d_defs.vh"

  localparam DATA_W = FRAME_W - CRC_W;

  // frame bits FRAME_W-1 down to CRC_W
  input [DATA_W-1:0] crc_data;
  output [CRC_W-1:0] crc_value;

  reg [CRC_W-1:0] crc_state;
  reg crc_feedback;
  integer bit_idx;

  // unrolled by synthesis into one XOR tree per CRC bit
  always @* begin
    crc_state = CRC_SEED;
    for (bit_idx = DATA_W - 1; bit_idx >= 0; bit_idx = bit_idx - 1) begin
      crc_feedback = crc_state[CRC_W-1] ^ crc_data[bit_idx];
      crc_state = {crc_state[CRC_W-2:0], 1'b0} ^ (crc_feedback ? CRC_POLY : {CRC_W{1'b0}});
    end
  end

  assign crc_value = crc_state ^ CRC_XOR;

endmodule
