module bn_d2d_tx (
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
    tx_ev_timeout
);

  parameter FLIT_W = 128;
  parameter SEQ_W = 6;
  parameter LANES = 184;
  parameter LANE_GROUPS = 4;
  parameter GROUP_SPARES = 2;
  parameter REPLAY_DEPTH = 32;

  `include "bn_d2d_defs.vh"

  localparam WIN_W = $clog2(REPLAY_DEPTH) + 1;
  localparam RP_ADDR_W = (REPLAY_DEPTH > 1) ? $clog2(REPLAY_DEPTH) : 1;
  localparam CRC_DATA_W = FRAME_W - CRC_W;
  localparam PAD_W = FRAME_W - FR_USED;
  localparam [WIN_W-1:0] WIN_ONE = 1;
  localparam [SEQ_W-1:0] SEQ_ONE = 1;
  localparam [REWINDS_W:0] REWINDS_ONE = 1;

  input clk;
  input rst_n;
  input run;

  // offers of the TX queue
  input tq_flit_valid;
  input [LINK_W-1:0] tq_flit_link;
  input tq_cr_valid;
  input [D2D_VC_W-1:0] tq_cr_vc;
  output tx_flit_take;
  output tx_cr_take;

  // receiver
  input rx_ack_valid;
  input [SEQ_W-1:0] rx_ack_seq;
  input rx_nak;
  input [SEQ_W-1:0] rx_ack_e;
  input rx_nak_req;

  // link controller and registers
  input lc_active;
  input lc_enter_active;
  input lc_down;
  input [RTO_W-1:0] rg_replay_timeout;
  input [HOLDOFF_W-1:0] rg_nak_holdoff;
  input [REWINDS_W-1:0] rg_retrain_rewinds;

  // frame to the lanes, status and events
  output [FRAME_W-1:0] tx_frame_f1;
  output tx_retrain_req;
  output [NUM_EPOCHS-1:0] tx_epoch_held;
  output [WIN_W-1:0] tx_window;
  output tx_rewinding;
  output [WIN_W-1:0] tx_ev_drop;
  output tx_ev_frame;
  output tx_ev_flit;
  output tx_ev_nak;
  output tx_ev_rewind;
  output tx_ev_timeout;

  // window state
  reg [SEQ_W-1:0] tx_ack_ptr_q;
  reg [SEQ_W-1:0] tx_send_ptr_q;
  reg [WIN_W-1:0] tx_window_q;
  reg tx_rewind_q;
  reg [SEQ_W-1:0] tx_replay_ptr_q;
  reg [HOLDOFF_W-1:0] tx_holdoff_q;
  reg [RTO_W:0] tx_timer_q;
  reg [REWINDS_W-1:0] tx_rewinds_q;

  // flits held in the window
  reg [REPLAY_DEPTH-1:0] tx_held_q;
  reg [REPLAY_DEPTH-1:0] tx_epoch_q;
  reg [WIN_W-1:0] tx_flits_q;

  // frame fields loaded in F0
  reg tx_built_f1_q;
  reg tx_replay_f1_q;
  reg tx_flit_f1_q;
  reg [SEQ_W-1:0] tx_seq_f1_q;
  reg [SEQ_W-1:0] tx_ack_f1_q;
  reg tx_nak_f1_q;
  reg [BODY_W-1:0] tx_body_f1_q;

  reg tx_ev_rewind_q;
  reg tx_ev_timeout_q;
  reg tx_retrain_q;

  wire [BODY_W-1:0] tx_ram_rdata;


  generate
    if (REPLAY_DEPTH * 2 != (1 << SEQ_W)) begin : g_bad_depth
      // stops elaboration: the sequence space must be twice the replay buffer
      bn_d2d_tx_replay_depth_is_not_half_the_sequence_space u_bad_depth ();
    end
  endgenerate

  // acknowledgment, applied before a rewind of the same cycle
  wire [SEQ_W-1:0] tx_ack_offset = rx_ack_seq - tx_ack_ptr_q;
  wire tx_ack_hit = rx_ack_valid & (tx_ack_offset < tx_window_q);
  wire [SEQ_W-1:0] tx_ack_ptr_f0 = tx_ack_hit ? rx_ack_seq + SEQ_ONE : tx_ack_ptr_q;
  wire [WIN_W-1:0] tx_window_f0 = tx_ack_hit ? tx_window_q - tx_ack_offset - WIN_ONE : tx_window_q;

  // a replay position that the acknowledgment has passed moves up to it
  wire [SEQ_W-1:0] tx_replay_offset = tx_replay_ptr_q - tx_ack_ptr_q;
  wire tx_replay_acked = tx_ack_hit & (tx_replay_offset <= tx_ack_offset);
  wire [SEQ_W-1:0] tx_replay_ptr_f0 = tx_replay_acked ? tx_ack_ptr_f0 : tx_replay_ptr_q;

  // Rewind triggers. A replay timeout of zero stands for the full count, so that a lost NAK is
  // always recovered, while a rewind limit of zero never fires.
  wire tx_on = run & lc_active & ~lc_down;
  wire tx_nak_trigger = tx_on & rx_nak & (tx_holdoff_q == {HOLDOFF_W{1'b0}});
  wire [RTO_W:0] tx_timeout_limit = {rg_replay_timeout == {RTO_W{1'b0}}, rg_replay_timeout};
  wire tx_timeout = tx_on & (tx_timer_q >= tx_timeout_limit);
  wire tx_trigger = tx_nak_trigger | tx_timeout | lc_enter_active;
  wire tx_rewind_start = tx_trigger & (tx_window_f0 != {WIN_W{1'b0}}) & run & ~lc_down;

  // replay, restarted from the oldest frame by every rewind
  wire [SEQ_W-1:0] tx_replay_seq = tx_rewind_start ? tx_ack_ptr_f0 : tx_replay_ptr_f0;
  wire tx_replay_more = tx_rewind_q & (tx_replay_seq != tx_send_ptr_q);
  wire tx_replay = tx_on & (tx_rewind_start | tx_replay_more);
  wire [SEQ_W-1:0] tx_replay_next = tx_replay ? tx_replay_seq + SEQ_ONE : tx_replay_seq;
  // The controller pulses lc_enter_active in the cycle before lc_active rises, so the rewind that
  // it starts is kept through that cycle and replays once lc_active is up.
  wire tx_rewind_keep = run & ~lc_down & (lc_active | lc_enter_active);
  wire tx_rewind_next = tx_rewind_keep & (tx_rewind_start | tx_rewind_q) &
      (tx_replay_next != tx_send_ptr_q);

  // New frames are decided from flops alone, so an offer passes one gate to its take. The window
  // never exceeds REPLAY_DEPTH, so its top bit is set only when it is full.
  wire tx_room = ~tx_window_q[WIN_W-1];
  wire tx_new_ok = tx_on & ~tx_rewind_q & ~tx_trigger & tx_room;
  assign tx_flit_take = tx_new_ok & tq_flit_valid;
  assign tx_cr_take   = tx_new_ok & tq_cr_valid;
  wire tx_new = tx_flit_take | tx_cr_take;

  wire [BODY_W-1:0] tx_body_f0;
  assign tx_body_f0[BD_CR_VALID] = tx_cr_take;
  assign tx_body_f0[BD_CR_VC_HI:BD_CR_VC_LO] = tq_cr_vc & {D2D_VC_W{tx_cr_take}};
  assign tx_body_f0[BD_FV] = tx_flit_take;
  assign tx_body_f0[BD_LINK_LO+:LINK_W] = tq_flit_link & {LINK_W{tx_flit_take}};

  wire [SEQ_W-1:0] tx_seq_f0 = (tx_replay_seq & {SEQ_W{tx_replay}}) |
      (tx_send_ptr_q & {SEQ_W{tx_new}});

  // replay buffer, written by new frames and read by replays
  wire tx_ram_write = tx_new;
  wire tx_ram_read = tx_replay;
  wire [RP_ADDR_W-1:0] tx_ram_addr = tx_ram_read ? tx_replay_seq[RP_ADDR_W-1:0] :
      tx_send_ptr_q[RP_ADDR_W-1:0];

  bn_ram_1p #(
      .DEPTH(REPLAY_DEPTH),
      .WIDTH(BODY_W)
  ) u_replay_ram (
      .clk      (clk),
      .ram_en   (tx_ram_write | tx_ram_read),
      .ram_we   (tx_ram_write),
      .ram_addr (tx_ram_addr),
      .ram_wdata(tx_body_f0),
      .ram_rdata(tx_ram_rdata)
  );

  // window update
  wire [SEQ_W-1:0] tx_send_ptr_next = tx_send_ptr_q + {{(SEQ_W - 1) {1'b0}}, tx_new};
  wire [SEQ_W-1:0] tx_ack_ptr_next = lc_down ? tx_send_ptr_q : tx_ack_ptr_f0;
  wire [WIN_W-1:0] tx_window_next = lc_down ? {WIN_W{1'b0}} :
      tx_window_f0 + {{(WIN_W - 1) {1'b0}}, tx_new};

  // timers
  wire tx_holdoff_run = lc_active & (tx_holdoff_q != {HOLDOFF_W{1'b0}});
  wire tx_timer_clear = tx_rewind_start | tx_ack_hit | lc_down | (tx_window_f0 == {WIN_W{1'b0}});

  // rewinds without progress
  wire [REWINDS_W:0] tx_rewinds_base = tx_ack_hit ? {(REWINDS_W + 1) {1'b0}} : {1'b0, tx_rewinds_q};
  wire [REWINDS_W:0] tx_rewinds_inc = tx_rewinds_base + REWINDS_ONE;
  wire tx_retrain_hit = tx_rewind_start & (rg_retrain_rewinds != {REWINDS_W{1'b0}}) &
      (tx_rewinds_inc >= {1'b0, rg_retrain_rewinds});

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      tx_ack_ptr_q <= {SEQ_W{1'b0}};
      tx_send_ptr_q <= {SEQ_W{1'b0}};
      tx_window_q <= {WIN_W{1'b0}};
      tx_rewind_q <= 1'b0;
      tx_replay_ptr_q <= {SEQ_W{1'b0}};
      tx_holdoff_q <= {HOLDOFF_W{1'b0}};
      tx_timer_q <= {(RTO_W + 1) {1'b0}};
      tx_rewinds_q <= {REWINDS_W{1'b0}};
      tx_ev_rewind_q <= 1'b0;
      tx_ev_timeout_q <= 1'b0;
      tx_retrain_q <= 1'b0;
    end else begin
      tx_ack_ptr_q <= tx_ack_ptr_next;
      tx_send_ptr_q <= tx_send_ptr_next;
      tx_window_q <= tx_window_next;
      tx_rewind_q <= tx_rewind_next;
      tx_replay_ptr_q <= tx_replay_next;

      if (tx_rewind_start) begin
        tx_holdoff_q <= rg_nak_holdoff;
      end else if (tx_holdoff_run) begin
        tx_holdoff_q <= tx_holdoff_q - {{(HOLDOFF_W - 1) {1'b0}}, 1'b1};
      end

      if (tx_timer_clear) begin
        tx_timer_q <= {(RTO_W + 1) {1'b0}};
      end else if (lc_active) begin
        tx_timer_q <= tx_timer_q + {{RTO_W{1'b0}}, 1'b1};
      end

      if (tx_retrain_hit) begin
        tx_rewinds_q <= {REWINDS_W{1'b0}};
      end else if (tx_rewind_start) begin
        tx_rewinds_q <= tx_rewinds_inc[REWINDS_W-1:0];
      end else begin
        tx_rewinds_q <= tx_rewinds_base[REWINDS_W-1:0];
      end

      tx_ev_rewind_q <= tx_rewind_start;
      tx_ev_timeout_q <= tx_rewind_start & tx_timeout;
      tx_retrain_q <= tx_retrain_hit;
    end
  end

  // flits held per entry, for the epoch flags and the count dropped in DOWN
  wire [REPLAY_DEPTH-1:0] tx_held_keep;
  wire [REPLAY_DEPTH-1:0] tx_held_write;
  wire [WIN_W-1:0] tx_held_count;

  genvar entry;
  genvar level;
  generate
    for (entry = 0; entry < REPLAY_DEPTH; entry = entry + 1) begin : g_entry
      localparam [RP_ADDR_W-1:0] ENTRY_IDX = entry;
      wire [RP_ADDR_W-1:0] tx_entry_offset = ENTRY_IDX - tx_ack_ptr_q[RP_ADDR_W-1:0];
      wire tx_entry_acked = tx_ack_hit & ({1'b0, tx_entry_offset} <= tx_ack_offset);

      assign tx_held_keep[entry]  = tx_held_q[entry] & ~tx_entry_acked & ~lc_down;
      assign tx_held_write[entry] = tx_send_ptr_q[RP_ADDR_W-1:0] == ENTRY_IDX;
    end

    // adder tree over the kept entries, one level per address bit
    for (level = 0; level <= RP_ADDR_W; level = level + 1) begin : g_count
      wire [(REPLAY_DEPTH>>level)*WIN_W-1:0] tx_sum;
      for (entry = 0; entry < (REPLAY_DEPTH >> level); entry = entry + 1) begin : g_node
        if (level == 0) begin : g_leaf
          assign tx_sum[entry*WIN_W+:WIN_W] = {{(WIN_W - 1) {1'b0}}, tx_held_keep[entry]};
        end else begin : g_add
          assign tx_sum[entry*WIN_W+:WIN_W] = g_count[level-1].tx_sum[2*entry*WIN_W+:WIN_W] +
              g_count[level-1].tx_sum[(2*entry+1)*WIN_W+:WIN_W];
        end
      end
    end
  endgenerate

  assign tx_held_count = g_count[RP_ADDR_W].tx_sum[WIN_W-1:0];

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      tx_held_q  <= {REPLAY_DEPTH{1'b0}};
      tx_epoch_q <= {REPLAY_DEPTH{1'b0}};
      tx_flits_q <= {WIN_W{1'b0}};
    end else begin
      tx_held_q  <= tx_held_keep | (tx_held_write & {REPLAY_DEPTH{tx_flit_take}});
      tx_flits_q <= tx_held_count + {{(WIN_W - 1) {1'b0}}, tx_flit_take};
      if (tx_new) begin
        tx_epoch_q <= (tx_epoch_q & ~tx_held_write) |
            (tx_held_write & {REPLAY_DEPTH{tx_body_f0[BD_LINK_LO+LK_EPOCH]}});
      end
    end
  end

  // F0 register
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      tx_built_f1_q  <= 1'b0;
      tx_replay_f1_q <= 1'b0;
      tx_flit_f1_q   <= 1'b0;
    end else begin
      tx_built_f1_q  <= run & ~lc_down;
      tx_replay_f1_q <= tx_replay;
      tx_flit_f1_q   <= tx_flit_take;
    end
  end

  // Frame fields are data and reload in every cycle. The body is zero unless a new frame loads
  // it. A frame is built in every cycle outside DOWN, so the receiver's registered NAK pulse rides
  // the frame of its own cycle and needs no pending flag here.
  always @(posedge clk) begin
    tx_seq_f1_q  <= tx_seq_f0;
    tx_ack_f1_q  <= rx_ack_e;
    tx_nak_f1_q  <= rx_nak_req;
    tx_body_f1_q <= tx_body_f0;
  end

  // F1: body and CRC
  wire [BODY_W-1:0] tx_body_f1 = (tx_ram_rdata & {BODY_W{tx_replay_f1_q}}) | tx_body_f1_q;
  wire [CRC_DATA_W-1:0] tx_crc_data_f1;
  wire [CRC_W-1:0] tx_crc_f1;

  generate
    if (PAD_W > 0) begin : g_pad
      assign tx_crc_data_f1 = {{PAD_W{1'b0}}, tx_body_f1, tx_seq_f1_q, tx_nak_f1_q, tx_ack_f1_q};
    end else begin : g_no_pad
      assign tx_crc_data_f1 = {tx_body_f1, tx_seq_f1_q, tx_nak_f1_q, tx_ack_f1_q};
    end
  endgenerate

  bn_d2d_crc #(
      .FLIT_W      (FLIT_W),
      .SEQ_W       (SEQ_W),
      .LANES       (LANES),
      .LANE_GROUPS (LANE_GROUPS),
      .GROUP_SPARES(GROUP_SPARES)
  ) u_crc (
      .crc_data (tx_crc_data_f1),
      .crc_value(tx_crc_f1)
  );

  assign tx_frame_f1 = {tx_crc_data_f1, tx_crc_f1};

  // status and events
  assign tx_epoch_held[0] = |(tx_held_q & ~tx_epoch_q);
  assign tx_epoch_held[1] = |(tx_held_q & tx_epoch_q);
  assign tx_window = tx_window_q;
  assign tx_rewinding = tx_rewind_q;
  // the held flits clear in the first DOWN cycle, so the count shows only in that cycle
  assign tx_ev_drop = tx_flits_q & {WIN_W{lc_down}};
  assign tx_ev_frame = tx_built_f1_q;
  assign tx_ev_flit = tx_flit_f1_q;
  assign tx_ev_nak = tx_built_f1_q & tx_nak_f1_q;
  assign tx_ev_rewind = tx_ev_rewind_q;
  assign tx_ev_timeout = tx_ev_timeout_q;
  assign tx_retrain_req = tx_retrain_q;

endmodule
