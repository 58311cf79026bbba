module tb_home_tt;
  `include "bn_defs.vh"
  `include "bn_home_defs.vh"

  localparam int CLK_HALF = 5;
  localparam int SET_W = 8;
  localparam int WAY_W = 3;
  localparam int TT_ENTRIES = 32;
  localparam int TT_BINV_KEEP = 8;
  localparam int TT_REQ_MAX = TT_ENTRIES - TT_BINV_KEEP;
  localparam int TT_CNT_W = $clog2(TT_ENTRIES) + 1;
  localparam int N = TT_ENTRIES;
  localparam int SETS_USED = 4;
  localparam int TAGS_USED = 16;
  localparam int LINES = SETS_USED * TAGS_USED;
  localparam int D0_TO_D4 = 4;
  localparam int CYCLES = 12000;
  localparam int RESET_AT = 7000;

  logic clk;
  logic rst_n;

  initial begin
    clk = 1'b0;
    forever #CLK_HALF clk = ~clk;
  end

  // unit inputs
  logic iq_valid;
  logic [NODE_W-1:0] iq_src;
  logic [OP_W-1:0] iq_op;
  logic [ADDR_W-1:0] iq_addr;
  logic iq_bad;
  logic dr_d0_go;
  logic dr_d0_wait;
  logic [N-1:0] dr_set_busy;
  logic dr_d4_valid;
  logic [TT_IDX_W-1:0] dr_d4_idx;
  logic dr_d4_wait;
  logic [WAIT_W-1:0] dr_d4_wait_kind;
  logic [TT_IDX_W-1:0] dr_d4_wait_rec;
  logic dr_d4_err;
  logic [WAY_W-1:0] dr_d4_way;
  logic dr_d4_hold_way;
  logic dr_d4_snp;
  logic dr_d4_snp_data;
  logic dr_d4_rd;
  logic dr_d4_rd_clean;
  logic dr_d4_rsp;
  logic [OP_W-1:0] dr_d4_rsp_op;
  logic dr_d4_wb;
  logic dr_d4_wb_keep;
  logic dr_binv_valid;
  logic [TT_IDX_W-1:0] dr_binv_idx;
  logic [ADDR_W-1:0] dr_binv_addr;
  logic dr_binv_data;
  logic sn_cnt_valid;
  logic [TT_IDX_W-1:0] sn_cnt_idx;
  logic [ACK_W-1:0] sn_cnt_acks;
  logic ri_ev_valid;
  logic [TT_IDX_W-1:0] ri_ev_idx;
  logic [RI_EV_W-1:0] ri_ev_kind;
  logic ri_ev_data;
  logic mi_rd_take_valid;
  logic [TT_IDX_W-1:0] mi_rd_take_idx;
  logic mi_rd_done_valid;
  logic [TT_IDX_W-1:0] mi_rd_done_idx;
  logic mi_wr_take_valid;
  logic [TT_IDX_W-1:0] mi_wr_take_idx;
  logic mi_wr_done_valid;
  logic [TT_IDX_W-1:0] mi_wr_done_idx;
  logic ro_take;
  logic ro_sent_valid;
  logic [TT_IDX_W-1:0] ro_sent_idx;

  // unit outputs
  wire tt_alloc_ready;
  wire tt_cand_valid;
  wire [TT_IDX_W-1:0] tt_cand_idx;
  wire [OP_W-1:0] tt_cand_op;
  wire [NODE_W-1:0] tt_cand_src;
  wire [ADDR_W-1:0] tt_cand_addr;
  wire tt_cand_blocked;
  wire tt_cand_set_busy;
  wire [N-1:0] tt_way_hold;
  wire [N*SET_W-1:0] tt_set_all;
  wire [N*WAY_W-1:0] tt_way_all;
  wire tt_free_valid;
  wire [TT_IDX_W-1:0] tt_free_idx;
  wire [N*ADDR_W-1:0] tt_addr_all;
  wire [N*NODE_W-1:0] tt_src_all;
  wire [N-1:0] tt_live;
  wire [N-1:0] tt_exp_ack;
  wire [N-1:0] tt_exp_data;
  wire [N-1:0] tt_exp_cack;
  wire [N-1:0] tt_exp_wbd;
  wire [N-1:0] tt_wbd_keep;
  wire [N-1:0] tt_binv;
  wire [N-1:0] tt_need_rd;
  wire [N-1:0] tt_need_wr;
  wire tt_rsp_valid;
  wire [TT_IDX_W-1:0] tt_rsp_idx;
  wire [OP_W-1:0] tt_rsp_op;
  wire [NODE_W-1:0] tt_rsp_dst;
  wire [ADDR_W-1:0] tt_rsp_addr;
  wire [TT_CNT_W-1:0] tt_used;
  wire [TT_CNT_W-1:0] tt_binv_used;

  bn_home_tt #(
      .SET_W(SET_W),
      .WAY_W(WAY_W)
  ) u_tt (
      .clk             (clk),
      .rst_n           (rst_n),
      .iq_valid        (iq_valid),
      .iq_src          (iq_src),
      .iq_op           (iq_op),
      .iq_addr         (iq_addr),
      .iq_bad          (iq_bad),
      .dr_init_done    (1'b1),
      .tt_alloc_ready  (tt_alloc_ready),
      .tt_cand_valid   (tt_cand_valid),
      .tt_cand_idx     (tt_cand_idx),
      .tt_cand_op      (tt_cand_op),
      .tt_cand_src     (tt_cand_src),
      .tt_cand_addr    (tt_cand_addr),
      .tt_cand_blocked (tt_cand_blocked),
      .tt_cand_set_busy(tt_cand_set_busy),
      .dr_d0_go        (dr_d0_go),
      .dr_d0_wait      (dr_d0_wait),
      .dr_set_busy     (dr_set_busy),
      .tt_way_hold     (tt_way_hold),
      .tt_set_all      (tt_set_all),
      .tt_way_all      (tt_way_all),
      .tt_free_valid   (tt_free_valid),
      .tt_free_idx     (tt_free_idx),
      .dr_d4_valid     (dr_d4_valid),
      .dr_d4_idx       (dr_d4_idx),
      .dr_d4_wait      (dr_d4_wait),
      .dr_d4_wait_kind (dr_d4_wait_kind),
      .dr_d4_wait_rec  (dr_d4_wait_rec),
      .dr_d4_err       (dr_d4_err),
      .dr_d4_way       (dr_d4_way),
      .dr_d4_hold_way  (dr_d4_hold_way),
      .dr_d4_snp       (dr_d4_snp),
      .dr_d4_snp_data  (dr_d4_snp_data),
      .dr_d4_rd        (dr_d4_rd),
      .dr_d4_rd_clean  (dr_d4_rd_clean),
      .dr_d4_rsp       (dr_d4_rsp),
      .dr_d4_rsp_op    (dr_d4_rsp_op),
      .dr_d4_wb        (dr_d4_wb),
      .dr_d4_wb_keep   (dr_d4_wb_keep),
      .dr_binv_valid   (dr_binv_valid),
      .dr_binv_idx     (dr_binv_idx),
      .dr_binv_addr    (dr_binv_addr),
      .dr_binv_data    (dr_binv_data),
      .sn_cnt_valid    (sn_cnt_valid),
      .sn_cnt_idx      (sn_cnt_idx),
      .sn_cnt_acks     (sn_cnt_acks),
      .tt_addr_all     (tt_addr_all),
      .tt_src_all      (tt_src_all),
      .tt_live         (tt_live),
      .tt_exp_ack      (tt_exp_ack),
      .tt_exp_data     (tt_exp_data),
      .tt_exp_cack     (tt_exp_cack),
      .tt_exp_wbd      (tt_exp_wbd),
      .tt_wbd_keep     (tt_wbd_keep),
      .tt_binv         (tt_binv),
      .ri_ev_valid     (ri_ev_valid),
      .ri_ev_idx       (ri_ev_idx),
      .ri_ev_kind      (ri_ev_kind),
      .ri_ev_data      (ri_ev_data),
      .tt_need_rd      (tt_need_rd),
      .tt_need_wr      (tt_need_wr),
      .mi_rd_take_valid(mi_rd_take_valid),
      .mi_rd_take_idx  (mi_rd_take_idx),
      .mi_rd_done_valid(mi_rd_done_valid),
      .mi_rd_done_idx  (mi_rd_done_idx),
      .mi_wr_take_valid(mi_wr_take_valid),
      .mi_wr_take_idx  (mi_wr_take_idx),
      .mi_wr_done_valid(mi_wr_done_valid),
      .mi_wr_done_idx  (mi_wr_done_idx),
      .tt_rsp_valid    (tt_rsp_valid),
      .tt_rsp_idx      (tt_rsp_idx),
      .tt_rsp_op       (tt_rsp_op),
      .tt_rsp_dst      (tt_rsp_dst),
      .tt_rsp_addr     (tt_rsp_addr),
      .ro_take         (ro_take),
      .ro_sent_valid   (ro_sent_valid),
      .ro_sent_idx     (ro_sent_idx),
      .tt_used         (tt_used),
      .tt_binv_used    (tt_binv_used)
  );

  // reference of the table rules
  localparam int S_FREE = 0;
  localparam int S_NEW = 1;
  localparam int S_WAIT = 2;
  localparam int S_READY = 3;
  localparam int S_PIPE = 4;
  localparam int S_ACTIVE = 5;
  localparam int S_ERROR = 6;

  typedef struct {
    int st;
    longint seq;
    bit binv;
    bit [OP_W-1:0] op;
    bit [NODE_W-1:0] src;
    bit [ADDR_W-1:0] addr;
    bit [WAIT_W-1:0] kind;
    int rec;
    bit hold;
    bit [WAY_W-1:0] way;
    bit snp;
    int acks;
    bit owner;
    bit rd_clean;
    bit rd_need;
    bit rd_out;
    bit held;
    bit wr_need;
    bit wr_out;
    bit rsp_pend;
    bit [OP_W-1:0] rsp_op;
    bit rsp_taken;
    bit wb;
    bit wb_keep;
    bit exp_cack;
    bit exp_wbd;
  } entry_t;

  entry_t model[N];
  longint seq_next;
  int used_prev;
  int binv_used_prev;

  // surrounding unit models
  typedef struct {
    int idx;
    longint due;
  } pipe_t;

  typedef struct {
    int idx;
    int acks;
    longint due;
  } snoop_t;

  typedef struct {
    int idx;
    longint at;
  } sent_t;

  pipe_t pipe_q[$];
  snoop_t snoop_q[$];
  sent_t sender_q[$];
  int reads_out[$];
  int writes_out[$];
  bit [N-1:0] hold_hist[3];

  bit [ADDR_W-1:0] line_pool[LINES];
  longint now;
  bit iq_taken;
  bit cand_set_busy;

  // load profile
  int p_req;
  int p_bad;
  int p_hold;
  int p_binv;
  int p_snp;
  int binv_acks;
  int lines_used;
  int p_ev;
  int p_mem;
  int p_take;
  int p_sent;

  // results
  int passed;
  int failed;
  int cov_line_now;
  int cov_way_now;
  int cov_way_gone;
  int cov_entry_now;
  int cov_entry_free;
  int cov_wake_line;
  int cov_wake_way;
  int cov_wake_entry;
  int cov_collide;
  int cov_full;
  int cov_req_limit;
  int cov_err_line;
  int cov_binv_line;
  int cov_set_busy;
  int completions;
  int max_used;
  int max_binv;

  function automatic int chance(int percent);
    return ($urandom_range(99) < percent) ? 1 : 0;
  endfunction

  // rules of the table
  function automatic bit is_data_op(bit [OP_W-1:0] op);
    return op == RSP_DATA_S || op == RSP_DATA_E;
  endfunction

  function automatic bit done_of(int i);
    entry_t e = model[i];
    if (e.st != S_ACTIVE && e.st != S_ERROR) return 0;
    return !(e.snp || e.acks != 0 || e.rd_clean || e.rd_need || e.rd_out || e.wr_need ||
             e.wr_out || e.rsp_pend || e.rsp_taken || e.exp_cack || e.exp_wbd);
  endfunction

  function automatic bit live_of(int i);
    return model[i].st != S_FREE && !done_of(i);
  endfunction

  function automatic bit hold_of(int i);
    return model[i].st == S_ACTIVE && model[i].hold && !done_of(i);
  endfunction

  // an entry that holds a way of entry i's set and completes now
  function automatic bit set_holder_done(int i);
    for (int j = 0; j < N; j++) begin
      if (j != i && model[j].st == S_ACTIVE && model[j].hold && done_of(
              j
          ) && model[j].addr[SET_W-1:0] == model[i].addr[SET_W-1:0])
        return 1;
    end
    return 0;
  endfunction

  function automatic int free_idx();
    for (int i = 0; i < N; i++) if (model[i].st == S_FREE) return i;
    return -1;
  endfunction

  function automatic int request_count();
    int count = 0;
    for (int i = 0; i < N; i++) if (model[i].st != S_FREE && !model[i].binv) count++;
    return count;
  endfunction

  function automatic int oldest(int st);
    int pick = -1;
    for (int i = 0; i < N; i++) begin
      if (model[i].st == st && (pick < 0 || model[i].seq < model[pick].seq)) pick = i;
    end
    return pick;
  endfunction

  function automatic int candidate();
    int pick = oldest(S_READY);
    if (pick < 0) pick = oldest(S_NEW);
    return pick;
  endfunction

  // an active entry on the line of any age, or an older waiting one; lowest index first
  function automatic int blocker(int c);
    for (int j = 0; j < N; j++) begin
      if (j == c || model[j].addr != model[c].addr) continue;
      if (model[j].st == S_ACTIVE) return j;
      if ((model[j].st == S_WAIT || model[j].st == S_READY) && model[j].seq < model[c].seq)
        return j;
    end
    return -1;
  endfunction

  function automatic bit rsp_ready(int i);
    entry_t e = model[i];
    return e.rsp_pend && !e.snp && e.acks == 0 && (e.held || !is_data_op(e.rsp_op));
  endfunction

  // the oldest ready single-flit response, else the oldest ready line grant
  function automatic int rsp_pick();
    int pick = -1;
    bit short_pick = 0;
    for (int i = 0; i < N; i++) begin
      bit short_rsp;
      if (!rsp_ready(i)) continue;
      short_rsp = model[i].rsp_op != RSP_DATA_S && model[i].rsp_op != RSP_DATA_E;
      if (pick < 0 || (short_rsp && !short_pick) ||
          (short_rsp == short_pick && model[i].seq < model[pick].seq)) begin
        pick = i;
        short_pick = short_rsp;
      end
    end
    return pick;
  endfunction

  function automatic bit alloc_ready();
    return free_idx() >= 0 && request_count() < TT_REQ_MAX && !dr_binv_valid;
  endfunction

  // checks
  task automatic check(bit ok, string what);
    if (ok) begin
      passed++;
    end else begin
      failed++;
      if (failed <= 20) $error("cycle %0d: %s", now, what);
    end
  endtask

  task automatic check_outputs();
    int c;
    int f;
    int r;
    int b;
    bit [N-1:0] live_vec;
    bit [N-1:0] hold_vec;

    check(tt_alloc_ready === alloc_ready(), $sformatf(
          "tt_alloc_ready %b, expected %b", tt_alloc_ready, alloc_ready()));

    c = candidate();
    check(tt_cand_valid === (c >= 0), $sformatf(
          "tt_cand_valid %b, expected candidate %0d", tt_cand_valid, c));
    if (c >= 0 && tt_cand_valid === 1'b1) begin
      b = blocker(c);
      check(tt_cand_idx === c[TT_IDX_W-1:0], $sformatf("candidate %0d, expected %0d", tt_cand_idx, c
            ));
      check({tt_cand_op, tt_cand_src, tt_cand_addr} === {model[c].op, model[c].src, model[c].addr},
            $sformatf("candidate %0d fields", c));
      check(tt_cand_blocked === (b >= 0), $sformatf(
            "candidate %0d blocked %b, expected blocker %0d", c, tt_cand_blocked, b));
      check(tt_cand_set_busy === cand_set_busy, $sformatf(
            "candidate %0d set busy %b, expected %b", c, tt_cand_set_busy, cand_set_busy));
    end

    f = free_idx();
    check(tt_free_valid === (f >= 0), "tt_free_valid");
    if (f >= 0)
      check(tt_free_idx === f[TT_IDX_W-1:0], $sformatf(
            "tt_free_idx %0d, expected %0d", tt_free_idx, f));

    for (int i = 0; i < N; i++) begin
      live_vec[i] = live_of(i);
      hold_vec[i] = hold_of(i);
    end
    check(tt_live === live_vec, $sformatf("tt_live %h, expected %h", tt_live, live_vec));
    check(tt_way_hold === hold_vec, $sformatf("tt_way_hold %h, expected %h", tt_way_hold, hold_vec
          ));

    for (int i = 0; i < N; i++) begin
      entry_t e = model[i];
      check(tt_need_rd[i] === e.rd_need && tt_need_wr[i] === e.wr_need, $sformatf(
            "entry %0d memory jobs %b%b, expected %b%b",
            i,
            tt_need_rd[i],
            tt_need_wr[i],
            e.rd_need,
            e.wr_need
            ));
      if (hold_vec[i]) begin
        check(
            tt_way_all[i*WAY_W+:WAY_W] === e.way && tt_set_all[i*SET_W+:SET_W] === e.addr[SET_W-1:0],
            $sformatf("entry %0d set and way", i));
      end
      if (live_vec[i]) begin
        check(
            tt_addr_all[i*ADDR_W+:ADDR_W] === e.addr && tt_src_all[i*NODE_W+:NODE_W] === e.src &&
                  tt_binv[i] === e.binv,
            $sformatf("entry %0d address, source or kind", i));
        check(
            {tt_exp_ack[i], tt_exp_data[i], tt_exp_cack[i], tt_exp_wbd[i], tt_wbd_keep[i]} ===
              {e.acks != 0, e.owner, e.exp_cack, e.exp_wbd, e.wb_keep},
            $sformatf(
            "entry %0d expectations %b%b%b%b%b, expected %b%b%b%b%b",
            i,
            tt_exp_ack[i],
            tt_exp_data[i],
            tt_exp_cack[i],
            tt_exp_wbd[i],
            tt_wbd_keep[i],
            e.acks != 0,
            e.owner,
            e.exp_cack,
            e.exp_wbd,
            e.wb_keep
            ));
      end
    end

    r = rsp_pick();
    check(tt_rsp_valid === (r >= 0), $sformatf(
          "tt_rsp_valid %b, expected offer %0d", tt_rsp_valid, r));
    if (r >= 0 && tt_rsp_valid === 1'b1) begin
      check(
          {tt_rsp_idx, tt_rsp_op, tt_rsp_dst, tt_rsp_addr} ===
            {r[TT_IDX_W-1:0], model[r].rsp_op, model[r].src, model[r].addr},
          $sformatf(
          "response offer %0d op %0d, expected %0d op %0d",
          tt_rsp_idx,
          tt_rsp_op,
          r,
          model[r].rsp_op
          ));
    end

    check(int'(tt_used) == used_prev && int'(tt_binv_used) == binv_used_prev, $sformatf(
          "occupancy %0d %0d, expected %0d %0d", tt_used, tt_binv_used, used_prev, binv_used_prev));
  endtask

  // stimulus of one cycle, from the reference state
  task automatic idle_inputs();
    dr_d0_go = 0;
    dr_d0_wait = 0;
    dr_set_busy = '0;
    dr_d4_valid = 0;
    dr_d4_idx = '0;
    dr_d4_wait = 0;
    dr_d4_wait_kind = WAIT_LINE;
    dr_d4_wait_rec = '0;
    dr_d4_err = 0;
    dr_d4_way = '0;
    dr_d4_hold_way = 0;
    dr_d4_snp = 0;
    dr_d4_snp_data = 0;
    dr_d4_rd = 0;
    dr_d4_rd_clean = 0;
    dr_d4_rsp = 0;
    dr_d4_rsp_op = '0;
    dr_d4_wb = 0;
    dr_d4_wb_keep = 0;
    dr_binv_valid = 0;
    dr_binv_idx = '0;
    dr_binv_addr = '0;
    dr_binv_data = 0;
    sn_cnt_valid = 0;
    sn_cnt_idx = '0;
    sn_cnt_acks = '0;
    ri_ev_valid = 0;
    ri_ev_idx = '0;
    ri_ev_kind = RI_EV_ACK;
    ri_ev_data = 0;
    mi_rd_take_valid = 0;
    mi_rd_take_idx = '0;
    mi_rd_done_valid = 0;
    mi_rd_done_idx = '0;
    mi_wr_take_valid = 0;
    mi_wr_take_idx = '0;
    mi_wr_done_valid = 0;
    mi_wr_done_idx = '0;
    ro_take = 0;
    ro_sent_valid = 0;
    ro_sent_idx = '0;
  endtask

  function automatic int pick_from(int list[$]);
    if (list.size() == 0) return -1;
    return list[$urandom_range(list.size()-1)];
  endfunction

  // victim: another line of the set with no active entry
  function automatic int victim_line(bit [ADDR_W-1:0] addr);
    int options[$];
    for (int l = 0; l < LINES; l++) begin
      bit busy = 0;
      if (line_pool[l] == addr || line_pool[l][SET_W-1:0] != addr[SET_W-1:0]) continue;
      for (int j = 0; j < N; j++)
      if (model[j].st == S_ACTIVE && model[j].addr == line_pool[l]) busy = 1;
      if (!busy) options.push_back(l);
    end
    return pick_from(options);
  endfunction

  task automatic drive_d4();
    int idx;
    entry_t e;
    bit read;
    int roll;
    if (pipe_q.size() == 0 || pipe_q[0].due != now) return;
    idx = pipe_q[0].idx;
    e = model[idx];
    read = e.op == REQ_RD_SHARED || e.op == REQ_RD_UNIQUE || e.op == REQ_CLEAN_UNIQUE;
    dr_d4_valid = 1;
    dr_d4_idx = idx[TT_IDX_W-1:0];
    roll = $urandom_range(99);

    // resource waits
    if (read && roll < 12) begin
      int holders[$];
      for (int j = 0; j < N; j++) begin
        if (hold_hist[2][j] && model[j].addr[SET_W-1:0] == e.addr[SET_W-1:0]) holders.push_back(j);
      end
      if (holders.size() != 0 || chance(20)) begin
        int rec = (holders.size() != 0) ? pick_from(holders) : $urandom_range(N - 1);
        dr_d4_wait = 1;
        dr_d4_wait_kind = WAIT_WAY;
        dr_d4_wait_rec = rec[TT_IDX_W-1:0];
        return;
      end
    end
    // with the table full, a release in this cycle is the case to reach
    if (read && free_idx() < 0 && roll < 90) begin
      bit releasing = 0;
      for (int j = 0; j < N; j++) releasing |= done_of(j);
      if (releasing || roll < 40) begin
        dr_d4_wait = 1;
        dr_d4_wait_kind = WAIT_ENTRY;
        dr_d4_wait_rec = $urandom_range(N - 1);
        return;
      end
    end
    if (read && roll < 14 && chance(15)) begin
      dr_d4_wait = 1;
      dr_d4_wait_kind = WAIT_ENTRY;
      dr_d4_wait_rec = $urandom_range(N - 1);
      return;
    end

    // refused by the owner check
    if (read && chance(5)) begin
      dr_d4_err = 1;
      dr_d4_hold_way = 1;
      dr_d4_way = $urandom_range(7);
      return;
    end

    dr_d4_way = $urandom_range(7);
    dr_d4_rsp = 1;
    case (e.op)
      REQ_WRITE_BACK: begin
        dr_d4_rsp_op = RSP_WB_GO;
        dr_d4_wb = 1;
        dr_d4_wb_keep = chance(50);
        dr_d4_hold_way = !dr_d4_wb_keep && chance(50);
      end
      REQ_EVICT: begin
        dr_d4_rsp_op   = RSP_EVICT_ACK;
        dr_d4_hold_way = chance(50);
      end
      default: begin
        int found = $urandom_range(3);
        dr_d4_hold_way = 1;
        if (found == 0) begin
          // miss or shared hit
          dr_d4_rd = 1;
          dr_d4_rsp_op = (e.op == REQ_RD_SHARED && chance(50)) ? RSP_DATA_S : RSP_DATA_E;
          dr_d4_snp = e.op != REQ_RD_SHARED && chance(40);
        end else if (found == 1) begin
          // owner elsewhere
          dr_d4_snp = 1;
          dr_d4_snp_data = 1;
          dr_d4_rd_clean = 1;
          dr_d4_rsp_op = (e.op == REQ_RD_SHARED) ? RSP_DATA_S : RSP_DATA_E;
        end else if (found == 2 && e.op == REQ_CLEAN_UNIQUE) begin
          dr_d4_snp = chance(70);
          dr_d4_rsp_op = RSP_GRANT_E;
        end else begin
          dr_d4_rd = 1;
          dr_d4_rsp_op = RSP_DATA_E;
        end

        // a miss in a full set gives a victim to back-invalidate
        if (dr_d4_rd && !dr_d4_snp && free_idx() >= 0 && chance(p_binv)) begin
          int l = victim_line(e.addr);
          if (l >= 0) begin
            dr_binv_valid = 1;
            dr_binv_idx   = free_idx();
            dr_binv_addr  = line_pool[l];
            dr_binv_data  = chance(40);
          end
        end
      end
    endcase
  endtask

  // Only the candidate's bit of dr_set_busy follows the lookups in flight. The others are random,
  // so a pick of the wrong bit shows.
  task automatic drive_d0();
    int c = candidate();
    dr_set_busy   = N'($urandom);
    cand_set_busy = 0;
    if (c < 0) return;
    foreach (pipe_q[k]) begin
      if (model[pipe_q[k].idx].addr[SET_W-1:0] == model[c].addr[SET_W-1:0]) cand_set_busy = 1;
    end
    dr_set_busy[c] = cand_set_busy;
    if (cand_set_busy) cov_set_busy++;
    if (cand_set_busy || chance(p_hold)) return;
    if (blocker(c) >= 0) dr_d0_wait = 1;
    else dr_d0_go = 1;
  endtask

  task automatic drive_snoop();
    if (snoop_q.size() == 0 || snoop_q[0].due > now) return;
    if (!chance(p_snp)) return;
    sn_cnt_valid = 1;
    sn_cnt_idx   = snoop_q[0].idx[TT_IDX_W-1:0];
    sn_cnt_acks  = snoop_q[0].acks[ACK_W-1:0];
  endtask

  // at most one event of each kind; the entry of one is often reused for the others
  task automatic drive_jobs();
    int acks[$];
    int cacks[$];
    int wbds[$];
    int reads[$];
    int writes[$];
    int focus = -1;
    int pick;

    for (int i = 0; i < N; i++) begin
      if (model[i].acks != 0) acks.push_back(i);
      if (model[i].exp_cack) cacks.push_back(i);
      if (model[i].exp_wbd) wbds.push_back(i);
      if (model[i].rd_need) reads.push_back(i);
      if (model[i].wr_need) writes.push_back(i);
    end

    if (chance(p_ev)) begin
      case ($urandom_range(
          2
      ))
        0: pick = pick_from(acks);
        1: pick = pick_from(cacks);
        default: pick = pick_from(wbds);
      endcase
      if (pick < 0) pick = pick_from(acks);
      if (pick >= 0) begin
        focus = pick;
        ri_ev_valid = 1;
        ri_ev_idx = pick[TT_IDX_W-1:0];
        if (model[pick].acks != 0) begin
          ri_ev_kind = RI_EV_ACK;
          ri_ev_data = model[pick].owner && chance(50);
        end else if (model[pick].exp_cack) begin
          ri_ev_kind = RI_EV_COMP_ACK;
        end else begin
          ri_ev_kind = RI_EV_WB_DATA;
          ri_ev_data = model[pick].wb_keep && chance(60);
        end
      end
    end

    if (chance(p_mem)) begin
      pick = (focus >= 0 && model[focus].rd_need) ? focus : pick_from(reads);
      if (pick >= 0) begin
        mi_rd_take_valid = 1;
        mi_rd_take_idx   = pick[TT_IDX_W-1:0];
      end
    end
    if (chance(p_mem)) begin
      pick = (focus >= 0 && model[focus].wr_need) ? focus : pick_from(writes);
      if (pick >= 0) begin
        mi_wr_take_valid = 1;
        mi_wr_take_idx   = pick[TT_IDX_W-1:0];
      end
    end
    if (reads_out.size() != 0 && chance(p_mem)) begin
      int k = $urandom_range(reads_out.size() - 1);
      foreach (reads_out[j]) if (reads_out[j] == focus) k = j;
      mi_rd_done_valid = 1;
      mi_rd_done_idx   = reads_out[k][TT_IDX_W-1:0];
      reads_out.delete(k);
    end
    if (writes_out.size() != 0 && chance(p_mem)) begin
      int k = $urandom_range(writes_out.size() - 1);
      foreach (writes_out[j]) if (writes_out[j] == focus) k = j;
      mi_wr_done_valid = 1;
      mi_wr_done_idx   = writes_out[k][TT_IDX_W-1:0];
      writes_out.delete(k);
    end

    if (rsp_pick() >= 0 && chance(p_take)) ro_take = 1;
    if (sender_q.size() != 0 && sender_q[0].at + 2 <= now && chance(p_sent)) begin
      ro_sent_valid = 1;
      ro_sent_idx   = sender_q[0].idx[TT_IDX_W-1:0];
      sender_q.pop_front();
    end
  endtask

  // the reference takes every event of the cycle at the edge
  task automatic model_step();
    entry_t next[N];
    bit done[N];
    bit any_release = 0;
    bit any_free = free_idx() >= 0;
    int c = candidate();
    int r = rsp_pick();
    int f = free_idx();
    int hits[N];
    int used = 0;
    int binv_used = 0;

    for (int i = 0; i < N; i++) begin
      done[i] = done_of(i);
      any_release |= done[i];
      hits[i] = 0;
      if (model[i].st != S_FREE) used++;
      if (model[i].st != S_FREE && model[i].binv) binv_used++;
    end
    next = model;

    // allocation
    if (iq_valid && alloc_ready()) begin
      next[f] = '{default: 0};
      next[f].st = iq_bad ? S_ERROR : S_NEW;
      next[f].seq = seq_next++;
      next[f].op = iq_op;
      next[f].src = iq_src;
      next[f].addr = iq_addr;
      next[f].rsp_pend = iq_bad;
      next[f].rsp_op = RSP_ERR;
      iq_taken = 1;
    end
    if (dr_binv_valid) begin
      int b = dr_binv_idx;
      next[b] = '{default: 0};
      next[b].st = S_ACTIVE;
      next[b].seq = seq_next++;
      next[b].binv = 1;
      next[b].addr = dr_binv_addr;
      next[b].snp = 1;
      next[b].owner = dr_binv_data;
      snoop_q.push_back('{b, dr_binv_data ? 1 : $urandom_range(1, binv_acks),
                        now + $urandom_range(1, 4)});
      foreach (model[j]) begin
        if (j != b && model[j].addr == dr_binv_addr &&
            (model[j].st == S_WAIT || model[j].st == S_READY || model[j].st == S_NEW)) begin
          cov_binv_line++;
        end
      end
    end

    // D0
    if (dr_d0_go) begin
      next[c].st = S_PIPE;
      pipe_q.push_back('{c, now + D0_TO_D4});
    end
    if (dr_d0_wait) begin
      int b = blocker(c);
      if (done[b]) begin
        next[c].st = S_READY;
        cov_line_now++;
      end else begin
        next[c].st   = S_WAIT;
        next[c].kind = WAIT_LINE;
        next[c].rec  = b;
      end
      if (model[b].st == S_ACTIVE && model[b].rsp_op == RSP_ERR && !model[b].binv) cov_err_line++;
    end

    // wake-ups
    for (int i = 0; i < N; i++) begin
      if (model[i].st != S_WAIT) continue;
      if (model[i].kind == WAIT_ENTRY ? any_release :
          model[i].kind == WAIT_WAY ? (done[model[i].rec] || set_holder_done(
              i
          )) : done[model[i].rec]) begin
        next[i].st = S_READY;
        case (model[i].kind)
          WAIT_LINE: cov_wake_line++;
          WAIT_WAY:  cov_wake_way++;
          default:   cov_wake_entry++;
        endcase
      end
    end

    // D4
    if (dr_d4_valid) begin
      int i = dr_d4_idx;
      pipe_q.pop_front();
      if (dr_d4_wait) begin
        bit woken;
        if (dr_d4_wait_kind == WAIT_ENTRY) begin
          woken = any_release || any_free;
          if (any_release && !any_free) cov_entry_now++;
          if (any_free) cov_entry_free++;
        end else begin
          // The holder named at D3 may have completed since, or been freed and taken again.
          woken = !hold_of(dr_d4_wait_rec) || set_holder_done(i);
          if (done[dr_d4_wait_rec] && model[dr_d4_wait_rec].hold) cov_way_now++;
          else if (woken) cov_way_gone++;
        end
        next[i].st   = woken ? S_READY : S_WAIT;
        next[i].kind = dr_d4_wait_kind;
        next[i].rec  = dr_d4_wait_rec;
      end else begin
        // a refused request keeps its line busy until its ERR is sent
        next[i].st = S_ACTIVE;
        next[i].hold = dr_d4_hold_way;
        next[i].way = dr_d4_way;
        next[i].rsp_pend = 1;
        if (dr_d4_err) begin
          next[i].rsp_op = RSP_ERR;
        end else begin
          next[i].rsp_op = dr_d4_rsp_op;
          next[i].snp = dr_d4_snp;
          next[i].owner = dr_d4_snp_data;
          next[i].rd_clean = dr_d4_rd_clean;
          next[i].rd_need = dr_d4_rd;
          next[i].wb = dr_d4_wb;
          next[i].wb_keep = dr_d4_wb_keep;
          if (dr_d4_snp) begin
            snoop_q.push_back(
                '{i, dr_d4_snp_data ? 1 : ($urandom_range(9) == 0 ? 63 : $urandom_range(1, 4)),
                now + 1 + $urandom_range(3)});
          end
        end
      end
    end

    // snoop count
    if (sn_cnt_valid) begin
      int i = sn_cnt_idx;
      next[i].snp  = 0;
      next[i].acks = sn_cnt_acks;
      snoop_q.pop_front();
      hits[i]++;
    end

    // answers
    if (ri_ev_valid) begin
      int i = ri_ev_idx;
      hits[i]++;
      case (ri_ev_kind)
        RI_EV_ACK: begin
          next[i].acks = model[i].acks - 1;
          next[i].rd_clean = 0;
          if (ri_ev_data) begin
            next[i].held = 1;
            next[i].wr_need = 1;
          end else if (model[i].rd_clean) begin
            next[i].rd_need = 1;
          end
        end
        RI_EV_COMP_ACK: next[i].exp_cack = 0;
        default: begin
          next[i].exp_wbd = 0;
          if (ri_ev_data) next[i].wr_need = 1;
        end
      endcase
    end

    // memory
    if (mi_rd_take_valid) begin
      int i = mi_rd_take_idx;
      next[i].rd_need = 0;
      next[i].rd_out  = 1;
      reads_out.push_back(i);
      hits[i]++;
    end
    if (mi_rd_done_valid) begin
      int i = mi_rd_done_idx;
      next[i].rd_out = 0;
      next[i].held   = 1;
      hits[i]++;
    end
    if (mi_wr_take_valid) begin
      int i = mi_wr_take_idx;
      next[i].wr_need = 0;
      next[i].wr_out  = 1;
      writes_out.push_back(i);
      hits[i]++;
    end
    if (mi_wr_done_valid) begin
      int i = mi_wr_done_idx;
      next[i].wr_out = 0;
      hits[i]++;
    end

    // responses
    if (ro_take) begin
      next[r].rsp_pend  = 0;
      next[r].rsp_taken = 1;
      sender_q.push_back('{r, now});
      hits[r]++;
    end
    if (ro_sent_valid) begin
      int i = ro_sent_idx;
      next[i].rsp_taken = 0;
      if (model[i].rsp_op inside {RSP_DATA_S, RSP_DATA_E, RSP_GRANT_E}) next[i].exp_cack = 1;
      if (model[i].wb) next[i].exp_wbd = 1;
      hits[i]++;
    end

    // completion
    for (int i = 0; i < N; i++) begin
      if (done[i]) begin
        next[i].st = S_FREE;
        completions++;
      end
      if (hits[i] > 1) cov_collide++;
    end

    if (f < 0) cov_full++;
    if (used > max_used) max_used = used;
    if (binv_used > max_binv) max_binv = binv_used;
    if (request_count() == TT_REQ_MAX && iq_valid) cov_req_limit++;

    hold_hist[2] = hold_hist[1];
    hold_hist[1] = hold_hist[0];
    for (int i = 0; i < N; i++) hold_hist[0][i] = hold_of(i);
    used_prev = used;
    binv_used_prev = binv_used;
    model = next;
  endtask

  task automatic new_request();
    if (iq_taken) iq_valid = 0;
    iq_taken = 0;
    if (iq_valid || !chance(p_req)) return;
    iq_valid = 1;
    iq_src = $urandom_range(63);
    iq_op = $urandom_range(4);
    iq_addr = line_pool[$urandom_range(lines_used-1)];
    iq_bad = chance(p_bad);
  endtask

  task automatic model_reset();
    for (int i = 0; i < N; i++) model[i] = '{default: 0};
    seq_next = 0;
    used_prev = 0;
    binv_used_prev = 0;
    pipe_q.delete();
    snoop_q.delete();
    sender_q.delete();
    reads_out.delete();
    writes_out.delete();
    hold_hist[0] = '0;
    hold_hist[1] = '0;
    hold_hist[2] = '0;
    iq_valid = 0;
    iq_taken = 0;
  endtask

  task automatic set_profile(int phase);
    case (phase)
      // light traffic, quick answers
      0: begin
        p_req = 30;
        p_bad = 10;
        p_hold = 10;
        p_binv = 20;
        p_snp = 70;
        binv_acks = 4;
        lines_used = 16;
        p_ev = 70;
        p_mem = 60;
        p_take = 80;
        p_sent = 80;
      end
      // a full table: slow answers and many back-invalidations
      1: begin
        p_req = 90;
        p_bad = 5;
        p_hold = 5;
        p_binv = 90;
        p_snp = 20;
        binv_acks = 40;
        lines_used = LINES;
        p_ev = 8;
        p_mem = 20;
        p_take = 30;
        p_sent = 40;
      end
      // everything at once, for collisions on one entry
      default: begin
        p_req = 70;
        p_bad = 5;
        p_hold = 20;
        p_binv = 40;
        p_snp = 90;
        binv_acks = 4;
        lines_used = 8;
        p_ev = 90;
        p_mem = 90;
        p_take = 90;
        p_sent = 90;
      end
    endcase
  endtask

  initial begin
    passed = 0;
    failed = 0;
    now = 0;
    completions = 0;
    for (int t = 0; t < TAGS_USED; t++) begin
      bit [ADDR_W-SET_W-1:0] tag;
      tag = {$urandom, $urandom};
      for (int s = 0; s < SETS_USED; s++) line_pool[t*SETS_USED+s] = {tag, s[SET_W-1:0]};
    end
    iq_src  = '0;
    iq_op   = '0;
    iq_addr = '0;
    iq_bad  = 0;
    idle_inputs();
    model_reset();
    set_profile(0);

    rst_n = 0;
    repeat (3) @(posedge clk);
    @(negedge clk);
    rst_n = 1;

    for (now = 0; now < CYCLES; now++) begin
      @(negedge clk);
      if (now % 1000 == 0) set_profile((now / 1000) % 3);

      // reset in mid-traffic: everything is lost, and a request waits in the first cycle after
      if (now == RESET_AT) begin
        rst_n = 0;
        idle_inputs();
        model_reset();
        repeat (2) @(negedge clk);
        rst_n = 1;
        iq_valid = 1;
        iq_src = 6'd7;
        iq_op = REQ_RD_SHARED;
        iq_addr = line_pool[0];
        iq_bad = 0;
      end

      idle_inputs();
      drive_d4();
      new_request();
      drive_d0();
      drive_snoop();
      drive_jobs();
      #1;
      check_outputs();
      model_step();
    end

    // every wait kind must have been released in its decision cycle and woken later
    check(cov_line_now > 0, "no line wait released in its decision cycle");
    check(cov_way_now > 0, "no way wait released in its decision cycle");
    check(cov_way_gone > 0, "no way wait on a record that no longer holds a way");
    check(cov_entry_now > 0, "no entry wait released in its decision cycle");
    check(cov_entry_free > 0, "no entry wait decided while an entry was free");
    check(cov_wake_line > 0 && cov_wake_way > 0 && cov_wake_entry > 0, "a wait kind never woke");
    check(cov_collide > 0, "no two events on one entry in one cycle");
    check(cov_full > 0, "the table never filled");
    check(cov_req_limit > 0, "the request limit never held a request back");
    check(cov_err_line > 0, "no request waited behind a refused one");
    check(cov_binv_line > 0, "no back-invalidation of a line with a waiting request");
    check(cov_set_busy > 0, "no candidate held by a lookup of its set");

    $display("completions %0d, line waits released at once %0d, way %0d and %0d, entry %0d and %0d",
             completions, cov_line_now, cov_way_now, cov_way_gone, cov_entry_now, cov_entry_free);
    $display("wake-ups line %0d, way %0d, entry %0d, collisions %0d, full table cycles %0d",
             cov_wake_line, cov_wake_way, cov_wake_entry, cov_collide, cov_full);
    $display("most entries in use %0d, most back-invalidations %0d", max_used, max_binv);
    if (failed != 0) $fatal(1, "%0d passed, %0d failed", passed, failed);
    $display("%0d passed, %0d failed", passed, failed);
    $finish;
  end

endmodule
