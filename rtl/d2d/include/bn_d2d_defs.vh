// derived from the FLIT_W, SEQ_W, LANES, LANE_GROUPS and GROUP_SPARES parameters of the including module

// router link format
localparam D2D_NUM_VC = 8;
localparam D2D_VC_W = 3;
localparam D2D_LA_W = 7;
localparam NUM_EPOCHS = 2;

// link fields {flit, lookahead, epoch, tail, head, vc}, packed from bit 0
localparam LK_VC_LO = 0;
localparam LK_VC_HI = 2;
localparam LK_HEAD = 3;
localparam LK_TAIL = 4;
localparam LK_EPOCH = 5;
localparam LK_LA_LO = 6;
localparam LK_LA_HI = 12;
localparam LK_FLIT_LO = 13;
localparam LINK_W = LK_FLIT_LO + FLIT_W;

// lanes: each group has GROUP_LANES physical lanes carrying GROUP_LOGICAL logical lanes
localparam GROUP_LANES = LANES / LANE_GROUPS;
localparam GROUP_LOGICAL = GROUP_LANES - GROUP_SPARES;
localparam FRAME_W = LANE_GROUPS * GROUP_LOGICAL;
localparam LGROUP_W = (LANE_GROUPS > 1) ? $clog2(LANE_GROUPS) : 1;
localparam LANE_IDX_W = (LANES > 1) ? $clog2(LANES) : 1;
localparam SEL_W = 2;
localparam VOTE_DISSENT = LANE_GROUPS * GROUP_SPARES;

// frame fields, bit 0 on logical lane 0
localparam CRC_W = 16;
localparam FR_CRC_LO = 0;
localparam FR_CRC_HI = CRC_W - 1;
localparam FR_ACK_LO = CRC_W;
localparam FR_ACK_HI = FR_ACK_LO + SEQ_W - 1;
localparam FR_NAK = FR_ACK_HI + 1;
localparam FR_SEQ_LO = FR_NAK + 1;
localparam FR_SEQ_HI = FR_SEQ_LO + SEQ_W - 1;

// frame body {link fields, flit valid, credit vc, credit valid}, the part kept in the replay buffer
localparam FR_BODY_LO = FR_SEQ_HI + 1;
localparam BD_CR_VALID = 0;
localparam BD_CR_VC_LO = 1;
localparam BD_CR_VC_HI = 3;
localparam BD_FV = 4;
localparam BD_LINK_LO = 5;
localparam BODY_W = BD_LINK_LO + LINK_W;
localparam FR_USED = FR_BODY_LO + BODY_W;

// frame CRC: CCITT polynomial over bits FRAME_W-1 down to CRC_W, highest bit first
localparam [CRC_W-1:0] CRC_POLY = 16'h1021;
localparam [CRC_W-1:0] CRC_SEED = 16'hffff;
localparam [CRC_W-1:0] CRC_XOR = 16'hffff;

// link states
localparam LS_W = 3;
localparam [LS_W-1:0] LS_RESET = 3'd0;
localparam [LS_W-1:0] LS_TRAIN = 3'd1;
localparam [LS_W-1:0] LS_ACTIVE = 3'd2;
localparam [LS_W-1:0] LS_FAILED = 3'd3;
localparam [LS_W-1:0] LS_DOWN = 3'd4;

// training steps inside LS_TRAIN
localparam TS_W = 3;
localparam [TS_W-1:0] TS_REQ = 3'd0;
localparam [TS_W-1:0] TS_ACK = 3'd1;
localparam [TS_W-1:0] TS_PRBS = 3'd2;
localparam [TS_W-1:0] TS_MAP = 3'd3;
localparam [TS_W-1:0] TS_READY = 3'd4;
localparam [TS_W-1:0] TS_GUARD = 3'd5;

// training words on the voted channel: sync, type, payload, CRC, each field highest bit first
localparam TW_SYNC_W = 8;
localparam [TW_SYNC_W-1:0] TW_SYNC = 8'he4;
localparam TW_TYPE_W = 4;
localparam [TW_TYPE_W-1:0] TW_TREQ = 4'd1;
localparam [TW_TYPE_W-1:0] TW_TACK = 4'd2;
localparam [TW_TYPE_W-1:0] TW_MAP = 4'd3;
localparam [TW_TYPE_W-1:0] TW_READY = 4'd4;
localparam [TW_TYPE_W-1:0] TW_DOWN = 4'd5;
localparam TW_SHORT_W = 4;
localparam TW_FRESH = 0;
localparam [CRC_W-1:0] TW_CRC_SEED = 16'hffff;
localparam TW_SHORT_LEN = TW_SYNC_W + TW_TYPE_W + TW_SHORT_W + CRC_W;
localparam TW_MAP_LEN = TW_SYNC_W + TW_TYPE_W + LANES + CRC_W;

// lane pattern: PRBS15 (x^15 + x^14 + 1), p[k] = p[k-15] ^ p[k-14], p[0] to p[14] all ones;
// lane i carries p[n + i] in pattern cycle n
localparam PRBS_ORDER = 15;
localparam PRBS_TAP = 14;

// the vote takes two register stages after the RX lane register
localparam VOTE_LAT = 2;

// idle frames sent after entering ACTIVE, before the first sequenced frame
localparam ACTIVE_GUARD = 8;

// error kinds, bit positions of ERR_STATUS
localparam NUM_ERR = 8;
localparam ERR_LINK_FAILED = 0;
localparam ERR_LANE_EXCESS = 1;
localparam ERR_FAR_RESET = 2;
localparam ERR_TRAIN_TIMEOUT = 3;
localparam ERR_MAP_CRC = 4;
localparam ERR_SPARE_FAIL = 5;
localparam ERR_FAR_DOWN = 6;
localparam ERR_REWIND_LIMIT = 7;

// event counters
localparam NUM_CNT = 12;
localparam CNT_FRAMES_TX = 0;
localparam CNT_FRAMES_RX = 1;
localparam CNT_FLITS_TX = 2;
localparam CNT_FLITS_RX = 3;
localparam CNT_CRC_ERR = 4;
localparam CNT_NAK_TX = 5;
localparam CNT_NAK_RX = 6;
localparam CNT_REWINDS = 7;
localparam CNT_TIMEOUTS = 8;
localparam CNT_RETRAINS = 9;
localparam CNT_TRAIN_FAILS = 10;
localparam CNT_DROPPED = 11;

// timer and threshold register widths
localparam RTO_W = 16;
localparam HOLDOFF_W = 8;
localparam REWINDS_W = 4;
localparam TTO_W = 16;
localparam ATTEMPTS_W = 4;
localparam BACKOFF_W = 16;
localparam ARM_W = 8;
localparam REPAIR_CNT_W = 8;
localparam WINDOW_W = 24;
