module bn_home_dir_action (
    dr_d4_op,
    dr_d4_src,
    dr_d4_tag,
    dr_d4_hit,
    dr_d4_invalid,
    dr_d4_victim,
    dr_d4_full,
    dr_d4_word,
    tt_free_valid,
    dr_d4_act_wait,
    dr_d4_act_err,
    dr_d4_act_hold,
    dr_d4_act_write,
    dr_d4_act_word,
    dr_d4_act_snp,
    dr_d4_act_snp_op,
    dr_d4_act_snp_mask,
    dr_d4_act_owner,
    dr_d4_act_rd,
    dr_d4_act_rsp,
    dr_d4_act_rsp_op,
    dr_d4_act_wb,
    dr_d4_act_wb_keep,
    dr_d4_act_binv
);

  parameter SETS = 256;

  `include "bn_defs.vh"
  `include "bn_home_defs.vh"

  localparam SET_W = $clog2(SETS);
  localparam SF_TAG_W = ADDR_W - SET_W;

  input [OP_W-1:0] dr_d4_op;
  input [NODE_W-1:0] dr_d4_src;
  input [SF_TAG_W-1:0] dr_d4_tag;

  // what D3 found: a hit, an invalid way, a victim or a full set, else a miss of WRITE_BACK or EVICT
  input dr_d4_hit;
  input dr_d4_invalid;
  input dr_d4_victim;
  input dr_d4_full;
  input [DIR_RAM_W-1:0] dr_d4_word;
  input tt_free_valid;

  output dr_d4_act_wait;
  output dr_d4_act_err;
  output dr_d4_act_hold;
  output dr_d4_act_write;
  output [DIR_RAM_W-1:0] dr_d4_act_word;
  output dr_d4_act_snp;
  output [OP_W-1:0] dr_d4_act_snp_op;
  output [MASK_W-1:0] dr_d4_act_snp_mask;
  output dr_d4_act_owner;
  output dr_d4_act_rd;
  output dr_d4_act_rsp;
  output [OP_W-1:0] dr_d4_act_rsp_op;
  output dr_d4_act_wb;
  output dr_d4_act_wb_keep;
  output dr_d4_act_binv;

  localparam PAD_W = DIR_EXCL - DIR_TAG_LO - SF_TAG_W;

  // request kind
  wire dr_d4_rd_shared = dr_d4_op == REQ_RD_SHARED;
  wire dr_d4_rd_unique = dr_d4_op == REQ_RD_UNIQUE;
  wire dr_d4_clean_unique = dr_d4_op == REQ_CLEAN_UNIQUE;
  wire dr_d4_write_back = dr_d4_op == REQ_WRITE_BACK;
  wire dr_d4_evict = dr_d4_op == REQ_EVICT;
  wire dr_d4_read = dr_d4_rd_shared | dr_d4_rd_unique | dr_d4_clean_unique;
  wire dr_d4_unique = dr_d4_rd_unique | dr_d4_clean_unique;

  // state found
  wire [MASK_W-1:0] dr_d4_vec = dr_d4_word[DIR_VEC_LO+:MASK_W];
  wire [MASK_W-1:0] dr_d4_req_bit = {{(MASK_W - 1) {1'b0}}, 1'b1} << dr_d4_src;
  wire [MASK_W-1:0] dr_d4_others = dr_d4_vec & ~dr_d4_req_bit;
  wire dr_d4_has_req = dr_d4_vec[dr_d4_src];
  wire dr_d4_any_other = |dr_d4_others;

  wire dr_d4_excl = dr_d4_word[DIR_EXCL];
  wire dr_d4_shared_hit = dr_d4_hit & ~dr_d4_excl;
  wire dr_d4_owner_hit = dr_d4_hit & dr_d4_excl & ~dr_d4_has_req;
  wire dr_d4_own_line = dr_d4_hit & dr_d4_excl & dr_d4_has_req;
  wire dr_d4_upgrade = dr_d4_clean_unique & dr_d4_shared_hit & dr_d4_has_req;

  // outcome
  wire dr_d4_take_victim = dr_d4_victim & tt_free_valid;
  wire dr_d4_alloc = dr_d4_invalid | dr_d4_take_victim;

  assign dr_d4_act_wait = dr_d4_full | (dr_d4_victim & ~tt_free_valid);
  assign dr_d4_act_err  = dr_d4_read & dr_d4_own_line;
  assign dr_d4_act_binv = dr_d4_take_victim;

  // snoop: the holders less the requester, which for a line in X is the owner alone
  wire dr_d4_snp_shared = dr_d4_unique & dr_d4_shared_hit & dr_d4_any_other;

  assign dr_d4_act_owner = dr_d4_read & dr_d4_owner_hit;
  assign dr_d4_act_snp = dr_d4_act_owner | dr_d4_snp_shared;
  assign dr_d4_act_snp_op = dr_d4_rd_shared ? SNP_SHARE : SNP_INV;
  assign dr_d4_act_snp_mask = dr_d4_others;

  // memory read at lookup
  assign dr_d4_act_rd = dr_d4_read & (dr_d4_alloc | (dr_d4_shared_hit & ~dr_d4_upgrade));

  // response
  reg [OP_W-1:0] dr_d4_rsp_op_sel;

  always @(*) begin
    dr_d4_rsp_op_sel = RSP_EVICT_ACK;
    if (dr_d4_read) begin
      if (dr_d4_own_line) begin
        dr_d4_rsp_op_sel = RSP_ERR;
      end else if (dr_d4_upgrade) begin
        dr_d4_rsp_op_sel = RSP_GRANT_E;
      end else if (dr_d4_rd_shared & dr_d4_hit) begin
        dr_d4_rsp_op_sel = RSP_DATA_S;
      end else begin
        dr_d4_rsp_op_sel = RSP_DATA_E;
      end
    end else if (dr_d4_write_back) begin
      dr_d4_rsp_op_sel = RSP_WB_GO;
    end
  end

  assign dr_d4_act_rsp = ~dr_d4_act_wait & ~dr_d4_act_err &
      (dr_d4_read | dr_d4_write_back | dr_d4_evict);
  assign dr_d4_act_rsp_op = dr_d4_rsp_op_sel;
  assign dr_d4_act_wb = dr_d4_write_back;
  assign dr_d4_act_wb_keep = dr_d4_write_back & dr_d4_own_line;

  // new way contents
  wire dr_d4_leave = (dr_d4_write_back | dr_d4_evict) & dr_d4_hit;
  wire dr_d4_new_valid = ~dr_d4_leave | dr_d4_any_other;
  wire dr_d4_new_excl = dr_d4_leave ? dr_d4_excl : dr_d4_unique | (dr_d4_rd_shared & ~dr_d4_hit);

  reg [MASK_W-1:0] dr_d4_new_vec;

  always @(*) begin
    if (dr_d4_leave) begin
      dr_d4_new_vec = dr_d4_others;
    end else if (dr_d4_rd_shared & dr_d4_hit) begin
      dr_d4_new_vec = dr_d4_vec | dr_d4_req_bit;
    end else begin
      dr_d4_new_vec = dr_d4_req_bit;
    end
  end

  // a way left without holders is written all zero, like the init walk
  assign dr_d4_act_word = {
    dr_d4_new_valid,
    dr_d4_new_excl & dr_d4_new_valid,
    {PAD_W{1'b0}},
    dr_d4_tag & {SF_TAG_W{dr_d4_new_valid}},
    dr_d4_new_vec & {MASK_W{dr_d4_new_valid}}
  };

  // write and way hold
  assign dr_d4_act_write = dr_d4_leave | (dr_d4_read & ~dr_d4_act_err & (dr_d4_hit | dr_d4_alloc));

  // A refused owner's request holds its way as well, because the line stays busy until the ERR is
  // sent and must not be chosen as a victim in that time.
  assign dr_d4_act_hold = (dr_d4_hit & dr_d4_new_valid) | (dr_d4_read & dr_d4_alloc);

endmodule
