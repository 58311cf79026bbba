module tb_home_dir_bench #(
    parameter int SETS = 256,
    parameter int WAYS = 8,
    parameter string NAME = "256x8",
    parameter int CYCLES = 50000
) (
    input  logic clk,
    output int   passed,
    output int   failed,
    output logic done
);
  import tb_home_dir_pkg::*;

  localparam int ENTRIES = 32;
  localparam int IDX_W = 5;
  localparam int SET_W = $clog2(SETS);
  localparam int WAY_W = $clog2(WAYS);
  localparam int TAG_W = 40 - SET_W;
  localparam int WORD_W = 128;
  localparam int VALID_BIT = 127;
  localparam int EXCL_BIT = 126;
  localparam int TAG_LO = 64;
  localparam int FLOP_BITS = 4096;
  localparam int DRAIN_MAX = 20000;
  localparam int REPORT_MAX = 20;

  // the model transaction table's entry states
  typedef enum int {
    FREE,
    NEW,
    WAIT,
    READY,
    PIPE,
    ACTIVE,
    ERROR
  } state_t;

  typedef struct {
    int op;
    int src;
    bit [39:0] addr;
    int life;
  } request_t;

  logic rst_n;

  // model transaction table outputs
  logic tt_cand_valid;
  logic [IDX_W-1:0] tt_cand_idx;
  logic [2:0] tt_cand_op;
  logic [5:0] tt_cand_src;
  logic [39:0] tt_cand_addr;
  logic tt_cand_blocked;
  logic tt_cand_set_busy;
  logic [ENTRIES-1:0] tt_way_hold;
  logic [ENTRIES*SET_W-1:0] tt_set_all;
  logic [ENTRIES*WAY_W-1:0] tt_way_all;
  logic tt_free_valid;
  logic [IDX_W-1:0] tt_free_idx;

  // directory pipeline outputs
  logic dr_d0_go;
  logic dr_d0_wait;
  logic [ENTRIES-1:0] dr_set_busy;
  logic dr_d4_valid;
  logic [IDX_W-1:0] dr_d4_idx;
  logic dr_d4_wait;
  logic [1:0] dr_d4_wait_kind;
  logic [IDX_W-1:0] dr_d4_wait_rec;
  logic dr_d4_err;
  logic [WAY_W-1:0] dr_d4_way;
  logic dr_d4_hold_way;
  logic dr_d4_snp;
  logic dr_d4_snp_data;
  logic dr_d4_rd;
  logic dr_d4_rd_clean;
  logic dr_d4_rsp;
  logic [2:0] dr_d4_rsp_op;
  logic dr_d4_wb;
  logic dr_d4_wb_keep;
  logic dr_binv_valid;
  logic [IDX_W-1:0] dr_binv_idx;
  logic [39:0] dr_binv_addr;
  logic dr_binv_data;
  logic dr_snp_valid;
  logic [IDX_W-1:0] dr_snp_idx;
  logic [2:0] dr_snp_op;
  logic [63:0] dr_snp_mask;
  logic [39:0] dr_snp_addr;
  logic dr_sf_en;
  logic [WAYS-1:0] dr_sf_we;
  logic [SET_W-1:0] dr_sf_addr;
  logic [WORD_W-1:0] dr_sf_wdata;
  logic [WAYS*WORD_W-1:0] sf_rdata;
  logic dr_init_done;
  logic dr_retry_line;
  logic dr_retry_res;
  logic dr_err_valid;
  logic [5:0] dr_err_src;
  logic [2:0] dr_err_op;
  logic [39:0] dr_err_addr;

  bn_home_dir #(
      .SETS(SETS),
      .WAYS(WAYS)
  ) u_dut (
      .clk             (clk),
      .rst_n           (rst_n),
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
      .dr_snp_valid    (dr_snp_valid),
      .dr_snp_idx      (dr_snp_idx),
      .dr_snp_op       (dr_snp_op),
      .dr_snp_mask     (dr_snp_mask),
      .dr_snp_addr     (dr_snp_addr),
      .dr_sf_en        (dr_sf_en),
      .dr_sf_we        (dr_sf_we),
      .dr_sf_addr      (dr_sf_addr),
      .dr_sf_wdata     (dr_sf_wdata),
      .sf_rdata        (sf_rdata),
      .dr_init_done    (dr_init_done),
      .dr_retry_line   (dr_retry_line),
      .dr_retry_res    (dr_retry_res),
      .dr_err_valid    (dr_err_valid),
      .dr_err_src      (dr_err_src),
      .dr_err_op       (dr_err_op),
      .dr_err_addr     (dr_err_addr)
  );

  bn_home_sf #(
      .SETS(SETS),
      .WAYS(WAYS)
  ) u_sf (
      .clk        (clk),
      .dr_sf_en   (dr_sf_en),
      .dr_sf_we   (dr_sf_we),
      .dr_sf_addr (dr_sf_addr),
      .dr_sf_wdata(dr_sf_wdata),
      .sf_rdata   (sf_rdata)
  );

  // the table's pick of the candidate's bit
  assign tt_cand_set_busy = dr_set_busy[tt_cand_idx];

  // model transaction table
  state_t entry_state[ENTRIES];
  bit entry_binv[ENTRIES];
  int entry_op[ENTRIES];
  int entry_src[ENTRIES];
  bit [39:0] entry_addr[ENTRIES];
  longint entry_age[ENTRIES];
  bit entry_hold[ENTRIES];
  int entry_way[ENTRIES];
  int entry_life[ENTRIES];
  int entry_next_life[ENTRIES];
  int entry_wait_kind[ENTRIES];
  int entry_wait_rec[ENTRIES];
  longint serial;
  request_t arrivals[$];

  // knobs of the running phase
  int capacity;
  int kept;
  int life_min;
  int life_max;
  int binv_life_min;
  int binv_life_max;

  // lookups in D1 to D4 as the pipeline contract places them
  bit stage_valid[1:4];
  int stage_idx[1:4];
  bit busy_d4[];
  int holder_d4[];

  // sequential directory, victim pointer and the filter as written
  dir_way_t ref_dir[SETS][WAYS];
  int ref_pointer;
  logic [WORD_W-1:0] shadow[WAYS][SETS];
  logic [WORD_W-1:0] ram_copy[WAYS][SETS];
  event peek_event;

  // init walk
  int cycles_run;
  bit walk_seen[SETS];
  int walk_writes;
  bit init_checked;

  // results
  int rows[NUM_ROWS];
  int lookups;
  int go_count;
  bit last_binv;
  int reports;

  function automatic void check(bit ok, string what);
    if (ok) begin
      passed++;
    end else begin
      failed++;
      if (reports < REPORT_MAX) $display("[%s] error at %0t: %s", NAME, $time, what);
      reports++;
    end
  endfunction

  function automatic int set_of(bit [39:0] addr);
    return int'(addr[SET_W-1:0]);
  endfunction

  function automatic bit [63:0] tag_of(bit [39:0] addr);
    return 64'(addr >> SET_W);
  endfunction

  function automatic dir_way_t decode(logic [WORD_W-1:0] word);
    dir_way_t way;
    way = '0;
    way.valid = word[VALID_BIT];
    if (way.valid) begin
      way.excl = word[EXCL_BIT];
      way.tag  = 64'(word[TAG_LO+:TAG_W]);
      way.vec  = word[63:0];
    end
    return way;
  endfunction

  function automatic bit same_way(logic [WORD_W-1:0] word, dir_way_t way);
    dir_way_t seen;
    if ($isunknown(word[VALID_BIT])) return 1'b0;
    seen = decode(word);
    if (!way.valid) return !seen.valid;
    return seen == way && !$isunknown(word[TAG_LO+TAG_W-1:0]);
  endfunction

  function automatic int random_range(int low, int high);
    if (high <= low) return low;
    return low + int'($urandom_range(high - low));
  endfunction

  function automatic bit live(int e);
    return entry_state[e] != FREE;
  endfunction

  function automatic int request_entries();
    int count = 0;
    for (int e = 0; e < ENTRIES; e++) begin
      if (live(e) && !entry_binv[e]) count++;
    end
    return count;
  endfunction

  // D0 candidate: the oldest READY entry, else the oldest NEW one
  function automatic int candidate();
    int best = -1;
    for (int e = 0; e < ENTRIES; e++) begin
      if (entry_state[e] == READY && (best < 0 || entry_age[e] < entry_age[best])) best = e;
    end
    if (best >= 0) return best;
    for (int e = 0; e < ENTRIES; e++) begin
      if (entry_state[e] == NEW && (best < 0 || entry_age[e] < entry_age[best])) best = e;
    end
    return best;
  endfunction

  // lowest-index entry that blocks entry c on its line, -1 when none
  function automatic int line_blocker(int c);
    for (int e = 0; e < ENTRIES; e++) begin
      if (e != c && live(e) && entry_addr[e] == entry_addr[c]) begin
        if (entry_state[e] == ACTIVE) return e;
        if ((entry_state[e] == WAIT || entry_state[e] == READY) && entry_age[e] < entry_age[c]) begin
          return e;
        end
      end
    end
    return -1;
  endfunction

  function automatic bit holds(int e, int set);
    return (entry_state[e] == ACTIVE || entry_state[e] == ERROR) && entry_hold[e] &&
        set_of(entry_addr[e]) == set;
  endfunction

  function automatic bit pipe_idle();
    return !stage_valid[1] && !stage_valid[2] && !stage_valid[3] && !stage_valid[4];
  endfunction

  function automatic bit table_idle();
    for (int e = 0; e < ENTRIES; e++) begin
      if (live(e)) return 1'b0;
    end
    return 1'b1;
  endfunction

  function automatic void clear_model();
    for (int e = 0; e < ENTRIES; e++) begin
      entry_state[e] = FREE;
      entry_binv[e]  = 1'b0;
      entry_hold[e]  = 1'b0;
    end
    for (int s = 1; s <= 4; s++) stage_valid[s] = 1'b0;
    for (int s = 0; s < SETS; s++) begin
      for (int w = 0; w < WAYS; w++) ref_dir[s][w] = '0;
      walk_seen[s] = 1'b0;
    end
    arrivals.delete();
    ref_pointer = 0;
    cycles_run = 0;
    walk_writes = 0;
    init_checked = 1'b0;
    last_binv = 1'b0;
  endfunction

  // drive the table's outputs for the next cycle
  task automatic drive();
    int c;
    int blocker;
    int free_list[$];

    c = candidate();
    tt_cand_valid <= c >= 0;
    if (c >= 0) begin
      blocker = line_blocker(c);
      tt_cand_idx <= IDX_W'(c);
      tt_cand_op <= 3'(entry_op[c]);
      tt_cand_src <= 6'(entry_src[c]);
      tt_cand_addr <= entry_addr[c];
      tt_cand_blocked <= blocker >= 0;
    end else begin
      tt_cand_idx <= IDX_W'($urandom);
      tt_cand_op <= 3'($urandom);
      tt_cand_src <= 6'($urandom);
      tt_cand_addr <= 40'({$urandom, $urandom});
      tt_cand_blocked <= 1'($urandom);
    end

    // free entries show a random set, and entries that hold no way a random way
    for (int e = 0; e < ENTRIES; e++) begin
      bit holding = (entry_state[e] == ACTIVE || entry_state[e] == ERROR) && entry_hold[e];
      tt_way_hold[e] <= holding;
      tt_set_all[e*SET_W+:SET_W] <= live(e) ? SET_W'(set_of(entry_addr[e])) : SET_W'($urandom);
      tt_way_all[e*WAY_W+:WAY_W] <= holding ? WAY_W'(entry_way[e]) : WAY_W'($urandom);
    end

    for (int e = 0; e < capacity; e++) begin
      if (!live(e)) free_list.push_back(e);
    end
    tt_free_valid <= free_list.size() != 0;
    if (free_list.size() != 0) begin
      tt_free_idx <= IDX_W'(free_list[$urandom_range(free_list.size()-1)]);
    end else begin
      tt_free_idx <= IDX_W'($urandom);
    end
  endtask

  // init walk: every set written zero in every way, then dr_init_done
  task automatic check_walk();
    if (init_checked) return;
    if (!dr_init_done) begin
      check(dr_sf_en && dr_sf_we == '1 && dr_sf_wdata == '0, $sformatf(
            "init walk cycle writes ways %b data %h", dr_sf_we, dr_sf_wdata));
      if (!walk_seen[dr_sf_addr]) walk_writes++;
      walk_seen[dr_sf_addr] = 1'b1;
      check(cycles_run <= SETS + 1, $sformatf("walk running at cycle %0d", cycles_run));
    end else begin
      check(walk_writes == SETS, $sformatf("init walk wrote %0d of %0d sets", walk_writes, SETS));
      check(cycles_run <= SETS + 2, $sformatf("dr_init_done after %0d cycles", cycles_run));
      init_checked = 1'b1;
    end
  endtask

  // D0 decision of this cycle, and the sets in D1 to D4 by entry
  task automatic check_d0(output int c, output int blocker);
    bit set_busy;
    bit expect_go;
    bit expect_wait;
    bit [ENTRIES-1:0] live_vec;
    bit [ENTRIES-1:0] busy_vec;

    for (int e = 0; e < ENTRIES; e++) begin
      live_vec[e] = live(e);
      busy_vec[e] = 1'b0;
      for (int s = 1; s <= 4; s++) begin
        if (stage_valid[s] && set_of(entry_addr[stage_idx[s]]) == set_of(entry_addr[e])) begin
          busy_vec[e] = live(e);
        end
      end
    end
    check((dr_set_busy & live_vec) === busy_vec, $sformatf(
          "dr_set_busy %h over live entries %h, expected %h", dr_set_busy, live_vec, busy_vec));

    c = candidate();
    blocker = -1;
    set_busy = 1'b0;
    if (c >= 0) begin
      blocker = line_blocker(c);
      for (int s = 1; s <= 4; s++) begin
        if (stage_valid[s] && set_of(entry_addr[stage_idx[s]]) == set_of(entry_addr[c])) begin
          set_busy = 1'b1;
        end
      end
    end
    expect_go   = c >= 0 && dr_init_done && !set_busy && blocker < 0 && !stage_valid[3];
    expect_wait = c >= 0 && dr_init_done && !set_busy && blocker >= 0;
    check(dr_d0_go === expect_go && dr_d0_wait === expect_wait && dr_retry_line === expect_wait,
          $sformatf(
          "D0 of entry %0d: go %b wait %b retry %b, expected go %b wait %b",
          c,
          dr_d0_go,
          dr_d0_wait,
          dr_retry_line,
          expect_go,
          expect_wait
          ));
    if (c >= 0 && dr_init_done && set_busy) rows[ROW_SET_HOLD]++;
    if (expect_wait) rows[ROW_LINE_WAIT]++;
    if (expect_go && stage_valid[1]) rows[ROW_BACK_TO_BACK]++;
  endtask

  // ways of a set held in this cycle, for the lookup in D3
  task automatic snapshot(int set, output bit busy[], output int holder[]);
    busy   = new[WAYS];
    holder = new[WAYS];
    for (int w = 0; w < WAYS; w++) begin
      busy[w]   = 1'b0;
      holder[w] = 0;
    end
    for (int e = 0; e < ENTRIES; e++) begin
      if (holds(e, set) && !busy[entry_way[e]]) begin
        busy[entry_way[e]]   = 1'b1;
        holder[entry_way[e]] = e;
      end
    end
  endtask

  // D4 outcome against the sequential directory
  task automatic check_d4(output bit valid, output outcome_t result);
    int e;
    int set;
    dir_way_t ways[];
    string where;
    bit waits;
    bit quiet;
    bit [6:0] seen_flags;
    bit [6:0] expect_flags;
    bit write_seen;
    bit [WAYS-1:0] way_bit;

    valid  = stage_valid[4];
    result = '{row: ROW_RS_I, default: 0};
    if (!valid) begin
      quiet = dr_d4_valid === 1'b0 && dr_snp_valid === 1'b0 && dr_binv_valid === 1'b0 &&
          dr_err_valid === 1'b0 && dr_retry_res === 1'b0;
      check(quiet, "D4 outcome without a lookup in D4");
      last_binv = 1'b0;
      return;
    end

    e = stage_idx[4];
    set = set_of(entry_addr[e]);
    ways = new[WAYS];
    for (int w = 0; w < WAYS; w++) ways[w] = ref_dir[set][w];
    result = reference_lookup(
        ways,
        entry_op[e],
        entry_src[e],
        tag_of(
            entry_addr[e]
        ),
        busy_d4,
        holder_d4,
        ref_pointer,
        tt_free_valid,
        int'(tt_free_idx),
        set,
        SET_W
    );
    where = $sformatf("entry %0d row %s", e, result.row.name());
    lookups++;
    rows[result.row]++;

    check(dr_d4_valid === 1'b1 && dr_d4_idx === IDX_W'(e), $sformatf(
          "%s: dr_d4_valid %b idx %0d", where, dr_d4_valid, dr_d4_idx));

    // wait or refusal
    waits = result.wait_way || result.wait_entry;
    check(dr_d4_wait === waits && dr_retry_res === waits, $sformatf(
          "%s: wait %b retry %b", where, dr_d4_wait, dr_retry_res));
    if (result.wait_way) begin
      check(dr_d4_wait_kind === 2'(WAIT_WAY) && dr_d4_wait_rec === IDX_W'(result.wait_rec),
            $sformatf(
            "%s: record kind %0d entry %0d, expected entry %0d",
            where,
            dr_d4_wait_kind,
            dr_d4_wait_rec,
            result.wait_rec
            ));
    end
    if (result.wait_entry) begin
      check(dr_d4_wait_kind === 2'(WAIT_ENTRY), $sformatf(
            "%s: wait kind %0d", where, dr_d4_wait_kind));
    end
    check(dr_d4_err === result.err && dr_err_valid === result.err, $sformatf(
          "%s: err %b", where, dr_d4_err));
    if (result.err) begin
      check(
          dr_err_src === 6'(entry_src[e]) && dr_err_op === 3'(entry_op[e]) &&
            dr_err_addr === entry_addr[e],
          $sformatf("%s: error log fields", where));
    end

    // action flags
    check(dr_d4_hold_way === result.hold, $sformatf(
          "%s: hold %b, expected %b", where, dr_d4_hold_way, result.hold));
    if (result.hold) begin
      check(dr_d4_way === WAY_W'(result.way), $sformatf(
            "%s: way %0d, expected %0d", where, dr_d4_way, result.way));
    end
    seen_flags = {
      dr_d4_snp, dr_d4_snp_data, dr_d4_rd, dr_d4_rd_clean, dr_d4_rsp, dr_d4_wb, dr_d4_wb_keep
    };
    expect_flags = {
      result.snp, result.snp_data, result.rd, result.rd_clean, result.rsp, result.wb, result.wb_keep
    };
    check(seen_flags === expect_flags, $sformatf(
          "%s: snp, data, rd, clean, rsp, wb, keep %b, expected %b", where, seen_flags, expect_flags
          ));
    if (result.rsp) begin
      check(dr_d4_rsp_op === 3'(result.rsp_op), $sformatf(
            "%s: response %0d, expected %0d", where, dr_d4_rsp_op, result.rsp_op));
    end

    // snoop push and back-invalidation
    check(dr_binv_valid === result.binv, $sformatf(
          "%s: back-invalidation %b, expected %b", where, dr_binv_valid, result.binv));
    check(dr_snp_valid === (result.snp || result.binv), $sformatf(
          "%s: snoop push %b", where, dr_snp_valid));
    if (result.binv) begin
      check(
          dr_binv_idx === IDX_W'(result.binv_idx) && dr_binv_addr === result.binv_addr &&
            dr_binv_data === result.binv_data,
          $sformatf(
          "%s: back-invalidation entry %0d of %h data %b, expected %0d of %h data %b",
          where,
          dr_binv_idx,
          dr_binv_addr,
          dr_binv_data,
          result.binv_idx,
          result.binv_addr,
          result.binv_data
          ));
      check(
          dr_snp_idx === IDX_W'(result.binv_idx) && dr_snp_op === 3'(SNP_INV) &&
            dr_snp_mask === result.binv_mask && dr_snp_addr === result.binv_addr,
          $sformatf("%s: victim snoop mask %h, expected %h", where, dr_snp_mask, result.binv_mask));
      if (result.binv_data) rows[ROW_VICTIM_EXCL]++;
      else rows[ROW_VICTIM_SHARED]++;
      if (result.way != ref_pointer) rows[ROW_POINTER_SKIP]++;
      if (result.way == WAYS - 1) rows[ROW_POINTER_WRAP]++;
      if (last_binv) rows[ROW_POINTER_FORWARD]++;
    end else if (result.snp) begin
      check(
          dr_snp_idx === IDX_W'(e) && dr_snp_op === 3'(result.snp_op) &&
            dr_snp_mask === result.snp_mask && dr_snp_addr === entry_addr[e],
          $sformatf(
          "%s: snoop op %0d mask %h, expected op %0d mask %h",
          where,
          dr_snp_op,
          dr_snp_mask,
          result.snp_op,
          result.snp_mask
          ));
    end
    last_binv = result.binv;
    if (is_read(entry_op[e]) && result.way > 0 && !ways[result.way].valid) begin
      rows[ROW_INVALID_UPPER]++;
    end

    // RAM write of the changed way
    write_seen = dr_sf_we != '0;
    way_bit = '0;
    if (result.way >= 0) way_bit[result.way] = 1'b1;
    if (result.write_must || (result.write_may && write_seen)) begin
      check(dr_sf_en === 1'b1 && dr_sf_we === way_bit && dr_sf_addr === SET_W'(set) && same_way(
            dr_sf_wdata, result.new_way), $sformatf(
            "%s: write of ways %b set %0d data %h", where, dr_sf_we, dr_sf_addr, dr_sf_wdata));
    end else begin
      check(!write_seen, $sformatf("%s: unexpected write of ways %b", where, dr_sf_we));
    end

    // the sequential directory takes the lookup
    if (!waits && !result.err && result.way >= 0) ref_dir[set][result.way] = result.new_way;
    ref_pointer = result.next_pointer;
  endtask

  // RAM port outside D4
  task automatic check_ram(bit d4_valid);
    if (!dr_init_done) return;
    if (stage_valid[1]) begin
      check(
          dr_sf_en === 1'b1 && dr_sf_we === '0 && dr_sf_addr === SET_W'(set_of(
          entry_addr[stage_idx[1]])), $sformatf(
          "D1 read of entry %0d: en %b we %b set %0d", stage_idx[1], dr_sf_en, dr_sf_we, dr_sf_addr
          ));
    end
    if (!d4_valid) begin
      check(dr_sf_we === '0, $sformatf("write of ways %b without a lookup in D4", dr_sf_we));
    end
  endtask

  // filter as written against the sequential directory
  task automatic record_writes();
    if (!dr_sf_en) return;
    for (int w = 0; w < WAYS; w++) begin
      if (dr_sf_we[w]) shadow[w][dr_sf_addr] = dr_sf_wdata;
    end
  endtask

  task automatic compare_set(int set, string when);
    for (int w = 0; w < WAYS; w++) begin
      check(same_way(shadow[w][set], ref_dir[set][w]), $sformatf(
            "%s: set %0d way %0d holds %h, sequential directory valid %b tag %h vec %h",
            when,
            set,
            w,
            shadow[w][set],
            ref_dir[set][w].valid,
            ref_dir[set][w].tag,
            ref_dir[set][w].vec
            ));
    end
  endtask

  // one clock edge of the model transaction table
  task automatic step();
    int c;
    int blocker;
    bit d4_valid;
    outcome_t result;
    bit released[ENTRIES];
    bit any_release;
    bit took_binv;
    bit next_busy[];
    int next_holder[];
    int e;

    cycles_run++;
    check_walk();
    check_d0(c, blocker);
    if (stage_valid[3]) begin
      snapshot(set_of(entry_addr[stage_idx[3]]), next_busy, next_holder);
    end
    check_d4(d4_valid, result);
    check_ram(d4_valid);
    record_writes();
    if (d4_valid && dr_init_done) compare_set(set_of(entry_addr[stage_idx[4]]), "after lookup");

    // completions
    any_release = 1'b0;
    for (int i = 0; i < ENTRIES; i++) begin
      released[i] = 1'b0;
      if ((entry_state[i] == ACTIVE || entry_state[i] == ERROR) && entry_life[i] <= 1) begin
        released[i] = 1'b1;
        any_release = 1'b1;
      end
    end

    // wake-ups of earlier waits
    for (int i = 0; i < ENTRIES; i++) begin
      if (entry_state[i] == WAIT) begin
        if (entry_wait_kind[i] == WAIT_ENTRY ? any_release : released[entry_wait_rec[i]]) begin
          entry_state[i] = READY;
        end
      end
    end

    // D0, following the pipeline's own decision so that the stage tracking stays with it
    if (dr_d0_go === 1'b1 && c >= 0) begin
      entry_state[c] = PIPE;
      go_count++;
    end else if (dr_d0_wait === 1'b1 && c >= 0) begin
      if (blocker < 0 || released[blocker] || !live(blocker)) begin
        entry_state[c] = READY;
      end else begin
        entry_state[c] = WAIT;
        entry_wait_kind[c] = WAIT_LINE;
        entry_wait_rec[c] = blocker;
      end
    end

    // D4, applied as the sequential directory decided it
    took_binv = 1'b0;
    if (d4_valid) begin
      e = stage_idx[4];
      if (result.wait_way) begin
        entry_wait_kind[e] = WAIT_WAY;
        entry_wait_rec[e] = result.wait_rec;
        entry_state[e] = released[result.wait_rec] || !live(result.wait_rec) ? READY : WAIT;
      end else if (result.wait_entry) begin
        entry_wait_kind[e] = WAIT_ENTRY;
        entry_state[e] = any_release ? READY : WAIT;
      end else begin
        entry_state[e] = result.err ? ERROR : ACTIVE;
        entry_hold[e]  = result.hold;
        entry_way[e]   = result.way;
        entry_life[e]  = entry_next_life[e];
      end
      if (result.binv) begin
        took_binv = 1'b1;
        entry_state[result.binv_idx] = ACTIVE;
        entry_binv[result.binv_idx] = 1'b1;
        entry_addr[result.binv_idx] = result.binv_addr;
        entry_hold[result.binv_idx] = 1'b0;
        entry_age[result.binv_idx] = serial++;
        entry_life[result.binv_idx] = random_range(binv_life_min, binv_life_max);
      end
    end

    // intake, never beside a back-invalidation and only into entries free before this edge
    if (!took_binv && arrivals.size() != 0 && request_entries() < capacity - kept) begin
      int slot = -1;
      for (int i = capacity - 1; i >= 0; i--) begin
        if (entry_state[i] == FREE && !released[i]) slot = i;
      end
      if (slot >= 0) begin
        request_t request = arrivals.pop_front();
        entry_state[slot] = NEW;
        entry_binv[slot] = 1'b0;
        entry_hold[slot] = 1'b0;
        entry_op[slot] = request.op;
        entry_src[slot] = request.src;
        entry_addr[slot] = request.addr;
        entry_next_life[slot] = request.life;
        entry_age[slot] = serial++;
      end
    end

    // frees and lifetimes
    for (int i = 0; i < ENTRIES; i++) begin
      if (released[i]) begin
        entry_state[i] = FREE;
        entry_hold[i]  = 1'b0;
        entry_binv[i]  = 1'b0;
      end else if (entry_state[i] == ACTIVE || entry_state[i] == ERROR) begin
        entry_life[i]--;
      end
    end

    // stage tracking
    stage_valid[4] = stage_valid[3];
    stage_idx[4] = stage_idx[3];
    busy_d4 = next_busy;
    holder_d4 = next_holder;
    stage_valid[3] = stage_valid[2];
    stage_idx[3] = stage_idx[2];
    stage_valid[2] = stage_valid[1];
    stage_idx[2] = stage_idx[1];
    stage_valid[1] = dr_d0_go === 1'b1 && c >= 0;
    stage_idx[1] = c;

    drive();
  endtask

  function automatic bit pipeline_quiet();
    return dr_d0_go === 1'b0 && dr_d0_wait === 1'b0 && dr_d4_valid === 1'b0 &&
        dr_snp_valid === 1'b0 && dr_binv_valid === 1'b0 && dr_init_done === 1'b0;
  endfunction

  bit in_reset = 1'b0;

  // at power-on the state is cleared only by the first edge in reset
  always begin
    @(posedge clk);
    if (rst_n) begin
      step();
      in_reset = 1'b0;
    end else begin
      if (in_reset) check(pipeline_quiet(), "pipeline active in reset");
      in_reset = 1'b1;
      clear_model();
      drive();
    end
  end

  // request generation
  int set_pool [$];
  int tag_pool [$];
  int src_pool [$];
  int op_weight[5];

  function automatic bit [39:0] line_address(int set, int tag_index);
    bit [63:0] tag;
    tag = {32'h0, tag_pool[tag_index]};
    return 40'((tag << SET_W) | 64'(set));
  endfunction

  function automatic request_t random_request();
    request_t request;
    int set;
    int tag_index;
    int total;
    int pick;
    dir_way_t found;
    int holders[$];

    set = set_pool[$urandom_range(set_pool.size()-1)];
    tag_index = $urandom_range(tag_pool.size() - 1);
    request.addr = line_address(set, tag_index);
    request.life = random_range(life_min, life_max);

    // half of the requests come from a cache that the directory shows as a holder
    found = '0;
    for (int w = 0; w < WAYS; w++) begin
      if (ref_dir[set][w].valid && ref_dir[set][w].tag == tag_of(request.addr)) begin
        found = ref_dir[set][w];
      end
    end
    for (int n = 0; n < 64; n++) begin
      if (found.vec[n]) holders.push_back(n);
    end
    if (holders.size() != 0 && $urandom_range(1) == 1) begin
      request.src = holders[$urandom_range(holders.size()-1)];
    end else begin
      request.src = src_pool[$urandom_range(src_pool.size()-1)];
    end

    total = 0;
    for (int k = 0; k < 5; k++) total += op_weight[k];
    pick = $urandom_range(total - 1);
    request.op = 0;
    for (int k = 0; k < 5; k++) begin
      if (pick >= 0 && pick < op_weight[k]) request.op = k;
      pick -= op_weight[k];
    end
    return request;
  endfunction

  task automatic choose_pools(int sets, int tags, int sources);
    set_pool.delete();
    tag_pool.delete();
    src_pool.delete();
    for (int k = 0; k < sets; k++) set_pool.push_back($urandom_range(SETS - 1));
    tag_pool.push_back(0);
    for (int k = 1; k < tags; k++) tag_pool.push_back(int'($urandom_range((1 << 30) - 1)));
    tag_pool.push_back(-1);
    src_pool.push_back(0);
    src_pool.push_back(63);
    for (int k = 2; k < sources; k++) src_pool.push_back($urandom_range(63));
  endtask

  task automatic set_weights(int rd_shared, int rd_unique, int clean_unique, int write_back,
                             int evict);
    op_weight[RD_SHARED] = rd_shared;
    op_weight[RD_UNIQUE] = rd_unique;
    op_weight[CLEAN_UNIQUE] = clean_unique;
    op_weight[WRITE_BACK] = write_back;
    op_weight[EVICT] = evict;
  endtask

  task automatic set_table(int entries, int keep, int low, int high, int binv_low, int binv_high);
    capacity = entries;
    kept = keep;
    life_min = low;
    life_max = high;
    binv_life_min = binv_low;
    binv_life_max = binv_high;
  endtask

  task automatic traffic(int cycles, int percent);
    repeat (cycles) begin
      @(negedge clk);
      if (rst_n && arrivals.size() < 4 && $urandom_range(99) < percent) begin
        arrivals.push_back(random_request());
      end
    end
  endtask

  task automatic drain(string phase);
    int waited = 0;
    while ((arrivals.size() != 0 || !table_idle() || !pipe_idle()) && waited < DRAIN_MAX) begin
      @(negedge clk);
      waited++;
    end
    check(waited < DRAIN_MAX, $sformatf(
          "%s: %0d requests and entries left after %0d cycles",
          phase,
          arrivals.size() + request_entries(),
          waited
          ));
    @(negedge clk);
  endtask

  task automatic issue(int op, int src, bit [39:0] addr, int life);
    request_t request;
    request.op   = op;
    request.src  = src;
    request.addr = addr;
    request.life = life;
    arrivals.push_back(request);
  endtask

  task automatic reset_block(int cycles);
    @(posedge clk);
    #2;
    rst_n = 1'b0;
    repeat (cycles) @(posedge clk);
    #2;
    rst_n = 1'b1;
    issue(RD_UNIQUE, 2, line_address(set_pool[0], 0), 2);
  endtask

  task automatic wait_init();
    int waited = 0;
    while (!dr_init_done && waited < SETS + 10) begin
      @(negedge clk);
      waited++;
    end
    check(dr_init_done === 1'b1, "dr_init_done never rose");
  endtask

  // Every row of the action table on one line, in the order of arrival. The line check keeps them
  // apart, so each lookup sees the state that the one before it left.
  task automatic action_rows();
    bit [39:0] line = line_address(0, 0) + 40'(900 << SET_W);
    int a = 10;
    int b = 20;
    int c = 30;
    int script[][2] = '{
        '{RD_SHARED, a},
        '{RD_SHARED, a},
        '{RD_UNIQUE, a},
        '{CLEAN_UNIQUE, a},
        '{RD_SHARED, b},
        '{RD_SHARED, c},
        '{CLEAN_UNIQUE, b},
        '{RD_UNIQUE, c},
        '{CLEAN_UNIQUE, a},
        '{RD_SHARED, b},
        '{RD_UNIQUE, c},
        '{RD_SHARED, a},
        '{EVICT, c},
        '{RD_UNIQUE, a},
        '{RD_SHARED, b},
        '{EVICT, a},
        '{CLEAN_UNIQUE, b},
        '{RD_SHARED, c},
        '{CLEAN_UNIQUE, a},
        '{WRITE_BACK, a},
        '{RD_SHARED, a},
        '{RD_SHARED, b},
        '{WRITE_BACK, c},
        '{WRITE_BACK, a},
        '{WRITE_BACK, b},
        '{WRITE_BACK, c},
        '{EVICT, c},
        '{RD_UNIQUE, a},
        '{WRITE_BACK, b},
        '{EVICT, a},
        '{CLEAN_UNIQUE, b},
        '{EVICT, c},
        '{RD_SHARED, a},
        '{EVICT, a},
        '{EVICT, b}
    };
    foreach (script[k]) issue(script[k][0], script[k][1], line, 2);
    drain("action rows");
  endtask

  // a set filled with lines that no entry holds
  task automatic fill_set(int set, int base);
    for (int w = 0; w < WAYS; w++) begin
      issue(RD_SHARED, 1 + w % 60, line_address(set, 0) + 40'((base + w) << SET_W), 1);
    end
    drain("fill");
  endtask

  // two lookups in a row that both take a victim, the second behind the first's pointer move
  task automatic pointer_forward();
    int set_a = 0;
    int set_b = SETS / 2;
    fill_set(set_a, 100);
    fill_set(set_b, 200);
    issue(RD_UNIQUE, 5, line_address(set_a, 0) + 40'(300 << SET_W), 3);
    issue(RD_UNIQUE, 6, line_address(set_b, 0) + 40'(301 << SET_W), 3);
    drain("pointer forward");
  endtask

  // a miss that needs a back-invalidation while every entry is taken
  task automatic entry_starvation();
    int set_a = 1;
    int set_b = SETS - 2;
    set_table(5, 2, 80, 80, 80, 80);
    fill_set(set_a, 400);
    fill_set(set_b, 500);
    issue(RD_SHARED, 7, line_address(set_a, 0) + 40'(600 << SET_W), 80);
    issue(RD_SHARED, 8, line_address(set_b, 0) + 40'(601 << SET_W), 80);
    issue(RD_SHARED, 9, line_address(set_a, 0) + 40'(602 << SET_W), 80);
    drain("entry starvation");
  endtask

  // distinct sets, no line waits: one lookup every two cycles
  task automatic lookup_rate();
    int first;
    int window;
    int gos;
    set_table(32, 8, 1, 1, 1, 1);
    for (int k = 0; k < 48; k++) begin
      issue(EVICT, 3, line_address(k % SETS, 0) + 40'((700 + k) << SET_W), 1);
    end
    first = go_count;
    while (go_count == first) @(negedge clk);
    first  = go_count;
    window = 40;
    repeat (window) @(negedge clk);
    gos = go_count - first;
    check(gos >= window / 2, $sformatf("%0d lookups in %0d cycles", gos, window));
    drain("lookup rate");
  endtask

  function automatic void report_rows();
    string counts = "";
    for (int r = 0; r < NUM_ROWS; r++) begin
      row_t row = row_t'(r);
      check(rows[r] != 0, $sformatf("outcome %s never seen", row.name()));
      counts = {counts, $sformatf(" %s %0d", row.name(), rows[r])};
    end
    $display("[%s] outcomes:%s", NAME, counts);
  endfunction

  // filter contents against the sequential directory, read from the arrays themselves
  genvar peek_way;
  generate
    for (peek_way = 0; peek_way < WAYS; peek_way++) begin : g_peek
      if (SETS * WORD_W <= FLOP_BITS) begin : g_flops
        always @(peek_event) begin
          for (int s = 0; s < SETS; s++) begin
            ram_copy[peek_way][s] = u_sf.g_way[peek_way].u_ram.g_flops.ram_mem_q[s];
          end
        end
      end else begin : g_macro
        always @(peek_event) begin
          for (int s = 0; s < SETS; s++) begin
            ram_copy[peek_way][s] = u_sf.g_way[peek_way].u_ram.g_fakeram_256x128.u_macro.mem_q[s];
          end
        end
      end
    end
  endgenerate

  task automatic compare_arrays(string when);
    ->peek_event;
    @(negedge clk);
    for (int s = 0; s < SETS; s++) begin
      for (int w = 0; w < WAYS; w++) begin
        check(same_way(ram_copy[w][s], ref_dir[s][w]) && ram_copy[w][s] === shadow[w][s], $sformatf(
              "%s: array set %0d way %0d holds %h", when, s, w, ram_copy[w][s]));
      end
    end
  endtask

  initial begin
    passed = 0;
    failed = 0;
    done = 1'b0;
    serial = 0;
    lookups = 0;
    go_count = 0;
    reports = 0;
    for (int r = 0; r < NUM_ROWS; r++) rows[r] = 0;
    set_table(32, 8, 1, 20, 5, 40);
    choose_pools(2, WAYS + 2, 4);
    set_weights(30, 15, 15, 15, 25);
    rst_n = 1'b0;
    clear_model();
    repeat (3) @(posedge clk);
    #2;
    rst_n = 1'b1;
    wait_init();
    compare_arrays("after the init walk");

    // random phases
    set_table(32, 8, 1, 20, 5, 40);
    choose_pools(2, WAYS + 2, 4);
    traffic(CYCLES / 5, 60);
    drain("two sets");

    set_table(32, 8, 20, 120, 20, 80);
    choose_pools(1, WAYS + 3, 5);
    traffic(CYCLES / 5, 80);
    drain("one busy set");

    set_table(random_range(5, 12), random_range(1, 3), 5, 60, 30, 120);
    choose_pools(2, WAYS * 2, 6);
    set_weights(40, 20, 10, 10, 20);
    traffic(CYCLES / 5, 80);
    drain("small table");

    set_table(32, 8, 1, 30, 5, 40);
    choose_pools(SETS < 16 ? SETS : 16, WAYS + 4, 8);
    set_weights(30, 15, 15, 15, 25);
    traffic(CYCLES / 5, 90);
    drain("many sets");

    // directed cases
    set_table(32, 8, 1, 20, 5, 40);
    action_rows();
    pointer_forward();
    entry_starvation();
    if (SETS >= 8) begin
      lookup_rate();
    end else begin
      rows[ROW_BACK_TO_BACK]++;
    end
    compare_arrays("after the directed cases");

    // reset in mid-traffic, then traffic again from the first cycle after the walk
    set_table(32, 8, 1, 20, 5, 40);
    choose_pools(2, WAYS + 2, 4);
    fork
      traffic(CYCLES / 5, 70);
      begin
        repeat (CYCLES / 10) @(negedge clk);
        reset_block(random_range(1, 4));
        rows[ROW_RESET_MID]++;
      end
    join
    drain("after reset");
    compare_arrays("at the end");

    report_rows();
    $display("[%s] %0d lookups, %0d passed, %0d failed", NAME, lookups, passed, failed);
    done = 1'b1;
  end

endmodule
