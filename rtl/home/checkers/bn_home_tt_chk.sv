module bn_home_tt_chk #(
    parameter int ENTRIES = 32,
    parameter int IDX_W = 5,
    parameter int ADDR_W = 40,
    parameter int SET_W = 8,
    parameter int ACK_W = 7,
    parameter int WAIT_W = 2,
    parameter int EV_W = 2,
    parameter int REQ_MAX = 24,
    parameter logic [WAIT_W-1:0] WAIT_ENTRY = 2'd2,
    parameter logic [WAIT_W-1:0] WAIT_WAY = 2'd1,
    parameter logic [EV_W-1:0] EV_ACK = 2'd0,
    parameter logic [EV_W-1:0] EV_COMP_ACK = 2'd1,
    parameter logic [EV_W-1:0] EV_WB_DATA = 2'd2,
    parameter int CAND_BOUND = 4 * ENTRIES
) (
    input logic clk,
    input logic rst_n,
    input logic iq_valid,
    input logic tt_alloc_ready,
    input logic tt_cand_valid,
    input logic [IDX_W-1:0] tt_cand_idx,
    input logic tt_cand_blocked,
    input logic tt_cand_set_busy,
    input logic dr_d0_go,
    input logic dr_d0_wait,
    input logic [ENTRIES-1:0] dr_set_busy,
    input logic tt_free_valid,
    input logic dr_d4_valid,
    input logic [IDX_W-1:0] dr_d4_idx,
    input logic dr_d4_wait,
    input logic dr_d4_snp,
    input logic dr_binv_valid,
    input logic [IDX_W-1:0] dr_binv_idx,
    input logic sn_cnt_valid,
    input logic [IDX_W-1:0] sn_cnt_idx,
    input logic ri_ev_valid,
    input logic [IDX_W-1:0] ri_ev_idx,
    input logic [EV_W-1:0] ri_ev_kind,
    input logic mi_rd_take_valid,
    input logic [IDX_W-1:0] mi_rd_take_idx,
    input logic mi_rd_done_valid,
    input logic [IDX_W-1:0] mi_rd_done_idx,
    input logic mi_wr_take_valid,
    input logic [IDX_W-1:0] mi_wr_take_idx,
    input logic mi_wr_done_valid,
    input logic [IDX_W-1:0] mi_wr_done_idx,
    input logic tt_rsp_valid,
    input logic [IDX_W-1:0] tt_rsp_idx,
    input logic ro_take,
    input logic ro_sent_valid,
    input logic [IDX_W-1:0] ro_sent_idx,
    input logic [ENTRIES-1:0] tt_live,
    input logic [ENTRIES-1:0] tt_exp_ack,
    input logic [ENTRIES-1:0] tt_exp_cack,
    input logic [ENTRIES-1:0] tt_exp_wbd,
    input logic [ENTRIES-1:0] tt_need_rd,
    input logic [ENTRIES-1:0] tt_need_wr,
    input logic [ENTRIES-1:0] tt_way_hold,
    input logic [ENTRIES*ADDR_W-1:0] tt_addr_all,
    input logic [ENTRIES*SET_W-1:0] tt_set_all,
    input logic [ENTRIES-1:0] st_free,
    input logic [ENTRIES-1:0] st_new,
    input logic [ENTRIES-1:0] st_wait,
    input logic [ENTRIES-1:0] st_ready,
    input logic [ENTRIES-1:0] st_pipe,
    input logic [ENTRIES-1:0] st_active,
    input logic [ENTRIES-1:0] st_error,
    input logic [ENTRIES-1:0] st_binv,
    input logic [ENTRIES-1:0] st_done,
    input logic [ENTRIES-1:0] st_hold_release,
    input logic [ENTRIES*WAIT_W-1:0] st_wait_kind,
    input logic [ENTRIES*IDX_W-1:0] st_wait_rec,
    input logic [ENTRIES*ACK_W-1:0] st_acks,
    input logic [ENTRIES-1:0] st_cand_pick,
    input logic [ENTRIES-1:0] st_line_release
);

  initial begin
    if (ENTRIES < 2 || ENTRIES > (1 << IDX_W) || (ENTRIES & (ENTRIES - 1)) != 0 || REQ_MAX < 1 ||
        REQ_MAX >= ENTRIES || CAND_BOUND < ENTRIES) begin
      $error("bn_home_tt_chk: bad parameters ENTRIES %0d IDX_W %0d REQ_MAX %0d CAND_BOUND %0d",
             ENTRIES, IDX_W, REQ_MAX, CAND_BOUND);
    end
  end

  function automatic logic [ACK_W-1:0] acks_of(input logic [ENTRIES*ACK_W-1:0] all, int entry);
    return all[entry*ACK_W+:ACK_W];
  endfunction

  // known control
  a_known :
  assert property (@(posedge clk) disable iff (!rst_n) !$isunknown(
      {tt_alloc_ready, tt_cand_valid, tt_free_valid, tt_rsp_valid, tt_live, tt_need_rd, tt_need_wr}
  ))
  else $error("bn_home_tt_chk: unknown ready, offer or vector");

  // every index between the units names an entry of the table
  a_index_range :
  assert property (@(posedge clk) disable iff (!rst_n)
      (!tt_cand_valid || int'(tt_cand_idx) < ENTRIES) &&
      (!tt_rsp_valid || int'(tt_rsp_idx) < ENTRIES) &&
      (!dr_d4_valid || int'(dr_d4_idx) < ENTRIES) &&
      (!dr_binv_valid || int'(dr_binv_idx) < ENTRIES) &&
      (!sn_cnt_valid || int'(sn_cnt_idx) < ENTRIES) &&
      (!ri_ev_valid || int'(ri_ev_idx) < ENTRIES) &&
      (!mi_rd_take_valid || int'(mi_rd_take_idx) < ENTRIES) &&
      (!mi_wr_take_valid || int'(mi_wr_take_idx) < ENTRIES) &&
      (!ro_sent_valid || int'(ro_sent_idx) < ENTRIES))
  else $error("bn_home_tt_chk: an index beyond entry %0d", ENTRIES - 1);

  // one state per entry
  logic [ENTRIES-1:0] states_ok;

  always_comb begin
    for (int entry = 0; entry < ENTRIES; entry++) begin
      states_ok[entry] = $onehot(
          {
            st_free[entry],
            st_new[entry],
            st_wait[entry],
            st_ready[entry],
            st_pipe[entry],
            st_active[entry],
            st_error[entry]
          }
      );
    end
  end

  a_one_state :
  assert property (@(posedge clk) disable iff (!rst_n) &states_ok)
  else $error("bn_home_tt_chk: an entry is in no state or in two");

  // one active transaction per line
  logic two_active;

  always_comb begin
    two_active = 1'b0;
    for (int first = 0; first < ENTRIES; first++) begin
      for (int second = first + 1; second < ENTRIES; second++) begin
        if (st_active[first] && st_active[second] &&
            tt_addr_all[first*ADDR_W+:ADDR_W] == tt_addr_all[second*ADDR_W+:ADDR_W]) begin
          two_active = 1'b1;
        end
      end
    end
  end

  a_one_active_per_line :
  assert property (@(posedge clk) disable iff (!rst_n) !two_active)
  else $error("bn_home_tt_chk: two active entries on one line");

  // request entries
  a_request_limit :
  assert property (@(posedge clk) disable iff (!rst_n) $countones(~st_free & ~st_binv) <= REQ_MAX)
  else $error("bn_home_tt_chk: more than %0d request entries", REQ_MAX);

  a_alloc_free :
  assert property (@(posedge clk) disable iff (!rst_n) iq_valid && tt_alloc_ready |-> tt_free_valid)
  else $error("bn_home_tt_chk: request allocated without a free entry");

  a_alloc_not_binv :
  assert property (@(posedge clk) disable iff (!rst_n) dr_binv_valid |-> !tt_alloc_ready)
  else $error("bn_home_tt_chk: intake ready in a back-invalidation cycle");

  a_binv_free :
  assert property (@(posedge clk) disable iff (!rst_n) dr_binv_valid |-> st_free[dr_binv_idx])
  else
    $error(
        "bn_home_tt_chk: back-invalidation given entry %0d, which is not free",
        $sampled(
            dr_binv_idx
        )
    );

  // pipeline handshakes
  a_d0_one :
  assert property (@(posedge clk) disable iff (!rst_n)
      (dr_d0_go || dr_d0_wait) |-> tt_cand_valid && !(dr_d0_go && dr_d0_wait))
  else $error("bn_home_tt_chk: D0 go or wait without a candidate, or both");

  a_d0_wait_blocked :
  assert property (@(posedge clk) disable iff (!rst_n) dr_d0_wait |-> tt_cand_blocked)
  else $error("bn_home_tt_chk: entry %0d sent to wait without a blocker", $sampled(tt_cand_idx));

  a_d0_go_clear :
  assert property (@(posedge clk) disable iff (!rst_n) dr_d0_go |-> !tt_cand_blocked)
  else $error("bn_home_tt_chk: entry %0d looked up while its line is busy", $sampled(tt_cand_idx));

  a_cand_set_busy :
  assert property (@(posedge clk) disable iff (!rst_n)
      tt_cand_valid |-> tt_cand_set_busy == dr_set_busy[tt_cand_idx])
  else
    $error(
        "bn_home_tt_chk: entry %0d offered with set busy %b, dr_set_busy gives %b",
        $sampled(
            tt_cand_idx
        ),
        $sampled(
            tt_cand_set_busy
        ),
        $sampled(
            dr_set_busy[tt_cand_idx]
        )
    );

  a_d0_set_free :
  assert property (@(posedge clk) disable iff (!rst_n) dr_d0_go || dr_d0_wait |-> !tt_cand_set_busy)
  else $error("bn_home_tt_chk: entry %0d taken while its set is busy", $sampled(tt_cand_idx));

  a_d4_pipe :
  assert property (@(posedge clk) disable iff (!rst_n) dr_d4_valid |-> st_pipe[dr_d4_idx])
  else
    $error(
        "bn_home_tt_chk: D4 outcome for entry %0d, which is not in the pipeline",
        $sampled(
            dr_d4_idx
        )
    );

  // ack counter
  a_ack_no_underflow :
  assert property (@(posedge clk) disable iff (!rst_n)
      ri_ev_valid && ri_ev_kind == EV_ACK |-> acks_of(
      st_acks, int'(ri_ev_idx)
  ) != '0)
  else $error("bn_home_tt_chk: ack to entry %0d with no ack outstanding", $sampled(ri_ev_idx));

  a_ack_load_idle :
  assert property (@(posedge clk) disable iff (!rst_n) sn_cnt_valid |-> acks_of(
      st_acks, int'(sn_cnt_idx)
  ) == '0 && st_active[sn_cnt_idx])
  else
    $error(
        "bn_home_tt_chk: ack count of entry %0d loaded while acks are outstanding",
        $sampled(
            sn_cnt_idx
        )
    );

  // answers only where the table expects them
  a_event_expected :
  assert property (@(posedge clk) disable iff (!rst_n) ri_ev_valid |->
      (ri_ev_kind == EV_ACK && tt_exp_ack[ri_ev_idx]) ||
      (ri_ev_kind == EV_COMP_ACK && tt_exp_cack[ri_ev_idx]) ||
      (ri_ev_kind == EV_WB_DATA && tt_exp_wbd[ri_ev_idx]))
  else $error("bn_home_tt_chk: event for entry %0d that it does not expect", $sampled(ri_ev_idx));

  // jobs seen at the unit ports, kept apart from the entry flags
  logic [ENTRIES-1:0] snoop_out;
  logic [ENTRIES-1:0] read_out;
  logic [ENTRIES-1:0] write_out;
  logic [ENTRIES-1:0] response_out;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      snoop_out <= '0;
      read_out <= '0;
      write_out <= '0;
      response_out <= '0;
    end else begin
      for (int entry = 0; entry < ENTRIES; entry++) begin
        if (dr_d4_valid && !dr_d4_wait && dr_d4_snp && int'(dr_d4_idx) == entry)
          snoop_out[entry] <= 1'b1;
        if (dr_binv_valid && int'(dr_binv_idx) == entry) snoop_out[entry] <= 1'b1;
        if (sn_cnt_valid && int'(sn_cnt_idx) == entry) snoop_out[entry] <= 1'b0;
        if (mi_rd_take_valid && int'(mi_rd_take_idx) == entry) read_out[entry] <= 1'b1;
        if (mi_rd_done_valid && int'(mi_rd_done_idx) == entry) read_out[entry] <= 1'b0;
        if (mi_wr_take_valid && int'(mi_wr_take_idx) == entry) write_out[entry] <= 1'b1;
        if (mi_wr_done_valid && int'(mi_wr_done_idx) == entry) write_out[entry] <= 1'b0;
        if (ro_take && int'(tt_rsp_idx) == entry) response_out[entry] <= 1'b1;
        if (ro_sent_valid && int'(ro_sent_idx) == entry) response_out[entry] <= 1'b0;
      end
    end
  end

  a_read_outstanding :
  assert property (@(posedge clk) disable iff (!rst_n) mi_rd_done_valid |-> read_out[mi_rd_done_idx])
  else
    $error(
        "bn_home_tt_chk: read data for entry %0d without a read outstanding",
        $sampled(
            mi_rd_done_idx
        )
    );

  a_write_outstanding :
  assert property (@(posedge clk) disable iff (!rst_n) mi_wr_done_valid |-> write_out[mi_wr_done_idx])
  else
    $error(
        "bn_home_tt_chk: write response for entry %0d without a write outstanding",
        $sampled(
            mi_wr_done_idx
        )
    );

  // completion
  logic [ENTRIES-1:0] acks_left;

  always_comb begin
    for (int entry = 0; entry < ENTRIES; entry++) begin
      acks_left[entry] = acks_of(st_acks, entry) != '0;
    end
  end

  for (genvar entry = 0; entry < ENTRIES; entry++) begin : g_entry
    a_complete_clean :
    assert property (@(posedge clk) disable iff (!rst_n)
        (st_active[entry] || st_error[entry]) ##1 st_free[entry] |->
        $past(
        !acks_left[entry] && !snoop_out[entry] && !read_out[entry] && !write_out[entry] &&
              !response_out[entry] && !tt_need_rd[entry] && !tt_need_wr[entry] &&
              !tt_exp_cack[entry] && !tt_exp_wbd[entry]
    ))
    else $error("bn_home_tt_chk: entry %0d freed with a job left", entry);

    a_done_freed :
    assert property (@(posedge clk) disable iff (!rst_n) st_done[entry] |=> st_free[entry])
    else $error("bn_home_tt_chk: entry %0d has no job left but was not freed", entry);

    a_done_not_live :
    assert property (@(posedge clk) disable iff (!rst_n)
        tt_live[entry] == (!st_free[entry] && !st_done[entry]))
    else $error("bn_home_tt_chk: live flag of entry %0d disagrees with its state", entry);

    // wait records
    a_wait_record_live :
    assert property (@(posedge clk) disable iff (!rst_n)
        st_wait[entry] && st_wait_kind[entry*WAIT_W+:WAIT_W] != WAIT_ENTRY |->
        !st_free[st_wait_rec[entry*IDX_W+:IDX_W]])
    else $error("bn_home_tt_chk: entry %0d waits on a free entry", entry);

    a_way_record_holds :
    assert property (@(posedge clk) disable iff (!rst_n)
        st_wait[entry] && st_wait_kind[entry*WAIT_W+:WAIT_W] == WAIT_WAY |->
        tt_way_hold[st_wait_rec[entry*IDX_W+:IDX_W]] || st_done[st_wait_rec[entry*IDX_W+:IDX_W]])
    else $error("bn_home_tt_chk: entry %0d waits for a way that its record does not hold", entry);

    a_entry_wait_full :
    assert property (@(posedge clk) disable iff (!rst_n)
        st_wait[entry] && st_wait_kind[entry*WAIT_W+:WAIT_W] == WAIT_ENTRY |-> !tt_free_valid)
    else $error("bn_home_tt_chk: entry %0d waits for an entry while one is free", entry);

    // wake-up in the cycle after the release: the record freed, any entry freed for an entry
    // wait, and any way of the set freed for a way wait
    logic [ENTRIES-1:0] set_release;
    logic released;

    always_comb begin
      for (int other = 0; other < ENTRIES; other++) begin
        set_release[other] = st_hold_release[other] &&
            tt_set_all[other*SET_W+:SET_W] == tt_set_all[entry*SET_W+:SET_W];
      end
      case (st_wait_kind[entry*WAIT_W+:WAIT_W])
        WAIT_ENTRY: released = |st_done;
        WAIT_WAY: released = st_done[st_wait_rec[entry*IDX_W+:IDX_W]] || |set_release;
        default: released = st_done[st_wait_rec[entry*IDX_W+:IDX_W]];
      endcase
    end

    a_wake :
    assert property (@(posedge clk) disable iff (!rst_n)
        st_wait[entry] && released |=> !st_wait[entry])
    else $error("bn_home_tt_chk: entry %0d still waits a cycle after its release", entry);

    // candidates are offered within a bound of pipeline takes
    int passed_over;

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        passed_over <= 0;
      end else if (!(st_ready[entry] || st_new[entry]) ||
                   (tt_cand_valid && int'(tt_cand_idx) == entry)) begin
        passed_over <= 0;
      end else if (dr_d0_go || dr_d0_wait) begin
        passed_over <= passed_over + 1;
      end
    end

    a_offer_bound :
    assert property (@(posedge clk) disable iff (!rst_n) passed_over <= CAND_BOUND)
    else $error("bn_home_tt_chk: entry %0d passed over by %0d candidates", entry, CAND_BOUND);
  end

  // covers
  c_same_cycle_ack_read :
  cover property (@(posedge clk) disable iff (!rst_n)
      ri_ev_valid && ri_ev_kind == EV_ACK && mi_rd_done_valid && ri_ev_idx == mi_rd_done_idx);

  c_line_wait_released :
  cover property (@(posedge clk) disable iff (!rst_n) dr_d0_wait && |(st_cand_pick & st_line_release));

  c_full_table :
  cover property (@(posedge clk) disable iff (!rst_n) !tt_free_valid);

endmodule

bind bn_home_tt bn_home_tt_chk #(
    .ENTRIES    (TT_ENTRIES),
    .IDX_W      (TT_IDX_W),
    .ADDR_W     (ADDR_W),
    .SET_W      (SET_W),
    .ACK_W      (ACK_W),
    .WAIT_W     (WAIT_W),
    .EV_W       (RI_EV_W),
    .REQ_MAX    (TT_REQ_MAX),
    .WAIT_ENTRY (WAIT_ENTRY),
    .WAIT_WAY   (WAIT_WAY),
    .EV_ACK     (RI_EV_ACK),
    .EV_COMP_ACK(RI_EV_COMP_ACK),
    .EV_WB_DATA (RI_EV_WB_DATA)
) u_bn_home_tt_chk (
    .clk(clk),
    .rst_n(rst_n),
    .iq_valid(iq_valid),
    .tt_alloc_ready(tt_alloc_ready),
    .tt_cand_valid(tt_cand_valid),
    .tt_cand_idx(tt_cand_idx),
    .tt_cand_blocked(tt_cand_blocked),
    .tt_cand_set_busy(tt_cand_set_busy),
    .dr_d0_go(dr_d0_go),
    .dr_d0_wait(dr_d0_wait),
    .dr_set_busy(dr_set_busy),
    .tt_free_valid(tt_free_valid),
    .dr_d4_valid(dr_d4_valid),
    .dr_d4_idx(dr_d4_idx),
    .dr_d4_wait(dr_d4_wait),
    .dr_d4_snp(dr_d4_snp),
    .dr_binv_valid(dr_binv_valid),
    .dr_binv_idx(dr_binv_idx),
    .sn_cnt_valid(sn_cnt_valid),
    .sn_cnt_idx(sn_cnt_idx),
    .ri_ev_valid(ri_ev_valid),
    .ri_ev_idx(ri_ev_idx),
    .ri_ev_kind(ri_ev_kind),
    .mi_rd_take_valid(mi_rd_take_valid),
    .mi_rd_take_idx(mi_rd_take_idx),
    .mi_rd_done_valid(mi_rd_done_valid),
    .mi_rd_done_idx(mi_rd_done_idx),
    .mi_wr_take_valid(mi_wr_take_valid),
    .mi_wr_take_idx(mi_wr_take_idx),
    .mi_wr_done_valid(mi_wr_done_valid),
    .mi_wr_done_idx(mi_wr_done_idx),
    .tt_rsp_valid(tt_rsp_valid),
    .tt_rsp_idx(tt_rsp_idx),
    .ro_take(ro_take),
    .ro_sent_valid(ro_sent_valid),
    .ro_sent_idx(ro_sent_idx),
    .tt_live(tt_live),
    .tt_exp_ack(tt_exp_ack),
    .tt_exp_cack(tt_exp_cack),
    .tt_exp_wbd(tt_exp_wbd),
    .tt_need_rd(tt_need_rd),
    .tt_need_wr(tt_need_wr),
    .tt_way_hold(tt_way_hold),
    .tt_addr_all(tt_addr_all),
    .tt_set_all(tt_set_all),
    .st_free(tt_free_vec),
    .st_new(tt_new_vec),
    .st_wait(tt_wait_vec),
    .st_ready(tt_ready_vec),
    .st_pipe(tt_pipe_vec),
    .st_active(tt_active_vec),
    .st_error(tt_error_vec),
    .st_binv(tt_binv_vec),
    .st_done(tt_done_vec),
    .st_hold_release(tt_hold_release_vec),
    .st_wait_kind(tt_wait_kind_all),
    .st_wait_rec(tt_wait_rec_all),
    .st_acks(tt_acks_all),
    .st_cand_pick(tt_cand_pick),
    .st_line_release(tt_blocker_release)
);
