module bn_home_cov #(
    parameter int TT_ENTRIES = 32,
    parameter int TT_BINV_KEEP = 8,
    parameter int MAX_OUT = 2
) (
    input logic clk,
    input logic rst_n,
    input logic run,

    // ports
    input logic req_rx_valid,
    input logic req_rx_ready,
    input logic snp_tx_valid,
    input logic snp_tx_ready,
    input logic [63:0] snp_tx_mask,
    input logic [7:0] snp_tx_tag,
    input logic [39:0] snp_tx_addr,
    input logic rsp_tx_valid,
    input logic rsp_tx_ready,
    input logic [5:0] rsp_tx_dst,
    input logic [7:0] rsp_tx_tag,
    input logic [39:0] rsp_tx_addr,
    input logic mem_rd_rsp_valid,
    input logic mem_rd_rsp_ready,

    // intake and transaction table
    input logic [9:0] iq_count,
    input logic iq_valid,
    input logic dr_init_done,
    input logic tt_room,
    input logic tt_free_valid,
    input logic [5:0] tt_used,
    input logic [5:0] tt_binv_used,
    input logic [TT_ENTRIES-1:0] tt_binv,
    input logic [TT_ENTRIES-1:0] tt_exp_data,
    input logic [TT_ENTRIES-1:0] tt_pending,
    input logic [TT_ENTRIES*3-1:0] tt_op_all,
    input logic [TT_ENTRIES*6-1:0] tt_src_all,
    input logic [TT_ENTRIES*40-1:0] tt_addr_all,

    // waits and their releases in the decision cycle
    input logic dr_d0_wait,
    input logic [TT_ENTRIES-1:0] cand_pick,
    input logic [TT_ENTRIES*$clog2(TT_ENTRIES)-1:0] blocker_all,
    input logic line_release,
    input logic dr_d4_valid,
    input logic [4:0] dr_d4_idx,
    input logic dr_d4_wait,
    input logic [1:0] dr_d4_wait_kind,
    input logic way_release,
    input logic [TT_ENTRIES-1:0] set_release,
    input logic any_release,

    // lookup in D4
    input logic [2:0] d4_op,
    input logic [5:0] d4_src,
    input logic d4_hit,
    input logic d4_excl,
    input logic [63:0] d4_vec,

    // back-invalidations and acks
    input logic dr_binv_valid,
    input logic dr_binv_data,
    input logic ri_ev_valid,
    input logic [4:0] ri_ev_idx,
    input logic [1:0] ri_ev_kind,
    input logic ri_ev_data,

    // error log
    input logic iq_err_valid,
    input logic [2:0] iq_err_kind,
    input logic dr_err_valid,
    input logic ri_err_valid,
    input logic [2:0] ri_err_kind,
    input logic [2:0] err_logged
);

  localparam int IQ_DEPTH = 64 * MAX_OUT;
  localparam int IDX_W = $clog2(TT_ENTRIES);

  localparam logic [2:0] RD_SHARED = 3'd0;
  localparam logic [2:0] RD_UNIQUE = 3'd1;
  localparam logic [2:0] CLEAN_UNIQUE = 3'd2;
  localparam logic [2:0] WRITE_BACK = 3'd3;
  localparam logic [2:0] EVICT = 3'd4;
  localparam logic [2:0] SNP_INV = 3'd0;
  localparam logic [2:0] DATA_S = 3'd0;
  localparam logic [2:0] DATA_E = 3'd1;
  localparam logic [2:0] GRANT_E = 3'd2;
  localparam logic [1:0] EV_ACK = 2'd0;
  localparam logic [1:0] WAIT_WAY = 2'd1;
  localparam logic [1:0] WAIT_ENTRY = 2'd2;

  // state found at the lookup
  logic lookup;
  logic has_req;
  logic others;
  logic state_i;
  logic state_s;
  logic state_x_other;
  logic state_x_own;

  assign lookup = dr_d4_valid && !dr_d4_wait;
  assign has_req = d4_vec[d4_src];
  assign others = |(d4_vec & ~(64'd1 << d4_src));
  assign state_i = !d4_hit;
  assign state_s = d4_hit && !d4_excl;
  assign state_x_other = d4_hit && d4_excl && !has_req;
  assign state_x_own = d4_hit && d4_excl && has_req;

  // snoop transfers against requests still waiting for their lookup
  logic snoop;
  logic [TT_ENTRIES-1:0] meets_write_back;
  logic [TT_ENTRIES-1:0] meets_evict;
  logic [TT_ENTRIES-1:0] meets_clean_unique;

  assign snoop = snp_tx_valid && snp_tx_ready;

  for (genvar entry = 0; entry < TT_ENTRIES; entry++) begin : g_meet
    logic named;

    assign named = tt_pending[entry] && snp_tx_mask[tt_src_all[entry*6+:6]] &&
        tt_addr_all[entry*40+:40] == snp_tx_addr;
    assign meets_write_back[entry] = named && tt_op_all[entry*3+:3] == WRITE_BACK;
    assign meets_evict[entry] = named && tt_op_all[entry*3+:3] == EVICT;
    assign meets_clean_unique[entry] = named && tt_op_all[entry*3+:3] == CLEAN_UNIQUE &&
        snp_tx_tag[7:5] == SNP_INV;
  end

  // entry that the candidate waits for at D0
  logic [IDX_W-1:0] blocker;

  always_comb begin
    blocker = '0;
    for (int entry = 0; entry < TT_ENTRIES; entry++) begin
      if (cand_pick[entry]) blocker |= blocker_all[entry*IDX_W+:IDX_W];
    end
  end

  // last grant, to see a later snoop of its line reach the grantee
  logic grant_valid;
  logic [5:0] grant_dst;
  logic [39:0] grant_addr;
  logic grant;
  logic snoop_grantee;

  assign grant = rsp_tx_valid && rsp_tx_ready &&
      (rsp_tx_tag[7:5] == DATA_S || rsp_tx_tag[7:5] == DATA_E || rsp_tx_tag[7:5] == GRANT_E);
  assign snoop_grantee = snoop && grant_valid && snp_tx_addr == grant_addr &&
      snp_tx_mask[grant_dst];

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      grant_valid <= 1'b0;
      grant_dst   <= '0;
      grant_addr  <= '0;
    end else if (grant) begin
      grant_valid <= 1'b1;
      grant_dst   <= rsp_tx_dst;
      grant_addr  <= rsp_tx_addr;
    end
  end

  // action table
  c_rd_shared_i :
  cover property (@(posedge clk) disable iff (!rst_n) lookup && d4_op == RD_SHARED && state_i);
  c_rd_shared_s :
  cover property (@(posedge clk) disable iff (!rst_n) lookup && d4_op == RD_SHARED && state_s);
  c_rd_shared_x_other :
  cover property (@(posedge clk) disable iff (!rst_n)
      lookup && d4_op == RD_SHARED && state_x_other);
  c_rd_unique_i :
  cover property (@(posedge clk) disable iff (!rst_n) lookup && d4_op == RD_UNIQUE && state_i);
  c_rd_unique_s_snoop :
  cover property (@(posedge clk) disable iff (!rst_n)
      lookup && d4_op == RD_UNIQUE && state_s && others);
  c_rd_unique_s_alone :
  cover property (@(posedge clk) disable iff (!rst_n)
      lookup && d4_op == RD_UNIQUE && state_s && !others);
  c_rd_unique_x_other :
  cover property (@(posedge clk) disable iff (!rst_n)
      lookup && d4_op == RD_UNIQUE && state_x_other);
  c_clean_unique_upgrade_snoop :
  cover property (@(posedge clk) disable iff (!rst_n)
      lookup && d4_op == CLEAN_UNIQUE && state_s && has_req && others);
  c_clean_unique_upgrade_alone :
  cover property (@(posedge clk) disable iff (!rst_n)
      lookup && d4_op == CLEAN_UNIQUE && state_s && has_req && !others);
  c_clean_unique_i :
  cover property (@(posedge clk) disable iff (!rst_n) lookup && d4_op == CLEAN_UNIQUE && state_i);
  c_clean_unique_s_lost :
  cover property (@(posedge clk) disable iff (!rst_n)
      lookup && d4_op == CLEAN_UNIQUE && state_s && !has_req);
  c_clean_unique_x_other :
  cover property (@(posedge clk) disable iff (!rst_n)
      lookup && d4_op == CLEAN_UNIQUE && state_x_other);
  c_rd_shared_own :
  cover property (@(posedge clk) disable iff (!rst_n) lookup && d4_op == RD_SHARED && state_x_own);
  c_rd_unique_own :
  cover property (@(posedge clk) disable iff (!rst_n) lookup && d4_op == RD_UNIQUE && state_x_own);
  c_clean_unique_own :
  cover property (@(posedge clk) disable iff (!rst_n)
      lookup && d4_op == CLEAN_UNIQUE && state_x_own);
  c_write_back_owner :
  cover property (@(posedge clk) disable iff (!rst_n) lookup && d4_op == WRITE_BACK && state_x_own);
  c_write_back_i :
  cover property (@(posedge clk) disable iff (!rst_n) lookup && d4_op == WRITE_BACK && state_i);
  c_write_back_s :
  cover property (@(posedge clk) disable iff (!rst_n) lookup && d4_op == WRITE_BACK && state_s);
  c_write_back_x_other :
  cover property (@(posedge clk) disable iff (!rst_n)
      lookup && d4_op == WRITE_BACK && state_x_other);
  c_evict_i :
  cover property (@(posedge clk) disable iff (!rst_n) lookup && d4_op == EVICT && state_i);
  c_evict_s_holder :
  cover property (@(posedge clk) disable iff (!rst_n)
      lookup && d4_op == EVICT && state_s && has_req);
  c_evict_s_other :
  cover property (@(posedge clk) disable iff (!rst_n)
      lookup && d4_op == EVICT && state_s && !has_req);
  c_evict_x_own :
  cover property (@(posedge clk) disable iff (!rst_n) lookup && d4_op == EVICT && state_x_own);
  c_evict_x_other :
  cover property (@(posedge clk) disable iff (!rst_n) lookup && d4_op == EVICT && state_x_other);

  // races of the cache rules
  c_snoop_meets_write_back :
  cover property (@(posedge clk) disable iff (!rst_n) snoop && |meets_write_back);
  c_snoop_meets_evict :
  cover property (@(posedge clk) disable iff (!rst_n) snoop && |meets_evict);
  c_snoop_meets_clean_unique :
  cover property (@(posedge clk) disable iff (!rst_n) snoop && |meets_clean_unique);
  c_binv_meets_write_back :
  cover property (@(posedge clk) disable iff (!rst_n)
      snoop && tt_binv[snp_tx_tag[4:0]] && |meets_write_back);
  c_binv_meets_clean_unique :
  cover property (@(posedge clk) disable iff (!rst_n)
      snoop && tt_binv[snp_tx_tag[4:0]] && |meets_clean_unique);
  c_wait_line_back_inval :
  cover property (@(posedge clk) disable iff (!rst_n) dr_d0_wait && tt_binv[blocker]);
  c_snoop_after_grant :
  cover property (@(posedge clk) disable iff (!rst_n) snoop_grantee && !tt_binv[snp_tx_tag[4:0]]);
  c_binv_after_grant :
  cover property (@(posedge clk) disable iff (!rst_n) snoop_grantee && tt_binv[snp_tx_tag[4:0]]);

  // error kinds
  c_err_req_opcode :
  cover property (@(posedge clk) disable iff (!rst_n) iq_err_valid && iq_err_kind == 3'd0);
  c_err_req_slice :
  cover property (@(posedge clk) disable iff (!rst_n) iq_err_valid && iq_err_kind == 3'd1);
  c_err_req_owner :
  cover property (@(posedge clk) disable iff (!rst_n) dr_err_valid);
  c_err_rsp_opcode :
  cover property (@(posedge clk) disable iff (!rst_n) ri_err_valid && ri_err_kind == 3'd3);
  c_err_rsp_idle :
  cover property (@(posedge clk) disable iff (!rst_n) ri_err_valid && ri_err_kind == 3'd4);
  c_err_rsp_mismatch :
  cover property (@(posedge clk) disable iff (!rst_n) ri_err_valid && ri_err_kind == 3'd5);
  c_err_rsp_unexpected :
  cover property (@(posedge clk) disable iff (!rst_n) ri_err_valid && ri_err_kind == 3'd6);
  c_err_rsp_extra_ack :
  cover property (@(posedge clk) disable iff (!rst_n) ri_err_valid && ri_err_kind == 3'd7);
  c_errors_one_cycle :
  cover property (@(posedge clk) disable iff (!rst_n) $countones(err_logged) > 1);

  // back-invalidations
  c_binv_shared :
  cover property (@(posedge clk) disable iff (!rst_n) dr_binv_valid && !dr_binv_data);
  c_binv_owned :
  cover property (@(posedge clk) disable iff (!rst_n) dr_binv_valid && dr_binv_data);
  c_binv_dirty_ack :
  cover property (@(posedge clk) disable iff (!rst_n)
      ri_ev_valid && ri_ev_kind == EV_ACK && tt_binv[ri_ev_idx] && ri_ev_data);
  c_binv_owner_clean_ack :
  cover property (@(posedge clk) disable iff (!rst_n)
      ri_ev_valid && ri_ev_kind == EV_ACK && tt_binv[ri_ev_idx] && tt_exp_data[ri_ev_idx] &&
      !ri_ev_data);

  // capacity
  c_set_ways_busy :
  cover property (@(posedge clk) disable iff (!rst_n) dr_d4_wait && dr_d4_wait_kind == WAIT_WAY);
  c_binv_entries_used :
  cover property (@(posedge clk) disable iff (!rst_n) tt_binv_used >= 6'(TT_BINV_KEEP));
  c_no_free_entry :
  cover property (@(posedge clk) disable iff (!rst_n) !tt_free_valid);
  c_table_full :
  cover property (@(posedge clk) disable iff (!rst_n) tt_used == 6'(TT_ENTRIES));
  c_request_limit :
  cover property (@(posedge clk) disable iff (!rst_n) iq_valid && dr_init_done && !tt_room);
  c_intake_full :
  cover property (@(posedge clk) disable iff (!rst_n) iq_count == 10'(IQ_DEPTH));
  c_intake_refuses :
  cover property (@(posedge clk) disable iff (!rst_n) run && req_rx_valid && !req_rx_ready);

  // waits, and a release in the cycle of the decision
  c_wait_line :
  cover property (@(posedge clk) disable iff (!rst_n) dr_d0_wait && !line_release);
  c_wait_line_released :
  cover property (@(posedge clk) disable iff (!rst_n) dr_d0_wait && line_release);
  c_wait_way :
  cover property (@(posedge clk) disable iff (!rst_n)
      dr_d4_wait && dr_d4_wait_kind == WAIT_WAY && !(way_release || set_release[dr_d4_idx]));
  c_wait_way_released :
  cover property (@(posedge clk) disable iff (!rst_n)
      dr_d4_wait && dr_d4_wait_kind == WAIT_WAY && (way_release || set_release[dr_d4_idx]));
  c_wait_entry :
  cover property (@(posedge clk) disable iff (!rst_n)
      dr_d4_wait && dr_d4_wait_kind == WAIT_ENTRY && !any_release);
  c_wait_entry_released :
  cover property (@(posedge clk) disable iff (!rst_n)
      dr_d4_wait && dr_d4_wait_kind == WAIT_ENTRY && any_release);

  // shared resources
  c_line_buffer_conflict :
  cover property (@(posedge clk) disable iff (!rst_n) run && mem_rd_rsp_valid && !mem_rd_rsp_ready);
  c_snoop_62_targets :
  cover property (@(posedge clk) disable iff (!rst_n) snoop && $countones(snp_tx_mask) == 62);

endmodule

bind bn_home bn_home_cov #(
    .TT_ENTRIES  (TT_ENTRIES),
    .TT_BINV_KEEP(TT_BINV_KEEP),
    .MAX_OUT     (MAX_OUT)
) u_bn_home_cov (
    .clk             (clk),
    .rst_n           (rs_rst_n),
    .run             (rs_run),
    .req_rx_valid    (req_rx_valid),
    .req_rx_ready    (req_rx_ready),
    .snp_tx_valid    (snp_tx_valid),
    .snp_tx_ready    (snp_tx_ready),
    .snp_tx_mask     (snp_tx_mask),
    .snp_tx_tag      (snp_tx_tag),
    .snp_tx_addr     (snp_tx_addr),
    .rsp_tx_valid    (rsp_tx_valid),
    .rsp_tx_ready    (rsp_tx_ready),
    .rsp_tx_dst      (rsp_tx_dst),
    .rsp_tx_tag      (rsp_tx_tag),
    .rsp_tx_addr     (rsp_tx_addr),
    .mem_rd_rsp_valid(mem_rd_rsp_valid),
    .mem_rd_rsp_ready(mem_rd_rsp_ready),
    .iq_count        (10'(iq_count)),
    .iq_valid        (iq_valid),
    .dr_init_done    (dr_init_done),
    .tt_room         (u_tt.tt_room_q),
    .tt_free_valid   (tt_free_valid),
    .tt_used         (6'(tt_used)),
    .tt_binv_used    (6'(tt_binv_used)),
    .tt_binv         (tt_binv),
    .tt_exp_data     (tt_exp_data),
    .tt_pending      (u_tt.tt_new_vec | u_tt.tt_ready_vec | u_tt.tt_wait_vec),
    .tt_op_all       (u_tt.tt_op_all),
    .tt_src_all      (tt_src_all),
    .tt_addr_all     (tt_addr_all),
    .dr_d0_wait      (dr_d0_wait),
    .cand_pick       (u_tt.tt_cand_pick),
    .blocker_all     (u_tt.tt_blocker_all),
    .line_release    (|(u_tt.tt_cand_pick & u_tt.tt_blocker_release)),
    .dr_d4_valid     (dr_d4_valid),
    .dr_d4_idx       (dr_d4_idx),
    .dr_d4_wait      (dr_d4_wait),
    .dr_d4_wait_kind (dr_d4_wait_kind),
    .way_release     (u_tt.tt_way_release),
    .set_release     (u_tt.tt_set_release_vec),
    .any_release     (u_tt.tt_any_release),
    .d4_op           (u_dir.dr_d4_op_q),
    .d4_src          (u_dir.dr_d4_src_q),
    .d4_hit          (u_dir.dr_d4_hit_q),
    .d4_excl         (u_dir.dr_d4_word_q[126]),
    .d4_vec          (u_dir.dr_d4_word_q[63:0]),
    .dr_binv_valid   (dr_binv_valid),
    .dr_binv_data    (dr_binv_data),
    .ri_ev_valid     (ri_ev_valid),
    .ri_ev_idx       (ri_ev_idx),
    .ri_ev_kind      (ri_ev_kind),
    .ri_ev_data      (ri_ev_data),
    .iq_err_valid    (iq_err_valid),
    .iq_err_kind     (iq_err_kind),
    .dr_err_valid    (dr_err_valid),
    .ri_err_valid    (ri_err_valid),
    .ri_err_kind     (ri_err_kind),
    .err_logged      (u_regs.er_valid_q)
);
