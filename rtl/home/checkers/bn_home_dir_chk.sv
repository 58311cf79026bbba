module bn_home_dir_chk #(
    parameter int SETS = 256,
    parameter int WAYS = 8,
    parameter int ENTRIES = 32,
    parameter int IDX_W = 5,
    parameter int NODE_W = 6,
    parameter int ADDR_W = 40,
    parameter int MASK_W = 64,
    parameter int WORD_W = 128,
    parameter int VALID_BIT = 127,
    parameter int TAG_LO = 64,
    parameter int WAIT_W = 2,
    parameter logic [WAIT_W-1:0] WAIT_WAY = 2'd1,
    parameter int OP_W = 3,
    parameter logic [OP_W-1:0] SNP_INV = 3'd0,
    localparam int SET_W = $clog2(SETS),
    localparam int WAY_W = $clog2(WAYS),
    localparam int SF_TAG_W = ADDR_W - SET_W
) (
    input logic clk,
    input logic rst_n,
    input logic tt_cand_valid,
    input logic tt_cand_set_busy,
    input logic dr_d0_go,
    input logic dr_d0_wait,
    input logic [ENTRIES-1:0] dr_set_busy,
    input logic [ENTRIES-1:0] tt_way_hold,
    input logic [ENTRIES*SET_W-1:0] tt_set_all,
    input logic [ENTRIES*WAY_W-1:0] tt_way_all,
    input logic dr_d1_valid_q,
    input logic [ADDR_W-1:0] dr_d1_addr_q,
    input logic dr_d2_valid_q,
    input logic [ADDR_W-1:0] dr_d2_addr_q,
    input logic dr_d3_valid_q,
    input logic [ADDR_W-1:0] dr_d3_addr_q,
    input logic dr_d4_valid_q,
    input logic [ADDR_W-1:0] dr_d4_addr_q,
    input logic [NODE_W-1:0] dr_d4_src_q,
    input logic dr_d4_valid,
    input logic [IDX_W-1:0] dr_d4_idx,
    input logic dr_d4_wait,
    input logic [WAIT_W-1:0] dr_d4_wait_kind,
    input logic [IDX_W-1:0] dr_d4_wait_rec,
    input logic dr_d4_err,
    input logic [WAY_W-1:0] dr_d4_way,
    input logic dr_d4_hold_way,
    input logic dr_d4_snp,
    input logic dr_d4_rsp,
    input logic dr_binv_valid,
    input logic [IDX_W-1:0] dr_binv_idx,
    input logic [ADDR_W-1:0] dr_binv_addr,
    input logic dr_snp_valid,
    input logic [IDX_W-1:0] dr_snp_idx,
    input logic [OP_W-1:0] dr_snp_op,
    input logic [MASK_W-1:0] dr_snp_mask,
    input logic dr_sf_en,
    input logic [WAYS-1:0] dr_sf_we,
    input logic [SET_W-1:0] dr_sf_addr,
    input logic [WORD_W-1:0] dr_sf_wdata,
    input logic [WAYS*WORD_W-1:0] sf_rdata,
    input logic dr_init_done
);

  logic [SET_W-1:0] set_d1;
  logic [SET_W-1:0] set_d2;
  logic [SET_W-1:0] set_d3;
  logic [SET_W-1:0] set_d4;
  logic writing;

  assign set_d1  = dr_d1_addr_q[SET_W-1:0];
  assign set_d2  = dr_d2_addr_q[SET_W-1:0];
  assign set_d3  = dr_d3_addr_q[SET_W-1:0];
  assign set_d4  = dr_d4_addr_q[SET_W-1:0];
  assign writing = dr_sf_en && dr_sf_we != '0;

  // set word seen in D2 and the ways held in D3, carried to D4
  logic [WAYS*WORD_W-1:0] word_d3;
  logic [WAYS*WORD_W-1:0] word_d4;
  logic [WAYS-1:0] held_d3;
  logic [WAYS-1:0] held_d4;
  logic [ENTRIES-1:0] holder_d3;
  logic [ENTRIES-1:0] holder_d4;

  always_comb begin
    held_d3   = '0;
    holder_d3 = '0;
    for (int e = 0; e < ENTRIES; e++) begin
      if (tt_way_hold[e] && tt_set_all[e*SET_W+:SET_W] == set_d3) begin
        held_d3[tt_way_all[e*WAY_W+:WAY_W]] = 1'b1;
        holder_d3[e] = 1'b1;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (dr_d2_valid_q) word_d3 <= sf_rdata;
    word_d4   <= word_d3;
    held_d4   <= held_d3;
    holder_d4 <= holder_d3;
  end

  logic [WORD_W-1:0] victim_word;
  logic [  WAYS-1:0] valid_d4;

  assign victim_word = word_d4[dr_d4_way*WORD_W+:WORD_W];

  always_comb begin
    for (int w = 0; w < WAYS; w++) valid_d4[w] = word_d4[w*WORD_W+VALID_BIT];
  end

  // known control
  a_known :
  assert property (@(posedge clk) disable iff (!rst_n) !$isunknown(
      {dr_d0_go, dr_d0_wait, dr_d4_valid, dr_binv_valid, dr_snp_valid, dr_sf_en, dr_init_done}
  ))
  else $error("bn_home_dir_chk: unknown go, wait, D4, snoop, RAM enable or init done");

  a_known_write :
  assert property (@(posedge clk) disable iff (!rst_n) dr_sf_en |-> !$isunknown(
      {dr_sf_we, dr_sf_addr}
  ) && (dr_sf_we == '0 || !$isunknown(
      dr_sf_wdata
  )))
  else $error("bn_home_dir_chk: unknown RAM write enable, address or data");

  a_known_outcome :
  assert property (@(posedge clk) disable iff (!rst_n) dr_d4_valid |-> !$isunknown(
      {dr_d4_idx, dr_d4_wait, dr_d4_err, dr_d4_hold_way, dr_d4_snp, dr_d4_rsp, dr_d4_way}
  ))
  else $error("bn_home_dir_chk: unknown D4 outcome");

  // D0
  a_d0_one :
  assert property (@(posedge clk) disable iff (!rst_n) !(dr_d0_go && dr_d0_wait))
  else $error("bn_home_dir_chk: dr_d0_go and dr_d0_wait together");

  a_d0_candidate :
  assert property (@(posedge clk) disable iff (!rst_n) dr_d0_go || dr_d0_wait |-> tt_cand_valid)
  else $error("bn_home_dir_chk: D0 decision without a candidate");

  a_d0_init :
  assert property (@(posedge clk) disable iff (!rst_n) dr_d0_go || dr_d0_wait |-> dr_init_done)
  else $error("bn_home_dir_chk: D0 decision during the init walk");

  a_d0_set_free :
  assert property (@(posedge clk) disable iff (!rst_n) dr_d0_go || dr_d0_wait |-> !tt_cand_set_busy)
  else $error("bn_home_dir_chk: D0 decision while the candidate's set is in D1 to D4");

  // entries whose set has a lookup in D1 to D4, where the set is known
  logic [ENTRIES-1:0] set_in_pipe;
  logic [ENTRIES-1:0] set_known;

  always_comb begin
    for (int e = 0; e < ENTRIES; e++) begin
      set_known[e] = !$isunknown(tt_set_all[e*SET_W+:SET_W]);
      set_in_pipe[e] = (dr_d1_valid_q && set_d1 == tt_set_all[e*SET_W+:SET_W]) ||
          (dr_d2_valid_q && set_d2 == tt_set_all[e*SET_W+:SET_W]) ||
          (dr_d3_valid_q && set_d3 == tt_set_all[e*SET_W+:SET_W]) ||
          (dr_d4_valid_q && set_d4 == tt_set_all[e*SET_W+:SET_W]);
    end
  end

  a_set_busy :
  assert property (@(posedge clk) disable iff (!rst_n)
      ((dr_set_busy ^ set_in_pipe) & set_known) == '0)
  else
    $error(
        "bn_home_dir_chk: dr_set_busy %h, expected %h",
        $sampled(
            dr_set_busy & set_known
        ),
        $sampled(
            set_in_pipe & set_known
        )
    );

  // one lookup per set in D1 to D4
  a_one_set :
  assert property (@(posedge clk) disable iff (!rst_n)
      !(dr_d1_valid_q && dr_d2_valid_q && set_d1 == set_d2) &&
      !(dr_d1_valid_q && dr_d3_valid_q && set_d1 == set_d3) &&
      !(dr_d1_valid_q && dr_d4_valid_q && set_d1 == set_d4) &&
      !(dr_d2_valid_q && dr_d3_valid_q && set_d2 == set_d3) &&
      !(dr_d2_valid_q && dr_d4_valid_q && set_d2 == set_d4) &&
      !(dr_d3_valid_q && dr_d4_valid_q && set_d3 == set_d4))
  else $error("bn_home_dir_chk: two lookups of one set in D1 to D4");

  // RAM slots
  a_read_slot :
  assert property (@(posedge clk) disable iff (!rst_n)
      dr_d1_valid_q |-> dr_sf_en && !writing && dr_sf_addr == set_d1)
  else $error("bn_home_dir_chk: D1 read of set %0d lost its slot", $sampled(set_d1));

  logic one_way;
  logic one_outcome;
  logic walked;
  logic [SET_W-1:0] walked_set;

  assign one_way = $onehot(dr_sf_we);
  assign one_outcome = $onehot({dr_d4_wait, dr_d4_err, dr_d4_rsp});

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      walked <= 1'b0;
    end else begin
      walked <= !dr_init_done;
    end
  end

  always_ff @(posedge clk) walked_set <= dr_sf_addr;

  a_write_one_way :
  assert property (@(posedge clk) disable iff (!rst_n)
      writing && dr_init_done |-> one_way && dr_d4_valid && dr_sf_addr == set_d4)
  else $error("bn_home_dir_chk: write of ways %b outside a D4 lookup", $sampled(dr_sf_we));

  // init walk
  a_walk :
  assert property (@(posedge clk) disable iff (!rst_n)
      !dr_init_done |-> dr_sf_en && dr_sf_we == '1 && dr_sf_wdata == '0)
  else $error("bn_home_dir_chk: init walk cycle that does not write every way zero");

  a_walk_first :
  assert property (@(posedge clk) disable iff (!rst_n)
      !dr_init_done && !walked |-> dr_sf_addr == '0)
  else $error("bn_home_dir_chk: init walk starts at set %0d", $sampled(dr_sf_addr));

  a_walk_order :
  assert property (@(posedge clk) disable iff (!rst_n)
      !dr_init_done && walked |-> dr_sf_addr == walked_set + 1'b1)
  else $error("bn_home_dir_chk: init walk skipped from set %0d", $sampled(walked_set));

  a_walk_end :
  assert property (@(posedge clk) disable iff (!rst_n)
      dr_init_done && walked |-> walked_set == SET_W'(SETS - 1))
  else $error("bn_home_dir_chk: init walk ended at set %0d", $sampled(walked_set));

  a_done_stays :
  assert property (@(posedge clk) disable iff (!rst_n) dr_init_done |=> dr_init_done)
  else $error("bn_home_dir_chk: dr_init_done fell without a reset");

  // D4 outcome
  a_one_outcome :
  assert property (@(posedge clk) disable iff (!rst_n) dr_d4_valid |-> one_outcome)
  else $error("bn_home_dir_chk: D4 outcome is not exactly one of wait, error and response");

  a_outcome_valid :
  assert property (@(posedge clk) disable iff (!rst_n)
      !dr_d4_valid |-> !(dr_d4_wait || dr_d4_err || dr_d4_rsp || dr_d4_hold_way || dr_d4_snp ||
      dr_binv_valid || dr_snp_valid))
  else $error("bn_home_dir_chk: D4 outcome without a lookup in D4");

  a_wait_no_write :
  assert property (@(posedge clk) disable iff (!rst_n)
      dr_d4_wait || dr_d4_err |-> !writing && !dr_snp_valid)
  else $error("bn_home_dir_chk: a wait or refusal wrote the directory or snooped");

  a_wait_way :
  assert property (@(posedge clk) disable iff (!rst_n)
      dr_d4_wait && dr_d4_wait_kind == WAIT_WAY |-> held_d4 == '1 && valid_d4 == '1 &&
      holder_d4[dr_d4_wait_rec])
  else
    $error(
        "bn_home_dir_chk: WAIT_WAY on entry %0d with held ways %b and valid ways %b",
        $sampled(
            dr_d4_wait_rec
        ),
        $sampled(
            held_d4
        ),
        $sampled(
            valid_d4
        )
    );

  a_hold_valid :
  assert property (@(posedge clk) disable iff (!rst_n)
      dr_d4_hold_way && !dr_d4_err |-> writing && dr_sf_we[dr_d4_way] && dr_sf_wdata[VALID_BIT])
  else $error("bn_home_dir_chk: way %0d held but not written valid", $sampled(dr_d4_way));

  // back-invalidation
  a_binv_victim :
  assert property (@(posedge clk) disable iff (!rst_n)
      dr_binv_valid |-> victim_word[VALID_BIT] && valid_d4 == '1 && !held_d4[dr_d4_way] &&
      dr_binv_addr == {victim_word[TAG_LO+:SF_TAG_W], set_d4})
  else
    $error(
        "bn_home_dir_chk: back-invalidation of way %0d, which was not a valid free way",
        $sampled(
            dr_d4_way
        )
    );

  a_binv_snoop :
  assert property (@(posedge clk) disable iff (!rst_n)
      dr_binv_valid |-> dr_snp_valid && dr_snp_idx == dr_binv_idx && dr_snp_op == SNP_INV &&
      dr_snp_mask == victim_word[MASK_W-1:0] && dr_binv_idx != dr_d4_idx)
  else $error("bn_home_dir_chk: back-invalidation without its own snoop");

  // snoop mask
  a_snp_push :
  assert property (@(posedge clk) disable iff (!rst_n)
      dr_snp_valid == (dr_d4_snp || dr_binv_valid) && !(dr_d4_snp && dr_binv_valid))
  else $error("bn_home_dir_chk: snoop push does not match its D4 flags");

  a_snp_mask :
  assert property (@(posedge clk) disable iff (!rst_n) dr_snp_valid |-> dr_snp_mask != '0)
  else $error("bn_home_dir_chk: empty snoop mask");

  a_snp_requester :
  assert property (@(posedge clk) disable iff (!rst_n)
      dr_d4_snp |-> !dr_snp_mask[dr_d4_src_q] && dr_snp_idx == dr_d4_idx)
  else $error("bn_home_dir_chk: snoop of a request names its requester %0d", $sampled(dr_d4_src_q));

endmodule

bind bn_home_dir bn_home_dir_chk #(
    .SETS     (SETS),
    .WAYS     (WAYS),
    .ENTRIES  (TT_ENTRIES),
    .IDX_W    (TT_IDX_W),
    .NODE_W   (NODE_W),
    .ADDR_W   (ADDR_W),
    .MASK_W   (MASK_W),
    .WORD_W   (DIR_RAM_W),
    .VALID_BIT(DIR_VALID),
    .TAG_LO   (DIR_TAG_LO),
    .WAIT_W   (WAIT_W),
    .WAIT_WAY (WAIT_WAY),
    .OP_W     (OP_W),
    .SNP_INV  (SNP_INV)
) u_bn_home_dir_chk (
    .clk(clk),
    .rst_n(rst_n),
    .tt_cand_valid(tt_cand_valid),
    .tt_cand_set_busy(tt_cand_set_busy),
    .dr_d0_go(dr_d0_go),
    .dr_d0_wait(dr_d0_wait),
    .dr_set_busy(dr_set_busy),
    .tt_way_hold(tt_way_hold),
    .tt_set_all(tt_set_all),
    .tt_way_all(tt_way_all),
    .dr_d1_valid_q(dr_d1_valid_q),
    .dr_d1_addr_q(dr_d1_addr_q),
    .dr_d2_valid_q(dr_d2_valid_q),
    .dr_d2_addr_q(dr_d2_addr_q),
    .dr_d3_valid_q(dr_d3_valid_q),
    .dr_d3_addr_q(dr_d3_addr_q),
    .dr_d4_valid_q(dr_d4_valid_q),
    .dr_d4_addr_q(dr_d4_addr_q),
    .dr_d4_src_q(dr_d4_src_q),
    .dr_d4_valid(dr_d4_valid),
    .dr_d4_idx(dr_d4_idx),
    .dr_d4_wait(dr_d4_wait),
    .dr_d4_wait_kind(dr_d4_wait_kind),
    .dr_d4_wait_rec(dr_d4_wait_rec),
    .dr_d4_err(dr_d4_err),
    .dr_d4_way(dr_d4_way),
    .dr_d4_hold_way(dr_d4_hold_way),
    .dr_d4_snp(dr_d4_snp),
    .dr_d4_rsp(dr_d4_rsp),
    .dr_binv_valid(dr_binv_valid),
    .dr_binv_idx(dr_binv_idx),
    .dr_binv_addr(dr_binv_addr),
    .dr_snp_valid(dr_snp_valid),
    .dr_snp_idx(dr_snp_idx),
    .dr_snp_op(dr_snp_op),
    .dr_snp_mask(dr_snp_mask),
    .dr_sf_en(dr_sf_en),
    .dr_sf_we(dr_sf_we),
    .dr_sf_addr(dr_sf_addr),
    .dr_sf_wdata(dr_sf_wdata),
    .sf_rdata(sf_rdata),
    .dr_init_done(dr_init_done)
);
