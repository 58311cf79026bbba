module bn_home_dir (
    clk,
    rst_n,
    tt_cand_valid,
    tt_cand_idx,
    tt_cand_op,
    tt_cand_src,
    tt_cand_addr,
    tt_cand_blocked,
    tt_cand_set_busy,
    dr_d0_go,
    dr_d0_wait,
    dr_set_busy,
    tt_way_hold,
    tt_set_all,
    tt_way_all,
    tt_free_valid,
    tt_free_idx,
    dr_d4_valid,
    dr_d4_idx,
    dr_d4_wait,
    dr_d4_wait_kind,
    dr_d4_wait_rec,
    dr_d4_err,
    dr_d4_way,
    dr_d4_hold_way,
    dr_d4_snp,
    dr_d4_snp_data,
    dr_d4_rd,
    dr_d4_rd_clean,
    dr_d4_rsp,
    dr_d4_rsp_op,
    dr_d4_wb,
    dr_d4_wb_keep,
    dr_binv_valid,
    dr_binv_idx,
    dr_binv_addr,
    dr_binv_data,
    dr_snp_valid,
    dr_snp_idx,
    dr_snp_op,
    dr_snp_mask,
    dr_snp_addr,
    dr_sf_en,
    dr_sf_we,
    dr_sf_addr,
    dr_sf_wdata,
    sf_rdata,
    dr_init_done,
    dr_retry_line,
    dr_retry_res,
    dr_err_valid,
    dr_err_src,
    dr_err_op,
    dr_err_addr
);

  parameter SETS = 256;
  parameter WAYS = 8;
  parameter TT_ENTRIES = 32;

  `include "bn_defs.vh"
  `include "bn_home_defs.vh"

  localparam SET_W = $clog2(SETS);
  localparam WAY_W = $clog2(WAYS);
  localparam SF_TAG_W = ADDR_W - SET_W;
  localparam integer SET_LAST_INDEX = SETS - 1;
  localparam [SET_W-1:0] SET_FIRST = 0;
  localparam [SET_W-1:0] SET_LAST = SET_LAST_INDEX[SET_W-1:0];
  localparam [SET_W-1:0] SET_ONE = 1;
  localparam [WAY_W-1:0] WAY_FIRST = 0;
  localparam [WAY_W-1:0] WAY_ONE = 1;
  localparam [WAYS-1:0] WAY_BIT = 1;
  localparam [TT_IDX_W-1:0] IDX_NONE = 0;

  input clk;
  input rst_n;

  // D0 candidate
  input tt_cand_valid;
  input [TT_IDX_W-1:0] tt_cand_idx;
  input [OP_W-1:0] tt_cand_op;
  input [NODE_W-1:0] tt_cand_src;
  input [ADDR_W-1:0] tt_cand_addr;
  input tt_cand_blocked;
  input tt_cand_set_busy;
  output dr_d0_go;
  output dr_d0_wait;
  output [TT_ENTRIES-1:0] dr_set_busy;

  // ways held and the entry kept for a back-invalidation
  input [TT_ENTRIES-1:0] tt_way_hold;
  input [TT_ENTRIES*SET_W-1:0] tt_set_all;
  input [TT_ENTRIES*WAY_W-1:0] tt_way_all;
  input tt_free_valid;
  input [TT_IDX_W-1:0] tt_free_idx;

  // D4 outcome
  output dr_d4_valid;
  output [TT_IDX_W-1:0] dr_d4_idx;
  output dr_d4_wait;
  output [WAIT_W-1:0] dr_d4_wait_kind;
  output [TT_IDX_W-1:0] dr_d4_wait_rec;
  output dr_d4_err;
  output [WAY_W-1:0] dr_d4_way;
  output dr_d4_hold_way;
  output dr_d4_snp;
  output dr_d4_snp_data;
  output dr_d4_rd;
  output dr_d4_rd_clean;
  output dr_d4_rsp;
  output [OP_W-1:0] dr_d4_rsp_op;
  output dr_d4_wb;
  output dr_d4_wb_keep;
  output dr_binv_valid;
  output [TT_IDX_W-1:0] dr_binv_idx;
  output [ADDR_W-1:0] dr_binv_addr;
  output dr_binv_data;

  // snoop push
  output dr_snp_valid;
  output [TT_IDX_W-1:0] dr_snp_idx;
  output [OP_W-1:0] dr_snp_op;
  output [MASK_W-1:0] dr_snp_mask;
  output [ADDR_W-1:0] dr_snp_addr;

  // snoop filter arrays
  output dr_sf_en;
  output [WAYS-1:0] dr_sf_we;
  output [SET_W-1:0] dr_sf_addr;
  output [DIR_RAM_W-1:0] dr_sf_wdata;
  input [WAYS*DIR_RAM_W-1:0] sf_rdata;

  // status, counters and error log
  output dr_init_done;
  output dr_retry_line;
  output dr_retry_res;
  output dr_err_valid;
  output [NODE_W-1:0] dr_err_src;
  output [OP_W-1:0] dr_err_op;
  output [ADDR_W-1:0] dr_err_addr;

  reg dr_init_done_q;
  reg [SET_W-1:0] dr_init_set_q;
  reg [WAY_W-1:0] dr_pointer_q;

  reg dr_d1_valid_q;
  reg [TT_IDX_W-1:0] dr_d1_idx_q;
  reg [OP_W-1:0] dr_d1_op_q;
  reg [NODE_W-1:0] dr_d1_src_q;
  reg [ADDR_W-1:0] dr_d1_addr_q;

  reg dr_d2_valid_q;
  reg [TT_IDX_W-1:0] dr_d2_idx_q;
  reg [OP_W-1:0] dr_d2_op_q;
  reg [NODE_W-1:0] dr_d2_src_q;
  reg [ADDR_W-1:0] dr_d2_addr_q;

  reg dr_d3_valid_q;
  reg [TT_IDX_W-1:0] dr_d3_idx_q;
  reg [OP_W-1:0] dr_d3_op_q;
  reg [NODE_W-1:0] dr_d3_src_q;
  reg [ADDR_W-1:0] dr_d3_addr_q;
  reg [WAYS*DIR_RAM_W-1:0] dr_d3_rdata_q;
  reg [TT_ENTRIES-1:0] dr_d3_set_hold_q;

  reg dr_d4_valid_q;
  reg [TT_IDX_W-1:0] dr_d4_idx_q;
  reg [OP_W-1:0] dr_d4_op_q;
  reg [NODE_W-1:0] dr_d4_src_q;
  reg [ADDR_W-1:0] dr_d4_addr_q;
  reg dr_d4_hit_q;
  reg dr_d4_invalid_q;
  reg dr_d4_victim_q;
  reg dr_d4_full_q;
  reg [WAY_W-1:0] dr_d4_way_q;
  reg [DIR_RAM_W-1:0] dr_d4_word_q;
  reg [TT_IDX_W-1:0] dr_d4_holder_q;

  wire [SET_W-1:0] dr_d1_set = dr_d1_addr_q[SET_W-1:0];
  wire [SET_W-1:0] dr_d2_set = dr_d2_addr_q[SET_W-1:0];
  wire [SET_W-1:0] dr_d3_set = dr_d3_addr_q[SET_W-1:0];
  wire [SET_W-1:0] dr_d4_set = dr_d4_addr_q[SET_W-1:0];

  // The set check is made for every entry from flops, and the TT picks the candidate's bit with
  // its one-hot pick. This keeps the candidate's address mux and the compare off dr_d0_go.
  genvar entry;
  generate
    for (entry = 0; entry < TT_ENTRIES; entry = entry + 1) begin : g_set_busy
      wire [SET_W-1:0] dr_entry_set = tt_set_all[entry*SET_W+:SET_W];

      assign dr_set_busy[entry] = (dr_d1_valid_q & (dr_d1_set == dr_entry_set)) |
          (dr_d2_valid_q & (dr_d2_set == dr_entry_set)) |
          (dr_d3_valid_q & (dr_d3_set == dr_entry_set)) |
          (dr_d4_valid_q & (dr_d4_set == dr_entry_set));
    end
  endgenerate

  // D0 set check
  wire dr_d0_check = tt_cand_valid & dr_init_done_q & ~tt_cand_set_busy;

  // A lookup in D3 may write its way in the slot that a go would read in, so nothing goes while D3
  // is full, whether or not that lookup writes.
  assign dr_d0_go = dr_d0_check & ~tt_cand_blocked & ~dr_d3_valid_q;
  assign dr_d0_wait = dr_d0_check & tt_cand_blocked;
  assign dr_retry_line = dr_d0_wait;

  // stage valids
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      dr_d1_valid_q <= 1'b0;
      dr_d2_valid_q <= 1'b0;
      dr_d3_valid_q <= 1'b0;
      dr_d4_valid_q <= 1'b0;
    end else begin
      dr_d1_valid_q <= dr_d0_go;
      dr_d2_valid_q <= dr_d1_valid_q;
      dr_d3_valid_q <= dr_d2_valid_q;
      dr_d4_valid_q <= dr_d3_valid_q;
    end
  end

  // D1: read every way of the set
  always @(posedge clk) begin
    if (dr_d0_go) begin
      dr_d1_idx_q  <= tt_cand_idx;
      dr_d1_op_q   <= tt_cand_op;
      dr_d1_src_q  <= tt_cand_src;
      dr_d1_addr_q <= tt_cand_addr;
    end
  end

  // D2: RAM output, and the entries holding a way of the set
  wire [TT_ENTRIES-1:0] dr_d2_set_hold;

  generate
    for (entry = 0; entry < TT_ENTRIES; entry = entry + 1) begin : g_set_hold
      assign dr_d2_set_hold[entry] = tt_way_hold[entry] &
          (tt_set_all[entry*SET_W+:SET_W] == dr_d2_set);
    end
  endgenerate

  always @(posedge clk) begin
    if (dr_d1_valid_q) begin
      dr_d2_idx_q  <= dr_d1_idx_q;
      dr_d2_op_q   <= dr_d1_op_q;
      dr_d2_src_q  <= dr_d1_src_q;
      dr_d2_addr_q <= dr_d1_addr_q;
    end
    if (dr_d2_valid_q) begin
      dr_d3_idx_q <= dr_d2_idx_q;
      dr_d3_op_q <= dr_d2_op_q;
      dr_d3_src_q <= dr_d2_src_q;
      dr_d3_addr_q <= dr_d2_addr_q;
      dr_d3_rdata_q <= sf_rdata;
      dr_d3_set_hold_q <= dr_d2_set_hold;
    end
  end

  // D3: tag compare and victim choice
  wire dr_d3_alloc = (dr_d3_op_q == REQ_RD_SHARED) | (dr_d3_op_q == REQ_RD_UNIQUE) |
      (dr_d3_op_q == REQ_CLEAN_UNIQUE);
  wire dr_d3_hit;
  wire dr_d3_invalid;
  wire dr_d3_victim;
  wire dr_d3_full;
  wire [WAY_W-1:0] dr_d3_way;
  wire [DIR_RAM_W-1:0] dr_d3_word;
  wire [TT_IDX_W-1:0] dr_d3_holder;
  wire [WAY_W-1:0] dr_d3_pointer;

  bn_home_dir_victim #(
      .SETS      (SETS),
      .WAYS      (WAYS),
      .TT_ENTRIES(TT_ENTRIES)
  ) u_victim (
      .dr_d3_rdata   (dr_d3_rdata_q),
      .dr_d3_tag     (dr_d3_addr_q[ADDR_W-1:SET_W]),
      .dr_d3_alloc   (dr_d3_alloc),
      .dr_d3_set_hold(dr_d3_set_hold_q),
      .tt_way_hold   (tt_way_hold),
      .tt_way_all    (tt_way_all),
      .dr_d3_pointer (dr_d3_pointer),
      .dr_d3_hit     (dr_d3_hit),
      .dr_d3_invalid (dr_d3_invalid),
      .dr_d3_victim  (dr_d3_victim),
      .dr_d3_full    (dr_d3_full),
      .dr_d3_way     (dr_d3_way),
      .dr_d3_word    (dr_d3_word),
      .dr_d3_holder  (dr_d3_holder)
  );

  always @(posedge clk) begin
    if (dr_d3_valid_q) begin
      dr_d4_idx_q <= dr_d3_idx_q;
      dr_d4_op_q <= dr_d3_op_q;
      dr_d4_src_q <= dr_d3_src_q;
      dr_d4_addr_q <= dr_d3_addr_q;
      dr_d4_hit_q <= dr_d3_hit;
      dr_d4_invalid_q <= dr_d3_invalid;
      dr_d4_victim_q <= dr_d3_victim;
      dr_d4_full_q <= dr_d3_full;
      dr_d4_way_q <= dr_d3_way;
      dr_d4_word_q <= dr_d3_word;
      dr_d4_holder_q <= dr_d3_holder;
    end
  end

  // D4: action
  wire dr_d4_act_wait;
  wire dr_d4_act_err;
  wire dr_d4_act_hold;
  wire dr_d4_act_write;
  wire [DIR_RAM_W-1:0] dr_d4_act_word;
  wire dr_d4_act_snp;
  wire [OP_W-1:0] dr_d4_act_snp_op;
  wire [MASK_W-1:0] dr_d4_act_snp_mask;
  wire dr_d4_act_owner;
  wire dr_d4_act_rd;
  wire dr_d4_act_rsp;
  wire [OP_W-1:0] dr_d4_act_rsp_op;
  wire dr_d4_act_wb;
  wire dr_d4_act_wb_keep;
  wire dr_d4_act_binv;

  bn_home_dir_action #(
      .SETS(SETS)
  ) u_action (
      .dr_d4_op          (dr_d4_op_q),
      .dr_d4_src         (dr_d4_src_q),
      .dr_d4_tag         (dr_d4_addr_q[ADDR_W-1:SET_W]),
      .dr_d4_hit         (dr_d4_hit_q),
      .dr_d4_invalid     (dr_d4_invalid_q),
      .dr_d4_victim      (dr_d4_victim_q),
      .dr_d4_full        (dr_d4_full_q),
      .dr_d4_word        (dr_d4_word_q),
      .tt_free_valid     (tt_free_valid),
      .dr_d4_act_wait    (dr_d4_act_wait),
      .dr_d4_act_err     (dr_d4_act_err),
      .dr_d4_act_hold    (dr_d4_act_hold),
      .dr_d4_act_write   (dr_d4_act_write),
      .dr_d4_act_word    (dr_d4_act_word),
      .dr_d4_act_snp     (dr_d4_act_snp),
      .dr_d4_act_snp_op  (dr_d4_act_snp_op),
      .dr_d4_act_snp_mask(dr_d4_act_snp_mask),
      .dr_d4_act_owner   (dr_d4_act_owner),
      .dr_d4_act_rd      (dr_d4_act_rd),
      .dr_d4_act_rsp     (dr_d4_act_rsp),
      .dr_d4_act_rsp_op  (dr_d4_act_rsp_op),
      .dr_d4_act_wb      (dr_d4_act_wb),
      .dr_d4_act_wb_keep (dr_d4_act_wb_keep),
      .dr_d4_act_binv    (dr_d4_act_binv)
  );

  wire dr_d4_write = dr_d4_valid_q & dr_d4_act_write;
  wire [ADDR_W-1:0] dr_d4_victim_addr = {dr_d4_word_q[DIR_TAG_LO+:SF_TAG_W], dr_d4_set};
  wire [WAY_W-1:0] dr_d4_way_next = dr_d4_way_q + WAY_ONE;

  assign dr_d4_valid = dr_d4_valid_q;
  assign dr_d4_idx = dr_d4_idx_q;
  assign dr_d4_wait = dr_d4_valid_q & dr_d4_act_wait;
  assign dr_d4_wait_kind = dr_d4_full_q ? WAIT_WAY : WAIT_ENTRY;
  assign dr_d4_wait_rec = dr_d4_full_q ? dr_d4_holder_q : IDX_NONE;
  assign dr_d4_err = dr_d4_valid_q & dr_d4_act_err;
  assign dr_d4_way = dr_d4_way_q;
  assign dr_d4_hold_way = dr_d4_valid_q & dr_d4_act_hold;
  assign dr_d4_snp = dr_d4_valid_q & dr_d4_act_snp;
  assign dr_d4_snp_data = dr_d4_valid_q & dr_d4_act_owner;
  assign dr_d4_rd = dr_d4_valid_q & dr_d4_act_rd;
  assign dr_d4_rd_clean = dr_d4_valid_q & dr_d4_act_owner;
  assign dr_d4_rsp = dr_d4_valid_q & dr_d4_act_rsp;
  assign dr_d4_rsp_op = dr_d4_act_rsp_op;
  assign dr_d4_wb = dr_d4_valid_q & dr_d4_act_wb;
  assign dr_d4_wb_keep = dr_d4_valid_q & dr_d4_act_wb_keep;
  assign dr_retry_res = dr_d4_wait;

  // back-invalidation of the victim, which never meets a snoop of the request itself
  assign dr_binv_valid = dr_d4_valid_q & dr_d4_act_binv;
  assign dr_binv_idx = tt_free_idx;
  assign dr_binv_addr = dr_d4_victim_addr;
  assign dr_binv_data = dr_d4_word_q[DIR_EXCL];

  assign dr_snp_valid = dr_d4_snp | dr_binv_valid;
  assign dr_snp_idx = dr_d4_act_binv ? tt_free_idx : dr_d4_idx_q;
  assign dr_snp_op = dr_d4_act_binv ? SNP_INV : dr_d4_act_snp_op;
  assign dr_snp_mask = dr_d4_act_binv ? dr_d4_word_q[DIR_VEC_LO+:MASK_W] : dr_d4_act_snp_mask;
  assign dr_snp_addr = dr_d4_act_binv ? dr_d4_victim_addr : dr_d4_addr_q;

  assign dr_err_valid = dr_d4_err;
  assign dr_err_src = dr_d4_src_q;
  assign dr_err_op = dr_d4_op_q;
  assign dr_err_addr = dr_d4_addr_q;

  // D3 sees the pointer that the back-invalidation in D4 leaves, as a lookup after it would
  assign dr_d3_pointer = dr_binv_valid ? dr_d4_way_next : dr_pointer_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      dr_pointer_q <= WAY_FIRST;
    end else if (dr_binv_valid) begin
      dr_pointer_q <= dr_d4_way_next;
    end
  end

  // init walk
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      dr_init_done_q <= 1'b0;
      dr_init_set_q  <= SET_FIRST;
    end else if (!dr_init_done_q) begin
      dr_init_done_q <= dr_init_set_q == SET_LAST;
      dr_init_set_q  <= dr_init_set_q + SET_ONE;
    end
  end

  assign dr_init_done = dr_init_done_q;

  // RAM port: the walk, a D1 read or a D4 write, never two of them
  assign dr_sf_en = ~dr_init_done_q | dr_d1_valid_q | dr_d4_write;
  assign dr_sf_addr = ~dr_init_done_q ? dr_init_set_q : dr_d1_valid_q ? dr_d1_set : dr_d4_set;
  assign dr_sf_we = ~dr_init_done_q ? {WAYS{1'b1}} : dr_d4_write ? WAY_BIT << dr_d4_way_q :
      {WAYS{1'b0}};
  assign dr_sf_wdata = dr_d4_act_word & {DIR_RAM_W{dr_init_done_q}};

endmodule
