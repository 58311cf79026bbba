// Tasks carry no_inline_task for Verilator, which would otherwise inline every test into one
// coroutine too large for the C++ compiler to build in usable time and memory.

typedef struct {
  bit crc_exact;
  bit timer_below_ack;
  int retrains[SIDES];
  int train_fails_min[SIDES];
  int train_fails_max[SIDES];
  longint dropped_min[SIDES];
  longint dropped_max[SIDES];
} expect_t;

// what each end holds, as the stimulus sets it
bit [MAX_LANES-1:0] exclude[SIDES];
bit [MAX_LANES-1:0] repaired[SIDES];
bit [MAX_LANES-1:0] rx_map[SIDES];
train_result_t planned[SIDES];

// flits that each router had received when a one-end reset cut the far stream
longint received_at_cut[SIDES];

// counts at the last counter clear
longint base_sent[SIDES];
longint base_received[SIDES];
longint base_corrupted[SIDES];
longint base_clear_cycle;

// edges from the fall of a one-end reset to the last delivery of that end's frames
localparam int LAST_FRAME_EDGES = 7;

// background traffic
bit stream_on[SIDES];
int stream_line_percent[SIDES];
int stream_plain_percent[SIDES];
int stream_epoch[SIDES];

function automatic void bench_init();
  bond.init();
  for (int s = 0; s < SIDES; s++) begin
    stream_on[s] = 1'b0;
    stream_line_percent[s] = 20;
    stream_plain_percent[s] = 0;
    stream_epoch[s] = -1;
    model_reset_end(s);
  end
endfunction

// an end and its die's router leave reset knowing nothing
function automatic void model_reset_end(int s);
  exclude[s] = '0;
  repaired[s] = '0;
  rx_map[s] = '0;
  planned[s] = geometry.choose_map('0, '0, '0, '0);
  base_sent[s] = 0;
  base_received[s] = 0;
  base_corrupted[1-s] = bond.corrupted[1-s];
endfunction

function automatic expect_t quiet_link();
  expect_t e;
  e.crc_exact = 1'b1;
  e.timer_below_ack = 1'b0;
  for (int s = 0; s < SIDES; s++) begin
    e.retrains[s] = 0;
    e.train_fails_min[s] = 0;
    e.train_fails_max[s] = 0;
    e.dropped_min[s] = 0;
    e.dropped_max[s] = 0;
  end
  return e;
endfunction

// timing helpers
task automatic wait_cycles(int count);  /*verilator no_inline_task*/
  repeat (count) @(posedge clk);
endtask

task automatic between_edges();  /*verilator no_inline_task*/
  @(negedge clk);
endtask

// returns just after E2 of that end, so the caller acts in its first cycle of operation
task automatic wait_start(int s);  /*verilator no_inline_task*/
  @(started[s]);
endtask

// Both ends and their routers reset together, asserted after time zero as a falling edge, also
// in a two-state start.
task automatic power_on_reset();  /*verilator no_inline_task*/
  #(0.1ns);
  rst_n[SIDE_A] = 1'b0;
  rst_n[SIDE_B] = 1'b0;
  stack_reset_model();
  repeat (RESET_CYCLES) @(posedge clk);
  #(CLOCK_HIGH / 2);
  rst_n[SIDE_A] = 1'b1;
  rst_n[SIDE_B] = 1'b1;
endtask

function automatic void stack_reset_model();
  for (int s = 0; s < SIDES; s++) begin
    streams[s].cut();
    streams[s].dropping = 1'b0;
    streams[s].credits_checked = 1'b1;
    streams[s].rebase_credits();
    model_reset_end(s);
  end
endfunction

task automatic reset_both(int cycles);  /*verilator no_inline_task*/
  @(posedge clk);
  #(CLOCK_HIGH / 3);
  rst_n[SIDE_A] = 1'b0;
  rst_n[SIDE_B] = 1'b0;
  stack_reset_model();
  repeat (cycles) @(posedge clk);
  #(CLOCK_HIGH / 2);
  rst_n[SIDE_A] = 1'b1;
  rst_n[SIDE_B] = 1'b1;
endtask

// A reset of one end alone, with its die's router, asserted and released between edges. What
// the reset end held is lost. An end that was ACTIVE since its own reset goes DOWN and drops
// what it holds and what its router sends, and returns those credits itself. The reset falls
// offset after the next edge.
task automatic reset_end(int s, int cycles,
                         realtime offset = CLOCK_HIGH / 3);  /*verilator no_inline_task*/
  @(posedge clk);
  #(offset);
  reset_end_now(s, cycles);
endtask

// The reset end runs up to A2 and its last frame is on the lanes in the cycle after, so the far
// end may deliver flits from it until LAST_FRAME_EDGES edges after rst_n falls.
task automatic reset_end_now(int s, int cycles);  /*verilator no_inline_task*/
  int other = 1 - s;
  check(cycles > LAST_FRAME_EDGES, $sformatf(
        "a one-end reset of %0d edges, the bench needs more than %0d", cycles, LAST_FRAME_EDGES));
  rst_n[s] = 1'b0;
  if (been_active[other]) begin
    streams[other].cut();
    streams[other].dropping = 1'b1;
    streams[s].credits_checked = 1'b0;
    streams[other].credits_checked = 1'b0;
  end else begin
    for (int d = 0; d < SIDES; d++) begin
      streams[d].credits_checked = 1'b1;
      streams[d].rebase_credits();
    end
  end
  model_reset_end(s);

  repeat (LAST_FRAME_EDGES) @(posedge clk);
  streams[s].cut();
  streams[s].dropping = 1'b0;
  received_at_cut[other] = ports[other].received;
  repeat (cycles - LAST_FRAME_EDGES) @(posedge clk);
  #(CLOCK_HIGH / 2);
  rst_n[s] = 1'b1;
endtask

// registers, pslverr expected as the register map gives it
task automatic reg_read(int s, input bit [11:0] addr,
                        output bit [31:0] data);  /*verilator no_inline_task*/
  if (s == SIDE_A) apb_a.apb_read(addr, data, refused(1'b0, addr));
  else apb_b.apb_read(addr, data, refused(1'b0, addr));
endtask

task automatic reg_write(int s, input bit [11:0] addr,
                         input bit [31:0] data);  /*verilator no_inline_task*/
  if (s == SIDE_A) apb_a.apb_write(addr, data, refused(1'b1, addr));
  else apb_b.apb_write(addr, data, refused(1'b1, addr));
  if (addr >= DREG_LANE_EXCLUDE && addr < DREG_LANE_EXCLUDE + 4 * LANE_WORDS) begin
    int k = (addr - DREG_LANE_EXCLUDE) / 4;
    for (int b = 0; b < 32; b++) if (k * 32 + b < LANES) exclude[s][k*32+b] = data[b];
  end
endtask

task automatic reg_expect(int s, bit [11:0] addr, bit [31:0] expected,
                          string what);  /*verilator no_inline_task*/
  bit [31:0] value;
  reg_read(s, addr, value);
  check_value($sformatf("%s: end %s register 0x%03h", what, side_name(s), addr), value, expected);
endtask

task automatic set_timer(int s, int t, int value);  /*verilator no_inline_task*/
  reg_write(s, TIMER_ADDR[t], value);
endtask

task automatic set_timer_both(int t, int value);  /*verilator no_inline_task*/
  fork
    set_timer(SIDE_A, t, value);
    set_timer(SIDE_B, t, value);
  join
endtask

task automatic read_state(int s, output int state, output int step);  /*verilator no_inline_task*/
  bit [31:0] value;
  reg_read(s, DREG_STATUS, value);
  state = int'(value[DST_STATE_HI:DST_STATE_LO]);
  step  = int'(value[DST_STEP_HI:DST_STEP_LO]);
endtask

task automatic expect_state(int s, int expected, string what);  /*verilator no_inline_task*/
  int state;
  int step;
  read_state(s, state, step);
  check(state == expected, $sformatf(
        "%s: end %s in %s, expected %s", what, side_name(s), state_name(state), state_name(expected)
        ));
endtask

task automatic write_lanes(int s, bit [11:0] base,
                           bit [MAX_LANES-1:0] lanes);  /*verilator no_inline_task*/
  for (int k = 0; k < LANE_WORDS; k++) reg_write(s, base + 12'(4 * k), lane_word(lanes, k));
endtask

task automatic read_lanes(int s, bit [11:0] base,
                          output bit [MAX_LANES-1:0] lanes);  /*verilator no_inline_task*/
  bit [31:0] value;
  lanes = '0;
  for (int k = 0; k < LANE_WORDS; k++) begin
    reg_read(s, base + 12'(4 * k), value);
    lanes[k*32+:32] = value;
  end
endtask

function automatic string lanes_text(bit [MAX_LANES-1:0] lanes);
  string text = "";
  for (int lane = 0; lane < LANES; lane++) begin
    if (lanes[lane]) text = {text, $sformatf(" %0d", lane)};
  end
  return text == "" ? " none" : text;
endfunction

task automatic expect_lanes(int s, bit [11:0] base, bit [MAX_LANES-1:0] expected,
                            string what);  /*verilator no_inline_task*/
  bit [MAX_LANES-1:0] seen;
  read_lanes(s, base, seen);
  if (seen == expected) pass();
  else
    fail(
        $sformatf(
        "%s: end %s lanes%s, expected%s", what, side_name(s), lanes_text(seen), lanes_text(expected)
        ));
endtask

// counters, read at both ends in the same cycle
task automatic read_counter(int s, int index,
                            output bit [31:0] value);  /*verilator no_inline_task*/
  reg_read(s, DREG_CNT + 12'(4 * index), value);
endtask

task automatic read_counters(
    output bit [31:0] values[SIDES][NUM_CNT]
);  /*verilator no_inline_task*/
  for (int k = 0; k < NUM_CNT; k++) begin
    bit [31:0] a_value;
    bit [31:0] b_value;
    fork
      read_counter(SIDE_A, k, a_value);
      read_counter(SIDE_B, k, b_value);
    join
    values[SIDE_A][k] = a_value;
    values[SIDE_B][k] = b_value;
  end
endtask

// a counter clear at both ends in one cycle, at a quiet moment
task automatic clear_counters();  /*verilator no_inline_task*/
  fork
    reg_write(SIDE_A, DREG_CNT_CTRL, 1 << DCNT_CTRL_CLEAR);
    reg_write(SIDE_B, DREG_CNT_CTRL, 1 << DCNT_CTRL_CLEAR);
  join
  base_clear_cycle = cycle;
  for (int s = 0; s < SIDES; s++) begin
    base_sent[s] = ports[s].sent;
    base_received[s] = ports[s].received;
    base_corrupted[s] = bond.corrupted[s];
  end
endtask

task automatic clear_errors(int s);  /*verilator no_inline_task*/
  reg_write(s, DREG_ERR_STATUS, 32'hff);
endtask

// ERR_STATUS holds every required bit and nothing outside the allowed ones
task automatic expect_errors(int s, bit [7:0] required, bit [7:0] allowed,
                             string what);  /*verilator no_inline_task*/
  bit [31:0] value;
  reg_read(s, DREG_ERR_STATUS, value);
  allowed |= required;
  if ((value[7:0] & required) == required && (value & ~32'(allowed)) == 0) pass();
  else
    fail($sformatf(
         "%s: end %s ERR_STATUS 0x%02h, must hold 0x%02h and may hold 0x%02h",
         what,
         side_name(
             s
         ),
         value,
         required,
         allowed
         ));
endtask

// ERR_INFO of the first error: one of the kinds given, the group where it has one
task automatic expect_first_error(int s, bit [7:0] kinds, int group,
                                  string what);  /*verilator no_inline_task*/
  bit [31:0] value;
  int kind;
  reg_read(s, DREG_ERR_INFO, value);
  kind = int'(value[DEI_KIND_HI:DEI_KIND_LO]);
  check(kinds[kind], $sformatf(
        "%s: end %s ERR_INFO kind %s, expected one of 0x%02h",
        what,
        side_name(
            s
        ),
        error_name(
            kind
        ),
        kinds
        ));
  if (group >= 0 && (kind == ERR_LANE_EXCESS || kind == ERR_SPARE_FAIL)) begin
    check_value($sformatf("%s: end %s ERR_INFO group", what, side_name(s)),
                value[DEI_GROUP_HI:DEI_GROUP_LO], group);
  end
endtask

// the map that the coming training must give the receiver of end s
function automatic train_result_t plan_training(int s, bit [MAX_LANES-1:0] at_threshold = '0);
  planned[s] =
      geometry.choose_map(bond.pattern_failures(1 - s), exclude[s], repaired[s], at_threshold);
  if (!planned[s].spare_fail) bond.stage_map(1 - s, planned[s].map);
  return planned[s];
endfunction

function automatic void adopt_training(int s);
  rx_map[s]   = planned[s].map;
  repaired[s] = planned[s].repaired;
endfunction

task automatic wait_link_up(int budget, string what);  /*verilator no_inline_task*/
  int waited = 0;
  while (!(link_up[SIDE_A] === 1'b1 && link_up[SIDE_B] === 1'b1) && waited < budget) begin
    @(posedge clk);
    waited++;
  end
  check(link_up[SIDE_A] === 1'b1 && link_up[SIDE_B] === 1'b1, $sformatf(
        "%s: link not up after %0d cycles (A %b, B %b)",
        what,
        budget,
        link_up[SIDE_A],
        link_up[SIDE_B]
        ));
endtask

task automatic wait_link_down(int s, int budget, string what);  /*verilator no_inline_task*/
  int waited = 0;
  while (link_up[s] === 1'b1 && waited < budget) begin
    @(posedge clk);
    waited++;
  end
  check(link_up[s] !== 1'b1, $sformatf(
        "%s: end %s still up after %0d cycles", what, side_name(s), budget));
endtask

// RX_MAP, TX_MAP and REPAIRED of both ends against the model
task automatic check_maps(string what);  /*verilator no_inline_task*/
  for (int s = 0; s < SIDES; s++) begin
    expect_lanes(s, DREG_RX_MAP, rx_map[s], {what, ": RX_MAP"});
    expect_lanes(s, DREG_TX_MAP, rx_map[1-s], {what, ": TX_MAP"});
    expect_lanes(s, DREG_REPAIRED, repaired[s], {what, ": REPAIRED"});
  end
endtask

// Both ends from reset to ACTIVE under the faults set, the maps as the model chooses them.
task automatic bring_up(string what, int budget = 4000);  /*verilator no_inline_task*/
  for (int s = 0; s < SIDES; s++) void'(plan_training(s));
  wait_link_up(budget, what);
  for (int s = 0; s < SIDES; s++) adopt_training(s);
  wait_cycles(16);
  check_maps(what);
endtask

// the MAP word on the voted channel carries the receiver's map
function automatic void check_map_word(int s, string what);
  word_t w = bond.last_word(s, WORD_MAP);
  bit [MAX_LANES-1:0] mask = '0;
  for (int lane = 0; lane < LANES; lane++) mask[lane] = 1'b1;
  if (w.stamp < 0) begin
    fail($sformatf("%s: no MAP word from end %s", what, side_name(s)));
  end else if ((w.payload & mask) != (rx_map[s] & mask)) begin
    fail($sformatf(
         "%s: MAP word from end %s carries%s, its RX map is%s",
         what,
         side_name(
             s
         ),
         lanes_text(
             w.payload
         ),
         lanes_text(
             rx_map[s]
         )
         ));
  end else begin
    pass();
  end
endfunction

// traffic: single flits on every VC and line RSPs on VCs 3 and 7
function automatic flit_t plain_flit(int s, int vc, bit head, bit tail, int epoch, bit ones);
  flit_t f = ports[s].make_flit(vc, head, tail, epoch);
  f.data = ones ? '1 : '0;
  return f;
endfunction

function automatic void add_packet(int s, int vc, int length, int epoch, int plain_percent);
  for (int i = 0; i < length; i++) begin
    int e = epoch < 0 ? int'($urandom_range(1)) : epoch;
    if (plain_percent > 0 && $urandom_range(99) < plain_percent) begin
      ports[s].add_flit(plain_flit(s, vc, i == 0, i == length - 1, e, $urandom_range(1)));
    end else begin
      flit_t f = ports[s].make_flit(vc, i == 0, i == length - 1, e);
      ports[s].queue[vc].push_back(f);
    end
    if (epoch < 0 && i == 0) epoch = e;
  end
endfunction

function automatic void add_random(int s, int packets, int line_percent, int plain_percent = 0,
                                   int epoch = -1);
  for (int p = 0; p < packets; p++) begin
    int vc = $urandom_range(NUM_VC - 1);
    int length = (vc % 4 == 3 && $urandom_range(99) < line_percent) ? 5 : 1;
    add_packet(s, vc, length, epoch, plain_percent);
  end
endfunction

// keeps a router's output queue topped up until stopped
task automatic stream_traffic(int s);  /*verilator no_inline_task*/
  while (stream_on[s]) begin
    if (ports[s].queued() < 24) begin
      add_random(s, 8, stream_line_percent[s], stream_plain_percent[s], stream_epoch[s]);
    end
    @(posedge clk);
  end
endtask

task automatic start_traffic(int s, int gap_percent = 0);  /*verilator no_inline_task*/
  ports[s].gap_percent = gap_percent;
  stream_on[s] = 1'b1;
  fork
    stream_traffic(s);
  join_none
endtask

task automatic stop_traffic();  /*verilator no_inline_task*/
  stream_on[SIDE_A] = 1'b0;
  stream_on[SIDE_B] = 1'b0;
  @(posedge clk);
endtask

function automatic bit bench_idle();
  return ports[SIDE_A].idle() && ports[SIDE_B].idle() && streams[SIDE_A].idle() &&
      streams[SIDE_B].idle();
endfunction

function automatic void report_stuck(string what);
  for (int s = 0; s < SIDES; s++) begin
    $display(
        "  %s: end %s queued %0d, owed %0d, buffered %0d; %s pending %0d, credits in flight %0d",
        what, side_name(s), ports[s].queued(), ports[s].owed_total(), ports[s].buffered(),
        streams[s].name(), streams[s].pending.size(), streams[s].credits_in_flight());
    if (streams[s].pending.size() != 0)
      $display(
          "    oldest %s, sent at cycle %0d",
          flit_text(
              streams[s].pending[0]
          ),
          streams[s].pending[0].stamp
      );
  end
endfunction

// everything sent is delivered and every credit is back
task automatic drain(int budget, string what);  /*verilator no_inline_task*/
  int waited = 0;
  int calm = 0;
  stop_traffic();
  while (calm < 40 && waited < budget) begin
    @(posedge clk);
    waited++;
    if (bench_idle()) calm++;
    else calm = 0;
  end
  if (calm < 40) begin
    fail($sformatf("%s: traffic not drained after %0d cycles", what, budget));
    report_stuck(what);
  end else begin
    pass();
  end
endtask

// Event counters after a drain. Flits and retrains are exact. Frame counters run every cycle, so
// they are compared within the pipeline between the two ends, which the specification leaves
// free. NAK and rewind counts are exact where no frame of theirs was lost.
task automatic check_counters(expect_t e, string what);  /*verilator no_inline_task*/
  bit [31:0] v[SIDES][NUM_CNT];
  longint since = cycle - base_clear_cycle;
  read_counters(v);
  for (int s = 0; s < SIDES; s++) begin
    int other = 1 - s;
    string where = $sformatf("%s: end %s", what, side_name(s));
    longint corrupted_in = bond.corrupted[other] - base_corrupted[other];
    bit clean_in;
    bit retrained = e.retrains[SIDE_A] != 0 || e.retrains[SIDE_B] != 0;

    check_value({where, " FLITS_TX"}, v[s][CNT_FLITS_TX], ports[s].sent - base_sent[s]);
    check_value({where, " FLITS_RX"}, v[s][CNT_FLITS_RX], ports[s].received - base_received[s]);
    check_value({where, " RETRAINS"}, v[s][CNT_RETRAINS], e.retrains[s]);
    check_range({where, " TRAIN_FAILS"}, v[s][CNT_TRAIN_FAILS], e.train_fails_min[s],
                e.train_fails_max[s]);
    check_range({where, " DROPPED"}, v[s][CNT_DROPPED], e.dropped_min[s], e.dropped_max[s]);
    if (e.crc_exact)
      check_value({where, " CRC_ERR, frames corrupted"}, v[s][CNT_CRC_ERR], corrupted_in);
    else
      check_range({
                  where, " CRC_ERR, the frames corrupted but those in flight as the end left ACTIVE"
                  }, v[s][CNT_CRC_ERR], corrupted_in - 8, 64'h7fffffff);
    clean_in = v[s][CNT_CRC_ERR] == 0 && !retrained;
    if (clean_in) begin
      check_value({where, " NAK_TX with no bad frame"}, v[s][CNT_NAK_TX], 0);
      check_value({where, " NAK_RX, every NAK frame of the far end arrived"}, v[s][CNT_NAK_RX],
                  v[other][CNT_NAK_TX]);
    end else begin
      check(v[s][CNT_CRC_ERR] == 0 || v[s][CNT_NAK_TX] >= 1, $sformatf(
            "%s NAK_TX 0 after %0d bad frames", where, v[s][CNT_CRC_ERR]));
      check_range({where, " NAK_RX, up to the NAK frames of the far end"}, v[s][CNT_NAK_RX], 0,
                  v[other][CNT_NAK_TX]);
    end
    if (v[s][CNT_CRC_ERR] == 0 && v[other][CNT_CRC_ERR] == 0 && !retrained &&
        e.timer_below_ack) begin
      check_value({where, " REWINDS on a clean link, each by the replay timer"}, v[s][CNT_REWINDS],
                  v[s][CNT_TIMEOUTS]);
    end else if (v[s][CNT_CRC_ERR] == 0 && v[other][CNT_CRC_ERR] == 0 && !retrained) begin
      check_value({where, " REWINDS on a clean link"}, v[s][CNT_REWINDS], 0);
      check_value({where, " TIMEOUTS on a clean link"}, v[s][CNT_TIMEOUTS], 0);
    end else begin
      check_range({where, " REWINDS, each with a NAK, a timeout or a retrain"}, v[s][CNT_REWINDS],
                  v[s][CNT_TIMEOUTS], v[s][CNT_NAK_RX] + v[s][CNT_TIMEOUTS] + e.retrains[s]);
    end
    if (!retrained) begin
      check_range({where, " FRAMES_TX, one per cycle"}, v[s][CNT_FRAMES_TX], since - 8, since + 8);
      check_range({where, " FRAMES_RX and CRC_ERR against the far FRAMES_TX"},
                  v[s][CNT_FRAMES_RX] + v[s][CNT_CRC_ERR], v[other][CNT_FRAMES_TX] - 8,
                  v[other][CNT_FRAMES_TX] + 8);
    end
  end
endtask

// CREDITS.acc against the router model under traffic. The register shows a cycle up to 4 before
// the access phase, and the router's count follows co_credit by one cycle, so the value must be
// one that the router model held at one of the last edges.
task automatic check_credits_live(int s, string what);  /*verilator no_inline_task*/
  bit [31:0] value;
  int low;
  int high;
  reg_read(s, DREG_CREDITS, value);
  low  = ports[s].owed_history[0];
  high = low;
  foreach (ports[s].owed_history[i]) begin
    if (ports[s].owed_history[i] < low) low = ports[s].owed_history[i];
    if (ports[s].owed_history[i] > high) high = ports[s].owed_history[i];
  end
  check_range($sformatf(
              "%s: end %s CREDITS.acc against the router's flits not credited", what, side_name(s)),
              value[7:0], low, high);
endtask

// an idle, healthy end: no credit or flit held, nothing in the window or the queue
task automatic check_idle_end(int s, string what);  /*verilator no_inline_task*/
  bit [31:0] value;
  reg_read(s, DREG_CREDITS, value);
  check_value($sformatf("%s: end %s CREDITS at idle", what, side_name(s)), value[15:0], 0);
  reg_read(s, DREG_STATUS, value);
  check_value($sformatf("%s: end %s STATUS.STATE", what, side_name(s)),
              value[DST_STATE_HI:DST_STATE_LO], STATE_ACTIVE);
  check_value($sformatf("%s: end %s STATUS.STEP in ACTIVE", what, side_name(s)),
              value[DST_STEP_HI:DST_STEP_LO], STEP_GUARD);
  check_value($sformatf("%s: end %s STATUS.ATTEMPTS in ACTIVE", what, side_name(s)),
              value[DST_ATTEMPTS_HI:DST_ATTEMPTS_LO], 0);
  check_value($sformatf("%s: end %s STATUS.WINDOW at idle", what, side_name(s)),
              value[DST_WINDOW_HI:DST_WINDOW_LO], 0);
  check_value($sformatf("%s: end %s STATUS.TXQ at idle", what, side_name(s)),
              value[DST_TXQ_HI:DST_TXQ_LO], 0);
  check_value($sformatf("%s: end %s STATUS.REWINDING at idle", what, side_name(s)),
              value[DST_REWINDING], 0);
  check_value($sformatf("%s: end %s STATUS.BEEN_ACTIVE", what, side_name(s)),
              value[DST_BEEN_ACTIVE], 1);
  check_value($sformatf("%s: end %s st_epoch_held at idle", what, side_name(s)), epoch_held[s], 0);
  check(link_up[s] === 1'b1 && link_down[s] === 1'b0, $sformatf(
        "%s: end %s st_link_up %b st_link_down %b", what, side_name(s), link_up[s], link_down[s]));
endtask

// drain, then counters, error logs and the idle state of both ends
task automatic finish_traffic(expect_t e, string what, bit [7:0] errors_a = 0,
                              bit [7:0] errors_b = 0,
                              int budget = 20000);  /*verilator no_inline_task*/
  drain(budget, what);
  wait_cycles(20);
  check_counters(e, what);
  expect_errors(SIDE_A, errors_a, errors_a, what);
  expect_errors(SIDE_B, errors_b, errors_b, what);
  check_idle_end(SIDE_A, what);
  check_idle_end(SIDE_B, what);
endtask

// a clean start used by most tests: reset, training, counters cleared
task automatic start_link(string what);  /*verilator no_inline_task*/
  power_on_reset();
  bring_up(what);
  clear_counters();
  for (int s = 0; s < SIDES; s++) bond.clear_log(s);
endtask

// the receiving router takes its time or answers at once
function automatic void credit_mode(int s, int mode, int low = 1, int high = 6);
  ports[s].credit_mode = mode;
  ports[s].delay_min   = low;
  ports[s].delay_max   = high;
endfunction

function automatic void measure(string name, real value);
  $display("MEASURE %s %0.3f", name, value);
endfunction

// a figure against its target; a figure below a minimum or above a maximum is a failed check
function automatic void check_figure(string name, real value, real limit, bit at_least);
  measure(name, value);
  if (at_least ? value >= limit : value <= limit) pass();
  else
    fail($sformatf(
         "%s is %0.3f, the specification asks %s %0.3f",
         name,
         value,
         at_least ? "at least" : "at most",
         limit
         ));
endfunction
