// frames of one direction as its lanes carry them
typedef struct {
  longint stamp;
  int seq;
  bit replay;
  bit run_start;
  int acked;
} lane_frame_t;

// acknowledgments of the good frames that the sending end receives
typedef struct {
  longint stamp;
  int ack;
  bit nak;
} lane_ack_t;

bit lane_log_on = 1'b0;
lane_frame_t lane_frames[$];
lane_ack_t lane_acks[$];
int lane_next_new;
int lane_acked;
int lane_window_max;
longint lane_window_over;
longint lane_runs;
longint lane_new_frames;
longint lane_wraps;

function automatic void clear_lane_log();
  lane_frames.delete();
  lane_acks.delete();
  lane_window_max = 0;
  lane_window_over = 0;
  lane_runs = 0;
  lane_new_frames = 0;
  lane_wraps = 0;
endfunction

// Sequenced frames that end d sends, new or replayed, with the window that each new frame opens.
// The acknowledgments are taken from the far lanes no later than the sender can have used them,
// so a window above REPLAY_DEPTH here is one at the sender too.
task automatic log_lanes(int d);  /*verilator no_inline_task*/
  int other = 1 - d;
  int space = geometry.seq_space();
  bit last_replay = 1'b0;
  int last_seq = -1;
  lane_next_new = -1;
  lane_acked = -1;
  clear_lane_log();
  while (lane_log_on) begin
    bit [MAX_FRAME-1:0] sent;
    bit [MAX_FRAME-1:0] back;
    @(posedge clk);
    if (link_up[SIDE_A] !== 1'b1 || link_up[SIDE_B] !== 1'b1) continue;
    back = geometry.frame_of(MAX_LANES'(rx_lane[d]), bond.physical_list[other]);
    sent = geometry.frame_of(MAX_LANES'(tx_lane[d]), bond.physical_list[d]);
    if (geometry.frame_good(back)) begin
      frame_t f = geometry.decode(back);
      lane_ack_t a;
      a.stamp = cycle;
      a.ack   = f.ack;
      a.nak   = f.nak;
      lane_acks.push_back(a);
      lane_acked = f.ack;
    end
    if (geometry.frame_good(sent)) begin
      frame_t f = geometry.decode(sent);
      if (f.fv || f.cr_valid) begin
        lane_frame_t r;
        r.stamp = cycle;
        r.seq = f.seq;
        r.acked = lane_acked;
        r.replay = lane_next_new >= 0 && f.seq != lane_next_new;
        r.run_start = r.replay && !(last_replay && f.seq == (last_seq + 1) % space);
        if (!r.replay) begin
          lane_new_frames++;
          if (f.seq == 0) lane_wraps++;
          lane_next_new = (f.seq + 1) % space;
          if (lane_acked >= 0) begin
            int n = (f.seq - lane_acked - 1 + 2 * space) % space + 1;
            if (n > lane_window_max) lane_window_max = n;
            if (n > geometry.replay_depth) begin
              lane_window_over++;
              if (lane_window_over <= 3)
                fail($sformatf(
                     "end %s sent new frame %0d with %0d frames outstanding after ACK %0d",
                     side_name(
                         d
                     ),
                     f.seq,
                     n,
                     lane_acked
                     ));
            end
          end
        end
        if (r.run_start) lane_runs++;
        last_replay = r.replay;
        last_seq = f.seq;
        lane_frames.push_back(r);
      end
    end
  end
endtask

task automatic start_lane_log(int d);  /*verilator no_inline_task*/
  lane_log_on = 1'b1;
  fork
    log_lanes(d);
  join_none
  @(posedge clk);
endtask

task automatic stop_lane_log();  /*verilator no_inline_task*/
  lane_log_on = 1'b0;
  wait_cycles(2);
endtask

// waits between edges, so that the bond's count of this edge is settled
task automatic wait_kills_settled(int d, int kind, int budget,
                                  string what);  /*verilator no_inline_task*/
  int waited = 0;
  while (bond.kills_left(
      d, kind
  ) > 0 && waited < budget) begin
    @(negedge clk);
    waited++;
  end
  check(bond.kills_left(d, kind) == 0, $sformatf("%s: the frame to corrupt never came", what));
endtask

task automatic wait_picks(int d, int budget, string what);  /*verilator no_inline_task*/
  int waited = 0;
  while (bond.picks_left(
      d
  ) && waited < budget) begin
    @(negedge clk);
    waited++;
  end
  check(!bond.picks_left(d), $sformatf("%s: the frames to corrupt never came", what));
endtask

// The frame that the far die registers at edge `at` is corrupted. The bond arms a fault at the
// second edge after the call, so the call is placed between the two edges before.
task automatic kill_at_edge(int d, longint at, string what);  /*verilator no_inline_task*/
  do @(negedge clk); while (cycle < at - 1);
  check_value($sformatf("%s: edge of the kill call", what), cycle, at - 1);
  bond.kill(d, KILL_ANY, 1);
  wait_kills_settled(d, KILL_ANY, 8, what);
  check_value($sformatf("%s: edge of the corrupted frame", what), bond.killed[d][$].stamp, at);
endtask

// single flits, one per VC in turn, never more than a VC's depth
function automatic void add_spread(int s, int count);
  int per_vc [NUM_VC] = '{default: 0};
  int vc = 0;
  for (int i = 0; i < count; i++) begin
    while (per_vc[vc] >= vc_depth(vc)) vc = (vc + 1) % NUM_VC;
    add_packet(s, vc, 1, -1, 0);
    per_vc[vc]++;
    vc = (vc + 1) % NUM_VC;
  end
endfunction

function automatic void hold_credits(int s, bit on);
  for (int vc = 0; vc < NUM_VC; vc++) ports[s].hold[vc] = on;
endfunction

// The one flit of frame k is lost on its way to B, and B's NAK for it too, so A's replay timer
// runs from frame k with no progress. A later idle frame toward B is lost `offset` edges after
// frame k, and its NAK reaches A around the timer's expiry.
task automatic timer_nak_point(int offset, output bit [31:0] a_values[NUM_CNT],
                               output bit [31:0] b_values[NUM_CNT],
                               output bit idle_lost);  /*verilator no_inline_task*/
  longint frame_edge;
  string  what = $sformatf("timer_nak: offset %0d", offset);
  drain(2000, what);
  clear_counters();
  bond.kill(1, KILL_NAK, 1);
  bond.kill(0, KILL_NEW_FLIT, 1);
  between_edges();
  ports[SIDE_A].add_packet(offset % NUM_VC, 1, 0);
  wait_kills_settled(0, KILL_NEW_FLIT, 100, what);
  frame_edge = bond.killed[0][$].stamp;
  wait_kills_settled(1, KILL_NAK, 40, what);
  kill_at_edge(0, frame_edge + offset, what);
  idle_lost = !bond.killed[0][$].frame.fv && !bond.killed[0][$].frame.cr_valid;
  wait_cycles(200);
  fork
    counters_of(SIDE_A, a_values);
    counters_of(SIDE_B, b_values);
  join
endtask

// A replay timer expiry and a NAK in one cycle start one rewind, counted in REWINDS and
// TIMEOUTS. The lost idle frame moves one edge per point, from a NAK well before the expiry to
// one after it. Early points rewind on the NAK alone and late ones on the timer, the NAK then
// falling in the holdoff, so every point counts one rewind and TIMEOUTS steps once from 0 to 1.
task automatic test_timer_nak();  /*verilator no_inline_task*/
  int timeout = geometry.timer_reset[T_REPLAY_TIMEOUT];
  int first = timeout - 24;
  int step_offset = -1;
  int late = 0;
  int points = 0;
  int offset;

  start_link("timer_nak: bring-up");
  credit_mode(SIDE_A, CREDIT_AT_ONCE);
  credit_mode(SIDE_B, CREDIT_AT_ONCE);
  offset = first;
  while (late < 4 && offset < first + 40) begin
    bit [31:0] a_values[NUM_CNT];
    bit [31:0] b_values[NUM_CNT];
    bit idle_lost;
    string what = $sformatf("timer_nak: offset %0d", offset);
    timer_nak_point(offset, a_values, b_values, idle_lost);
    points++;
    $display("timer_nak: frame lost %0d edges after the flit, REWINDS %0d TIMEOUTS %0d", offset,
             a_values[CNT_REWINDS], a_values[CNT_TIMEOUTS]);
    check(idle_lost, {what, ": the frame lost toward B is idle"});
    check_value({what, ": A REWINDS"}, a_values[CNT_REWINDS], 1);
    check_range({what, ": A TIMEOUTS"}, a_values[CNT_TIMEOUTS], 0, 1);
    check_value({what, ": A NAK_RX"}, a_values[CNT_NAK_RX], 1);
    check_value({what, ": A CRC_ERR"}, a_values[CNT_CRC_ERR], 1);
    check_value({what, ": A FLITS_TX"}, a_values[CNT_FLITS_TX], 1);
    check_value({what, ": B CRC_ERR"}, b_values[CNT_CRC_ERR], 2);
    check_value({what, ": B NAK_TX"}, b_values[CNT_NAK_TX], 2);
    check_value({what, ": B FLITS_RX"}, b_values[CNT_FLITS_RX], 1);
    check_value({what, ": B REWINDS"}, b_values[CNT_REWINDS], 0);
    if (offset < first + 2)
      check_value({what, ": A TIMEOUTS, NAK first"}, a_values[CNT_TIMEOUTS], 0);
    if (a_values[CNT_TIMEOUTS] == 1) begin
      if (step_offset < 0) step_offset = offset;
      late++;
    end else if (step_offset >= 0) begin
      fail({what, ": a NAK later than a timeout still rewinds without it"});
    end
    offset++;
  end
  check(
      step_offset >= 0 && late >= 4, $sformatf(
      "timer_nak: %0d points from offset %0d reached no timer expiry before the NAK", points, first
      ));
  $display("timer_nak: the timer's rewind meets the NAK from offset %0d", step_offset);
  finish_traffic(quiet_link(), "timer_nak");
endtask

// About 30 frames outstanding with every acknowledgment lost, then REPLAY_TIMEOUT 8, below the
// length of the rewind, so that the timer restarts each rewind before it ends.
task automatic test_timer_in_rewind();  /*verilator no_inline_task*/
  bit [31:0] a_values[NUM_CNT];
  bit [31:0] b_values[NUM_CNT];
  bit [31:0] status;
  int space = geometry.seq_space();
  int burst = 30;
  int losses = 150;
  int window = 0;
  int first_seq;
  int rewinding = 0;
  longint write_edge;
  longint last_loss;
  longint span;
  longint waited = 0;
  int outside = 0;

  start_link("timer_in_rewind: bring-up");
  set_timer(SIDE_A, T_RETRAIN_REWINDS, 0);
  credit_mode(SIDE_A, CREDIT_AT_ONCE);
  credit_mode(SIDE_B, CREDIT_AT_ONCE);
  add_random(SIDE_A, 20, 0);
  drain(2000, "timer_in_rewind: quiet");
  clear_counters();
  first_seq = bond.next_new_seq[0];
  hold_credits(SIDE_B, 1'b1);
  start_lane_log(SIDE_A);

  bond.kill(1, KILL_ANY, losses);
  between_edges();
  add_spread(SIDE_A, burst);
  while (window < burst && waited < 80) begin
    reg_read(SIDE_A, DREG_STATUS, status);
    window = int'(status[DST_WINDOW_HI:DST_WINDOW_LO]);
    waited += 3;
  end
  check_value("timer_in_rewind: A's window before the timer is lowered", window, burst);
  set_timer(SIDE_A, T_REPLAY_TIMEOUT, 8);
  write_edge = cycle - 1;
  repeat (8) begin
    reg_read(SIDE_A, DREG_STATUS, status);
    rewinding += status[DST_REWINDING];
    check_value("timer_in_rewind: A's window while rewinding", status[DST_WINDOW_HI:DST_WINDOW_LO],
                burst);
  end
  check(rewinding >= 4, $sformatf(
        "timer_in_rewind: STATUS.REWINDING read set %0d times in 8", rewinding));
  wait_kills_settled(1, KILL_ANY, losses + 100, "timer_in_rewind");
  last_loss = bond.killed[1][$].stamp;
  wait_cycles(100);
  set_timer(SIDE_A, T_REPLAY_TIMEOUT, geometry.timer_reset[T_REPLAY_TIMEOUT]);
  stop_lane_log();
  hold_credits(SIDE_B, 1'b0);
  drain(4000, "timer_in_rewind");
  wait_cycles(20);
  fork
    counters_of(SIDE_A, a_values);
    counters_of(SIDE_B, b_values);
  join

  // a rewind at the write, as the count has passed 8, then one every 8 or 9 cycles until the
  // first good frame from B
  span = last_loss - write_edge;
  $display("timer_in_rewind: %0d rewinds in %0d cycles without progress, %0d replay runs seen",
           a_values[CNT_REWINDS], span, lane_runs);
  check_value("timer_in_rewind: A TIMEOUTS, every rewind by the timer", a_values[CNT_TIMEOUTS],
              a_values[CNT_REWINDS]);
  check_range("timer_in_rewind: A TIMEOUTS over the losses", a_values[CNT_TIMEOUTS],
              1 + (span - 4) / 9, 2 + (span + 4) / 8);
  check_value("timer_in_rewind: replay runs on the lanes, one per rewind", lane_runs,
              a_values[CNT_REWINDS]);
  check_value("timer_in_rewind: A NAK_RX", a_values[CNT_NAK_RX], 0);
  check_value("timer_in_rewind: A RETRAINS with RETRAIN_REWINDS 0", a_values[CNT_RETRAINS], 0);
  check_value("timer_in_rewind: A CRC_ERR", a_values[CNT_CRC_ERR], losses);
  check_value("timer_in_rewind: B NAK_TX, duplicates draw none", b_values[CNT_NAK_TX], 0);
  check_value("timer_in_rewind: B CRC_ERR", b_values[CNT_CRC_ERR], 0);
  check_value("timer_in_rewind: B FLITS_RX", b_values[CNT_FLITS_RX], burst);
  check_value("timer_in_rewind: B REWINDS", b_values[CNT_REWINDS], 0);
  check_value("timer_in_rewind: new frames", lane_new_frames, burst);

  // every run restarts from the oldest frame and goes on in order inside the burst
  foreach (lane_frames[i]) begin
    int position = (lane_frames[i].seq - first_seq + space) % space;
    if (!lane_frames[i].replay) continue;
    if (position >= burst || (lane_frames[i].run_start && position != 0)) outside++;
  end
  check_value("timer_in_rewind: replayed frames outside the burst or runs not from its start",
              outside, 0);
  expect_errors(SIDE_A, 0, 0, "timer_in_rewind");
  clear_counters();
  add_random(SIDE_A, 100, 20);
  add_random(SIDE_B, 100, 20);
  finish_traffic(quiet_link(), "timer_in_rewind");
endtask

// A burst from A with every frame from B lost until B's first NAK. lost_offset < 0 loses the
// first idle frame after the burst, so the NAK frame brings the ACK of the whole burst; otherwise
// the frame of the burst at that offset is lost, and the NAK frame acknowledges those before it.
task automatic ack_nak_burst(int length, int lost_offset,
                             string what);  /*verilator no_inline_task*/
  bit [31:0] a_values[NUM_CNT];
  bit [31:0] b_values[NUM_CNT];
  int space = geometry.seq_space();
  int first_seq;
  int last_seq;
  int acked_seq;
  int nak_index = -1;
  int early_acks = 0;
  int first_replay = -1;
  int low_replays = 0;

  drain(2000, what);
  clear_counters();
  first_seq = bond.next_new_seq[0];
  last_seq  = (first_seq + length - 1) % space;
  acked_seq = lost_offset < 0 ? last_seq : (first_seq + lost_offset - 1) % space;
  hold_credits(SIDE_B, 1'b1);
  start_lane_log(SIDE_A);
  bond.kill_until_nak(1);
  if (lost_offset < 0) bond.kill_idle_after_burst(0);
  else bond.kill_seq(0, (first_seq + lost_offset) % space);
  between_edges();
  add_spread(SIDE_A, length);
  wait_picks(0, 200, what);
  wait_picks(1, 200, what);
  wait_cycles(80);
  stop_lane_log();
  hold_credits(SIDE_B, 1'b0);
  drain(2000, what);
  wait_cycles(20);
  fork
    counters_of(SIDE_A, a_values);
    counters_of(SIDE_B, b_values);
  join

  // the NAK frame is the first good frame at A that acknowledges any of the burst
  foreach (lane_acks[i]) begin
    if (nak_index < 0 && lane_acks[i].nak) nak_index = i;
    if (nak_index < 0 && lane_acks[i].ack != (first_seq - 1 + space) % space) early_acks++;
  end
  check(nak_index >= 0, {what, ": no NAK frame from B reached A"});
  if (nak_index >= 0) begin
    check_value({what, ": ACK of B's NAK frame"}, lane_acks[nak_index].ack, acked_seq);
  end
  check_value({what, ": good frames at A with an ACK of the burst before the NAK"}, early_acks, 0);
  check_value({what, ": B CRC_ERR"}, b_values[CNT_CRC_ERR], 1);
  check_value({what, ": B FLITS_RX"}, b_values[CNT_FLITS_RX], length);
  check_value({what, ": A TIMEOUTS"}, a_values[CNT_TIMEOUTS], 0);
  check_value({what, ": A NAK_RX, every NAK frame of B"}, a_values[CNT_NAK_RX],
              b_values[CNT_NAK_TX]);
  check_value({what, ": B REWINDS"}, b_values[CNT_REWINDS], 0);
  if (lost_offset < 0) begin
    check_value({what, ": A REWINDS, the ACK empties the window"}, a_values[CNT_REWINDS], 0);
    check_value({what, ": B NAK_TX"}, b_values[CNT_NAK_TX], 1);
    check_value({what, ": replayed frames"}, lane_runs, 0);
  end else begin
    check_value({what, ": A REWINDS"}, a_values[CNT_REWINDS], 1);
    check_value({what, ": replay runs"}, lane_runs, 1);
    foreach (lane_frames[i]) begin
      int position = (lane_frames[i].seq - first_seq + space) % space;
      if (!lane_frames[i].replay) continue;
      if (first_replay < 0) first_replay = lane_frames[i].seq;
      if (position < lost_offset) low_replays++;
    end
    check_value({what, ": first replayed frame, from the A after the ACK"}, first_replay,
                (first_seq + lost_offset) % space);
    check_value({what, ": acknowledged frames replayed"}, low_replays, 0);
  end
endtask

task automatic test_ack_nak();  /*verilator no_inline_task*/
  int lengths[] = '{1, 5, 12};
  start_link("ack_nak: bring-up");
  credit_mode(SIDE_A, CREDIT_AT_ONCE);
  credit_mode(SIDE_B, CREDIT_AT_ONCE);
  add_random(SIDE_A, 20, 0);
  foreach (lengths[i]) begin
    string what = $sformatf("ack_nak: burst of %0d, the idle frame after it lost", lengths[i]);
    ack_nak_burst(lengths[i], -1, what);
  end
  for (int lost = 1; lost <= 7; lost += 3) begin
    string what = $sformatf("ack_nak: burst of 10, frame %0d of it lost", lost);
    ack_nak_burst(10, lost, what);
  end
  clear_counters();
  add_random(SIDE_A, 100, 20);
  add_random(SIDE_B, 100, 20);
  finish_traffic(quiet_link(), "ack_nak");
endtask

// A's next sequence number moved to start, then A sends on all its credits while every frame
// from B is lost: 32 frames fill the window and 4 flits wait in the TX queue.
task automatic window_hold(int start, string what);  /*verilator no_inline_task*/
  int space = geometry.seq_space();
  int losses = 56;
  int window_max = 0;
  bit full = 1'b0;
  longint since;
  bit [31:0] status;

  drain(2000, what);
  add_random(SIDE_A, (start - bond.next_new_seq[0] + space) % space, 0);
  drain(2000, what);
  check_value({what, ": A's next sequence number"}, bond.next_new_seq[0], start);
  hold_credits(SIDE_B, 1'b1);
  bond.kill(1, KILL_ANY, losses);
  between_edges();
  for (int vc = 0; vc < NUM_VC; vc++) repeat (vc_depth(vc)) add_packet(SIDE_A, vc, 1, -1, 0);
  since = cycle;
  while (cycle - since < losses + 20) begin
    int window;
    reg_read(SIDE_A, DREG_STATUS, status);
    window = int'(status[DST_WINDOW_HI:DST_WINDOW_LO]);
    if (window > window_max) window_max = window;
    if (window == REPLAY_DEPTH && status[DST_TXQ_HI:DST_TXQ_LO] == total_depth() - REPLAY_DEPTH)
      full = 1'b1;
  end
  check_value({what, ": largest STATUS.WINDOW"}, window_max, REPLAY_DEPTH);
  check(full, {what, ": STATUS never showed a full window with the rest of the flits queued"});
  wait_kills_settled(1, KILL_ANY, 100, what);
  hold_credits(SIDE_B, 1'b0);
  drain(2000, what);
endtask

// acknowledgments held off until the window is full, at starts that wrap the sequence numbers
// inside the window, then a run that wraps them many times
task automatic test_window_wrap();  /*verilator no_inline_task*/
  int starts[] = '{40, 63, 0, 17, 50};
  bit [31:0] a_values[NUM_CNT];
  bit [31:0] b_values[NUM_CNT];
  expect_t e = quiet_link();

  start_link("window_wrap: bring-up");
  set_timer(SIDE_A, T_REPLAY_TIMEOUT, 200);
  credit_mode(SIDE_A, CREDIT_AT_ONCE);
  credit_mode(SIDE_B, CREDIT_AT_ONCE);
  add_random(SIDE_A, 10, 0);
  drain(2000, "window_wrap: quiet");
  clear_counters();
  start_lane_log(SIDE_A);
  foreach (starts[i]) begin
    string what = $sformatf("window_wrap: window full from sequence %0d", starts[i]);
    window_hold(starts[i], what);
  end
  check_value("window_wrap: widest window on the lanes", lane_window_max, REPLAY_DEPTH);
  fork
    counters_of(SIDE_A, a_values);
    counters_of(SIDE_B, b_values);
  join
  check_value("window_wrap: A REWINDS while acknowledgments were held", a_values[CNT_REWINDS], 0);
  check_value("window_wrap: A TIMEOUTS while acknowledgments were held", a_values[CNT_TIMEOUTS], 0);
  check_value("window_wrap: B NAK_TX", b_values[CNT_NAK_TX], 0);
  check_value("window_wrap: B REWINDS, NAKs at an empty window", b_values[CNT_REWINDS], 0);

  // traffic both ways, many times around the sequence space
  set_timer(SIDE_A, T_REPLAY_TIMEOUT, geometry.timer_reset[T_REPLAY_TIMEOUT]);
  stream_line_percent[SIDE_A] = 20;
  stream_line_percent[SIDE_B] = 20;
  start_traffic(SIDE_A);
  start_traffic(SIDE_B);
  wait_cycles(4000);
  stop_lane_log();
  $display("window_wrap: %0d new frames from A, sequence 0 passed %0d times", lane_new_frames,
           lane_wraps);
  check(lane_wraps >= 20, $sformatf("window_wrap: sequence numbers wrapped %0d times", lane_wraps));
  check_value("window_wrap: frames sent beyond the window", lane_window_over, 0);
  check_value("window_wrap: replay runs on a clean link", lane_runs, 0);
  finish_traffic(e, "window_wrap");
endtask

// one failed lane in the last group (group 3 by default), in one direction or both, from a reset
// of both ends
task automatic group3_case(int lane_ab, int lane_ba, int kind, bit first,
                           string what);  /*verilator no_inline_task*/
  int lanes[SIDES] = '{lane_ab, lane_ba};
  bond.clear_faults(0);
  bond.clear_faults(1);
  for (int d = 0; d < SIDES; d++) begin
    if (lanes[d] < 0) continue;
    case (kind)
      0: bond.set_stuck(d, lanes[d], 1'b0);
      1: bond.set_stuck(d, lanes[d], 1'b1);
      2: bond.set_open(d, lanes[d]);
      default: bond.set_invert(d, lanes[d]);
    endcase
  end
  if (first) begin
    power_on_reset();
  end else begin
    wait_cycles(2);
    reset_both(4);
  end
  bring_up(what, 3000);
  for (int d = 0; d < SIDES; d++) begin
    int receiver = 1 - d;
    for (int g = 0; g < LANE_GROUPS; g++) begin
      int expected = (g == LANE_GROUPS - 1 && lanes[d] >= 0) ? 1 : 0;
      check_value($sformatf(
                  "%s: lanes of group %0d in the map of end %s", what, g, side_name(receiver)),
                  geometry.map_count(rx_map[receiver], g), expected);
    end
    if (lanes[d] >= 0) check(rx_map[receiver][lanes[d]], {what, ": the failed lane is mapped out"});
    check_map_word(receiver, what);
  end
  for (int d = 0; d < SIDES; d++) bond.clear_log(d);
  clear_counters();
  add_random(SIDE_A, 60, 30, 20);
  add_random(SIDE_B, 60, 30, 20);
  finish_traffic(quiet_link(), what, 0, 0, 4000);
endtask

task automatic test_repair_group3();  /*verilator no_inline_task*/
  int base = (LANE_GROUPS - 1) * geometry.group_lanes;
  int offsets[] = '{0, 12, 21, 22, 38, 43, 44, 45};
  bit first = 1'b1;
  for (int d = 0; d < SIDES; d++) begin
    foreach (offsets[i]) begin
      int lane = base + offsets[i];
      string what = $sformatf(
          "repair_group3: lane %0d failed from %s", lane, d == 0 ? "A to B" : "B to A"
      );
      group3_case(d == 0 ? lane : -1, d == 1 ? lane : -1, (i + d) % 4, first, what);
      first = 1'b0;
    end
  end
  group3_case(base + 30, base + 5, 2, 1'b0, "repair_group3: one failed lane each way");
endtask

// registers whose offsets 1 to 3 are tried, with one unmapped word
bit [11:0] unaligned_bases[] = '{
    DREG_INFO,
    DREG_CTRL,
    DREG_STATUS,
    DREG_REPLAY_TIMEOUT,
    DREG_TRAIN_TIMEOUT,
    DREG_ERR_STATUS,
    DREG_ERR_INFO,
    DREG_CNT_CTRL,
    DREG_CREDITS,
    DREG_LANE_EXCLUDE,
    DREG_RX_MAP,
    DREG_CNT + 12'(4 * CNT_FLITS_TX),
    DREG_REPAIR_CNT,
    12'h0c0
};

// every offset written, with all ones or all zeros, and read: pslverr expected, reads returning 0
task automatic unaligned_sweep(int s);  /*verilator no_inline_task*/
  foreach (unaligned_bases[i]) begin
    for (int low = 1; low < 4; low++) begin
      bit [11:0] addr = unaligned_bases[i] + 12'(low);
      bit [31:0] data = low == 2 ? 32'h0 : 32'hffffffff;
      bit [31:0] value;
      if (s == SIDE_A) begin
        apb_a.apb_write(addr, data, 1'b1);
        apb_a.apb_read(addr, value, 1'b1);
      end else begin
        apb_b.apb_write(addr, data, 1'b1);
        apb_b.apb_read(addr, value, 1'b1);
      end
      check_value($sformatf("apb_unaligned: end %s prdata of the read of 0x%03h", side_name(s), addr
                  ), value, 0);
    end
  end
endtask

// Accesses with paddr[1:0] not zero are refused with pslverr and change nothing: no RETRAIN,
// no counter clear, no write-1-to-clear, no timer or exclusion write.
task automatic test_apb_unaligned();  /*verilator no_inline_task*/
  bit [MAX_LANES-1:0] lanes = '0;
  expect_t e = quiet_link();
  longint resume_cycles;
  bit [31:0] flits_tx[SIDES];
  bit [31:0] lane_word0[SIDES];

  // an error logged at both ends, so that a refused write-1-to-clear can be seen
  start_link("apb_unaligned: bring-up");
  lanes[3]  = 1'b1;
  lanes[17] = 1'b1;
  lanes[25] = 1'b1;
  write_lanes(SIDE_A, DREG_LANE_EXCLUDE, lanes);
  write_lanes(SIDE_B, DREG_LANE_EXCLUDE, lanes);
  start_traffic(SIDE_A, 20);
  start_traffic(SIDE_B, 20);
  retrain_by_write(SIDE_A, resume_cycles, "apb_unaligned: retrain with exclusions");
  drain(4000, "apb_unaligned: traffic");
  wait_cycles(20);
  for (int s = 0; s < SIDES; s++) begin
    read_counter(s, CNT_FLITS_TX, flits_tx[s]);
    reg_read(s, DREG_LANE_EXCLUDE, lane_word0[s]);
    expect_errors(s, 1 << ERR_LANE_EXCESS, 0, "apb_unaligned: before the accesses");
  end

  fork
    unaligned_sweep(SIDE_A);
    unaligned_sweep(SIDE_B);
  join
  wait_cycles(200);
  for (int s = 0; s < SIDES; s++) begin
    string name;
    bit [31:0] value;
    check(link_up[s] === 1'b1, $sformatf("apb_unaligned: end %s still up", side_name(s)));
    name = "apb_unaligned: CTRL";
    reg_expect(s, DREG_CTRL, 1 << DCTRL_AUTO_REPAIR, name);
    name = "apb_unaligned: REPLAY_TIMEOUT";
    reg_expect(s, DREG_REPLAY_TIMEOUT, geometry.timer_reset[T_REPLAY_TIMEOUT], name);
    name = "apb_unaligned: TRAIN_TIMEOUT";
    reg_expect(s, DREG_TRAIN_TIMEOUT, geometry.timer_reset[T_TRAIN_TIMEOUT], name);
    name = "apb_unaligned: LANE_EXCLUDE[0]";
    reg_expect(s, DREG_LANE_EXCLUDE, lane_word0[s], name);
    expect_errors(s, 1 << ERR_LANE_EXCESS, 0, "apb_unaligned: after the accesses");
    read_counter(s, CNT_FLITS_TX, value);
    check_value($sformatf("apb_unaligned: end %s FLITS_TX not cleared", side_name(s)), value,
                flits_tx[s]);
    read_counter(s, CNT_RETRAINS, value);
    check_value($sformatf("apb_unaligned: end %s RETRAINS", side_name(s)), value, 1);
  end
  check_maps("apb_unaligned: after the accesses");

  clear_counters();
  add_random(SIDE_A, 100, 20);
  add_random(SIDE_B, 100, 20);
  finish_traffic(e, "apb_unaligned", 1 << ERR_LANE_EXCESS, 1 << ERR_LANE_EXCESS);
endtask

// An end ACTIVE for more than 65,536 cycles, A with the largest TRAIN_TIMEOUT, under light
// traffic: no step timer runs out and nothing retrains or rewinds. The load is full around the
// 65,536th cycle in ACTIVE, so that the window is never empty when a 16-bit count wraps.
task automatic test_active_long();  /*verilator no_inline_task*/
  int length = 70000;
  int down_cycles = 0;
  longint up_edge;
  bit [31:0] value;
  void'($value$plusargs("LENGTH=%d", length));

  start_link("active_long: bring-up");
  up_edge = cycle;
  set_timer(SIDE_A, T_TRAIN_TIMEOUT, 65535);
  clear_counters();
  credit_mode(SIDE_A, CREDIT_DELAYED, 0, 8);
  credit_mode(SIDE_B, CREDIT_DELAYED, 0, 8);
  start_traffic(SIDE_A, 95);
  start_traffic(SIDE_B, 95);
  fork
    while (cycle - up_edge < length) begin
      int gap = (cycle - up_edge > 64500 && cycle - up_edge < 67000) ? 0 : 95;
      @(posedge clk);
      ports[SIDE_A].gap_percent = gap;
      ports[SIDE_B].gap_percent = gap;
      if (link_up[SIDE_A] !== 1'b1 || link_up[SIDE_B] !== 1'b1) down_cycles++;
    end
    for (int i = 0; i < 10; i++) begin
      wait_cycles(length / 10 - 20);
      check_credits_live(i % 2, "active_long");
    end
  join
  check_value("active_long: cycles with the link down", down_cycles, 0);
  for (int s = 0; s < SIDES; s++) begin
    read_counter(s, CNT_FRAMES_TX, value);
    check(value > 65536, $sformatf(
          "active_long: end %s FRAMES_TX %0d, ACTIVE past 65,536 cycles", side_name(s), value));
  end
  finish_traffic(quiet_link(), "active_long");
endtask
