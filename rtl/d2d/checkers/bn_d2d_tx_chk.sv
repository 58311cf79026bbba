module bn_d2d_tx_chk #(
    parameter int FLIT_W = 128,
    parameter int SEQ_W = 6,
    parameter int LANES = 184,
    parameter int LANE_GROUPS = 4,
    parameter int GROUP_SPARES = 2,
    parameter int REPLAY_DEPTH = 32
) (
    clk,
    rst_n,
    run,
    tq_flit_valid,
    tq_flit_link,
    tq_cr_valid,
    tq_cr_vc,
    tx_flit_take,
    tx_cr_take,
    rx_ack_valid,
    rx_ack_seq,
    rx_nak,
    rx_ack_e,
    rx_nak_req,
    lc_active,
    lc_enter_active,
    lc_down,
    rg_replay_timeout,
    rg_nak_holdoff,
    rg_retrain_rewinds,
    tx_frame_f1,
    tx_retrain_req,
    tx_epoch_held,
    tx_window,
    tx_rewinding,
    tx_ev_drop,
    tx_ev_frame,
    tx_ev_flit,
    tx_ev_nak,
    tx_ev_rewind,
    tx_ev_timeout,
    tx_ram_write,
    tx_ram_read,
    tx_replay_seq,
    tx_ack_ptr_q,
    tx_send_ptr_q,
    tx_rewind_start,
    tx_timeout,
    tx_holdoff_q,
    tx_flits_q
);

  `include "bn_d2d_defs.vh"

  localparam int WIN_W = $clog2(REPLAY_DEPTH) + 1;
  localparam int RP_ADDR_W = $clog2(REPLAY_DEPTH);
  localparam int SEQ_SPACE = 1 << SEQ_W;

  input logic clk;
  input logic rst_n;
  input logic run;
  input logic tq_flit_valid;
  input logic [LINK_W-1:0] tq_flit_link;
  input logic tq_cr_valid;
  input logic [D2D_VC_W-1:0] tq_cr_vc;
  input logic tx_flit_take;
  input logic tx_cr_take;
  input logic rx_ack_valid;
  input logic [SEQ_W-1:0] rx_ack_seq;
  input logic rx_nak;
  input logic [SEQ_W-1:0] rx_ack_e;
  input logic rx_nak_req;
  input logic lc_active;
  input logic lc_enter_active;
  input logic lc_down;
  input logic [RTO_W-1:0] rg_replay_timeout;
  input logic [HOLDOFF_W-1:0] rg_nak_holdoff;
  input logic [REWINDS_W-1:0] rg_retrain_rewinds;
  input logic [FRAME_W-1:0] tx_frame_f1;
  input logic tx_retrain_req;
  input logic [NUM_EPOCHS-1:0] tx_epoch_held;
  input logic [WIN_W-1:0] tx_window;
  input logic tx_rewinding;
  input logic [WIN_W-1:0] tx_ev_drop;
  input logic tx_ev_frame;
  input logic tx_ev_flit;
  input logic tx_ev_nak;
  input logic tx_ev_rewind;
  input logic tx_ev_timeout;
  input logic tx_ram_write;
  input logic tx_ram_read;
  input logic [SEQ_W-1:0] tx_replay_seq;
  input logic [SEQ_W-1:0] tx_ack_ptr_q;
  input logic [SEQ_W-1:0] tx_send_ptr_q;
  input logic tx_rewind_start;
  input logic tx_timeout;
  input logic [HOLDOFF_W-1:0] tx_holdoff_q;
  input logic [WIN_W-1:0] tx_flits_q;

  logic reset_seen;

  bn_d2d_chk_start u_start (
      .clk    (clk),
      .rst_n  (rst_n),
      .started(reset_seen)
  );

  initial begin
    if (REPLAY_DEPTH * 2 != SEQ_SPACE) begin
      $error("bn_d2d_tx_chk: REPLAY_DEPTH %0d is not half of 2^SEQ_W", REPLAY_DEPTH);
    end
  end

  function automatic logic [CRC_W-1:0] frame_crc(logic [FRAME_W-1:0] frame);
    logic [CRC_W-1:0] state;
    logic feedback;
    state = CRC_SEED;
    for (int i = FRAME_W - 1; i >= CRC_W; i--) begin
      feedback = state[CRC_W-1] ^ frame[i];
      state = {state[CRC_W-2:0], 1'b0} ^ (feedback ? CRC_POLY : '0);
    end
    return state ^ CRC_XOR;
  endfunction

  // frame fields
  logic [SEQ_W-1:0] f1_ack;
  logic f1_nak;
  logic [SEQ_W-1:0] f1_seq;
  logic [BODY_W-1:0] f1_body;
  logic f1_sequenced;

  assign f1_ack = tx_frame_f1[FR_ACK_HI:FR_ACK_LO];
  assign f1_nak = tx_frame_f1[FR_NAK];
  assign f1_seq = tx_frame_f1[FR_SEQ_HI:FR_SEQ_LO];
  assign f1_body = tx_frame_f1[FR_BODY_LO+:BODY_W];
  assign f1_sequenced = f1_body[BD_FV] || f1_body[BD_CR_VALID];

  // shadow window, kept from the ports
  logic [SEQ_W-1:0] sh_ack;
  logic [SEQ_W-1:0] sh_send;
  logic [SEQ_W-1:0] sh_window;
  logic [SEQ_W-1:0] ack_offset;
  logic ack_hit;
  logic [SEQ_W-1:0] sh_ack_f0;
  logic [SEQ_W-1:0] sh_window_f0;
  logic take;
  logic [BODY_W-1:0] take_body;
  logic [BODY_W-1:0] sh_body[REPLAY_DEPTH];
  logic [REPLAY_DEPTH-1:0] sh_flit;
  logic [REPLAY_DEPTH-1:0] sh_epoch;
  logic [REPLAY_DEPTH-1:0] sh_live;
  logic [NUM_EPOCHS-1:0] sh_epoch_held;
  int sh_flits;

  assign sh_window = sh_send - sh_ack;
  assign ack_offset = rx_ack_seq - sh_ack;
  assign ack_hit = rx_ack_valid && ack_offset < sh_window;
  assign sh_ack_f0 = ack_hit ? rx_ack_seq + 1'b1 : sh_ack;
  assign sh_window_f0 = sh_send - sh_ack_f0;
  assign take = tx_flit_take || tx_cr_take;

  always_comb begin
    take_body = '0;
    take_body[BD_CR_VALID] = tx_cr_take;
    take_body[BD_CR_VC_HI:BD_CR_VC_LO] = tx_cr_take ? tq_cr_vc : '0;
    take_body[BD_FV] = tx_flit_take;
    take_body[BD_LINK_LO+:LINK_W] = tx_flit_take ? tq_flit_link : '0;
  end

  always_comb begin
    sh_epoch_held = '0;
    sh_flits = 0;
    for (int i = 0; i < REPLAY_DEPTH; i++) begin
      logic [RP_ADDR_W-1:0] offset;
      offset = RP_ADDR_W'(i) - sh_ack[RP_ADDR_W-1:0];
      sh_live[i] = {1'b0, offset} < sh_window;
      if (sh_live[i] && sh_flit[i]) begin
        sh_epoch_held[sh_epoch[i]] = 1'b1;
        sh_flits++;
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      sh_ack   <= '0;
      sh_send  <= '0;
      sh_flit  <= '0;
      sh_epoch <= '0;
    end else begin
      if (take) begin
        sh_body[sh_send[RP_ADDR_W-1:0]]  <= take_body;
        sh_flit[sh_send[RP_ADDR_W-1:0]]  <= tx_flit_take;
        sh_epoch[sh_send[RP_ADDR_W-1:0]] <= tq_flit_link[LK_EPOCH];
      end
      sh_send <= sh_send + SEQ_W'(take);
      sh_ack  <= lc_down ? sh_send : sh_ack_f0;
    end
  end

  // expected F1 frame, from the choice made in F0
  localparam int KIND_IDLE = 0;
  localparam int KIND_NEW = 1;
  localparam int KIND_REPLAY = 2;

  logic exp_valid;
  int exp_kind;
  logic [SEQ_W-1:0] exp_seq;
  logic [BODY_W-1:0] exp_body;
  logic [SEQ_W-1:0] exp_ack;
  logic exp_nak;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      exp_valid <= 1'b0;
      exp_kind  <= KIND_IDLE;
    end else begin
      exp_valid <= run && !lc_down;
      exp_kind  <= take ? KIND_NEW : tx_ram_read ? KIND_REPLAY : KIND_IDLE;
      exp_seq   <= take ? sh_send : tx_ram_read ? tx_replay_seq : '0;
      exp_body  <= take ? take_body : tx_ram_read ? sh_body[tx_replay_seq[RP_ADDR_W-1:0]] : '0;
      exp_ack   <= rx_ack_e;
      exp_nak   <= rx_nak_req;
    end
  end

  // counts kept for the timer, holdoff and retrain rules
  logic holdoff_over;
  logic nak_rewind_due;
  logic timeout_due;
  logic retrain_due;
  int stall;
  int timeout_limit;
  int since_rewind;
  int holdoff_used;
  logic [REWINDS_W-1:0] rewinds;
  logic [REWINDS_W:0] rewinds_inc;
  logic down_seen;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      stall <= 0;
      since_rewind <= 0;
      holdoff_used <= 0;
      rewinds <= '0;
      down_seen <= 1'b0;
    end else begin
      down_seen <= lc_down;
      if (tx_rewind_start || ack_hit || lc_down || sh_window_f0 == 0) begin
        stall <= 0;
      end else if (lc_active) begin
        stall <= stall + 1;
      end
      if (tx_rewind_start) begin
        since_rewind <= 0;
        holdoff_used <= int'(rg_nak_holdoff);
      end else if (lc_active && since_rewind < 1 << HOLDOFF_W) begin
        since_rewind <= since_rewind + 1;
      end
      if (retrain_due) begin
        rewinds <= '0;
      end else if (tx_rewind_start) begin
        rewinds <= rewinds_inc[REWINDS_W-1:0];
      end else if (ack_hit) begin
        rewinds <= '0;
      end
    end
  end

  assign holdoff_over = since_rewind >= holdoff_used;
  assign nak_rewind_due = run && lc_active && !lc_down && rx_nak && holdoff_over && sh_window_f0 != 0;
  assign timeout_limit = rg_replay_timeout == 0 ? 1 << RTO_W : int'(rg_replay_timeout);
  assign timeout_due = run && lc_active && !lc_down && stall >= timeout_limit && sh_window_f0 != 0;
  assign rewinds_inc = (ack_hit ? '0 : {1'b0, rewinds}) + 1'b1;
  assign retrain_due = tx_rewind_start && rg_retrain_rewinds != 0 &&
      rewinds_inc >= {1'b0, rg_retrain_rewinds};

  // inputs
  a_known_inputs :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen) !$isunknown(
      {
        run,
        tq_flit_valid,
        tq_cr_valid,
        rx_ack_valid,
        rx_nak,
        rx_nak_req,
        lc_active,
        lc_enter_active,
        lc_down
      }
  ))
  else $error("bn_d2d_tx_chk: unknown control input");

  a_nak_with_ack :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen) rx_nak |-> rx_ack_valid)
  else $error("bn_d2d_tx_chk: NAK without the acknowledgment of a good frame");

  a_down_inactive :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen) lc_down |-> !lc_active && !lc_enter_active)
  else $error("bn_d2d_tx_chk: lc_down together with lc_active");

  a_down_held :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen) lc_down |=> lc_down)
  else $error("bn_d2d_tx_chk: DOWN left without a reset");

  // outputs known
  a_known_outputs :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen) !$isunknown(
      {
        tx_flit_take,
        tx_cr_take,
        tx_retrain_req,
        tx_epoch_held,
        tx_window,
        tx_rewinding,
        tx_ev_drop,
        tx_ev_frame,
        tx_ev_flit,
        tx_ev_nak,
        tx_ev_rewind,
        tx_ev_timeout,
        tx_ram_write,
        tx_ram_read
      }
  ))
  else $error("bn_d2d_tx_chk: unknown output");

  a_known_frame :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen) exp_valid |-> !$isunknown(
      tx_frame_f1
  ))
  else $error("bn_d2d_tx_chk: unknown frame bits");

  // replay buffer
  a_ram_one_access :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen) !(tx_ram_write && tx_ram_read))
  else $error("bn_d2d_tx_chk: replay buffer read and written in one cycle");

  a_ram_write_new :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen) tx_ram_write == take)
  else $error("bn_d2d_tx_chk: replay buffer write is not a new frame");

  // window
  a_window_limit :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen) tx_window <= WIN_W'(REPLAY_DEPTH))
  else $error("bn_d2d_tx_chk: window of %0d frames", tx_window);

  a_window_shadow :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen)
      tx_window == sh_window && tx_ack_ptr_q == sh_ack && tx_send_ptr_q == sh_send)
  else
    $error(
        "bn_d2d_tx_chk: pointers A %0d S %0d, expected A %0d S %0d",
        tx_ack_ptr_q,
        tx_send_ptr_q,
        sh_ack,
        sh_send
    );

  // an acknowledgment outside the window between A and S leaves A where it was
  logic [SEQ_W-1:0] outstanding;
  logic ack_outside;

  assign outstanding = tx_send_ptr_q - tx_ack_ptr_q;
  assign ack_outside = rx_ack_valid && SEQ_W'(rx_ack_seq - tx_ack_ptr_q) >= outstanding;

  a_ack_outside_kept :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen)
      ack_outside && !lc_down |=> tx_ack_ptr_q == $past(
      tx_ack_ptr_q
  ))
  else $error("bn_d2d_tx_chk: acknowledgment outside the window moved A");

  a_ack_forward :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen) ##1 SEQ_W'(tx_ack_ptr_q - $past(
      tx_ack_ptr_q
  )) <= $past(
      sh_window
  ))
  else $error("bn_d2d_tx_chk: oldest pointer left the window");

  // new frames
  a_take_room :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen)
      take |-> run && lc_active && !lc_down && !tx_rewinding && tx_window < WIN_W'(REPLAY_DEPTH))
  else $error("bn_d2d_tx_chk: new frame without room, or while rewinding or inactive");

  a_take_offer :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen)
      (tx_flit_take |-> tq_flit_valid) and (tx_cr_take |-> tq_cr_valid))
  else $error("bn_d2d_tx_chk: take without an offer");

  a_take_both :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen)
      take |-> tx_flit_take == tq_flit_valid && tx_cr_take == tq_cr_valid)
  else $error("bn_d2d_tx_chk: a new frame left an offer behind");

  // replays
  a_replay_window :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen)
      tx_ram_read |-> SEQ_W'(tx_replay_seq - sh_ack_f0) < sh_window_f0)
  else $error("bn_d2d_tx_chk: replay of sequence %0d outside the window", tx_replay_seq);

  a_replay_rewinding :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen)
      tx_ram_read |-> lc_active && (tx_rewinding || tx_rewind_start))
  else $error("bn_d2d_tx_chk: replay outside a rewind");

  a_rewind_start_replays :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen)
      tx_rewind_start && lc_active |-> tx_ram_read && tx_replay_seq == sh_ack_f0)
  else $error("bn_d2d_tx_chk: rewind does not start at the oldest unacknowledged frame");

  a_rewind_room :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen) tx_rewind_start |-> sh_window_f0 != 0)
  else $error("bn_d2d_tx_chk: rewind of an empty window");

  // frames in F1
  a_frame_crc :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen)
      exp_valid |-> tx_frame_f1[FR_CRC_HI:FR_CRC_LO] == frame_crc(
      tx_frame_f1
  ))
  else $error("bn_d2d_tx_chk: frame CRC wrong");

  // rx_nak_req is a one-cycle pulse from a register of the receiver, one per bad or ahead frame,
  // and the frame built in the cycle of the pulse carries the NAK.
  a_frame_ack_nak :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen)
      exp_valid |-> f1_ack == exp_ack && f1_nak == exp_nak)
  else $error("bn_d2d_tx_chk: ACK %0d NAK %0d, expected %0d %0d", f1_ack, f1_nak, exp_ack, exp_nak);

  a_frame_body :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen)
      exp_valid |-> f1_seq == exp_seq && f1_body == exp_body)
  else
    $error(
        "bn_d2d_tx_chk: frame of kind %0d has sequence %0d, expected %0d, or a wrong body",
        exp_kind,
        f1_seq,
        exp_seq
    );

  a_idle_zero :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen)
      exp_valid && !f1_sequenced |-> f1_seq == 0 && tx_frame_f1[FRAME_W-1:FR_BODY_LO] == 0)
  else $error("bn_d2d_tx_chk: idle frame with a sequence or body bits");

  a_reserved_zero :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen) exp_valid |-> (tx_frame_f1 >> FR_USED) == 0)
  else $error("bn_d2d_tx_chk: reserved frame bits set");

  a_sequenced_kind :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen)
      exp_valid |-> f1_sequenced == (exp_kind != KIND_IDLE))
  else $error("bn_d2d_tx_chk: sequenced frame that is neither new nor replayed");

  // holdoff and timer
  a_holdoff_bound :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen) int'(tx_holdoff_q) <= holdoff_used)
  else $error("bn_d2d_tx_chk: holdoff above the value it was loaded with");

  a_nak_in_holdoff :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen)
      tx_rewind_start && !tx_timeout && !lc_enter_active |-> rx_nak && holdoff_over)
  else $error("bn_d2d_tx_chk: rewind by a NAK inside the holdoff, or with no cause");

  a_nak_rewinds :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen) nak_rewind_due |-> tx_rewind_start)
  else $error("bn_d2d_tx_chk: NAK outside the holdoff did not rewind");

  a_timeout_rule :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen) timeout_due == (tx_timeout && sh_window_f0 != 0))
  else
    $error(
        "bn_d2d_tx_chk: replay timer fired after %0d stalled cycles, limit %0d",
        stall,
        timeout_limit
    );

  a_timeout_rewinds :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen) timeout_due |-> tx_rewind_start)
  else $error("bn_d2d_tx_chk: replay timer expired without a rewind");

  a_stall_bound :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen)
      run && lc_active && !lc_down && stall >= timeout_limit |-> tx_timeout)
  else $error("bn_d2d_tx_chk: %0d cycles without progress, limit %0d", stall, timeout_limit);

  a_enter_rewinds :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen)
      lc_enter_active && sh_window_f0 != 0 |-> tx_rewind_start)
  else $error("bn_d2d_tx_chk: entry into ACTIVE did not rewind");

  a_down_no_rewind :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen) lc_down |-> !tx_rewind_start && !tx_ram_read)
  else $error("bn_d2d_tx_chk: rewind in DOWN");

  // events
  a_ev_rewind :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen) ##1 tx_ev_rewind == $past(
      tx_rewind_start
  ) && tx_ev_timeout == $past(
      tx_rewind_start && tx_timeout
  ))
  else $error("bn_d2d_tx_chk: rewind or timeout event does not follow the rewind");

  a_retrain_req :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen) ##1 tx_retrain_req == $past(
      retrain_due
  ))
  else
    $error(
        "bn_d2d_tx_chk: retrain request after %0d rewinds, limit %0d", rewinds, rg_retrain_rewinds
    );

  a_ev_frame :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen) ##1 tx_ev_frame == $past(
      run && !lc_down
  ) && tx_ev_flit == $past(
      tx_flit_take
  ) && tx_ev_nak == $past(
      run && !lc_down && rx_nak_req
  ))
  else $error("bn_d2d_tx_chk: frame, flit or NAK event wrong");

  a_epoch_held :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen) tx_epoch_held == sh_epoch_held)
  else $error("bn_d2d_tx_chk: epoch flags %b, expected %b", tx_epoch_held, sh_epoch_held);

  a_flit_count :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen) int'(tx_flits_q) == sh_flits)
  else $error("bn_d2d_tx_chk: %0d flits counted in the window, expected %0d", tx_flits_q, sh_flits);

  a_drop :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen)
      tx_ev_drop == ((lc_down && !down_seen) ? WIN_W'(sh_flits) : '0))
  else $error("bn_d2d_tx_chk: %0d flits dropped, expected %0d", tx_ev_drop, sh_flits);

  a_down_empty :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen)
      down_seen |-> tx_window == 0 && tx_epoch_held == 0 && !take && !tx_rewinding)
  else $error("bn_d2d_tx_chk: window kept in DOWN");

  // cases the tests must reach
  c_window_full :
  cover property (@(posedge clk) disable iff (!rst_n || !reset_seen) tx_window == WIN_W'(REPLAY_DEPTH));

  c_rewind_in_rewind :
  cover property (@(posedge clk) disable iff (!rst_n || !reset_seen) tx_rewind_start && tx_rewinding);

  c_nak_ignored :
  cover property (@(posedge clk) disable iff (!rst_n || !reset_seen)
      lc_active && rx_nak && !holdoff_over && sh_window_f0 != 0);

  c_timeout :
  cover property (@(posedge clk) disable iff (!rst_n || !reset_seen) tx_rewind_start && tx_timeout);

  c_retrain :
  cover property (@(posedge clk) disable iff (!rst_n || !reset_seen) tx_retrain_req);

  c_drop :
  cover property (@(posedge clk) disable iff (!rst_n || !reset_seen) tx_ev_drop != 0);

endmodule

bind bn_d2d_tx bn_d2d_tx_chk #(
    .FLIT_W(FLIT_W),
    .SEQ_W(SEQ_W),
    .LANES(LANES),
    .LANE_GROUPS(LANE_GROUPS),
    .GROUP_SPARES(GROUP_SPARES),
    .REPLAY_DEPTH(REPLAY_DEPTH)
) u_bn_d2d_tx_chk (
    .clk(clk),
    .rst_n(rst_n),
    .run(run),
    .tq_flit_valid(tq_flit_valid),
    .tq_flit_link(tq_flit_link),
    .tq_cr_valid(tq_cr_valid),
    .tq_cr_vc(tq_cr_vc),
    .tx_flit_take(tx_flit_take),
    .tx_cr_take(tx_cr_take),
    .rx_ack_valid(rx_ack_valid),
    .rx_ack_seq(rx_ack_seq),
    .rx_nak(rx_nak),
    .rx_ack_e(rx_ack_e),
    .rx_nak_req(rx_nak_req),
    .lc_active(lc_active),
    .lc_enter_active(lc_enter_active),
    .lc_down(lc_down),
    .rg_replay_timeout(rg_replay_timeout),
    .rg_nak_holdoff(rg_nak_holdoff),
    .rg_retrain_rewinds(rg_retrain_rewinds),
    .tx_frame_f1(tx_frame_f1),
    .tx_retrain_req(tx_retrain_req),
    .tx_epoch_held(tx_epoch_held),
    .tx_window(tx_window),
    .tx_rewinding(tx_rewinding),
    .tx_ev_drop(tx_ev_drop),
    .tx_ev_frame(tx_ev_frame),
    .tx_ev_flit(tx_ev_flit),
    .tx_ev_nak(tx_ev_nak),
    .tx_ev_rewind(tx_ev_rewind),
    .tx_ev_timeout(tx_ev_timeout),
    .tx_ram_write(tx_ram_write),
    .tx_ram_read(tx_ram_read),
    .tx_replay_seq(tx_replay_seq),
    .tx_ack_ptr_q(tx_ack_ptr_q),
    .tx_send_ptr_q(tx_send_ptr_q),
    .tx_rewind_start(tx_rewind_start),
    .tx_timeout(tx_timeout),
    .tx_holdoff_q(tx_holdoff_q),
    .tx_flits_q(tx_flits_q)
);
