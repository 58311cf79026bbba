// APB register map of the home node, byte addresses
localparam APB_ADDR_W = 12;
localparam APB_DATA_W = 32;

localparam [APB_ADDR_W-1:0] HREG_HOME_INFO = 12'h000;
localparam [APB_ADDR_W-1:0] HREG_SLICE = 12'h004;
localparam [APB_ADDR_W-1:0] HREG_STATUS = 12'h008;
localparam [APB_ADDR_W-1:0] HREG_ERR_STATUS = 12'h00c;
localparam [APB_ADDR_W-1:0] HREG_ERR_INFO = 12'h010;
localparam [APB_ADDR_W-1:0] HREG_ERR_ADDR_LO = 12'h014;
localparam [APB_ADDR_W-1:0] HREG_ERR_ADDR_HI = 12'h018;
localparam [APB_ADDR_W-1:0] HREG_CNT_CTRL = 12'h01c;
localparam [APB_ADDR_W-1:0] HREG_CNT = 12'h040;

// command values
localparam [APB_DATA_W-1:0] HCNT_CTRL_CLEAR = 32'd1;

// HOME_INFO fields
localparam HINFO_SETS_LO = 0;
localparam HINFO_SETS_HI = 15;
localparam HINFO_WAYS_LO = 16;
localparam HINFO_WAYS_HI = 23;
localparam HINFO_TT_LO = 24;
localparam HINFO_TT_HI = 31;

// SLICE fields
localparam HSLICE_MASK_LO = 0;
localparam HSLICE_MASK_HI = 2;
localparam HSLICE_ID_LO = 4;
localparam HSLICE_ID_HI = 6;

// STATUS fields
localparam HST_INIT_DONE = 0;
localparam HST_TT_LO = 8;
localparam HST_TT_HI = 13;
localparam HST_BINV_LO = 16;
localparam HST_BINV_HI = 21;
localparam HST_INTAKE_LO = 24;
localparam HST_INTAKE_HI = 31;

// ERR_INFO fields, the first error since ERR_STATUS was last all zero
localparam HEI_KIND_LO = 0;
localparam HEI_KIND_HI = 2;
localparam HEI_SRC_LO = 8;
localparam HEI_SRC_HI = 13;
localparam HEI_OP_LO = 16;
localparam HEI_OP_HI = 18;
