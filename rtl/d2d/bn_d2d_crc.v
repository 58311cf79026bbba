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
  localparam [CRC_W-1:0] CRC_ONE = 1;

  // frame bits FRAME_W-1 down to CRC_W
  input [DATA_W-1:0] crc_data;
  output [CRC_W-1:0] crc_value;

  // no coverage: the functions set only localparams
  /* verilator coverage_off */

  // one step of the CRC register with a zero shifted in
  function [CRC_W-1:0] crc_step;
    input [CRC_W-1:0] crc_state;
    begin
      crc_step = {crc_state[CRC_W-2:0], 1'b0} ^ (crc_state[CRC_W-1] ? CRC_POLY : {CRC_W{1'b0}});
    end
  endfunction

  // data bits that feed CRC bit crc_bit
  function [DATA_W-1:0] data_mask;
    input integer crc_bit;
    integer data_idx;
    reg [CRC_W-1:0] crc_select;
    reg [CRC_W-1:0] crc_state;
    begin
      crc_select = CRC_ONE << crc_bit;
      crc_state  = CRC_POLY;
      for (data_idx = 0; data_idx < DATA_W; data_idx = data_idx + 1) begin
        data_mask[data_idx] = |(crc_state & crc_select);
        crc_state = crc_step(crc_state);
      end
    end
  endfunction

  // CRC of all-zero data, from the seed and the final inversion
  function [CRC_W-1:0] zero_crc;
    input integer data_bits;
    integer data_idx;
    reg [CRC_W-1:0] crc_state;
    begin
      crc_state = CRC_SEED;
      for (data_idx = 0; data_idx < data_bits; data_idx = data_idx + 1) begin
        crc_state = crc_step(crc_state);
      end
      zero_crc = crc_state ^ CRC_XOR;
    end
  endfunction

  /* verilator coverage_on */

  localparam [CRC_W-1:0] ZERO_CRC = zero_crc(DATA_W);

  // The CRC is linear in the data, so each bit is taken as one flat XOR, which synthesis balances.
  // The bit-serial loop form is built as a chain as deep as the frame.
  genvar crc_idx;
  generate
    for (crc_idx = 0; crc_idx < CRC_W; crc_idx = crc_idx + 1) begin : g_crc
      localparam [DATA_W-1:0] MASK = data_mask(crc_idx);
      assign crc_value[crc_idx] = ^(crc_data & MASK) ^ ZERO_CRC[crc_idx];
    end
  endgenerate

endmodule
