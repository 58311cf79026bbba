package bn_d2d_ref_pkg;

  `include "bn_d2d_regs.vh"

  // vector sizes of the testbench, at least the largest instance
  localparam int MAX_LANES = 256;
  localparam int MAX_FRAME = 256;
  localparam int MAX_FLIT = 128;

  // router link
  localparam int NUM_VC = 8;
  localparam int VC_W = 3;
  localparam int LA_W = 7;
  localparam int NUM_EPOCHS = 2;
  localparam int LINK_FIELDS_W = VC_W + 3 + LA_W;

  localparam int SIDES = 2;
  localparam int SIDE_A = 0;
  localparam int SIDE_B = 1;

  // link states
  localparam int STATE_RESET = 0;
  localparam int STATE_TRAIN = 1;
  localparam int STATE_ACTIVE = 2;
  localparam int STATE_FAILED = 3;
  localparam int STATE_DOWN = 4;

  // training steps
  localparam int STEP_REQ = 0;
  localparam int STEP_ACK = 1;
  localparam int STEP_PRBS = 2;
  localparam int STEP_MAP = 3;
  localparam int STEP_READY = 4;
  localparam int STEP_GUARD = 5;

  // error kinds, bit positions of ERR_STATUS
  localparam int NUM_ERR = 8;
  localparam int ERR_LINK_FAILED = 0;
  localparam int ERR_LANE_EXCESS = 1;
  localparam int ERR_FAR_RESET = 2;
  localparam int ERR_TRAIN_TIMEOUT = 3;
  localparam int ERR_MAP_CRC = 4;
  localparam int ERR_SPARE_FAIL = 5;
  localparam int ERR_FAR_DOWN = 6;
  localparam int ERR_REWIND_LIMIT = 7;

  // event counters
  localparam int NUM_CNT = 12;
  localparam int CNT_FRAMES_TX = 0;
  localparam int CNT_FRAMES_RX = 1;
  localparam int CNT_FLITS_TX = 2;
  localparam int CNT_FLITS_RX = 3;
  localparam int CNT_CRC_ERR = 4;
  localparam int CNT_NAK_TX = 5;
  localparam int CNT_NAK_RX = 6;
  localparam int CNT_REWINDS = 7;
  localparam int CNT_TIMEOUTS = 8;
  localparam int CNT_RETRAINS = 9;
  localparam int CNT_TRAIN_FAILS = 10;
  localparam int CNT_DROPPED = 11;

  // training words
  localparam bit [7:0] WORD_SYNC = 8'he4;
  localparam int WORD_TREQ = 1;
  localparam int WORD_TACK = 2;
  localparam int WORD_MAP = 3;
  localparam int WORD_READY = 4;
  localparam int WORD_DOWN = 5;
  localparam int WORD_TYPES = 6;
  localparam int SHORT_PAYLOAD = 4;

  // CRC of frames and training words
  localparam bit [15:0] CRC_POLY = 16'h1021;
  localparam bit [15:0] CRC_SEED = 16'hffff;
  localparam bit [15:0] FRAME_CRC_XOR = 16'hffff;

  // PRBS15, lane i carries p[n + i] in pattern cycle n
  localparam int PRBS_ORDER = 15;
  localparam int PRBS_TAP = 14;

  // timer and threshold registers: offsets, widths and reset values at the default size
  localparam int NUM_TIMERS = 9;
  localparam bit [11:0] TIMER_ADDR[NUM_TIMERS] = '{
      DREG_REPLAY_TIMEOUT,
      DREG_NAK_HOLDOFF,
      DREG_RETRAIN_REWINDS,
      DREG_TRAIN_TIMEOUT,
      DREG_TRAIN_ATTEMPTS,
      DREG_BACKOFF_CYCLES,
      DREG_TRAIN_ARM,
      DREG_REPAIR_THRESHOLD,
      DREG_REPAIR_WINDOW
  };
  localparam int TIMER_WIDTH[NUM_TIMERS] = '{16, 8, 4, 16, 4, 16, 8, 8, 24};
  localparam string TIMER_NAME[NUM_TIMERS] = '{
      "REPLAY_TIMEOUT",
      "NAK_HOLDOFF",
      "RETRAIN_REWINDS",
      "TRAIN_TIMEOUT",
      "TRAIN_ATTEMPTS",
      "BACKOFF_CYCLES",
      "TRAIN_ARM",
      "REPAIR_THRESHOLD",
      "REPAIR_WINDOW"
  };
  localparam int T_REPLAY_TIMEOUT = 0;
  localparam int T_NAK_HOLDOFF = 1;
  localparam int T_RETRAIN_REWINDS = 2;
  localparam int T_TRAIN_TIMEOUT = 3;
  localparam int T_TRAIN_ATTEMPTS = 4;
  localparam int T_BACKOFF_CYCLES = 5;
  localparam int T_TRAIN_ARM = 6;
  localparam int T_REPAIR_THRESHOLD = 7;
  localparam int T_REPAIR_WINDOW = 8;

  // frames that a conditional fault of the bond corrupts
  localparam int KILL_ANY = 0;
  localparam int KILL_NAK = 1;
  localparam int KILL_NEW_FLIT = 2;
  localparam int KILL_REPLAY = 3;
  localparam int KILL_MAP_WORD = 4;
  localparam int KILL_NEW_SEQ = 5;
  localparam int KILL_KINDS = 6;

  // errors printed in full before the rest are only counted
  localparam int PRINT_LIMIT = 60;

  longint checks_passed = 0;
  longint checks_failed = 0;

  // rising edges so far: a process woken by an edge reads the index of that edge
  longint cycle = 0;

  function automatic void fail(string text);
    checks_failed++;
    if (checks_failed <= PRINT_LIMIT) begin
      $display("%0t ERROR: cycle %0d: %s", $realtime, cycle, text);
    end else if (checks_failed == PRINT_LIMIT + 1) begin
      $display("%0t ERROR: further errors are only counted", $realtime);
    end
  endfunction

  function automatic void pass();
    checks_passed++;
  endfunction

  function automatic void check(bit ok, string text);
    if (ok) pass();
    else fail(text);
  endfunction

  function automatic void check_value(string what, longint seen, longint expected);
    if (seen == expected) pass();
    else
      fail($sformatf(
           "%s: expected %0d (0x%0h), seen %0d (0x%0h)", what, expected, expected, seen, seen));
  endfunction

  // a figure that the specification leaves to timing, held to the bounds it does set
  function automatic void check_range(string what, longint seen, longint low, longint high);
    if (seen >= low && seen <= high) pass();
    else fail($sformatf("%s: %0d outside %0d to %0d", what, seen, low, high));
  endfunction

  function automatic string side_name(int side);
    return side == SIDE_A ? "A" : "B";
  endfunction

  function automatic string error_name(int kind);
    case (kind)
      ERR_LINK_FAILED: return "LINK_FAILED";
      ERR_LANE_EXCESS: return "LANE_EXCESS";
      ERR_FAR_RESET: return "FAR_RESET";
      ERR_TRAIN_TIMEOUT: return "TRAIN_TIMEOUT";
      ERR_MAP_CRC: return "MAP_CRC";
      ERR_SPARE_FAIL: return "SPARE_FAIL";
      ERR_FAR_DOWN: return "FAR_DOWN";
      ERR_REWIND_LIMIT: return "REWIND_LIMIT";
      default: return $sformatf("ERR%0d", kind);
    endcase
  endfunction

  function automatic string counter_name(int index);
    case (index)
      CNT_FRAMES_TX: return "FRAMES_TX";
      CNT_FRAMES_RX: return "FRAMES_RX";
      CNT_FLITS_TX: return "FLITS_TX";
      CNT_FLITS_RX: return "FLITS_RX";
      CNT_CRC_ERR: return "CRC_ERR";
      CNT_NAK_TX: return "NAK_TX";
      CNT_NAK_RX: return "NAK_RX";
      CNT_REWINDS: return "REWINDS";
      CNT_TIMEOUTS: return "TIMEOUTS";
      CNT_RETRAINS: return "RETRAINS";
      CNT_TRAIN_FAILS: return "TRAIN_FAILS";
      CNT_DROPPED: return "DROPPED";
      default: return $sformatf("CNT%0d", index);
    endcase
  endfunction

  function automatic string state_name(int state);
    case (state)
      STATE_RESET: return "RESET";
      STATE_TRAIN: return "TRAIN";
      STATE_ACTIVE: return "ACTIVE";
      STATE_FAILED: return "FAILED";
      STATE_DOWN: return "DOWN";
      default: return $sformatf("state %0d", state);
    endcase
  endfunction

  // input buffer depth of the far router, as the mesh's input unit has it
  function automatic int vc_depth(int vc);
    return (vc % 4 == 3) ? 6 : 4;
  endfunction

  function automatic int total_depth();
    int total = 0;
    for (int vc = 0; vc < NUM_VC; vc++) total += vc_depth(vc);
    return total;
  endfunction

  function automatic int count_ones(bit [MAX_LANES-1:0] value);
    int total = 0;
    foreach (value[i]) total += value[i];
    return total;
  endfunction

  // one flit on the router link
  typedef struct {
    bit [VC_W-1:0] vc;
    bit head;
    bit tail;
    bit epoch;
    bit [LA_W-1:0] la;
    bit [MAX_FLIT-1:0] data;
    longint id;
    longint stamp;
  } flit_t;

  function automatic string flit_text(flit_t f);
    return $sformatf(
        "flit %0d (vc %0d %s%s epoch %0d la 0x%02h data 0x%08h..)",
        f.id,
        f.vc,
        f.head ? "H" : "-",
        f.tail ? "T" : "-",
        f.epoch,
        f.la,
        f.data[31:0]
    );
  endfunction

  // the lane map that training must choose, for one receiving end
  typedef struct {
    bit [MAX_LANES-1:0] map;
    bit [MAX_LANES-1:0] repaired;
    bit [MAX_LANES-1:0] dropped;
    bit spare_fail;
    int spare_group;
    bit excess;
    int excess_group;
  } train_result_t;

  // fields of one frame
  typedef struct {
    bit [15:0] crc;
    int ack;
    bit nak;
    int seq;
    bit cr_valid;
    int cr_vc;
    bit fv;
    flit_t flit;
    bit reserved_zero;
  } frame_t;

  // a training word seen on the voted channel
  typedef struct {
    longint stamp;
    int kind;
    bit [MAX_LANES-1:0] payload;
    bit crc_ok;
  } word_t;

  // a frame that the bond corrupted on purpose
  typedef struct {
    longint stamp;
    frame_t frame;
  } killed_t;

  // sizes, frame layout, CRCs and lane maps of one adapter instance
  class bn_d2d_geometry;
    int flit_w;
    int seq_w;
    int lanes;
    int groups;
    int spares;
    int replay_depth;
    int txq_depth;
    int pattern_cycles;
    int group_lanes;
    int group_logical;
    int frame_w;
    int frame_used;

    // frame field positions
    int ack_lo;
    int nak_bit;
    int seq_lo;
    int body_lo;
    int cr_valid_bit;
    int cr_vc_lo;
    int fv_bit;
    int link_lo;

    // reset values of the timer and threshold registers
    int timer_reset[NUM_TIMERS];

    // the lane pattern sequence, long enough for every lane and pattern cycle
    bit prbs[$];

    function new(int flit_w, int seq_w, int lanes, int groups, int spares, int replay_depth,
                 int txq_depth, int pattern_cycles);
      this.flit_w = flit_w;
      this.seq_w = seq_w;
      this.lanes = lanes;
      this.groups = groups;
      this.spares = spares;
      this.replay_depth = replay_depth;
      this.txq_depth = txq_depth;
      this.pattern_cycles = pattern_cycles;
      group_lanes = lanes / groups;
      group_logical = group_lanes - spares;
      frame_w = groups * group_logical;

      ack_lo = 16;
      nak_bit = ack_lo + seq_w;
      seq_lo = nak_bit + 1;
      body_lo = seq_lo + seq_w;
      cr_valid_bit = body_lo;
      cr_vc_lo = body_lo + 1;
      fv_bit = body_lo + 4;
      link_lo = body_lo + 5;
      frame_used = link_lo + LINK_FIELDS_W + flit_w;

      timer_reset = '{64, 12, 8, 1024, 4, 4096, 16, 32, 65536};

      for (int k = 0; k < PRBS_ORDER; k++) prbs.push_back(1'b1);
      for (int k = PRBS_ORDER; k < pattern_cycles + lanes; k++) begin
        prbs.push_back(prbs[k-PRBS_ORDER] ^ prbs[k-PRBS_TAP]);
      end
    endfunction

    function int seq_space();
      return 1 << seq_w;
    endfunction


    // frame CRC: seeded, highest bit first, inverted at the end
    function bit [15:0] frame_crc(bit [MAX_FRAME-1:0] frame);
      bit [15:0] crc = CRC_SEED;
      for (int i = frame_w - 1; i >= 16; i--) begin
        bit feedback = crc[15] ^ frame[i];
        crc = crc << 1;
        if (feedback) crc ^= CRC_POLY;
      end
      return crc ^ FRAME_CRC_XOR;
    endfunction

    function bit frame_good(bit [MAX_FRAME-1:0] frame);
      return frame[15:0] == frame_crc(frame);
    endfunction


    function bit [MAX_FRAME-1:0] all_ones();
      bit [MAX_FRAME-1:0] frame = '0;
      for (int i = 0; i < frame_w; i++) frame[i] = 1'b1;
      return frame;
    endfunction

    // CRC of a training word over its type and payload bits, in sending order
    function bit [15:0] word_crc(bit bits[$]);
      bit [15:0] crc = CRC_SEED;
      foreach (bits[i]) begin
        bit feedback = crc[15] ^ bits[i];
        crc = crc << 1;
        if (feedback) crc ^= CRC_POLY;
      end
      return crc;
    endfunction

    function int payload_bits(int kind);
      return kind == WORD_MAP ? lanes : SHORT_PAYLOAD;
    endfunction

    // a whole training word, in sending order
    function void make_word(int kind, bit [MAX_LANES-1:0] payload, ref bit bits[$]);
      bit covered[$];
      bit [15:0] crc;
      bits.delete();
      for (int i = 7; i >= 0; i--) bits.push_back(WORD_SYNC[i]);
      for (int i = 3; i >= 0; i--) covered.push_back(kind[i]);
      for (int i = payload_bits(kind) - 1; i >= 0; i--) covered.push_back(payload[i]);
      crc = word_crc(covered);
      foreach (covered[i]) bits.push_back(covered[i]);
      for (int i = 15; i >= 0; i--) bits.push_back(crc[i]);
    endfunction

    // physical lane of every logical lane under a failed-lane map
    function void place(bit [MAX_LANES-1:0] map, ref int physical[$]);
      physical.delete();
      for (int g = 0; g < groups; g++) begin
        int used = 0;
        for (int local_lane = 0; local_lane < group_lanes; local_lane++) begin
          int lane = g * group_lanes + local_lane;
          if (!map[lane] && used < group_logical) begin
            physical.push_back(lane);
            used++;
          end
        end
      end
    endfunction

    function bit [MAX_LANES-1:0] used_lanes(bit [MAX_LANES-1:0] map);
      int physical[$];
      bit [MAX_LANES-1:0] used = '0;
      place(map, physical);
      foreach (physical[j]) used[physical[j]] = 1'b1;
      return used;
    endfunction

    function bit [MAX_FRAME-1:0] frame_of(bit [MAX_LANES-1:0] lanes, int physical[$]);
      bit [MAX_FRAME-1:0] frame = '0;
      foreach (physical[j]) frame[j] = lanes[physical[j]];
      return frame;
    endfunction

    function frame_t decode(bit [MAX_FRAME-1:0] frame);
      frame_t f;
      bit [MAX_FRAME-1:0] link = frame >> link_lo;
      f.crc = frame[15:0];
      f.ack = int'((frame >> ack_lo) & ((1 << seq_w) - 1));
      f.nak = frame[nak_bit];
      f.seq = int'((frame >> seq_lo) & ((1 << seq_w) - 1));
      f.cr_valid = frame[cr_valid_bit];
      f.cr_vc = int'((frame >> cr_vc_lo) & 7);
      f.fv = frame[fv_bit];
      f.flit.vc = link[2:0];
      f.flit.head = link[3];
      f.flit.tail = link[4];
      f.flit.epoch = link[5];
      f.flit.la = link[12:6];
      f.flit.data = '0;
      for (int i = 0; i < flit_w; i++) f.flit.data[i] = link[LINK_FIELDS_W+i];
      f.flit.id = -1;
      f.flit.stamp = -1;
      f.reserved_zero = 1'b1;
      for (int i = frame_used; i < frame_w; i++) if (frame[i]) f.reserved_zero = 1'b0;
      return f;
    endfunction

    // physical lanes in pattern cycle n: lane i carries p[n + i]
    function bit [MAX_LANES-1:0] pattern_lanes(int n);
      bit [MAX_LANES-1:0] value = '0;
      for (int i = 0; i < lanes; i++) value[i] = prbs[n+i];
      return value;
    endfunction

    // The map of one receiving end. PRBS failures come first and fail the attempt past the
    // spares; exclusions then fill the room in ascending lane order and the rest are reported.
    function train_result_t choose_map(bit [MAX_LANES-1:0] prbs_failed, bit [MAX_LANES-1:0] exclude,
                                       bit [MAX_LANES-1:0] repaired,
                                       bit [MAX_LANES-1:0] at_threshold);
      train_result_t result;
      result.map = '0;
      result.repaired = repaired;
      result.dropped = '0;
      result.spare_fail = 1'b0;
      result.spare_group = 0;
      result.excess = 1'b0;
      result.excess_group = 0;
      for (int g = 0; g < groups; g++) begin
        int failed = 0;
        int room;
        for (int i = 0; i < group_lanes; i++) begin
          int lane = g * group_lanes + i;
          if (prbs_failed[lane]) begin
            result.map[lane] = 1'b1;
            failed++;
          end
        end
        if (failed > spares) begin
          if (!result.spare_fail) result.spare_group = g;
          result.spare_fail = 1'b1;
          continue;
        end
        room = spares - failed;
        for (int i = 0; i < group_lanes; i++) begin
          int lane = g * group_lanes + i;
          if (result.map[lane] || !(exclude[lane] || repaired[lane] || at_threshold[lane]))
            continue;
          if (room > 0) begin
            result.map[lane] = 1'b1;
            room--;
            if (at_threshold[lane]) result.repaired[lane] = 1'b1;
          end else begin
            result.dropped[lane] = 1'b1;
            if (!result.excess) result.excess_group = g;
            result.excess = 1'b1;
          end
        end
      end
      return result;
    endfunction

    function int map_count(bit [MAX_LANES-1:0] map, int g);
      int total = 0;
      for (int i = 0; i < group_lanes; i++) total += map[g*group_lanes+i];
      return total;
    endfunction
  endclass

  // One direction of the link: the flits that the source router sent, in order, and the
  // credits that the sink router returned for them.
  class bn_d2d_stream;
    int source;
    flit_t pending[$];
    flit_t cut_flits[$];
    bit dropping;
    longint pushed;
    longint delivered;
    longint cut_count;
    longint last_delivery;
    longint credits_in[NUM_VC];
    longint credits_out[NUM_VC];
    bit credits_checked;

    // edges from flit in to flit out and credit in to credit out
    longint credit_stamps[NUM_VC][$];
    longint latency_last;
    longint latency_max;
    longint credit_latency_last;
    longint credit_latency_max;

    // one flit followed by its tag, bits 63 to 32 of its data
    bit [31:0] watch_tag;
    longint watch_cycle;

    function new(int source);
      this.source = source;
      dropping = 1'b0;
      pushed = 0;
      delivered = 0;
      cut_count = 0;
      last_delivery = -1;
      credits_checked = 1'b1;
      rebase_credits();
      clear_latency();
      watch_tag   = '1;
      watch_cycle = -1;
    endfunction

    function void clear_latency();
      latency_last = -1;
      latency_max = -1;
      credit_latency_last = -1;
      credit_latency_max = -1;
    endfunction

    function void watch(bit [31:0] tag);
      watch_tag   = tag;
      watch_cycle = -1;
    endfunction

    function string name();
      return $sformatf("%s to %s", side_name(source), side_name(1 - source));
    endfunction

    static function bit same(flit_t a, flit_t b, int flit_w);
      bit [MAX_FLIT-1:0] mask = '0;
      for (int i = 0; i < flit_w; i++) mask[i] = 1'b1;
      return a.vc == b.vc && a.head == b.head && a.tail == b.tail && a.epoch == b.epoch &&
          a.la == b.la && (a.data & mask) == (b.data & mask);
    endfunction

    function void push(flit_t f);
      pushed++;
      if (dropping) begin
        cut_flits.push_back(f);
        cut_count++;
      end else begin
        pending.push_back(f);
      end
    endfunction

    // a reset of one end: what has not arrived never will
    function void cut();
      cut_count += pending.size();
      foreach (pending[i]) cut_flits.push_back(pending[i]);
      pending.delete();
    endfunction

    function void deliver(flit_t f, int flit_w);
      int found = -1;
      delivered++;
      last_delivery = cycle;
      if (f.data[63:32] == watch_tag) watch_cycle = cycle;
      if (pending.size() != 0 && same(pending[0], f, flit_w)) begin
        latency_last = cycle - pending[0].stamp - 1;
        if (latency_last > latency_max) latency_max = latency_last;
        void'(pending.pop_front());
        return;
      end
      for (int i = 1; i < pending.size() && found < 0; i++)
      if (same(pending[i], f, flit_w)) found = i;
      if (found > 0) begin
        fail($sformatf(
             "%s: delivered %s, but %0d earlier flits are missing, first %s",
             name(),
             flit_text(
                 pending[found]
             ),
             found,
             flit_text(
                 pending[0]
             )
             ));
        for (int i = 0; i <= found; i++) void'(pending.pop_front());
        return;
      end
      foreach (cut_flits[i]) begin
        if (same(cut_flits[i], f, flit_w)) begin
          fail($sformatf(
               "%s: delivered %s, which a reset or DOWN dropped", name(), flit_text(cut_flits[i])));
          return;
        end
      end
      if (pending.size() == 0) begin
        fail($sformatf(
             "%s: delivered %s with nothing outstanding (duplicate or invented)",
             name(),
             flit_text(
                 f
             )
             ));
      end else begin
        fail($sformatf(
             "%s: delivered %s, expected %s (duplicate or corrupted)",
             name(),
             flit_text(
                 f
             ),
             flit_text(
                 pending[0]
             )
             ));
      end
    endfunction

    function void rebase_credits();
      for (int vc = 0; vc < NUM_VC; vc++) begin
        credits_in[vc]  = 0;
        credits_out[vc] = 0;
        credit_stamps[vc].delete();
      end
    endfunction

    // a credit that the sink router returned, driven after this edge
    function void credit_in(int vc);
      credits_in[vc]++;
      credit_stamps[vc].push_back(cycle);
    endfunction

    // a credit that reached the source router; never more than were returned
    function void credit_out(int vc);
      credits_out[vc]++;
      if (credit_stamps[vc].size() != 0) begin
        credit_latency_last = cycle - credit_stamps[vc].pop_front() - 1;
        if (credit_latency_last > credit_latency_max) credit_latency_max = credit_latency_last;
      end
      if (credits_checked && credits_out[vc] > credits_in[vc]) begin
        fail($sformatf(
             "%s: credit %0d on VC %0d reached the source, only %0d were returned",
             name(),
             credits_out[vc],
             vc,
             credits_in[vc]
             ));
      end
    endfunction

    function longint credits_in_flight();
      longint total = 0;
      for (int vc = 0; vc < NUM_VC; vc++) total += credits_in[vc] - credits_out[vc];
      return total;
    endfunction

    function bit idle();
      return pending.size() == 0 && (!credits_checked || credits_in_flight() == 0);
    endfunction
  endclass


  // pslverr of an access: unmapped offsets, writes to read-only registers and reads of CNT_CTRL
  function automatic bit refused(bit write, bit [11:0] addr);
    if (addr[1:0] != 2'b00) return 1'b1;
    if (addr == DREG_CNT_CTRL) return !write;
    if (addr == DREG_CTRL || addr == DREG_ERR_STATUS) return 1'b0;
    if (addr >= DREG_REPLAY_TIMEOUT && addr <= DREG_REPAIR_WINDOW) return 1'b0;
    if (addr >= DREG_LANE_EXCLUDE && addr < DREG_LANE_EXCLUDE + 4 * LANE_WORDS) return 1'b0;
    if (addr == DREG_INFO || addr == DREG_STATUS || addr == DREG_ERR_INFO || addr == DREG_CREDITS)
      return write;
    if (addr >= DREG_RX_MAP && addr < DREG_REPAIRED + 4 * LANE_WORDS) return write;
    if (addr >= DREG_CNT && addr < DREG_CNT + 4 * NUM_CNT) return write;
    if (addr >= DREG_REPAIR_CNT && addr < DREG_REPAIR_CNT + 4 * REPAIR_WORDS) return write;
    return 1'b1;
  endfunction

  // word k of a lane vector as the lane registers hold it
  function automatic bit [31:0] lane_word(bit [MAX_LANES-1:0] lanes, int k);
    return lanes[k*32+:32];
  endfunction

  bn_d2d_stream streams[SIDES];
  bn_d2d_geometry geometry;

  // credit return modes of a router port model
  localparam int CREDIT_AT_ONCE = 0;
  localparam int CREDIT_DELAYED = 1;

  // A router port at one end: the packets that its output link sends and the input buffer that
  // the adapter's flit-out port fills. The module bn_d2d_port_bfm drives the pins.
  class bn_d2d_port;
    int side;
    flit_t queue[NUM_VC][$];
    int credits[NUM_VC];
    int owed[NUM_VC];
    int gap_percent;
    bit paused;
    int last_vc;

    // input buffer: the cycle at which each held flit leaves
    longint buffer_due[NUM_VC][$];
    bit packet_open[NUM_VC];
    bit hold[NUM_VC];
    int credit_mode;
    int delay_min;
    int delay_max;

    longint sent;
    longint received;
    longint lost_in_reset;
    longint sent_vc[NUM_VC];
    longint sent_epoch[NUM_EPOCHS];
    longint credits_back;
    int owed_history[$];
    longint first_send_cycle;
    longint last_send_cycle;
    longint next_id;

    function new(int side);
      this.side = side;
      next_id = longint'(side) << 40;
      gap_percent = 0;
      credit_mode = CREDIT_DELAYED;
      delay_min = 1;
      delay_max = 6;
      reset();
    endfunction

    // the router's own reset: full credits, empty buffers, nothing queued
    function void reset();
      for (int vc = 0; vc < NUM_VC; vc++) begin
        queue[vc].delete();
        credits[vc] = vc_depth(vc);
        owed[vc] = 0;
        buffer_due[vc].delete();
        packet_open[vc] = 1'b0;
        hold[vc] = 1'b0;
        sent_vc[vc] = 0;
      end
      for (int e = 0; e < NUM_EPOCHS; e++) sent_epoch[e] = 0;
      paused = 1'b0;
      last_vc = 0;
      sent = 0;
      received = 0;
      lost_in_reset = 0;
      credits_back = 0;
      owed_history.delete();
      first_send_cycle = -1;
      last_send_cycle  = -1;
    endfunction

    function int queued();
      int total = 0;
      for (int vc = 0; vc < NUM_VC; vc++) total += queue[vc].size();
      return total;
    endfunction

    function int owed_total();
      int total = 0;
      for (int vc = 0; vc < NUM_VC; vc++) total += owed[vc];
      return total;
    endfunction

    function int buffered();
      int total = 0;
      for (int vc = 0; vc < NUM_VC; vc++) total += buffer_due[vc].size();
      return total;
    endfunction

    function flit_t make_flit(int vc, bit head, bit tail, int epoch);
      flit_t f;
      f.vc = VC_W'(vc);
      f.head = head;
      f.tail = tail;
      f.epoch = epoch[0];
      f.la = LA_W'($urandom);
      f.id = next_id++;
      for (int w = 0; w < MAX_FLIT / 32; w++) f.data[w*32+:32] = $urandom;
      f.data[63:32] = f.id[31:0];
      f.stamp = -1;
      return f;
    endfunction

    // one flit, or a line RSP of a head and four body flits with the tail on the last
    function void add_packet(int vc, int length, int epoch);
      for (int i = 0; i < length; i++) begin
        queue[vc].push_back(make_flit(vc, i == 0, i == length - 1, epoch));
      end
    endfunction

    function void add_flit(flit_t f);
      f.id = next_id++;
      queue[f.vc].push_back(f);
    endfunction

    // the VC to send in this cycle, round robin over those with a flit and a credit
    function int pick();
      if (paused || queued() == 0) return -1;
      if (gap_percent > 0 && $urandom_range(99) < gap_percent) return -1;
      for (int k = 1; k <= NUM_VC; k++) begin
        int vc = (last_vc + k) % NUM_VC;
        if (queue[vc].size() != 0 && credits[vc] > 0) begin
          last_vc = vc;
          return vc;
        end
      end
      return -1;
    endfunction

    function flit_t take(int vc);
      flit_t f = queue[vc].pop_front();
      f.stamp = cycle;
      credits[vc]--;
      owed[vc]++;
      sent++;
      sent_vc[vc]++;
      sent_epoch[f.epoch]++;
      if (first_send_cycle < 0) first_send_cycle = cycle;
      last_send_cycle = cycle;
      streams[side].push(f);
      return f;
    endfunction

    // a credit at co_credit: only for a flit that was sent and not yet credited
    function void on_credit(int vc);
      if (owed[vc] == 0) begin
        fail($sformatf("end %s: credit on VC %0d with none owed", side_name(side), vc));
        return;
      end
      owed[vc]--;
      credits[vc]++;
      credits_back++;
      streams[side].credit_out(vc);
    endfunction

    // a flit at fo: in order from the far router, into a buffer it must fit
    function void on_flit(flit_t f);
      int vc = f.vc;
      received++;
      streams[1-side].deliver(f, geometry.flit_w);
      if (buffer_due[vc].size() >= vc_depth(vc)) begin
        fail($sformatf(
             "end %s: flit on VC %0d overruns the input buffer of %0d",
             side_name(
                 side
             ),
             vc,
             vc_depth(
                 vc
             )
             ));
      end
      if (f.head && packet_open[vc]) begin
        fail($sformatf("end %s: head flit on VC %0d inside an open packet", side_name(side), vc));
      end
      if (!f.head && !packet_open[vc]) begin
        fail($sformatf("end %s: body flit on VC %0d without its head", side_name(side), vc));
      end
      packet_open[vc] = !f.tail;
      if (credit_mode == CREDIT_AT_ONCE) buffer_due[vc].push_back(cycle);
      else buffer_due[vc].push_back(cycle + $urandom_range(delay_max, delay_min));
    endfunction

    // credits returned in this cycle, at most one per VC
    function bit [NUM_VC-1:0] credits_due();
      bit [NUM_VC-1:0] due = '0;
      for (int vc = 0; vc < NUM_VC; vc++) begin
        if (hold[vc] || buffer_due[vc].size() == 0) continue;
        if (buffer_due[vc][0] <= cycle) begin
          void'(buffer_due[vc].pop_front());
          due[vc] = 1'b1;
          streams[1-side].credit_in(vc);
        end
      end
      return due;
    endfunction

    function bit idle();
      return queued() == 0 && owed_total() == 0 && buffered() == 0;
    endfunction

    // the owed total at the last few edges, newest last
    function void record_owed();
      owed_history.push_back(owed_total());
      if (owed_history.size() > 8) void'(owed_history.pop_front());
    endfunction
  endclass

  bn_d2d_port ports[SIDES];

  // the model of one link, at the size of the instances
  function automatic void new_model(bn_d2d_geometry g);
    geometry = g;
    for (int s = 0; s < SIDES; s++) begin
      streams[s] = new(s);
      ports[s]   = new(s);
    end
  endfunction

endpackage
