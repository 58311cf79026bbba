// transaction table index, wide enough for the largest table of 32 entries
localparam TT_IDX_W = 5;
localparam ACK_W = 7;

// tag = {opcode, index}
localparam OP_W = 3;
localparam TAG_IDX_LO = 0;
localparam TAG_IDX_HI = 4;
localparam TAG_OP_LO = 5;
localparam TAG_OP_HI = 7;

// REQ opcodes, cache to home (5 to 7 reserved)
localparam [OP_W-1:0] REQ_RD_SHARED = 3'd0;
localparam [OP_W-1:0] REQ_RD_UNIQUE = 3'd1;
localparam [OP_W-1:0] REQ_CLEAN_UNIQUE = 3'd2;
localparam [OP_W-1:0] REQ_WRITE_BACK = 3'd3;
localparam [OP_W-1:0] REQ_EVICT = 3'd4;
localparam NUM_REQ_OPS = 5;

// SNP opcodes, home to cache
localparam [OP_W-1:0] SNP_INV = 3'd0;
localparam [OP_W-1:0] SNP_SHARE = 3'd1;

// RSP opcodes, home to cache
localparam [OP_W-1:0] RSP_DATA_S = 3'd0;
localparam [OP_W-1:0] RSP_DATA_E = 3'd1;
localparam [OP_W-1:0] RSP_GRANT_E = 3'd2;
localparam [OP_W-1:0] RSP_WB_GO = 3'd3;
localparam [OP_W-1:0] RSP_EVICT_ACK = 3'd4;
localparam [OP_W-1:0] RSP_ERR = 3'd5;

// RSP opcodes, cache to home (3 to 7 reserved)
localparam [OP_W-1:0] RSP_SNP_ACK = 3'd0;
localparam [OP_W-1:0] RSP_COMP_ACK = 3'd1;
localparam [OP_W-1:0] RSP_WB_DATA = 3'd2;

// slice select: a line belongs to the home when its slice bits, under SLICE.MASK, equal SLICE.ID
localparam SLICE_W = 3;

// snoop filter entry {valid, exclusive, tag, holder vector} in a RAM word of DIR_RAM_W bits
localparam DIR_RAM_W = 128;
localparam DIR_VEC_LO = 0;
localparam DIR_TAG_LO = 64;
localparam DIR_EXCL = 126;
localparam DIR_VALID = 127;

// error kinds, ERR_STATUS bit order
localparam NUM_HERR = 8;
localparam HERR_W = 3;
localparam [HERR_W-1:0] HERR_REQ_OPCODE = 3'd0;
localparam [HERR_W-1:0] HERR_REQ_SLICE = 3'd1;
localparam [HERR_W-1:0] HERR_REQ_OWNER = 3'd2;
localparam [HERR_W-1:0] HERR_RSP_OPCODE = 3'd3;
localparam [HERR_W-1:0] HERR_RSP_IDLE = 3'd4;
localparam [HERR_W-1:0] HERR_RSP_MISMATCH = 3'd5;
localparam [HERR_W-1:0] HERR_RSP_UNEXPECTED = 3'd6;
localparam [HERR_W-1:0] HERR_RSP_EXTRA_ACK = 3'd7;

// response intake events to the transaction table
localparam RI_EV_W = 2;
localparam [RI_EV_W-1:0] RI_EV_ACK = 2'd0;
localparam [RI_EV_W-1:0] RI_EV_COMP_ACK = 2'd1;
localparam [RI_EV_W-1:0] RI_EV_WB_DATA = 2'd2;

// what a waiting entry waits for
localparam WAIT_W = 2;
localparam [WAIT_W-1:0] WAIT_LINE = 2'd0;
localparam [WAIT_W-1:0] WAIT_WAY = 2'd1;
localparam [WAIT_W-1:0] WAIT_ENTRY = 2'd2;

// event counters, CNT[k] order
localparam NUM_HCNT = 11;
localparam HCNT_W = 32;
localparam HCNT_RD_SHARED = 0;
localparam HCNT_RD_UNIQUE = 1;
localparam HCNT_CLEAN_UNIQUE = 2;
localparam HCNT_WRITE_BACK = 3;
localparam HCNT_EVICT = 4;
localparam HCNT_SNOOPS = 5;
localparam HCNT_SNOOP_TARGETS = 6;
localparam HCNT_BACK_INVALS = 7;
localparam HCNT_RETRIES = 8;
localparam HCNT_MEM_READS = 9;
localparam HCNT_MEM_WRITES = 10;
