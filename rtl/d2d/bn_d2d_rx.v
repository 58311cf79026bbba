module bn_d2d_rx (
    clk,
    rst_n,
    run,
    ln_rx_frame,
    ln_rx_sel,
    lc_rx_en,
    lc_down,
    rg_repair_threshold,
    rg_repair_window,
    fo_valid,
    fo_link,
    rx_co_credit,
    rx_ack_valid,
    rx_ack_seq,
    rx_nak,
    rx_ack_e,
    rx_nak_req,
    rx_bad,
    rx_good,
    rx_err_state,
    rx_repair_cnt,
    rx_at_thr,
    rx_ev_good,
    rx_ev_bad,
    rx_ev_flit,
    rx_ev_nak
);

  parameter FLIT_W = 128;
  parameter SEQ_W = 6;
  parameter LANES = 184;
  parameter LANE_GROUPS = 4;
  parameter GROUP_SPARES = 2;

  `include "bn_d2d_defs.vh"

  localparam DATA_W = FRAME_W - CRC_W;
  localparam GROUPED_LANES = LANE_GROUPS * GROUP_LANES;
  localparam [SEQ_W-1:0] SEQ_ONE = 1;
  localparam [D2D_NUM_VC-1:0] VC_ONE = 1;
  localparam [CRC_W-1:0] CRC_ONE = 1;
  localparam [REPAIR_CNT_W-1:0] REPAIR_ONE = 1;
  localparam [REPAIR_CNT_W-1:0] REPAIR_MAX = {REPAIR_CNT_W{1'b1}};
  localparam [WINDOW_W-1:0] WINDOW_ONE = 1;

  input clk;
  input rst_n;
  input run;

  // frame after the inverse multiplexers, and their selects
  input [FRAME_W-1:0] ln_rx_frame;
  input [FRAME_W*SEL_W-1:0] ln_rx_sel;

  // link controller and registers
  input lc_rx_en;
  input lc_down;
  input [REPAIR_CNT_W-1:0] rg_repair_threshold;
  input [WINDOW_W-1:0] rg_repair_window;

  // delivery to the local router
  output fo_valid;
  output [LINK_W-1:0] fo_link;
  output [D2D_NUM_VC-1:0] rx_co_credit;

  // to the sender
  output rx_ack_valid;
  output [SEQ_W-1:0] rx_ack_seq;
  output rx_nak;
  output [SEQ_W-1:0] rx_ack_e;
  output rx_nak_req;

  // to the link controller and registers
  output rx_bad;
  output rx_good;
  output rx_err_state;
  output [LANES*REPAIR_CNT_W-1:0] rx_repair_cnt;
  output [LANES-1:0] rx_at_thr;
  output rx_ev_good;
  output rx_ev_bad;
  output rx_ev_flit;
  output rx_ev_nak;

  // no coverage: the functions set only localparams
  /* verilator coverage_off */

  // one step of the CRC register with a zero shifted in
  function [CRC_W-1:0] crc_step;
    input [CRC_W-1:0] crc_state;
    begin
      crc_step = {crc_state[CRC_W-2:0], 1'b0} ^ (crc_state[CRC_W-1] ? CRC_POLY : {CRC_W{1'b0}});
    end
  endfunction

  // syndrome of a frame with frame_bit flipped alone
  function [CRC_W-1:0] single_syndrome;
    input integer frame_bit;
    integer zero_idx;
    reg [CRC_W-1:0] crc_state;
    begin
      if (frame_bit < CRC_W) begin
        single_syndrome = CRC_ONE << frame_bit;
      end else begin
        crc_state = CRC_POLY;
        for (zero_idx = CRC_W; zero_idx < frame_bit; zero_idx = zero_idx + 1) begin
          crc_state = crc_step(crc_state);
        end
        single_syndrome = crc_state;
      end
    end
  endfunction

  // frame bits that feed syndrome bit syn_bit
  function [FRAME_W-1:0] syndrome_mask;
    input integer syn_bit;
    integer frame_bit;
    reg [CRC_W-1:0] syn_select;
    reg [CRC_W-1:0] crc_state;
    begin
      syn_select = CRC_ONE << syn_bit;
      syndrome_mask = {{DATA_W{1'b0}}, syn_select};
      crc_state = CRC_POLY;
      for (frame_bit = CRC_W; frame_bit < FRAME_W; frame_bit = frame_bit + 1) begin
        syndrome_mask[frame_bit] = |(crc_state & syn_select);
        crc_state = crc_step(crc_state);
      end
    end
  endfunction

  // syndrome of the all-zero frame, from the seed and the final inversion
  function [CRC_W-1:0] zero_syndrome;
    input integer data_bits;
    integer data_idx;
    reg [CRC_W-1:0] crc_state;
    begin
      crc_state = CRC_SEED;
      for (data_idx = 0; data_idx < data_bits; data_idx = data_idx + 1) begin
        crc_state = crc_step(crc_state);
      end
      zero_syndrome = crc_state ^ CRC_XOR;
    end
  endfunction

  /* verilator coverage_on */

  localparam [CRC_W-1:0] ZERO_SYNDROME = zero_syndrome(DATA_W);

  reg rx_fo_valid_c4;
  reg [LINK_W-1:0] rx_fo_link_c4;
  reg [D2D_NUM_VC-1:0] rx_credit_c4;
  reg rx_ack_valid_c4;
  reg [SEQ_W-1:0] rx_ack_seq_c4;
  reg rx_nak_c4;
  reg rx_nak_req_c4;
  reg rx_bad_c4;
  reg rx_good_c4;
  reg rx_err_q;
  reg [SEQ_W-1:0] rx_expect_q;
  reg [SEQ_W-1:0] rx_last_q;

  reg [CRC_W-1:0] rx_syn_c4;
  reg [LANES-1:0] rx_lane_err_c5;
  reg [WINDOW_W-1:0] rx_window_q;
  reg rx_clear_c4;
  reg rx_clear_c5;

  // cycle 3: check
  // The syndrome is the CRC field XOR the CRC of the received bits. Both are linear in the frame,
  // so each syndrome bit is taken as one flat XOR of frame bits, which synthesis balances, rather
  // than from the shift register form, which it builds as a chain as deep as the frame.
  wire [CRC_W-1:0] rx_syn_c3;

  genvar syn_idx;
  generate
    for (syn_idx = 0; syn_idx < CRC_W; syn_idx = syn_idx + 1) begin : g_syn
      localparam [FRAME_W-1:0] MASK = syndrome_mask(syn_idx);
      assign rx_syn_c3[syn_idx] = ^(ln_rx_frame & MASK) ^ ZERO_SYNDROME[syn_idx];
    end
  endgenerate

  wire rx_take_c3 = run & lc_rx_en & ~lc_down;
  wire rx_crc_ok_c3 = ~|rx_syn_c3;
  wire rx_good_c3 = rx_take_c3 & rx_crc_ok_c3;
  wire rx_bad_c3 = rx_take_c3 & ~rx_crc_ok_c3;

  // fields
  wire [SEQ_W-1:0] rx_ack_c3 = ln_rx_frame[FR_ACK_HI:FR_ACK_LO];
  wire rx_nak_bit_c3 = ln_rx_frame[FR_NAK];
  wire [SEQ_W-1:0] rx_seq_c3 = ln_rx_frame[FR_SEQ_HI:FR_SEQ_LO];
  wire [BODY_W-1:0] rx_body_c3 = ln_rx_frame[FR_BODY_LO+:BODY_W];
  wire rx_cr_valid_c3 = rx_body_c3[BD_CR_VALID];
  wire [D2D_VC_W-1:0] rx_cr_vc_c3 = rx_body_c3[BD_CR_VC_HI:BD_CR_VC_LO];
  wire rx_fv_c3 = rx_body_c3[BD_FV];
  wire [LINK_W-1:0] rx_link_c3 = rx_body_c3[BD_LINK_LO+:LINK_W];

  // sequence against E: the lower half of the space is ahead, the upper half behind
  wire rx_sequenced_c3 = rx_fv_c3 | rx_cr_valid_c3;
  wire [SEQ_W-1:0] rx_dist_c3 = rx_seq_c3 - rx_expect_q;
  wire rx_in_order_c3 = rx_seq_c3 == rx_expect_q;
  wire rx_ahead_c3 = ~rx_in_order_c3 & ~rx_dist_c3[SEQ_W-1];

  wire rx_deliver_c3 = rx_good_c3 & rx_sequenced_c3 & rx_in_order_c3;
  wire rx_nak_req_c3 = rx_bad_c3 | (rx_good_c3 & rx_sequenced_c3 & rx_ahead_c3);

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rx_fo_valid_c4 <= 1'b0;
      rx_credit_c4 <= {D2D_NUM_VC{1'b0}};
      rx_ack_valid_c4 <= 1'b0;
      rx_nak_c4 <= 1'b0;
      rx_nak_req_c4 <= 1'b0;
      rx_bad_c4 <= 1'b0;
      rx_good_c4 <= 1'b0;
      rx_err_q <= 1'b0;
      rx_expect_q <= {SEQ_W{1'b0}};
      rx_last_q <= {SEQ_W{1'b1}};
    end else begin
      rx_fo_valid_c4 <= rx_deliver_c3 & rx_fv_c3;
      rx_credit_c4 <= (rx_deliver_c3 & rx_cr_valid_c3) ? (VC_ONE << rx_cr_vc_c3) :
          {D2D_NUM_VC{1'b0}};
      rx_ack_valid_c4 <= rx_good_c3;
      rx_nak_c4 <= rx_good_c3 & rx_nak_bit_c3;
      rx_nak_req_c4 <= rx_nak_req_c3;
      rx_bad_c4 <= rx_bad_c3;
      rx_good_c4 <= rx_good_c3;
      if (rx_nak_req_c3) begin
        rx_err_q <= 1'b1;
      end else if (rx_deliver_c3) begin
        rx_err_q <= 1'b0;
      end
      if (rx_deliver_c3) begin
        rx_expect_q <= rx_expect_q + SEQ_ONE;
        rx_last_q   <= rx_expect_q;
      end
    end
  end

  // The flit register loads on the flit-valid bit alone, so that the CRC result drives only the
  // valid flop and not the enables of the whole link word.
  always @(posedge clk) begin
    if (rx_take_c3 & rx_fv_c3) begin
      rx_fo_link_c4 <= rx_link_c3;
    end
    if (rx_take_c3) begin
      rx_ack_seq_c4 <= rx_ack_c3;
    end
  end

  assign fo_valid = rx_fo_valid_c4;
  assign fo_link = rx_fo_link_c4;
  assign rx_co_credit = rx_credit_c4;
  assign rx_ack_valid = rx_ack_valid_c4;
  assign rx_ack_seq = rx_ack_seq_c4;
  assign rx_nak = rx_nak_c4;
  assign rx_ack_e = rx_last_q;
  assign rx_nak_req = rx_nak_req_c4;
  assign rx_bad = rx_bad_c4;
  assign rx_good = rx_good_c4;
  assign rx_err_state = rx_err_q;
  assign rx_ev_good = rx_good_c4;
  assign rx_ev_bad = rx_bad_c4;
  assign rx_ev_flit = rx_fo_valid_c4;
  assign rx_ev_nak = rx_nak_c4;

  // repair window, counted in frames taken
  wire [WINDOW_W-1:0] rx_window_next_c3 = rx_window_q + WINDOW_ONE;
  wire rx_window_end_c3 = (rg_repair_window != {WINDOW_W{1'b0}}) &
      (rx_window_next_c3 >= rg_repair_window);

  // The clear is delayed to meet the decode of the same frame in the counter stage. A clear and
  // an increment in one cycle leave the counter at zero.
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rx_window_q <= {WINDOW_W{1'b0}};
      rx_clear_c4 <= 1'b0;
      rx_clear_c5 <= 1'b0;
    end else begin
      if (rx_take_c3) begin
        rx_window_q <= rx_window_end_c3 ? {WINDOW_W{1'b0}} : rx_window_next_c3;
      end
      rx_clear_c4 <= rx_take_c3 & rx_window_end_c3;
      rx_clear_c5 <= rx_clear_c4;
    end
  end

  // syndrome of a bad frame; a good frame and an idle cycle leave zero, which matches no bit
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rx_syn_c4 <= {CRC_W{1'b0}};
    end else begin
      rx_syn_c4 <= rx_take_c3 ? rx_syn_c3 : {CRC_W{1'b0}};
    end
  end

  // cycle 4: single-bit syndrome to logical lane
  wire [FRAME_W-1:0] rx_bit_err_c4;

  genvar bit_idx;
  generate
    for (bit_idx = 0; bit_idx < FRAME_W; bit_idx = bit_idx + 1) begin : g_bit
      localparam [CRC_W-1:0] SYNDROME = single_syndrome(bit_idx);
      assign rx_bit_err_c4[bit_idx] = rx_syn_c4 == SYNDROME;
    end
  endgenerate

  // logical lane to physical lane through the selects
  wire [LANES-1:0] rx_lane_err_c4;

  genvar lane;
  genvar shift;
  generate
    for (lane = 0; lane < LANES; lane = lane + 1) begin : g_lane
      localparam GROUP = lane / GROUP_LANES;
      localparam PLACE = lane % GROUP_LANES;
      wire [GROUP_SPARES:0] rx_from_c4;

      for (shift = 0; shift <= GROUP_SPARES; shift = shift + 1) begin : g_shift
        localparam LOCAL = PLACE - shift;
        localparam LOGICAL = GROUP * GROUP_LOGICAL + LOCAL;
        localparam [SEL_W-1:0] SHIFT_SEL = shift;
        if (lane < GROUPED_LANES && LOCAL >= 0 && LOCAL < GROUP_LOGICAL) begin : g_from
          assign rx_from_c4[shift] = rx_bit_err_c4[LOGICAL] &
              (ln_rx_sel[LOGICAL*SEL_W+:SEL_W] == SHIFT_SEL);
        end else begin : g_none
          assign rx_from_c4[shift] = 1'b0;
        end
      end

      assign rx_lane_err_c4[lane] = |rx_from_c4;
    end
  endgenerate

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rx_lane_err_c5 <= {LANES{1'b0}};
    end else begin
      rx_lane_err_c5 <= rx_lane_err_c4;
    end
  end

  // cycle 5: repair counters
  genvar count_idx;
  generate
    for (count_idx = 0; count_idx < LANES; count_idx = count_idx + 1) begin : g_count
      reg [REPAIR_CNT_W-1:0] rx_count_q;

      always @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          rx_count_q <= {REPAIR_CNT_W{1'b0}};
        end else if (rx_clear_c5) begin
          rx_count_q <= {REPAIR_CNT_W{1'b0}};
        end else if (rx_lane_err_c5[count_idx] && rx_count_q != REPAIR_MAX) begin
          rx_count_q <= rx_count_q + REPAIR_ONE;
        end
      end

      assign rx_repair_cnt[count_idx*REPAIR_CNT_W+:REPAIR_CNT_W] = rx_count_q;
      assign rx_at_thr[count_idx] = (rg_repair_threshold != {REPAIR_CNT_W{1'b0}}) &
          (rx_count_q >= rg_repair_threshold);
    end
  endgenerate

endmodule
