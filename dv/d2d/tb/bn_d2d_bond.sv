module bn_d2d_bond #(
    parameter int LANES = 184
) (
    input logic clk,
    input logic a_link_up,
    input logic b_link_up,
    input logic a_running,
    input logic b_running,
    input logic [LANES-1:0] a_tx_lane,
    output logic [LANES-1:0] b_rx_lane,
    input logic [LANES-1:0] b_tx_lane,
    output logic [LANES-1:0] a_rx_lane
);
  import bn_d2d_ref_pkg::*;

  // direction 0 carries A to B, direction 1 B to A
  localparam int DIRS = 2;

  // edges with both ends up before a lane is taken to carry frames
  localparam int SETTLE_EDGES = 8;
  localparam int CHECK_DELAY = 4;

  // parser of the voted channel
  localparam int P_HUNT = 0;
  localparam int P_TYPE = 1;
  localparam int P_PAYLOAD = 2;
  localparam int P_CRC = 3;

  // faults in use and their next values
  logic [LANES-1:0] stuck0[DIRS];
  logic [LANES-1:0] stuck1[DIRS];
  logic [LANES-1:0] open_lane[DIRS];
  logic [LANES-1:0] short_and[DIRS];
  logic [LANES-1:0] short_or[DIRS];
  logic [LANES-1:0] invert[DIRS];
  logic [LANES-1:0] stuck0_next[DIRS];
  logic [LANES-1:0] stuck1_next[DIRS];
  logic [LANES-1:0] open_next[DIRS];
  logic [LANES-1:0] short_and_next[DIRS];
  logic [LANES-1:0] short_or_next[DIRS];
  logic [LANES-1:0] invert_next[DIRS];

  // random values of the coming cycle
  logic [LANES-1:0] noise_flip[DIRS];
  logic [LANES-1:0] noise_open[DIRS];
  int kill_lane[DIRS];

  // What the lane outputs read, written only with nonblocking assignments at the edge, so that
  // the far die's lane register always samples the lanes of the cycle that ends.
  bit view_flowing[DIRS];
  bit view_map_kill[DIRS];
  bit [KILL_KINDS-1:0] view_armed[DIRS];
  int view_next_seq[DIRS];
  int view_second[DIRS];
  int view_nak_lane[DIRS];
  int view_fv_lane[DIRS];
  int view_credit_lane[DIRS];
  int view_seq_lane[DIRS][8];
  int target_lane[DIRS];
  int second_lane[DIRS];
  int word_kind[DIRS];

  // lanes that degrade in service: one flip in period cycles
  int degrade_period[DIRS][LANES];
  int degrade_next[DIRS][LANES];

  // random frame errors: one error event in error_period frames
  int error_period[DIRS];
  int burst_percent[DIRS];
  int burst_lanes_max[DIRS];
  int burst_frames_max[DIRS];
  int burst_left[DIRS];
  int burst_start[DIRS];
  int burst_width[DIRS];

  // conditional faults
  int kill_left[DIRS][KILL_KINDS];
  int kill_add[DIRS][KILL_KINDS];

  // frames picked by their content: every frame until one with NAK passes, the first idle frame
  // after a sequenced one, and the first frame with a given sequence number
  localparam int PICK_NONE = 0;
  localparam int PICK_UNTIL_NAK = 1;
  localparam int PICK_IDLE = 2;
  localparam int PICK_SEQ = 3;
  bit until_nak[DIRS];
  bit idle_after_seq[DIRS];
  int seq_target[DIRS];
  bit view_until_nak[DIRS];
  bit view_idle_armed[DIRS];
  int view_seq_target[DIRS];

  // a lane pattern that training may cut short
  bit allow_cut[DIRS];
  longint patterns_cut[DIRS];

  // lane maps: physical lane of each logical lane, and the staged map of the next training
  bit [MAX_LANES-1:0] used[DIRS];
  bit [MAX_LANES-1:0] staged_map[DIRS];
  bit staged[DIRS];
  int physical[DIRS][MAX_FRAME];
  int physical_list[DIRS][$];

  // link state as seen from the ports
  int up_run[DIRS];
  bit flowing[DIRS];
  logic link_up_seen[DIRS];
  logic [LANES-1:0] tx_history[DIRS][CHECK_DELAY];

  // next new sequence number per direction, -1 until the first sequenced frame
  int next_new_seq[DIRS];

  // voted channel parser on the sending side
  int parse_state[DIRS];
  bit [7:0] hunt_bits[DIRS];
  int hunt_count[DIRS];
  int parse_kind[DIRS];
  int parse_index[DIRS];
  bit [MAX_LANES-1:0] parse_payload[DIRS];
  bit [15:0] parse_crc[DIRS];
  bit [15:0] parse_sent_crc[DIRS];
  word_t words[DIRS][$];
  int word_count[DIRS][WORD_TYPES];

  // what was corrupted
  longint corrupted[DIRS];
  longint corrupted_single[DIRS];
  longint lane_flips[DIRS][LANES];
  longint frames_checked[DIRS];
  killed_t killed[DIRS][$];

  logic [31:0] touch;

  // frames, training words and pattern cycles sent against the specification
  longint bad_frames[DIRS];
  longint bad_words[DIRS];
  longint bad_patterns[DIRS];
  longint patterns_checked[DIRS];
  int pattern_cycle[DIRS];

  // every fault cleared and the maps empty, called by the testbench before its first action
  function automatic void init();
    touch = 0;
    for (int d = 0; d < DIRS; d++) begin
      bad_frames[d] = 0;
      bad_words[d] = 0;
      bad_patterns[d] = 0;
      patterns_checked[d] = 0;
      pattern_cycle[d] = -1;
      stuck0[d] = '0;
      stuck1[d] = '0;
      open_lane[d] = '0;
      short_and[d] = '0;
      short_or[d] = '0;
      invert[d] = '0;
      stuck0_next[d] = '0;
      stuck1_next[d] = '0;
      open_next[d] = '0;
      short_and_next[d] = '0;
      short_or_next[d] = '0;
      invert_next[d] = '0;
      noise_flip[d] = '0;
      noise_open[d] = '0;
      kill_lane[d] = 0;
      view_flowing[d] = 1'b0;
      view_map_kill[d] = 1'b0;
      view_armed[d] = '0;
      view_next_seq[d] = -1;
      view_second[d] = -1;
      view_nak_lane[d] = 0;
      view_fv_lane[d] = 0;
      view_credit_lane[d] = 0;
      for (int i = 0; i < 8; i++) view_seq_lane[d][i] = 0;
      target_lane[d] = -1;
      second_lane[d] = -1;
      word_kind[d] = WORD_MAP;
      error_period[d] = 0;
      burst_percent[d] = 0;
      burst_lanes_max[d] = 2;
      burst_frames_max[d] = 1;
      burst_left[d] = 0;
      burst_start[d] = 0;
      burst_width[d] = 0;
      for (int k = 0; k < KILL_KINDS; k++) begin
        kill_left[d][k] = 0;
        kill_add[d][k]  = 0;
      end
      until_nak[d] = 1'b0;
      idle_after_seq[d] = 1'b0;
      seq_target[d] = -1;
      view_until_nak[d] = 1'b0;
      view_idle_armed[d] = 1'b0;
      view_seq_target[d] = -1;
      allow_cut[d] = 1'b0;
      patterns_cut[d] = 0;
      for (int i = 0; i < LANES; i++) begin
        degrade_period[d][i] = 0;
        degrade_next[d][i] = 0;
        lane_flips[d][i] = 0;
      end
      staged[d] = 1'b0;
      up_run[d] = 0;
      flowing[d] = 1'b0;
      link_up_seen[d] = 1'b0;
      next_new_seq[d] = -1;
      parse_state[d] = P_HUNT;
      hunt_count[d] = 0;
      corrupted[d] = 0;
      corrupted_single[d] = 0;
      frames_checked[d] = 0;
      for (int k = 0; k < WORD_TYPES; k++) word_count[d][k] = 0;
      set_map(d, '0);
    end
  endfunction

  // the map of a direction, set once the geometry is known
  function automatic void set_map(int d, bit [MAX_LANES-1:0] map);
    used[d] = geometry.used_lanes(map);
    geometry.place(map, physical_list[d]);
    for (int j = 0; j < physical_list[d].size(); j++) physical[d][j] = physical_list[d][j];
    staged[d] = 1'b0;
  endfunction

  // the map that the coming training must choose, taken when the sending end comes up
  function automatic void stage_map(int d, bit [MAX_LANES-1:0] map);
    staged_map[d] = map;
    staged[d] = 1'b1;
  endfunction

  // faults, in effect from the second edge after the call
  function automatic void set_stuck(int d, int lane, bit value);
    if (value) stuck1_next[d][lane] = 1'b1;
    else stuck0_next[d][lane] = 1'b1;
  endfunction

  function automatic void set_open(int d, int lane);
    open_next[d][lane] = 1'b1;
  endfunction

  // lanes lane and lane + 1 shorted, each receiving the AND or the OR of the two
  function automatic void set_short(int d, int lane, bit use_and);
    if (use_and) short_and_next[d][lane] = 1'b1;
    else short_or_next[d][lane] = 1'b1;
  endfunction

  function automatic void set_invert(int d, int lane);
    invert_next[d][lane] = 1'b1;
  endfunction

  function automatic void clear_lane(int d, int lane);
    stuck0_next[d][lane] = 1'b0;
    stuck1_next[d][lane] = 1'b0;
    open_next[d][lane] = 1'b0;
    short_and_next[d][lane] = 1'b0;
    short_or_next[d][lane] = 1'b0;
    invert_next[d][lane] = 1'b0;
    degrade_next[d][lane] = 0;
  endfunction

  function automatic void clear_faults(int d);
    for (int lane = 0; lane < LANES; lane++) clear_lane(d, lane);
  endfunction

  function automatic void set_degrade(int d, int lane, int period);
    degrade_next[d][lane] = period;
  endfunction

  function automatic void set_errors(int d, int period, int bursts = 0, int lanes_max = 8,
                                     int frames_max = 4);
    error_period[d] = period;
    burst_percent[d] = bursts;
    burst_lanes_max[d] = lanes_max;
    burst_frames_max[d] = frames_max;
  endfunction

  function automatic void kill(int d, int kind, int count);
    kill_add[d][kind] += count;
  endfunction

  // training words of one type to corrupt, by inverting every lane at a payload bit
  function automatic void kill_words(int d, int kind, int count);
    word_kind[d] = kind;
    kill_add[d][KILL_MAP_WORD] += count;
  endfunction

  function automatic void cancel_kills(int d);
    for (int k = 0; k < KILL_KINDS; k++) begin
      kill_add[d][k] = -kill_left[d][k];
    end
  endfunction

  // every frame lost until the first frame with NAK set, which passes
  function automatic void kill_until_nak(int d);
    until_nak[d] = 1'b1;
  endfunction

  // the first idle frame that follows a sequenced frame
  function automatic void kill_idle_after_burst(int d);
    idle_after_seq[d] = 1'b1;
  endfunction

  // the first sequenced frame, new or replayed, that carries sequence number seq
  function automatic void kill_seq(int d, int seq);
    seq_target[d] = seq;
  endfunction

  function automatic bit picks_left(int d);
    return until_nak[d] || idle_after_seq[d] || seq_target[d] >= 0;
  endfunction

  // The next lane pattern of direction d may end early, on a cycle in which lane i carries
  // i mod 2, because its attempt failed or restarted.
  function automatic void expect_cut(int d);
    allow_cut[d] = 1'b1;
  endfunction

  // the physical lane that conditional faults flip, or -1 for a random lane in use
  function automatic void aim(int d, int lane, int second = -1);
    target_lane[d] = lane;
    second_lane[d] = second;
  endfunction

  function automatic int kills_left(int d, int kind);
    return kill_left[d][kind] + kill_add[d][kind];
  endfunction

  // the lanes that fail the training pattern under the faults set
  function automatic bit [MAX_LANES-1:0] pattern_failures(int d);
    bit [MAX_LANES-1:0] failed = '0;
    for (int lane = 0; lane < LANES; lane++) begin
      if (stuck0_next[d][lane] || stuck1_next[d][lane] || open_next[d][lane] ||
          invert_next[d][lane])
        failed[lane] = 1'b1;
      if ((short_and_next[d][lane] || short_or_next[d][lane]) && lane + 1 < LANES) begin
        failed[lane]   = 1'b1;
        failed[lane+1] = 1'b1;
      end
    end
    return failed;
  endfunction

  function automatic int words_seen(int d, int kind);
    return word_count[d][kind];
  endfunction

  // last word of a kind, or a stamp of -1
  function automatic word_t last_word(int d, int kind);
    word_t none;
    none.stamp = -1;
    none.kind = kind;
    none.payload = '0;
    none.crc_ok = 1'b0;
    for (int i = words[d].size() - 1; i >= 0; i--) if (words[d][i].kind == kind) return words[d][i];
    return none;
  endfunction

  // the words and corrupted frames seen so far are forgotten, the counts kept
  function automatic void clear_log(int d);
    words[d].delete();
    killed[d].delete();
    for (int k = 0; k < WORD_TYPES; k++) word_count[d][k] = 0;
  endfunction

  // fields of the frame on the lanes, through the map in use
  function automatic int field(int d, logic [LANES-1:0] tx, int low, int width);
    int value = 0;
    for (int i = width - 1; i >= 0; i--) value = (value << 1) | int'(tx[physical[d][low+i]]);
    return value;
  endfunction

  function automatic bit sequenced(int d, logic [LANES-1:0] tx);
    return tx[physical[d][geometry.fv_bit]] || tx[physical[d][geometry.cr_valid_bit]];
  endfunction

  // whether a conditional fault takes the frame on the lanes in this cycle
  function automatic int kill_match(int d, logic [LANES-1:0] tx);
    bit is_sequenced;
    bit is_new;
    int seq = 0;
    bit [KILL_KINDS-1:0] armed = view_armed[d];
    if (view_map_kill[d]) return KILL_MAP_WORD;
    if (!view_flowing[d] || armed == '0) return -1;
    is_sequenced = tx[view_fv_lane[d]] || tx[view_credit_lane[d]];
    for (int i = geometry.seq_w - 1; i >= 0; i--) seq = (seq << 1) | int'(tx[view_seq_lane[d][i]]);
    is_new = is_sequenced && (view_next_seq[d] < 0 || seq == view_next_seq[d]);
    if (armed[KILL_ANY]) return KILL_ANY;
    if (armed[KILL_NAK] && tx[view_nak_lane[d]]) return KILL_NAK;
    if (armed[KILL_NEW_FLIT] && is_new && tx[view_fv_lane[d]]) return KILL_NEW_FLIT;
    if (armed[KILL_NEW_SEQ] && is_new) return KILL_NEW_SEQ;
    if (armed[KILL_REPLAY] && is_sequenced && !is_new) return KILL_REPLAY;
    return -1;
  endfunction

  // whether a fault picked by content takes the frame on the lanes in this cycle
  function automatic int pick_match(int d, logic [LANES-1:0] tx);
    bit is_sequenced;
    int seq = 0;
    if (!view_flowing[d]) return PICK_NONE;
    is_sequenced = tx[view_fv_lane[d]] || tx[view_credit_lane[d]];
    for (int i = geometry.seq_w - 1; i >= 0; i--) seq = (seq << 1) | int'(tx[view_seq_lane[d][i]]);
    if (view_until_nak[d] && !tx[view_nak_lane[d]]) return PICK_UNTIL_NAK;
    if (view_idle_armed[d] && !is_sequenced) return PICK_IDLE;
    if (view_seq_target[d] >= 0 && is_sequenced && seq == view_seq_target[d]) return PICK_SEQ;
    return PICK_NONE;
  endfunction

  function automatic logic [LANES-1:0] lanes_out(int d, logic [LANES-1:0] tx, logic [31:0] unused);
    logic [LANES-1:0] value = tx ^ noise_flip[d] ^ invert[d];
    int kind = kill_match(d, tx);
    if (kind < 0 && pick_match(d, tx) != PICK_NONE) kind = KILL_ANY;
    if (kind == KILL_MAP_WORD) value = ~value;
    else if (kind >= 0) begin
      value[kill_lane[d]] = ~value[kill_lane[d]];
      if (view_second[d] >= 0) value[view_second[d]] = ~value[view_second[d]];
    end
    value = (value & ~stuck0[d]) | stuck1[d];
    value = (value & ~open_lane[d]) | (noise_open[d] & open_lane[d]);
    if ((short_and[d] | short_or[d]) != '0) begin
      for (int lane = 0; lane + 1 < LANES; lane++) begin
        if (short_and[d][lane]) begin
          value[lane]   = value[lane] & value[lane+1];
          value[lane+1] = value[lane];
        end else if (short_or[d][lane]) begin
          value[lane]   = value[lane] | value[lane+1];
          value[lane+1] = value[lane];
        end
      end
    end
    return value;
  endfunction

  // no delay: the adapters register the lanes at both dies
  assign b_rx_lane = lanes_out(0, a_tx_lane, touch);
  assign a_rx_lane = lanes_out(1, b_tx_lane, touch);

  function automatic int random_used_lane(int d);
    return physical[d][$urandom_range(geometry.frame_w-1)];
  endfunction

  // frame on the sending side: CRC, reserved bits and idle frames as specified
  function automatic void check_frame(int d, logic [LANES-1:0] tx);
    bit [MAX_FRAME-1:0] bits = geometry.frame_of(MAX_LANES'(tx), physical_list[d]);
    frame_t f = geometry.decode(bits);
    string problem = "";
    frames_checked[d]++;
    if (!geometry.frame_good(bits)) begin
      problem = $sformatf("CRC 0x%04h where its bits give 0x%04h", f.crc, geometry.frame_crc(bits));
    end else if (!f.reserved_zero) begin
      problem = "reserved bits set";
    end else if (!f.fv && !f.cr_valid && (f.seq != 0 || (bits >> geometry.body_lo) != '0)) begin
      problem = $sformatf("an idle frame with sequence %0d or body bits set", f.seq);
    end
    if (problem != "") begin
      bad_frames[d]++;
      if (bad_frames[d] <= 3) begin
        $display("cycle %0d: bond %s: frame sent with %s", cycle, d == 0 ? "A to B" : "B to A",
                 problem);
      end
    end
  endfunction

  function automatic void parse(int d, logic [LANES-1:0] tx);
    int ones = $countones(tx);
    int dissent = geometry.groups * geometry.spares;
    bit b;
    if (ones > dissent && ones < LANES - dissent) begin
      parse_state[d] = P_HUNT;
      hunt_count[d]  = 0;
      return;
    end
    b = ones >= LANES - dissent;
    case (parse_state[d])
      P_HUNT: begin
        hunt_bits[d] = {hunt_bits[d][6:0], b};
        if (hunt_count[d] < 8) hunt_count[d]++;
        if (hunt_count[d] == 8 && hunt_bits[d] == WORD_SYNC) begin
          parse_state[d] = P_TYPE;
          parse_index[d] = 0;
          parse_kind[d]  = 0;
          parse_crc[d]   = CRC_SEED;
        end
      end
      P_TYPE: begin
        parse_kind[d] = (parse_kind[d] << 1) | int'(b);
        parse_crc[d]  = crc_step(parse_crc[d], b);
        parse_index[d]++;
        if (parse_index[d] == 4) begin
          parse_index[d]   = 0;
          parse_payload[d] = '0;
          if (parse_kind[d] >= WORD_TREQ && parse_kind[d] <= WORD_DOWN) begin
            parse_state[d] = P_PAYLOAD;
          end else begin
            parse_state[d] = P_HUNT;
            hunt_count[d]  = 0;
          end
        end
      end
      P_PAYLOAD: begin
        parse_payload[d] = (parse_payload[d] << 1) | MAX_LANES'(b);
        parse_crc[d] = crc_step(parse_crc[d], b);
        parse_index[d]++;
        if (parse_index[d] == geometry.payload_bits(parse_kind[d])) begin
          parse_state[d] = P_CRC;
          parse_index[d] = 0;
          parse_sent_crc[d] = '0;
        end
      end
      default: begin
        parse_sent_crc[d] = {parse_sent_crc[d][14:0], b};
        parse_index[d]++;
        if (parse_index[d] == 16) begin
          word_t w;
          w.stamp = cycle;
          w.kind = parse_kind[d];
          w.payload = parse_payload[d];
          w.crc_ok = parse_sent_crc[d] == parse_crc[d];
          words[d].push_back(w);
          word_count[d][w.kind]++;
          if (w.kind == WORD_TACK && w.crc_ok) pattern_cycle[d] = 0;
          if (!w.crc_ok) begin
            bad_words[d]++;
            if (bad_words[d] <= 3) begin
              $display(
                  "cycle %0d: bond %s: training word type %0d sent with CRC 0x%04h, not 0x%04h",
                  cycle, d == 0 ? "A to B" : "B to A", w.kind, parse_sent_crc[d], parse_crc[d]);
            end
          end
          parse_state[d] = P_HUNT;
          hunt_count[d]  = 0;
        end
      end
    endcase
  endfunction

  // what the lanes carry in the cycle after a cut: lane i carries i mod 2
  function automatic bit [MAX_LANES-1:0] cut_lanes();
    bit [MAX_LANES-1:0] value = '0;
    for (int lane = 0; lane < LANES; lane++) value[lane] = lane % 2;
    return value;
  endfunction

  function automatic bit [15:0] crc_step(bit [15:0] crc, bit b);
    bit feedback = crc[15] ^ b;
    crc = crc << 1;
    if (feedback) crc ^= CRC_POLY;
    return crc;
  endfunction

  // noise of the next cycle
  function automatic logic [LANES-1:0] draw_flips(int d, bit frames);
    logic [LANES-1:0] flips = '0;
    for (int lane = 0; lane < LANES; lane++) begin
      if (degrade_period[d][lane] > 0 && $urandom_range(degrade_period[d][lane] - 1) == 0)
        flips[lane] = 1'b1;
    end
    if (!frames || error_period[d] == 0) begin
      burst_left[d] = 0;
      return flips;
    end
    if (burst_left[d] > 0) begin
      burst_left[d]--;
    end else if ($urandom_range(error_period[d] - 1) == 0) begin
      if ($urandom_range(99) < burst_percent[d]) begin
        burst_width[d] = $urandom_range(burst_lanes_max[d], 2);
        burst_start[d] = $urandom_range(geometry.frame_w - burst_width[d]);
        burst_left[d]  = $urandom_range(burst_frames_max[d], 1);
        burst_left[d]--;
      end else begin
        burst_width[d] = 1;
        burst_start[d] = $urandom_range(geometry.frame_w - 1);
      end
    end else begin
      return flips;
    end
    for (int j = 0; j < burst_width[d]; j++) flips[physical[d][burst_start[d]+j]] = 1'b1;
    return flips;
  endfunction

  // once per edge: count what the lanes carried, then prepare the next cycle
  always @(posedge clk) begin
    logic [LANES-1:0] tx;
    logic [LANES-1:0] rx;
    logic [LANES-1:0] differ;
    logic [LANES-1:0] flips;
    logic [LANES-1:0] opens;
    int kind;
    int pick;
    bit last_sequenced;
    int seq;
    bit source_up;
    bit sink_up;

    for (int d = 0; d < DIRS; d++) begin
      tx = d == 0 ? a_tx_lane : b_tx_lane;
      rx = d == 0 ? b_rx_lane : a_rx_lane;
      source_up = d == 0 ? a_link_up : b_link_up;
      sink_up = d == 0 ? b_link_up : a_link_up;

      // frames corrupted in the cycle that ends here
      kind = kill_match(d, tx);
      if (kind >= 0) begin
        kill_left[d][kind]--;
        if (kind != KILL_MAP_WORD) begin
          killed_t k;
          k.stamp = cycle;
          k.frame = geometry.decode(geometry.frame_of(MAX_LANES'(tx), physical_list[d]));
          killed[d].push_back(k);
        end
      end else begin
        pick = pick_match(d, tx);
        if (pick != PICK_NONE) begin
          killed_t k;
          k.stamp = cycle;
          k.frame = geometry.decode(geometry.frame_of(MAX_LANES'(tx), physical_list[d]));
          killed[d].push_back(k);
          if (pick == PICK_IDLE) idle_after_seq[d] = 1'b0;
          if (pick == PICK_SEQ) seq_target[d] = -1;
        end
      end
      if (view_until_nak[d] && view_flowing[d] && tx[view_nak_lane[d]]) until_nak[d] = 1'b0;
      last_sequenced = view_flowing[d] && (tx[view_fv_lane[d]] || tx[view_credit_lane[d]]);
      differ = (tx ^ rx) & used[d][LANES-1:0];
      if (flowing[d] && differ != '0) begin
        corrupted[d]++;
        if ($countones(differ) == 1) begin
          corrupted_single[d]++;
          for (int lane = 0; lane < LANES; lane++) if (differ[lane]) lane_flips[d][lane]++;
        end
      end
      if (flowing[d] && sequenced(d, tx)) begin
        seq = field(d, tx, geometry.seq_lo, geometry.seq_w);
        if (next_new_seq[d] < 0 || seq == next_new_seq[d])
          next_new_seq[d] = (seq + 1) % geometry.seq_space();
      end

      // the lane pattern follows the TACK's last bit
      if (pattern_cycle[d] >= 0 && allow_cut[d] && MAX_LANES'(tx) == cut_lanes()) begin
        patterns_cut[d]++;
        allow_cut[d] = 1'b0;
        pattern_cycle[d] = -1;
      end
      if (pattern_cycle[d] >= 0) begin
        patterns_checked[d]++;
        if (MAX_LANES'(tx) != geometry.pattern_lanes(pattern_cycle[d])) begin
          bad_patterns[d]++;
          if (bad_patterns[d] <= 3) begin
            $display("cycle %0d: bond %s: pattern cycle %0d differs from the PRBS", cycle,
                     d == 0 ? "A to B" : "B to A", pattern_cycle[d]);
          end
        end
        pattern_cycle[d]++;
        if (pattern_cycle[d] == geometry.pattern_cycles) pattern_cycle[d] = -1;
      end

      // sending side: frames a few cycles back, training words now
      if (up_run[d] >= SETTLE_EDGES + CHECK_DELAY && source_up && sink_up)
        check_frame(d, tx_history[d][CHECK_DELAY-1]);
      for (int i = CHECK_DELAY - 1; i > 0; i--) tx_history[d][i] = tx_history[d][i-1];
      tx_history[d][0] = tx;
      // a reset cuts the word in flight, and its zero lanes are not the rest of that word
      if (d == 0 ? a_running : b_running) parse(d, tx);
      else begin
        parse_state[d] = P_HUNT;
        hunt_count[d]  = 0;
      end

      // a new map from the training that brought the sending end up
      if (source_up && !link_up_seen[d] && staged[d]) set_map(d, staged_map[d]);
      link_up_seen[d] = source_up;
      if (source_up && sink_up) up_run[d]++;
      else up_run[d] = 0;
      flowing[d] = up_run[d] >= SETTLE_EDGES;

      // faults and noise of the next cycle
      for (int k = 0; k < KILL_KINDS; k++) begin
        kill_left[d][k] += kill_add[d][k];
        kill_add[d][k] = 0;
        if (kill_left[d][k] < 0) kill_left[d][k] = 0;
      end
      view_flowing[d]  <= flowing[d];
      view_next_seq[d] <= next_new_seq[d];
      for (int k = 0; k < KILL_KINDS; k++) view_armed[d][k] <= kill_left[d][k] > 0;
      view_map_kill[d] <= parse_state[d] == P_PAYLOAD && parse_kind[d] == word_kind[d] &&
          parse_index[d] == 3 && kill_left[d][KILL_MAP_WORD] > 0;
      view_second[d] <= second_lane[d];
      view_until_nak[d] <= until_nak[d];
      view_idle_armed[d] <= idle_after_seq[d] && last_sequenced;
      view_seq_target[d] <= seq_target[d];
      view_nak_lane[d] <= physical[d][geometry.nak_bit];
      view_fv_lane[d] <= physical[d][geometry.fv_bit];
      view_credit_lane[d] <= physical[d][geometry.cr_valid_bit];
      for (int i = 0; i < 8; i++) begin
        view_seq_lane[d][i] <= i < geometry.seq_w ? physical[d][geometry.seq_lo+i] : 0;
      end
      for (int lane = 0; lane < LANES; lane++) degrade_period[d][lane] = degrade_next[d][lane];
      flips = draw_flips(d, flowing[d]);
      for (int w = 0; w < (LANES + 31) / 32; w++) opens[w*32+:32] = $urandom;
      noise_flip[d] <= flips;
      noise_open[d] <= opens;
      kill_lane[d] <= target_lane[d] >= 0 ? target_lane[d] : random_used_lane(d);
      stuck0[d] <= stuck0_next[d];
      stuck1[d] <= stuck1_next[d];
      open_lane[d] <= open_next[d];
      short_and[d] <= short_and_next[d];
      short_or[d] <= short_or_next[d];
      invert[d] <= invert_next[d];
    end
    touch <= touch + 1;
  end

endmodule
