localparam int ACCESS_READ = 0;
localparam int ACCESS_GO = 1;
localparam int ACCESS_SHADOW = 2;
localparam int SWEEP_LIMIT = 160;
localparam int LANDED_AFTER = 0;
localparam int LANDED_UNKNOWN = 5;
localparam int PROBE_SETS = 2;

// probe reads per delay, as codes relative to the change they were taken in
int probe_code[PROBE_SETS][SWEEP_LIMIT];
bit probe_known[PROBE_SETS][SWEEP_LIMIT];

// landings per scenario, kind and state
int landed[3][3][6];
int open_accepted[3];
int open_refused[3];
int replica_misses[3];
int read_span = 3;

// latest refused and earliest accepted write per scenario and kind, for a change that replicates
int last_refused[3][3];
int first_accepted[3][3];
int sweep_scenario;
cfg_t sweep_cfgs[2];

function automatic string access_name(int kind);
  case (kind)
    ACCESS_READ: return "read";
    ACCESS_GO: return "GO";
    default: return "shadow write";
  endcase
endfunction

function automatic string landed_name(int landing);
  string names[6] = '{"after DONE", "STOP", "LOAD", "DRAIN", "SWITCH", "unknown"};
  return names[landing];
endfunction

// state, DONE, CFG_ERR and whether COUNT has moved since the change began
function automatic int status_code(bit [31:0] status, int base);
  return int'(status[2:0]) | (int'(status[STATUS_DONE]) << 3) |
      (int'(status[31:16] != 16'(base)) << 4) | (int'(status[STATUS_CFG_ERR]) << 5);
endfunction

function automatic bit code_done(int code);
  return code[3];
endfunction

// index 0 holds delay -1
function automatic bit probe_at(int probes, int delay, output int code);
  code = 0;
  if (probes < 0 || delay < -1 || delay + 1 >= SWEEP_LIMIT) return 1'b0;
  if (!probe_known[probes][delay+1]) return 1'b0;
  code = probe_code[probes][delay+1];
  return 1'b1;
endfunction

// the register that a refused shadow write would have changed, with a value of neither configuration
function automatic void shadow_target(int delay, cfg_t current, output bit [11:0] addr,
                                      output bit [31:0] value, output cfg_t written);
  written = current;
  case (delay % 3)
    0: begin
      addr = REG_MC_MODE_SHADOW;
      value = MODE_SERIAL;
      written.mode = MODE_SERIAL;
    end
    1: begin
      addr = REG_PART_SHADOW;
      value = PART_ONE;
      written.part = PART_ONE;
    end
    default: begin
      addr = elev_shadow_addr(COLUMNS - 1);
      value = 0;
      written.elev[COLUMNS-1] = 0;
    end
  endcase
endfunction

// offered load with a bounded backlog, so a change does not end in a burst of every queued send
task automatic sweep_traffic(real rate);
  int threshold = int'(1000000.0 * rate / 1.3);
  int pick;

  load_stop = 1'b0;
  while (!load_stop) begin
    for (int n = 0; n < NODES; n++) begin
      if (agents[n].queued() >= 4 || $urandom_range(999999) >= threshold) continue;
      pick = $urandom_range(99);
      if (pick < 10) send_snp(n, random_mask($urandom_range(8, 16)), fresh_addr());
      else if (pick < 55) send_req(n, random_node(), fresh_addr());
      else send_rsp(n, random_node(), $urandom_range(99) < 12, fresh_addr());
    end
    @(posedge clk);
  end
endtask

// one send per node offered while the readies are low, so it waits for the end of the change
task automatic offer_pending(longint at, int index);
  while (cycle < at + 6) @(negedge clk);
  if (index != go_index) return;
  for (int n = 0; n < NODES; n++) send_random(n, 16);
endtask

// the registers that the sweep writes, running and shadow, after every change
task automatic check_touched(string what);
  int columns[2] = '{MESH_X + 1, COLUMNS - 1};
  apb.apb_check(REG_MC_MODE_ACTIVE, mesh_cfg.mode, {"MC_MODE_ACTIVE ", what});
  apb.apb_check(REG_PART_ACTIVE, mesh_cfg.part, {"PART_ACTIVE ", what});
  apb.apb_check(REG_MC_MODE_SHADOW, shadow_cfg.mode, {"MC_MODE_SHADOW ", what});
  apb.apb_check(REG_PART_SHADOW, shadow_cfg.part, {"PART_SHADOW ", what});
  foreach (columns[i]) begin
    apb.apb_check(elev_active_addr(columns[i]), mesh_cfg.elev[columns[i]], $sformatf(
                  "ELEV_ACTIVE[%0d] %s", columns[i], what));
    apb.apb_check(elev_shadow_addr(columns[i]), shadow_cfg.elev[columns[i]], $sformatf(
                  "ELEV_SHADOW[%0d] %s", columns[i], what));
  end
endtask

task automatic resync_status(string what);
  bit [31:0] status;
  apb.apb_read(REG_EPOCH_STATUS, status);
  if (status !== idle_status()) begin
    fail($sformatf(
         "%s: EPOCH_STATUS 0x%08h at the end, expected 0x%08h", what, status, idle_status()));
    epoch_bit   = status[STATUS_EPOCH];
    epoch_count = status[31:16];
  end
endtask

// One change to the other configuration with one access at the given delay, counted in falling
// edges from the end of the GO access. Delay -1 chains the access to the GO with no idle cycle.
// Reads fill the probe set, writes are judged against it. With pending set, every node offers a
// send during the change.
task automatic swept_change(int kind, int direction, int probes, int delay, bit pending);
  cfg_t next = sweep_cfgs[1-direction];
  cfg_t written;
  int base = epoch_count;
  longint reference;
  longint call;
  int first_span;
  int at;
  int span;
  int before_at;
  int after_at;
  bit [31:0] status_before;
  bit [31:0] status_after;
  bit [31:0] status;
  bit [11:0] addr;
  bit [31:0] value;
  bit go_error;
  bit have_before = 1'b0;
  bit error = 1'b0;
  bit replicated;
  bit refuse_required;
  bit accept_required;
  int code;
  int code_probe;
  int landing = LANDED_UNKNOWN;
  string what;

  what = $sformatf("%s at delay %0d", access_name(kind), delay);
  if (pending) what = {what, " with sends pending"};
  what = {what, " to ", cfg_name(next)};
  write_shadow(next);
  if (kind == ACCESS_SHADOW) shadow_target(delay, shadow_cfg, addr, value, written);
  if (kind == ACCESS_GO) begin
    addr  = REG_EPOCH_CMD;
    value = 1;
  end
  if (kind == ACCESS_READ) addr = REG_EPOCH_STATUS;

  if (delay < 0) begin
    call = cycle;
    apb.apb_write_chained(REG_EPOCH_CMD, 1, kind != ACCESS_READ, addr, value, go_error, error,
                          status, first_span);
    if (go_error) fail($sformatf("%s: first GO refused", what));
    reference = call + first_span + 1;
    book_go_at(reference - 1);
    at = -1;
  end else begin
    launch_go();
    reference = cycle;

    // a read ahead brackets the access without moving it
    if (kind != ACCESS_READ && delay >= read_span) begin
      while (cycle < reference + delay - read_span) @(negedge clk);
      before_at = cycle - reference;
      apb.apb_read(REG_EPOCH_STATUS, status_before);
      have_before = 1'b1;
    end
    while (cycle < reference + delay) @(negedge clk);
    at = cycle - reference;
    if (at != delay) $display("go_in_change: %s moved to delay %0d", what, at);
    case (kind)
      ACCESS_READ: apb.apb_read(REG_EPOCH_STATUS, status);
      default: apb.apb_write_response(addr, value, error);
    endcase
  end
  span = cycle - reference - at;
  if (pending) begin
    fork
      offer_pending(reference - 1, go_index);
    join_none
  end
  if (kind == ACCESS_GO && !error) book_go();

  if (kind == ACCESS_READ) begin
    if (span > read_span) read_span = span;
    if (at + 1 < SWEEP_LIMIT) begin
      probe_code[probes][at+1]  = status_code(status, base);
      probe_known[probes][at+1] = 1'b1;
    end
    while (cycle < go_cycle + 6) @(negedge clk);
    wait_done(GO_BUDGET, what);
    resync_status(what);
    return;
  end

  after_at = cycle - reference;
  apb.apb_read(REG_EPOCH_STATUS, status_after);

  // Where the probes of this change replicate, they say whether the access fell inside it. The
  // cycle of the access in which a write is judged is not specified, so next to DONE either
  // outcome is taken and only checked for consistency.
  replicated = probe_at(probes, at, code);
  if (replicated && have_before && probe_at(probes, before_at, code_probe)) begin
    if (status_code(status_before, base) != code_probe) replicated = 1'b0;
  end
  if (replicated && !(kind == ACCESS_GO && !error) && probe_at(probes, after_at, code_probe)) begin
    if (status_code(status_after, base) != code_probe) replicated = 1'b0;
  end
  if (!replicated) replica_misses[sweep_scenario]++;
  refuse_required = !status_after[STATUS_DONE] && status_after[31:16] == 16'(base);
  accept_required = have_before && status_before[STATUS_DONE] &&
      status_before[31:16] == 16'(base + 1);
  if (replicated) begin
    landing = code_done(code) ? LANDED_AFTER : code[2:0];
    if (probe_at(probes, at + span - 2, code_probe) && !code_done(code_probe))
      refuse_required = 1'b1;
    if (probe_at(probes, at + 2 - read_span, code_probe) && code_done(code_probe))
      accept_required = 1'b1;
  end
  if (refuse_required && accept_required) begin
    fail($sformatf(
         "%s: reads 0x%08h before and 0x%08h after contradict", what, status_before, status_after));
  end

  // outcome
  if (error) begin
    if (accept_required) begin
      fail($sformatf("%s: refused after DONE, EPOCH_STATUS 0x%08h before", what, status_before));
    end else if (!refuse_required) begin
      open_refused[sweep_scenario]++;
    end
    if (status_after[STATUS_CFG_ERR]) fail($sformatf("%s: CFG_ERR set by a refused write", what));
    if (!status_after[STATUS_DONE] && status_after[31:16] != 16'(base)) begin
      fail($sformatf("%s: a refused write started a change (0x%08h)", what, status_after));
    end
    if (!status_after[STATUS_DONE] && status_after[STATUS_EPOCH] != epoch_bit) begin
      fail($sformatf("%s: EPOCH moved before DONE, EPOCH_STATUS 0x%08h", what, status_after));
    end
  end else begin
    if (refuse_required) begin
      fail($sformatf(
           "%s: accepted during the change, EPOCH_STATUS 0x%08h before, 0x%08h after",
           what,
           have_before ? status_before : '1,
           status_after
           ));
    end else if (!accept_required) begin
      open_accepted[sweep_scenario]++;
    end
    if (kind == ACCESS_GO) begin
      // the first change ended before this GO, which runs a full change of its own
      epoch_bit   = ~epoch_bit;
      epoch_count = (epoch_count + 1) % 65536;
    end
  end

  // the change ends normally with the configuration written before the first GO
  while (cycle < go_cycle + 6) @(negedge clk);
  wait_done(GO_BUDGET, what);
  resync_status(what);
  if (kind == ACCESS_SHADOW && !error) shadow_cfg = written;
  check_touched(what);
  if (!same_cfg(mesh_cfg, next)) fail($sformatf("%s: running %s", what, cfg_name(mesh_cfg)));
  if (kind == ACCESS_SHADOW && !error) write_shadow(next);

  // one change is one interval, so every refused write comes before every accepted one
  if (replicated) begin
    if (error && at > last_refused[sweep_scenario][kind]) last_refused[sweep_scenario][kind] = at;
    if (!error && at < first_accepted[sweep_scenario][kind])
      first_accepted[sweep_scenario][kind] = at;
    if (last_refused[sweep_scenario][kind] > first_accepted[sweep_scenario][kind]) begin
      fail($sformatf(
           "%s: refused at delay %0d but accepted at delay %0d",
           what,
           last_refused[sweep_scenario][kind],
           first_accepted[sweep_scenario][kind]
           ));
    end
  end
  landed[sweep_scenario][kind][landing]++;
  $display("go_in_change: %s, pslverr %0b, landed %s, EPOCH_STATUS 0x%08h after, cycle %0d", what,
           error, landed_name(landing), status_after, cycle);
endtask

// probe states by delay, '.' where DONE is set
task automatic print_timeline(int probes, string what);
  string text = "";
  int code;
  for (int delay = -1; delay < SWEEP_LIMIT - 1; delay++) begin
    if (!probe_at(probes, delay, code)) continue;
    text = {text, code_done(code) ? "." : $sformatf("%0d", code[2:0])};
  end
  $display("go_in_change: %s state by delay: %s", what, text);
endtask

// probe reads over a range of delays in both directions
task automatic probe_range(int probes, int first, int last);
  for (int delay = first; delay <= last && delay < SWEEP_LIMIT; delay++) begin
    swept_change(ACCESS_READ, 0, probes, delay, 1'b0);
    swept_change(ACCESS_READ, 1, probes + 1, delay, 1'b0);
  end
endtask

// a GO in one direction and a shadow write in the other at each delay
task automatic write_range(int first, int last, bit pending, bit quiet);
  for (int delay = first; delay <= last && delay < SWEEP_LIMIT; delay++) begin
    swept_change(ACCESS_GO, 0, 0, delay, pending);
    if (quiet) quiet_traffic();
    swept_change(ACCESS_SHADOW, 1, 1, delay, pending);
    if (quiet) quiet_traffic();
  end
endtask

// a snoop, a REQ and a line RSP between quiet changes, for the counters
task automatic quiet_traffic();
  send_snp(random_node(), random_mask(8), fresh_addr());
  send_req(random_node(), random_node(), fresh_addr());
  send_rsp(random_node(), random_node(), 1'b1, fresh_addr());
  drain(4000, "traffic between changes");
endtask

// every register of both configurations, and the counters against the model
task automatic traffic_counters(string what);
  bn_link_model links = new();
  check_active(what);
  check_shadow(what);
  drain(30000, what);
  stop_logs();
  model_links(links);
  check_counters(links, what);
endtask

task automatic report_landings(string scenario);
  for (int kind = ACCESS_GO; kind <= ACCESS_SHADOW; kind++) begin
    $display(
        "go_in_change: %s, %s landed in STOP %0d, LOAD %0d, DRAIN %0d, SWITCH %0d, after DONE %0d, unknown %0d",
        scenario, access_name(kind), landed[sweep_scenario][kind][1],
        landed[sweep_scenario][kind][2], landed[sweep_scenario][kind][3],
        landed[sweep_scenario][kind][4], landed[sweep_scenario][kind][LANDED_AFTER],
        landed[sweep_scenario][kind][LANDED_UNKNOWN]);
  end
endtask

// first delay whose probe reads the given state
function automatic int first_in_state(int probes, int state);
  int code;
  for (int delay = -1; delay < SWEEP_LIMIT - 1; delay++) begin
    if (probe_at(probes, delay, code) && !code_done(code) && code[2:0] == state) return delay;
  end
  return -1;
endfunction

// +SWEEP=short keeps the writes next to the state changes, for the large mesh
task automatic test_go_in_change();
  cfg_t broken;
  string sweep;
  bit short_sweep;
  int quiet_end = -1;
  int drain_start;
  int streak = 0;
  int code;
  int gos_load = 0;
  int gos_switch = 0;

  if (!$value$plusargs("SWEEP=%s", sweep)) sweep = "full";
  foreach (last_refused[scenario, kind]) begin
    last_refused[scenario][kind]   = -2;
    first_accepted[scenario][kind] = SWEEP_LIMIT;
  end
  short_sweep = sweep == "short";
  epoch_reset();
  sweep_cfgs[0] = make_cfg(MODE_TREE, PART_QUAD);
  sweep_cfgs[1] = make_cfg(MODE_CP, PART_HALF);
  sweep_cfgs[1].elev[MESH_X+1] = 1;
  if (!cfg_valid(sweep_cfgs[1])) begin
    fail({"sweep configuration refused by the model: ", cfg_name(sweep_cfgs[1])});
  end

  // a refused check sets CFG_ERR, and the first accepted GO below must clear it
  broken = sweep_cfgs[0];
  broken.elev[0] = 1;
  broken.elev[1] = 0;
  if (cfg_valid(broken)) fail("the broken map passes the model's check");
  write_shadow(broken);
  apb.apb_write(REG_EPOCH_CMD, 1, 1'b1);
  apb.apb_check(REG_EPOCH_STATUS, idle_status(1'b1), "EPOCH_STATUS after a refused check");
  write_shadow(sweep_cfgs[0]);

  // quiet changes: the state read at every delay until DONE has read set four times
  sweep_scenario = 0;
  for (int delay = -1; delay < SWEEP_LIMIT - 5 && streak < 4; delay++) begin
    probe_range(0, delay, delay);
    if (probe_at(0, delay, code) && code_done(code)) begin
      if (quiet_end < 0) quiet_end = delay;
      streak++;
    end else begin
      streak = 0;
      quiet_end = -1;
    end
  end
  $display("go_in_change: quiet change reads DONE from delay %0d", quiet_end);
  if (quiet_end < 0) begin
    fail("quiet change never read DONE");
    return;
  end
  probe_range(0, quiet_end + 4, quiet_end + 6);
  print_timeline(0, "quiet change to COLUMN_PARTITION");
  print_timeline(1, "quiet change to TREE");
  drain_start = first_in_state(0, STATE_DRAIN);
  if (drain_start < 0) drain_start = quiet_end;

  // quiet changes with a write at every delay, and a little traffic between them
  clear_counters();
  wait_cycles(10);
  start_logs();
  if (short_sweep) begin
    write_range(-1, drain_start, 1'b0, 1'b1);
    write_range(quiet_end - 2, quiet_end + 2, 1'b0, 1'b1);
  end else begin
    write_range(-1, quiet_end + 3, 1'b0, 1'b1);
  end
  report_landings("quiet");

  // sends offered during the change and taken at its end, writes around DONE
  sweep_scenario = 1;
  write_range(quiet_end - (short_sweep ? 2 : 8), quiet_end + (short_sweep ? 2 : 3), 1'b1, 1'b0);
  drain(30000, "sends taken at the end of a change");
  report_landings("sends pending");

  // traffic in flight: writes early in the change, before the drain ends
  sweep_scenario = 2;
  fork
    sweep_traffic(0.10);
    begin
      wait_cycles(300);
      write_range(-1, short_sweep ? drain_start : quiet_end, 1'b0, 1'b0);
      load_stop = 1'b1;
    end
  join
  report_landings("under traffic");
  traffic_counters("counters of the sweeps");

  for (int scenario = 0; scenario < 3; scenario++) begin
    gos_load += landed[scenario][ACCESS_GO][STATE_LOAD];
    gos_switch += landed[scenario][ACCESS_GO][STATE_SWITCH];
  end
  $display("go_in_change: %0d GOs landed in LOAD and %0d in SWITCH by the probes", gos_load,
           gos_switch);
  for (int scenario = 0; scenario < 3; scenario++) begin
    $display(
        "go_in_change: scenario %0d, %0d writes accepted and %0d refused where either is allowed",
        scenario, open_accepted[scenario], open_refused[scenario]);
  end
  $display("go_in_change: writes bracketed unlike the probes: %0d quiet, %0d pending, %0d traffic",
           replica_misses[0], replica_misses[1], replica_misses[2]);
  if (gos_load == 0 || gos_switch == 0) fail("the sweep landed no GO in LOAD or in SWITCH");
endtask
