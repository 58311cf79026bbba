module bn_reconf_regs (
    clk,
    rst_n,
    run,
    psel,
    penable,
    pwrite,
    paddr,
    pwdata,
    prdata,
    pready,
    pslverr,
    gc_ok,
    fs_state,
    fs_done,
    rg_go,
    rg_mode_shadow,
    rg_part_shadow,
    rg_elev_shadow,
    er_bits,
    er_node,
    er_w1c,
    er_w1c_bits,
    lc_index,
    lc_mapped,
    lc_rdata,
    lc_clear
);

  parameter MESH_X = 4;
  parameter MESH_Y = 4;
  parameter MESH_Z = 4;

  `include "bn_defs.vh"
  `include "bn_mesh.vh"
  `include "bn_regs.vh"

  localparam LC_INDEX_W = 9;
  localparam COUNT_W = EST_COUNT_HI - EST_COUNT_LO + 1;
  localparam ELEV_SEL_W = 4;
  localparam [PART_W-1:0] RESET_PART = PART_QUAD;

  localparam OP_W = 3;
  localparam [OP_W-1:0] OP_NONE = 3'd0;
  localparam [OP_W-1:0] OP_MODE = 3'd1;
  localparam [OP_W-1:0] OP_PART = 3'd2;
  localparam [OP_W-1:0] OP_ELEV = 3'd3;
  localparam [OP_W-1:0] OP_GO = 3'd4;
  localparam [OP_W-1:0] OP_GO_FAIL = 3'd5;
  localparam [OP_W-1:0] OP_W1C = 3'd6;
  localparam [OP_W-1:0] OP_CLEAR = 3'd7;

  input clk;
  input rst_n;
  input run;

  // APB slave
  input psel;
  input penable;
  input pwrite;
  input [APB_ADDR_W-1:0] paddr;
  input [APB_DATA_W-1:0] pwdata;
  output [APB_DATA_W-1:0] prdata;
  output pready;
  output pslverr;

  // GO check of the shadow, combinational
  input gc_ok;

  // change state machine
  input [ST_W-1:0] fs_state;
  input fs_done;
  output rg_go;

  output [MODE_W-1:0] rg_mode_shadow;
  output [PART_W-1:0] rg_part_shadow;
  output [ELEV_W-1:0] rg_elev_shadow;

  // ERR_STATUS
  input [NUM_ERR-1:0] er_bits;
  input [NODE_W-1:0] er_node;
  output er_w1c;
  output [NUM_ERR-1:0] er_w1c_bits;

  // link counters
  output [LC_INDEX_W-1:0] lc_index;
  input lc_mapped;
  input [LINK_CNT_W-1:0] lc_rdata;
  output lc_clear;

  // no coverage: the reset map is a localparam
  /* verilator coverage_off */
  function [ELEV_W-1:0] identity_elev;
    input integer unused;
    integer col;
    begin
      identity_elev = {ELEV_W{1'b0}};
      for (col = 0; col < COLS; col = col + 1) begin
        identity_elev[col*ELEV_ENTRY_W+:ELEV_ENTRY_W] = col[ELEV_ENTRY_W-1:0];
      end
    end
  endfunction
  /* verilator coverage_on */

  localparam [ELEV_W-1:0] RESET_ELEV = identity_elev(0);
  localparam [APB_DATA_W-1:0] MESH_INFO = (MESH_X << MI_X_LO) | (MESH_Y << MI_Y_LO) | (MESH_Z << MI_Z_LO);
  localparam [ELEV_ENTRY_W:0] COLS_LIMIT = COLS[ELEV_ENTRY_W:0];

  // configuration and status registers
  reg [MODE_W-1:0] rg_mode_shadow_q;
  reg [PART_W-1:0] rg_part_shadow_q;
  reg [ELEV_W-1:0] rg_elev_shadow_q;
  reg [MODE_W-1:0] rg_mode_active_q;
  reg [PART_W-1:0] rg_part_active_q;
  reg [ELEV_W-1:0] rg_elev_active_q;
  reg rg_done_q;
  reg rg_cfg_err_q;
  reg rg_epoch_q;
  reg [COUNT_W-1:0] rg_count_q;
  reg rg_gc_ok_q;

  // access state: response registered in the first access cycle, effect at completion
  reg ap_wait_q;
  reg ap_ready_q;
  reg ap_err_q;
  reg ap_lc_q;
  reg [OP_W-1:0] ap_op_q;
  reg [APB_DATA_W-1:0] ap_rdata_q;

  wire ap_access = run && psel && penable;
  wire ap_first = ap_access && !ap_wait_q && !ap_ready_q;
  wire ap_complete = ap_access && ap_ready_q;
  wire rg_locked = !rg_done_q;

  // address decode
  wire ap_aligned = paddr[1:0] == 2'b00;
  wire [ELEV_SEL_W-1:0] ap_elev_col = paddr[ELEV_SEL_W+1:2];
  wire ap_elev_in_mesh = {1'b0, ap_elev_col} < COLS_LIMIT;
  wire ap_sel_elev_shadow = ap_aligned && paddr[APB_ADDR_W-1:6] == REG_ELEV_SHADOW[APB_ADDR_W-1:6];
  wire ap_sel_elev_active = ap_aligned && paddr[APB_ADDR_W-1:6] == REG_ELEV_ACTIVE[APB_ADDR_W-1:6];
  wire ap_sel_lc = ap_aligned && paddr[APB_ADDR_W-1] == REG_LINK_CNT[APB_ADDR_W-1];
  assign lc_index = paddr[LC_INDEX_W+1:2];

  // write data checks
  wire [ELEV_ENTRY_W-1:0] ap_elev_value = pwdata[ELEV_ENTRY_W-1:0];
  wire ap_mode_bad = pwdata[APB_DATA_W-1:MODE_W] != 0 || pwdata[MODE_W-1:0] > MODE_SERIAL;
  wire ap_part_bad = pwdata[APB_DATA_W-1:PART_W] != 0 || pwdata[PART_W-1:0] > PART_QUAD;
  wire ap_elev_bad = pwdata[APB_DATA_W-1:ELEV_ENTRY_W] != 0 || {1'b0, ap_elev_value} >= COLS_LIMIT;

  reg [ELEV_ENTRY_W-1:0] ap_elev_shadow_entry;
  reg [ELEV_ENTRY_W-1:0] ap_elev_active_entry;
  reg [APB_DATA_W-1:0] rg_epoch_status;
  reg [APB_DATA_W-1:0] rg_err_status;

  integer col;

  always @(*) begin
    ap_elev_shadow_entry = {ELEV_ENTRY_W{1'b0}};
    ap_elev_active_entry = {ELEV_ENTRY_W{1'b0}};
    for (col = 0; col < COLS; col = col + 1) begin
      if (ap_elev_col == col[ELEV_SEL_W-1:0]) begin
        ap_elev_shadow_entry = rg_elev_shadow_q[col*ELEV_ENTRY_W+:ELEV_ENTRY_W];
        ap_elev_active_entry = rg_elev_active_q[col*ELEV_ENTRY_W+:ELEV_ENTRY_W];
      end
    end
  end

  always @(*) begin
    rg_epoch_status = {APB_DATA_W{1'b0}};
    rg_epoch_status[EST_STATE_HI:EST_STATE_LO] = fs_state;
    rg_epoch_status[EST_DONE] = rg_done_q;
    rg_epoch_status[EST_CFG_ERR] = rg_cfg_err_q;
    rg_epoch_status[EST_EPOCH] = rg_epoch_q;
    rg_epoch_status[EST_COUNT_HI:EST_COUNT_LO] = rg_count_q;
  end

  always @(*) begin
    rg_err_status = {APB_DATA_W{1'b0}};
    rg_err_status[ERS_OUT_OF_MESH:ERS_EMPTY_MASK] = er_bits;
    rg_err_status[ERS_NODE_HI:ERS_NODE_LO] = er_node;
  end

  // response of the first access cycle
  reg ap_err;
  reg ap_lc;
  reg [OP_W-1:0] ap_op;
  reg [APB_DATA_W-1:0] ap_rdata;

  always @(*) begin
    ap_err = 1'b0;
    ap_lc = 1'b0;
    ap_op = OP_NONE;
    ap_rdata = {APB_DATA_W{1'b0}};

    if (!ap_aligned) begin
      ap_err = 1'b1;
    end else if (ap_sel_lc) begin
      if (pwrite || !lc_mapped) ap_err = 1'b1;
      else ap_lc = 1'b1;
    end else if (ap_sel_elev_shadow) begin
      if (!ap_elev_in_mesh) ap_err = 1'b1;
      else if (!pwrite) ap_rdata[ELEV_ENTRY_W-1:0] = ap_elev_shadow_entry;
      else if (ap_elev_bad || rg_locked) ap_err = 1'b1;
      else ap_op = OP_ELEV;
    end else if (ap_sel_elev_active) begin
      if (!ap_elev_in_mesh || pwrite) ap_err = 1'b1;
      else ap_rdata[ELEV_ENTRY_W-1:0] = ap_elev_active_entry;
    end else begin
      case (paddr)
        REG_MC_MODE_SHADOW: begin
          if (!pwrite) ap_rdata[MODE_W-1:0] = rg_mode_shadow_q;
          else if (ap_mode_bad || rg_locked) ap_err = 1'b1;
          else ap_op = OP_MODE;
        end
        REG_MC_MODE_ACTIVE: begin
          if (pwrite) ap_err = 1'b1;
          else ap_rdata[MODE_W-1:0] = rg_mode_active_q;
        end
        REG_PART_SHADOW: begin
          if (!pwrite) ap_rdata[PART_W-1:0] = rg_part_shadow_q;
          else if (ap_part_bad || rg_locked) ap_err = 1'b1;
          else ap_op = OP_PART;
        end
        REG_PART_ACTIVE: begin
          if (pwrite) ap_err = 1'b1;
          else ap_rdata[PART_W-1:0] = rg_part_active_q;
        end
        REG_EPOCH_CMD: begin
          if (!pwrite || pwdata != EPOCH_CMD_GO || rg_locked) begin
            ap_err = 1'b1;
          end else if (!rg_gc_ok_q) begin
            ap_err = 1'b1;
            ap_op  = OP_GO_FAIL;
          end else begin
            ap_op = OP_GO;
          end
        end
        REG_EPOCH_STATUS: begin
          if (pwrite) ap_err = 1'b1;
          else ap_rdata = rg_epoch_status;
        end
        REG_ERR_STATUS: begin
          if (pwrite) ap_op = OP_W1C;
          else ap_rdata = rg_err_status;
        end
        REG_CNT_CTRL: begin
          if (!pwrite || pwdata != CNT_CTRL_CLEAR) ap_err = 1'b1;
          else ap_op = OP_CLEAR;
        end
        REG_MESH_INFO: begin
          if (pwrite) ap_err = 1'b1;
          else ap_rdata = MESH_INFO;
        end
        default: ap_err = 1'b1;
      endcase
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ap_wait_q <= 1'b0;
      ap_ready_q <= 1'b0;
      ap_err_q <= 1'b0;
      ap_lc_q <= 1'b0;
      ap_op_q <= OP_NONE;
      ap_rdata_q <= {APB_DATA_W{1'b0}};
    end else if (run) begin
      if (!psel) begin
        ap_wait_q  <= 1'b0;
        ap_ready_q <= 1'b0;
      end else if (ap_first) begin
        ap_err_q <= ap_err;
        ap_lc_q <= ap_lc;
        ap_op_q <= ap_op;
        ap_rdata_q <= ap_rdata;
        ap_wait_q <= ap_lc;
        ap_ready_q <= !ap_lc;
      end else if (ap_wait_q) begin
        ap_wait_q  <= 1'b0;
        ap_ready_q <= 1'b1;
      end else if (ap_complete) begin
        ap_ready_q <= 1'b0;
        ap_op_q <= OP_NONE;
      end
    end
  end

  // the check result is one cycle behind the shadow, which is enough because the
  // setup phase separates a shadow write from the access phase of the next GO
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rg_gc_ok_q <= 1'b1;
    end else begin
      rg_gc_ok_q <= gc_ok;
    end
  end

  wire [OP_W-1:0] rg_op = ap_complete ? ap_op_q : OP_NONE;

  // shadow registers
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rg_mode_shadow_q <= MODE_TREE;
      rg_part_shadow_q <= RESET_PART;
      rg_elev_shadow_q <= RESET_ELEV;
    end else begin
      if (rg_op == OP_MODE) rg_mode_shadow_q <= pwdata[MODE_W-1:0];
      if (rg_op == OP_PART) rg_part_shadow_q <= pwdata[PART_W-1:0];
      if (rg_op == OP_ELEV) begin
        for (col = 0; col < COLS; col = col + 1) begin
          if (ap_elev_col == col[ELEV_SEL_W-1:0]) begin
            rg_elev_shadow_q[col*ELEV_ENTRY_W+:ELEV_ENTRY_W] <= ap_elev_value;
          end
        end
      end
    end
  end

  // epoch status and active registers
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rg_mode_active_q <= MODE_TREE;
      rg_part_active_q <= RESET_PART;
      rg_elev_active_q <= RESET_ELEV;
      rg_done_q <= 1'b1;
      rg_cfg_err_q <= 1'b0;
      rg_epoch_q <= 1'b0;
      rg_count_q <= {COUNT_W{1'b0}};
    end else begin
      if (rg_op == OP_GO) begin
        rg_done_q <= 1'b0;
        rg_cfg_err_q <= 1'b0;
      end
      if (rg_op == OP_GO_FAIL) begin
        rg_cfg_err_q <= 1'b1;
      end
      if (fs_done) begin
        rg_mode_active_q <= rg_mode_shadow_q;
        rg_part_active_q <= rg_part_shadow_q;
        rg_elev_active_q <= rg_elev_shadow_q;
        rg_done_q <= 1'b1;
        rg_epoch_q <= !rg_epoch_q;
        rg_count_q <= rg_count_q + 1'b1;
      end
    end
  end

  assign rg_go = rg_op == OP_GO;
  assign rg_mode_shadow = rg_mode_shadow_q;
  assign rg_part_shadow = rg_part_shadow_q;
  assign rg_elev_shadow = rg_elev_shadow_q;

  assign er_w1c = rg_op == OP_W1C;
  assign er_w1c_bits = pwdata[NUM_ERR-1:0];
  assign lc_clear = rg_op == OP_CLEAR;

  assign pready = run && ap_ready_q;
  assign pslverr = pready && ap_err_q;
  assign prdata = !pready ? {APB_DATA_W{1'b0}} : ap_lc_q ? lc_rdata : ap_rdata_q;

endmodule
