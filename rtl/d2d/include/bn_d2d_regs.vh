// APB register map of the die-to-die adapter, byte addresses
localparam D2D_APB_ADDR_W = 12;
localparam D2D_APB_DATA_W = 32;

localparam [D2D_APB_ADDR_W-1:0] DREG_INFO = 12'h000;
localparam [D2D_APB_ADDR_W-1:0] DREG_CTRL = 12'h004;
localparam [D2D_APB_ADDR_W-1:0] DREG_STATUS = 12'h008;
localparam [D2D_APB_ADDR_W-1:0] DREG_REPLAY_TIMEOUT = 12'h00c;
localparam [D2D_APB_ADDR_W-1:0] DREG_NAK_HOLDOFF = 12'h010;
localparam [D2D_APB_ADDR_W-1:0] DREG_RETRAIN_REWINDS = 12'h014;
localparam [D2D_APB_ADDR_W-1:0] DREG_TRAIN_TIMEOUT = 12'h018;
localparam [D2D_APB_ADDR_W-1:0] DREG_TRAIN_ATTEMPTS = 12'h01c;
localparam [D2D_APB_ADDR_W-1:0] DREG_BACKOFF_CYCLES = 12'h020;
localparam [D2D_APB_ADDR_W-1:0] DREG_TRAIN_ARM = 12'h024;
localparam [D2D_APB_ADDR_W-1:0] DREG_REPAIR_THRESHOLD = 12'h028;
localparam [D2D_APB_ADDR_W-1:0] DREG_REPAIR_WINDOW = 12'h02c;
localparam [D2D_APB_ADDR_W-1:0] DREG_ERR_STATUS = 12'h030;
localparam [D2D_APB_ADDR_W-1:0] DREG_ERR_INFO = 12'h034;
localparam [D2D_APB_ADDR_W-1:0] DREG_CNT_CTRL = 12'h038;
localparam [D2D_APB_ADDR_W-1:0] DREG_CREDITS = 12'h03c;

// lane vectors, lane 32k+b at bit b of word k, eight words each
localparam [D2D_APB_ADDR_W-1:0] DREG_LANE_EXCLUDE = 12'h040;
localparam [D2D_APB_ADDR_W-1:0] DREG_RX_MAP = 12'h060;
localparam [D2D_APB_ADDR_W-1:0] DREG_TX_MAP = 12'h080;
localparam [D2D_APB_ADDR_W-1:0] DREG_REPAIRED = 12'h0a0;
localparam LANE_WORDS = 8;

// event counters, one word each in the order of the CNT_ indices
localparam [D2D_APB_ADDR_W-1:0] DREG_CNT = 12'h100;

// repair counters, lane 4k+b in byte b of word k
localparam [D2D_APB_ADDR_W-1:0] DREG_REPAIR_CNT = 12'h200;
localparam REPAIR_WORDS = 64;

// CTRL fields
localparam DCTRL_AUTO_REPAIR = 0;
localparam DCTRL_RETRAIN = 4;

// CNT_CTRL command
localparam DCNT_CTRL_CLEAR = 0;

// INFO fields
localparam DINFO_LANES_LO = 0;
localparam DINFO_LANES_HI = 7;
localparam DINFO_GROUPS_LO = 8;
localparam DINFO_GROUPS_HI = 11;
localparam DINFO_SPARES_LO = 12;
localparam DINFO_SPARES_HI = 15;
localparam DINFO_REPLAY_LO = 16;
localparam DINFO_REPLAY_HI = 23;
localparam DINFO_TXQ_LO = 24;
localparam DINFO_TXQ_HI = 31;

// STATUS fields
localparam DST_STATE_LO = 0;
localparam DST_STATE_HI = 2;
localparam DST_STEP_LO = 4;
localparam DST_STEP_HI = 6;
localparam DST_BEEN_ACTIVE = 8;
localparam DST_RX_ERROR = 9;
localparam DST_REWINDING = 10;
localparam DST_ATTEMPTS_LO = 12;
localparam DST_ATTEMPTS_HI = 15;
localparam DST_WINDOW_LO = 16;
localparam DST_WINDOW_HI = 22;
localparam DST_TXQ_LO = 24;
localparam DST_TXQ_HI = 31;

// ERR_INFO fields, the first error since ERR_STATUS was last all zero
localparam DEI_KIND_LO = 0;
localparam DEI_KIND_HI = 2;
localparam DEI_STATE_LO = 4;
localparam DEI_STATE_HI = 6;
localparam DEI_GROUP_LO = 8;
localparam DEI_GROUP_HI = 11;
