module tb_d2d_replay_far #(
    parameter int FLIT_W = 8,
    parameter int SEQ_W = 3,
    parameter int LANES = 56,
    parameter int LANE_GROUPS = 2,
    parameter int GROUP_SPARES = 2,
    parameter int REPLAY_DEPTH = 4,
    parameter string NAME = "small"
) (
    clk,
    rst_n,
    path_on,
    tx_frame_f1,
    tx_flit_take,
    tq_flit_link,
    tx_cr_take,
    tq_cr_vc,
    fwd_err_rate,
    burst_rate,
    burst_max,
    ret_err_rate,
    drop_nak,
    hold_acks,
    corrupt_req,
    stale_valid,
    stale_ack,
    rx_ack_valid,
    rx_ack_seq,
    rx_nak,
    rx_nak_req,
    pending,
    passed,
    failed
);

  `include "bn_d2d_defs.vh"

  localparam int SEQ_SPACE = 1 << SEQ_W;

  input logic clk;
  input logic rst_n;
  input logic path_on;
  input logic [FRAME_W-1:0] tx_frame_f1;
  input logic tx_flit_take;
  input logic [LINK_W-1:0] tq_flit_link;
  input logic tx_cr_take;
  input logic [D2D_VC_W-1:0] tq_cr_vc;

  // error rates in frames per 10,000, burst length in frames
  input logic [31:0] fwd_err_rate;
  input logic [31:0] burst_rate;
  input logic [31:0] burst_max;
  input logic [31:0] ret_err_rate;
  input logic drop_nak;
  input logic hold_acks;
  input logic corrupt_req;

  // an acknowledgment outside the window, in place of the next one the sender sees
  input logic stale_valid;
  input logic [SEQ_W-1:0] stale_ack;

  output logic rx_ack_valid;
  output logic [SEQ_W-1:0] rx_ack_seq;
  output logic rx_nak;
  output logic rx_nak_req;
  output logic [31:0] pending;
  output logic [31:0] passed;
  output logic [31:0] failed;

  // statistics read by the bench
  int delivered_flits;
  int delivered_credits;
  int bad_frames;
  int ahead_frames;
  int duplicate_frames;
  int naks_sent;

  typedef struct packed {
    logic valid;
    logic corrupt;
    logic [FRAME_W-1:0] frame;
  } lane_t;

  typedef struct packed {
    logic valid;
    logic corrupt;
    logic [SEQ_W-1:0] ack;
    logic nak;
  } ret_t;

  function automatic logic [CRC_W-1:0] crc16(logic [FRAME_W-1:0] frame);
    logic [CRC_W-1:0] state;
    logic feedback;
    state = 16'hffff;
    for (int i = FRAME_W - 1; i >= CRC_W; i--) begin
      feedback = state[15] ^ frame[i];
      state = {state[14:0], 1'b0};
      if (feedback) state = state ^ 16'h1021;
    end
    return state ^ 16'hffff;
  endfunction

  function automatic bit chance(int rate);
    return $urandom_range(9999) < rate;
  endfunction

  // one to three single bits, or a burst of up to 16
  function automatic logic [FRAME_W-1:0] error_pattern();
    logic [FRAME_W-1:0] pattern;
    int start;
    int length;
    pattern = '0;
    if ($urandom_range(1) == 0) begin
      length = $urandom_range(1, 3);
      while ($countones(pattern) < length) pattern[$urandom_range(FRAME_W-1)] = 1'b1;
    end else begin
      length = $urandom_range(2, 16);
      start  = $urandom_range(FRAME_W - length);
      for (int i = 0; i < length; i++) pattern[start+i] = ($urandom_range(1) == 1) || i == 0;
      pattern[start+length-1] = 1'b1;
    end
    return pattern;
  endfunction

  task automatic check(bit ok, string what);
    if (ok) begin
      passed++;
    end else begin
      failed++;
      if (failed <= 20) $error("%s far end: %s", NAME, what);
    end
  endtask

  logic [LINK_W-1:0] expect_flits[$];
  logic [D2D_VC_W-1:0] expect_credits[$];

  lane_t fwd_lane;
  lane_t far_rx;
  logic [SEQ_W-1:0] far_e;
  logic far_req;
  ret_t ret_f1;
  ret_t ret_lane;
  ret_t near_rx;
  int burst_left;
  int corrupt_pending;

  assign pending = expect_flits.size() + expect_credits.size();

  initial begin
    passed = 0;
    failed = 0;
    delivered_flits = 0;
    delivered_credits = 0;
    bad_frames = 0;
    ahead_frames = 0;
    duplicate_frames = 0;
    naks_sent = 0;

    // seed and final inversion make frames of all zeros and all ones fail
    if (FRAME_W == 176) begin
      check(crc16('0) == 16'h0947, "CRC of the all-zero frame");
      check(crc16('1) == 16'hba15, "CRC of the all-one frame");
    end
  end

  // far receiver: CRC, sequence check, delivery against the order of the takes
  task automatic far_decode(input lane_t lane, output logic [SEQ_W-1:0] e_next, output logic req);
    logic [SEQ_W-1:0] seq;
    logic [SEQ_W-1:0] distance;
    logic [BODY_W-1:0] body;
    logic crc_good;

    e_next = far_e;
    req = 1'b0;
    crc_good = lane.frame[FR_CRC_HI:FR_CRC_LO] == crc16(lane.frame);
    if (lane.corrupt) begin
      check(!crc_good, "corrupted frame passed the CRC");
    end else begin
      check(crc_good, "frame CRC wrong");
    end

    if (!crc_good) begin
      bad_frames++;
      req = 1'b1;
      return;
    end

    seq  = lane.frame[FR_SEQ_HI:FR_SEQ_LO];
    body = lane.frame[FR_BODY_LO+:BODY_W];
    if (!body[BD_FV] && !body[BD_CR_VALID]) return;

    distance = seq - far_e;
    if (distance == 0) begin
      if (body[BD_FV]) begin
        check(expect_flits.size() > 0, "flit delivered that was never taken");
        if (expect_flits.size() > 0) begin
          check(body[BD_LINK_LO+:LINK_W] == expect_flits[0],
                "flit delivered out of order or changed");
          void'(expect_flits.pop_front());
        end
        delivered_flits++;
      end
      if (body[BD_CR_VALID]) begin
        check(expect_credits.size() > 0, "credit delivered that was never taken");
        if (expect_credits.size() > 0) begin
          check(body[BD_CR_VC_HI:BD_CR_VC_LO] == expect_credits[0],
                "credit delivered out of order");
          void'(expect_credits.pop_front());
        end
        delivered_credits++;
      end
      e_next = far_e + 1'b1;
    end else if (int'(distance) < REPLAY_DEPTH) begin
      ahead_frames++;
      req = 1'b1;
    end else begin
      duplicate_frames++;
    end
  endtask

  // Registers stand for the TX lane register, the far RX lane register and the far receiver's
  // outputs, so a frame in F1 at cycle 1 is decoded in cycle 3 and its NAK request rides the far
  // F0 of cycle 4. The return frame then takes the same four cycles to the sender's inputs.
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      fwd_lane <= '0;
      far_rx <= '0;
      far_e <= '0;
      far_req <= 1'b0;
      ret_f1 <= '0;
      ret_lane <= '0;
      near_rx <= '0;
      rx_ack_valid <= 1'b0;
      rx_ack_seq <= '0;
      rx_nak <= 1'b0;
      rx_nak_req <= 1'b0;
      burst_left = 0;
      corrupt_pending = 0;
      expect_flits.delete();
      expect_credits.delete();
    end else begin
      lane_t lane;
      ret_t ret;
      logic [SEQ_W-1:0] e_next;
      logic req_next;
      logic sequenced;

      if (tx_flit_take) expect_flits.push_back(tq_flit_link);
      if (tx_cr_take) expect_credits.push_back(tq_cr_vc);
      if (corrupt_req) corrupt_pending++;

      // forward lanes
      lane.valid = path_on;
      lane.corrupt = 1'b0;
      lane.frame = tx_frame_f1;
      sequenced = tx_frame_f1[FR_BODY_LO+BD_FV] || tx_frame_f1[FR_BODY_LO+BD_CR_VALID];
      if (path_on) begin
        if (burst_left == 0 && chance(burst_rate)) burst_left = $urandom_range(2, burst_max);
        if (corrupt_pending > 0 && sequenced) begin
          lane.corrupt = 1'b1;
          corrupt_pending--;
        end else if (burst_left > 0) begin
          lane.corrupt = 1'b1;
          burst_left--;
        end else if (chance(fwd_err_rate)) begin
          lane.corrupt = 1'b1;
        end
        if (lane.corrupt) lane.frame = lane.frame ^ error_pattern();
      end
      fwd_lane <= lane;
      far_rx   <= fwd_lane;

      // far sender builds its frame from the receiver state of this cycle
      ret.valid = path_on;
      ret.corrupt = 1'b0;
      ret.ack = far_e - 1'b1;
      ret.nak = far_req;
      if (path_on && far_req) naks_sent++;
      ret_f1 <= ret;

      // far receiver
      e_next   = far_e;
      req_next = 1'b0;
      if (far_rx.valid && path_on) far_decode(far_rx, e_next, req_next);
      far_e   <= e_next;
      far_req <= req_next;

      // return lanes
      ret = ret_f1;
      if (ret.valid && (hold_acks || (drop_nak && ret.nak) || chance(ret_err_rate))) begin
        ret.corrupt = 1'b1;
      end
      ret_lane <= ret;
      near_rx <= ret_lane;

      // near receiver registers what the sender sees
      rx_ack_valid <= near_rx.valid && path_on && !near_rx.corrupt;
      rx_ack_seq <= near_rx.ack;
      rx_nak <= near_rx.valid && path_on && !near_rx.corrupt && near_rx.nak;
      rx_nak_req <= near_rx.valid && path_on && near_rx.corrupt;
      if (stale_valid) begin
        rx_ack_valid <= 1'b1;
        rx_ack_seq <= stale_ack;
        rx_nak <= 1'b0;
      end
    end
  end

endmodule
