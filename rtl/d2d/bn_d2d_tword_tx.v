module bn_d2d_tword_tx (
    clk,
    rst_n,
    tw_enable,
    tw_restart,
    tw_req,
    tw_req_type,
    tw_req_payload,
    tw_bit,
    tw_busy,
    tw_last,
    tw_next_last,
    tw_type
);

  parameter FLIT_W = 128;
  parameter SEQ_W = 6;
  parameter LANES = 184;
  parameter LANE_GROUPS = 4;
  parameter GROUP_SPARES = 2;

  `include "bn_d2d_defs.vh"

  localparam SR_W = TW_SYNC_W + TW_TYPE_W + LANES;
  localparam POS_W = $clog2(TW_MAP_LEN);
  localparam integer SHORT_BODY_END = TW_SHORT_LEN - CRC_W;
  localparam integer MAP_BODY_END = TW_MAP_LEN - CRC_W;
  localparam integer SHORT_LAST = TW_SHORT_LEN - 1;
  localparam integer MAP_LAST = TW_MAP_LEN - 1;
  localparam integer SHORT_NEXT_LAST = TW_SHORT_LEN - 2;
  localparam integer MAP_NEXT_LAST = TW_MAP_LEN - 2;
  localparam [POS_W-1:0] POS_SYNC_END = TW_SYNC_W[POS_W-1:0];
  localparam [POS_W-1:0] POS_SHORT_BODY_END = SHORT_BODY_END[POS_W-1:0];
  localparam [POS_W-1:0] POS_MAP_BODY_END = MAP_BODY_END[POS_W-1:0];
  localparam [POS_W-1:0] POS_SHORT_LAST = SHORT_LAST[POS_W-1:0];
  localparam [POS_W-1:0] POS_MAP_LAST = MAP_LAST[POS_W-1:0];
  localparam [POS_W-1:0] POS_SHORT_NEXT_LAST = SHORT_NEXT_LAST[POS_W-1:0];
  localparam [POS_W-1:0] POS_MAP_NEXT_LAST = MAP_NEXT_LAST[POS_W-1:0];

  input clk;
  input rst_n;
  input tw_enable;

  // drop the word in flight; the requested one starts in the next cycle
  input tw_restart;

  // next word, taken when the channel is free or in the last bit of a word
  input tw_req;
  input [TW_TYPE_W-1:0] tw_req_type;
  input [LANES-1:0] tw_req_payload;

  // voted channel bit
  output tw_bit;
  output tw_busy;
  output tw_last;
  output tw_next_last;
  output [TW_TYPE_W-1:0] tw_type;

  reg tw_busy_q;
  reg tw_map_q;
  reg [TW_TYPE_W-1:0] tw_type_q;
  reg [POS_W-1:0] tw_pos_q;
  reg [SR_W-1:0] tw_sr_q;
  reg [CRC_W-1:0] tw_crc_q;

  wire tw_req_map;
  wire [SR_W-1:0] tw_load_word;
  wire [POS_W-1:0] tw_body_end;
  wire tw_in_crc;
  wire tw_in_body;
  wire tw_start;
  wire tw_feedback;
  wire [CRC_W-1:0] tw_crc_next;

  assign tw_req_map = (tw_req_type == TW_MAP);
  assign tw_load_word = tw_req_map ? {TW_SYNC, tw_req_type, tw_req_payload} :
      {TW_SYNC, tw_req_type, tw_req_payload[TW_SHORT_W-1:0], {(LANES - TW_SHORT_W) {1'b0}}};

  // field of the bit on the channel
  assign tw_body_end = tw_map_q ? POS_MAP_BODY_END : POS_SHORT_BODY_END;
  assign tw_in_crc = (tw_pos_q >= tw_body_end);
  assign tw_in_body = (tw_pos_q >= POS_SYNC_END) & ~tw_in_crc;
  assign tw_last = tw_busy_q & (tw_pos_q == (tw_map_q ? POS_MAP_LAST : POS_SHORT_LAST));
  assign tw_next_last = tw_busy_q &
      (tw_pos_q == (tw_map_q ? POS_MAP_NEXT_LAST : POS_SHORT_NEXT_LAST));
  assign tw_start = tw_enable & tw_req & ~tw_restart & (~tw_busy_q | tw_last);

  assign tw_bit = tw_busy_q & (tw_in_crc ? tw_crc_q[CRC_W-1] : tw_sr_q[SR_W-1]);
  assign tw_busy = tw_busy_q;
  assign tw_type = tw_type_q;

  // serial CRC over type and payload
  assign tw_feedback = tw_crc_q[CRC_W-1] ^ tw_sr_q[SR_W-1];
  assign tw_crc_next = {tw_crc_q[CRC_W-2:0], 1'b0} ^ (tw_feedback ? CRC_POLY : {CRC_W{1'b0}});

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      tw_busy_q <= 1'b0;
      tw_map_q  <= 1'b0;
      tw_type_q <= {TW_TYPE_W{1'b0}};
      tw_pos_q  <= {POS_W{1'b0}};
      tw_sr_q   <= {SR_W{1'b0}};
      tw_crc_q  <= {CRC_W{1'b0}};
    end else if (tw_start) begin
      tw_busy_q <= 1'b1;
      tw_map_q  <= tw_req_map;
      tw_type_q <= tw_req_type;
      tw_pos_q  <= {POS_W{1'b0}};
      tw_sr_q   <= tw_load_word;
      tw_crc_q  <= TW_CRC_SEED;
    end else if (~tw_enable | tw_restart | tw_last) begin
      tw_busy_q <= 1'b0;
    end else if (tw_busy_q) begin
      tw_pos_q <= tw_pos_q + 1'b1;
      tw_sr_q  <= {tw_sr_q[SR_W-2:0], 1'b0};
      if (tw_in_body) begin
        tw_crc_q <= tw_crc_next;
      end else if (tw_in_crc) begin
        tw_crc_q <= {tw_crc_q[CRC_W-2:0], 1'b0};
      end
    end
  end

endmodule
