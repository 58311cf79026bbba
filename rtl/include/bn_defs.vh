// flit
localparam FLIT_W = 128;
localparam MASK_W = 64;
localparam NODE_W = 6;
localparam TAG_W = 8;
localparam ADDR_W = 40;
localparam LINE_W = 512;
localparam LINE_FLITS = 4;

// header fields
localparam HDR_MASK_LO = 64;
localparam HDR_MASK_HI = 127;
localparam HDR_SRC_LO = 58;
localparam HDR_SRC_HI = 63;
localparam HDR_CONTACT_LO = 52;
localparam HDR_CONTACT_HI = 57;
localparam HDR_CLASS_LO = 50;
localparam HDR_CLASS_HI = 51;
localparam HDR_PHASE = 49;
localparam HDR_EPOCH = 48;
localparam HDR_TAG_LO = 40;
localparam HDR_TAG_HI = 47;
localparam HDR_ADDR_LO = 0;
localparam HDR_ADDR_HI = 39;

// message classes in the header
localparam CLASS_W = 2;
localparam [CLASS_W-1:0] CLASS_REQ = 2'd0;
localparam [CLASS_W-1:0] CLASS_SNP = 2'd1;
localparam [CLASS_W-1:0] CLASS_RSP = 2'd2;

// virtual channels: vc = {set, vc class}
localparam NUM_VC = 8;
localparam VC_W = 3;
localparam VCC_W = 2;
localparam NUM_VCC = 4;
localparam [VCC_W-1:0] VCC_REQ = 2'd0;
localparam [VCC_W-1:0] VCC_SNP1 = 2'd1;
localparam [VCC_W-1:0] VCC_SNP2 = 2'd2;
localparam [VCC_W-1:0] VCC_RSP = 2'd3;
localparam VC_SET_BIT = 2;
localparam VC_DEPTH = 4;
localparam VC_DEPTH_RSP = 6;
localparam VC_CNT_W = 3;

// router ports
localparam NUM_PORTS = 7;
localparam PORT_W = 3;
localparam [PORT_W-1:0] PORT_L = 3'd0;
localparam [PORT_W-1:0] PORT_E = 3'd1;
localparam [PORT_W-1:0] PORT_W_ = 3'd2;
localparam [PORT_W-1:0] PORT_N = 3'd3;
localparam [PORT_W-1:0] PORT_S = 3'd4;
localparam [PORT_W-1:0] PORT_U = 3'd5;
localparam [PORT_W-1:0] PORT_D = 3'd6;

// elevator direction table entry: a horizontal port, or DIR_Z when the elevator is this column
localparam DIR_W = 3;
localparam [DIR_W-1:0] DIR_Z = 3'd5;
localparam NUM_DIR_TABLES = 5;

// configuration
localparam MODE_W = 2;
localparam [MODE_W-1:0] MODE_TREE = 2'd0;
localparam [MODE_W-1:0] MODE_CP = 2'd1;
localparam [MODE_W-1:0] MODE_SERIAL = 2'd2;
localparam PART_W = 2;
localparam [PART_W-1:0] PART_ONE = 2'd0;
localparam [PART_W-1:0] PART_HALF = 2'd1;
localparam [PART_W-1:0] PART_QUAD = 2'd2;
localparam ELEV_ENTRY_W = 4;
localparam MAX_COLS = 16;
localparam MAX_PARTS = 4;

// network interface
localparam EJ_DEPTH = 4;
localparam EJ_DEPTH_RSP = 6;
localparam RQ_DEPTH = 4;
localparam RQ_CNT_W = 3;
localparam NUM_ERR = 2;
localparam ERR_EMPTY_MASK = 0;
localparam ERR_OUT_OF_MESH = 1;
