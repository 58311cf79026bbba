// APB register map, byte addresses
localparam APB_ADDR_W = 12;
localparam APB_DATA_W = 32;

localparam [APB_ADDR_W-1:0] REG_MC_MODE_SHADOW = 12'h000;
localparam [APB_ADDR_W-1:0] REG_MC_MODE_ACTIVE = 12'h004;
localparam [APB_ADDR_W-1:0] REG_PART_SHADOW = 12'h008;
localparam [APB_ADDR_W-1:0] REG_PART_ACTIVE = 12'h00c;
localparam [APB_ADDR_W-1:0] REG_EPOCH_CMD = 12'h010;
localparam [APB_ADDR_W-1:0] REG_EPOCH_STATUS = 12'h014;
localparam [APB_ADDR_W-1:0] REG_ERR_STATUS = 12'h018;
localparam [APB_ADDR_W-1:0] REG_CNT_CTRL = 12'h01c;
localparam [APB_ADDR_W-1:0] REG_MESH_INFO = 12'h020;
localparam [APB_ADDR_W-1:0] REG_ELEV_SHADOW = 12'h040;
localparam [APB_ADDR_W-1:0] REG_ELEV_ACTIVE = 12'h080;
localparam [APB_ADDR_W-1:0] REG_LINK_CNT = 12'h800;

// LINK_CNT[node][port] sits at REG_LINK_CNT + 4 * (8 * node + port)
localparam LINK_CNT_PORT_SLOTS = 8;
localparam LINK_CNT_W = 32;

// command values
localparam [APB_DATA_W-1:0] EPOCH_CMD_GO = 32'd1;
localparam [APB_DATA_W-1:0] CNT_CTRL_CLEAR = 32'd1;

// EPOCH_STATUS fields
localparam EST_STATE_LO = 0;
localparam EST_STATE_HI = 2;
localparam EST_DONE = 4;
localparam EST_CFG_ERR = 5;
localparam EST_EPOCH = 8;
localparam EST_COUNT_LO = 16;
localparam EST_COUNT_HI = 31;

// change states as EPOCH_STATUS shows them
localparam ST_W = 3;
localparam [ST_W-1:0] ST_IDLE = 3'd0;
localparam [ST_W-1:0] ST_STOP = 3'd1;
localparam [ST_W-1:0] ST_LOAD = 3'd2;
localparam [ST_W-1:0] ST_DRAIN = 3'd3;
localparam [ST_W-1:0] ST_SWITCH = 3'd4;

// ERR_STATUS fields
localparam ERS_EMPTY_MASK = 0;
localparam ERS_OUT_OF_MESH = 1;
localparam ERS_NODE_LO = 8;
localparam ERS_NODE_HI = 13;

// MESH_INFO fields
localparam MI_X_LO = 0;
localparam MI_Y_LO = 4;
localparam MI_Z_LO = 8;
localparam MI_FIELD_W = 4;
