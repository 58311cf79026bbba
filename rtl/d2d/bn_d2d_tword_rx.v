module bn_d2d_tword_rx (
    clk,
    rst_n,
    vt_valid,
    vt_bit,
    pr_word,
    pr_map_bad,
    pr_type,
    pr_payload
);

  parameter FLIT_W = 128;
  parameter SEQ_W = 6;
  parameter LANES = 184;
  parameter LANE_GROUPS = 4;
  parameter GROUP_SPARES = 2;

  `include "bn_d2d_defs.vh"

  localparam CNT_W = $clog2(LANES);
  localparam HIST_CNT_W = $clog2(TW_SYNC_W);
  localparam integer MAP_LAST = LANES - 1;
  localparam integer SHORT_LAST = TW_SHORT_W - 1;
  localparam integer TYPE_LAST = TW_TYPE_W - 1;
  localparam integer CRC_LAST = CRC_W - 1;
  localparam integer HIST_FULL = TW_SYNC_W - 1;
  localparam [CNT_W-1:0] CNT_MAP_LAST = MAP_LAST[CNT_W-1:0];
  localparam [CNT_W-1:0] CNT_SHORT_LAST = SHORT_LAST[CNT_W-1:0];
  localparam [CNT_W-1:0] CNT_TYPE_LAST = TYPE_LAST[CNT_W-1:0];
  localparam [CNT_W-1:0] CNT_CRC_LAST = CRC_LAST[CNT_W-1:0];
  localparam [CNT_W-1:0] CNT_ZERO = {CNT_W{1'b0}};
  localparam [HIST_CNT_W-1:0] HIST_CNT_FULL = HIST_FULL[HIST_CNT_W-1:0];

  // parser states
  localparam PS_W = 2;
  localparam [PS_W-1:0] PS_HUNT = 2'd0;
  localparam [PS_W-1:0] PS_TYPE = 2'd1;
  localparam [PS_W-1:0] PS_PAYLOAD = 2'd2;
  localparam [PS_W-1:0] PS_CRC = 2'd3;

  input clk;
  input rst_n;

  // voted channel
  input vt_valid;
  input vt_bit;

  // word received, one cycle after its last bit; type and payload hold until the next word's type
  output pr_word;
  output pr_map_bad;
  output [TW_TYPE_W-1:0] pr_type;
  output [LANES-1:0] pr_payload;

  reg [PS_W-1:0] pr_state_q;
  reg [TW_SYNC_W-2:0] pr_hist_q;
  reg [HIST_CNT_W-1:0] pr_hist_cnt_q;
  reg [CNT_W-1:0] pr_cnt_q;
  reg [TW_TYPE_W-1:0] pr_type_q;
  reg [LANES-1:0] pr_payload_q;
  reg [CRC_W-1:0] pr_crc_q;
  reg pr_word_q;
  reg pr_map_bad_q;

  wire [TW_SYNC_W-1:0] pr_hist_next;
  wire pr_sync_found;
  wire [TW_TYPE_W-1:0] pr_type_next;
  wire pr_type_map;
  wire pr_type_short;
  wire pr_cnt_done;
  wire pr_feedback;
  wire [CRC_W-1:0] pr_crc_next;
  wire pr_crc_good;

  assign pr_word = pr_word_q;
  assign pr_map_bad = pr_map_bad_q;
  assign pr_type = pr_type_q;
  assign pr_payload = pr_payload_q;

  assign pr_hist_next = {pr_hist_q, vt_bit};
  assign pr_sync_found = (pr_hist_cnt_q == HIST_CNT_FULL) & (pr_hist_next == TW_SYNC);

  assign pr_type_next = {pr_type_q[TW_TYPE_W-2:0], vt_bit};
  assign pr_type_map = (pr_type_next == TW_MAP);
  assign pr_type_short = (pr_type_next == TW_TREQ) | (pr_type_next == TW_TACK) |
      (pr_type_next == TW_READY) | (pr_type_next == TW_DOWN);
  assign pr_cnt_done = (pr_cnt_q == CNT_ZERO);

  // the CRC bits run through the register too, which then ends at zero on a good word
  assign pr_feedback = pr_crc_q[CRC_W-1] ^ vt_bit;
  assign pr_crc_next = {pr_crc_q[CRC_W-2:0], 1'b0} ^ (pr_feedback ? CRC_POLY : {CRC_W{1'b0}});
  assign pr_crc_good = (pr_crc_next == {CRC_W{1'b0}});

  // word fields
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pr_state_q <= PS_HUNT;
      pr_hist_q <= {(TW_SYNC_W - 1) {1'b0}};
      pr_hist_cnt_q <= {HIST_CNT_W{1'b0}};
      pr_cnt_q <= CNT_ZERO;
      pr_type_q <= {TW_TYPE_W{1'b0}};
      pr_payload_q <= {LANES{1'b0}};
      pr_crc_q <= {CRC_W{1'b0}};
    end else if (!vt_valid) begin
      pr_state_q <= PS_HUNT;
      pr_hist_cnt_q <= {HIST_CNT_W{1'b0}};
    end else begin
      case (pr_state_q)
        PS_HUNT: begin
          pr_hist_q <= pr_hist_next[TW_SYNC_W-2:0];
          if (pr_sync_found) begin
            pr_state_q <= PS_TYPE;
            pr_cnt_q   <= CNT_TYPE_LAST;
            pr_crc_q   <= TW_CRC_SEED;
          end else if (pr_hist_cnt_q != HIST_CNT_FULL) begin
            pr_hist_cnt_q <= pr_hist_cnt_q + 1'b1;
          end
        end
        PS_TYPE: begin
          pr_type_q <= pr_type_next;
          pr_crc_q  <= pr_crc_next;
          if (!pr_cnt_done) begin
            pr_cnt_q <= pr_cnt_q - 1'b1;
          end else if (pr_type_map) begin
            pr_state_q <= PS_PAYLOAD;
            pr_cnt_q   <= CNT_MAP_LAST;
          end else if (pr_type_short) begin
            pr_state_q <= PS_PAYLOAD;
            pr_cnt_q   <= CNT_SHORT_LAST;
          end else begin
            pr_state_q <= PS_HUNT;
            pr_hist_cnt_q <= {HIST_CNT_W{1'b0}};
          end
        end
        PS_PAYLOAD: begin
          pr_payload_q <= {pr_payload_q[LANES-2:0], vt_bit};
          pr_crc_q <= pr_crc_next;
          if (!pr_cnt_done) begin
            pr_cnt_q <= pr_cnt_q - 1'b1;
          end else begin
            pr_state_q <= PS_CRC;
            pr_cnt_q   <= CNT_CRC_LAST;
          end
        end
        default: begin
          pr_crc_q <= pr_crc_next;
          if (!pr_cnt_done) begin
            pr_cnt_q <= pr_cnt_q - 1'b1;
          end else begin
            pr_state_q <= PS_HUNT;
            pr_hist_cnt_q <= {HIST_CNT_W{1'b0}};
          end
        end
      endcase
    end
  end

  // word result
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pr_word_q <= 1'b0;
      pr_map_bad_q <= 1'b0;
    end else begin
      pr_word_q <= vt_valid & (pr_state_q == PS_CRC) & pr_cnt_done & pr_crc_good;
      pr_map_bad_q <= vt_valid & (pr_state_q == PS_CRC) & pr_cnt_done & ~pr_crc_good &
          (pr_type_q == TW_MAP);
    end
  end

endmodule
