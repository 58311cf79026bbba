// configuration bookkeeping for tests that change the epoch
cfg_t shadow_cfg;
cfg_t epoch_cfgs[$];
longint epoch_starts[$];
bit epoch_bit;
int epoch_count;
longint go_cycle;
longint go_sends;
longint resume_cycle;
int go_index;
bit load_stop;

localparam int STATUS_DONE = 4;
localparam int STATUS_CFG_ERR = 5;
localparam int STATUS_EPOCH = 8;
localparam int GO_BUDGET = 5000;

// after power-on or a reset
function automatic void epoch_reset();
  shadow_cfg = reset_cfg(MESH_X, MESH_Y, MESH_Z);
  mesh_cfg   = shadow_cfg;
  scoreboard.set_cfg(shadow_cfg);
  epoch_cfgs.delete();
  epoch_starts.delete();
  epoch_cfgs.push_back(shadow_cfg);
  epoch_starts.push_back(0);
  epoch_bit   = 1'b0;
  epoch_count = 0;
endfunction

function automatic cfg_t make_cfg(int mode, int part);
  cfg_t c = reset_cfg(MESH_X, MESH_Y, MESH_Z);
  c.mode = mode;
  c.part = part;
  return c;
endfunction

function automatic string cfg_name(cfg_t c);
  string modes[3] = '{"TREE", "COLUMN_PARTITION", "SERIAL"};
  string parts[3] = '{"ONE", "HALF", "QUAD"};
  string text = $sformatf("%s/%s", modes[c.mode], parts[c.part]);
  for (int col = 0; col < MESH_X * MESH_Y; col++) begin
    if (c.elev[col] != col) text = {text, $sformatf(" ELEV[%0d]=%0d", col, c.elev[col])};
  end
  return text;
endfunction

// configuration that routed a send accepted at the given cycle
function automatic cfg_t cfg_at(longint accept_cycle);
  cfg_t found = epoch_cfgs[0];
  foreach (epoch_starts[i]) if (accept_cycle >= epoch_starts[i]) found = epoch_cfgs[i];
  return found;
endfunction

function automatic longint sends_all();
  longint total = 0;
  for (int n = 0; n < NODES; n++) begin
    for (int cls = 0; cls < NUM_CLASSES; cls++) total += agents[n].tx_messages[cls];
  end
  return total;
endfunction

function automatic bit [31:0] status_value(int state, bit done, bit cfg_err, bit epoch, int count);
  bit [31:0] value = '0;
  value[2:0] = 3'(state);
  value[STATUS_DONE] = done;
  value[STATUS_CFG_ERR] = cfg_err;
  value[STATUS_EPOCH] = epoch;
  value[31:16] = 16'(count);
  return value;
endfunction

function automatic bit [31:0] idle_status(bit cfg_err = 1'b0);
  return status_value(STATE_IDLE, 1'b1, cfg_err, epoch_bit, epoch_count);
endfunction

task automatic write_shadow(cfg_t next);
  if (next.mode != shadow_cfg.mode) apb.apb_write(REG_MC_MODE_SHADOW, next.mode);
  if (next.part != shadow_cfg.part) apb.apb_write(REG_PART_SHADOW, next.part);
  for (int col = 0; col < COLUMNS; col++) begin
    if (next.elev[col] != shadow_cfg.elev[col])
      apb.apb_write(elev_shadow_addr(col), next.elev[col]);
  end
  shadow_cfg = next;
endtask

// The models switch after the fourth edge past the GO, when every send ready must be low, so
// sends taken up to then stay with the old configuration.
task automatic start_go();
  apb.apb_write(REG_EPOCH_CMD, 1);
  go_cycle = cycle - 1;
  while (cycle < go_cycle + 5) @(negedge clk);
  scoreboard.set_cfg(shadow_cfg);
  epoch_cfgs.push_back(shadow_cfg);
  epoch_starts.push_back(go_cycle + 5);
  go_sends = sends_all();
  resume_cycle = -1;
  go_index++;
  fork
    watch_resume(go_sends, go_index);
  join_none
endtask

task automatic watch_resume(longint base, int index);
  repeat (GO_BUDGET) begin
    @(negedge clk);
    if (index != go_index) break;
    if (sends_all() != base) begin
      resume_cycle = cycle - 1;
      break;
    end
  end
endtask

// a poll that still reads DONE clear must not follow an accepted send
task automatic wait_done(int budget, string what);
  bit [31:0] status;
  longint taken;
  longint first = cycle;

  do begin
    taken = sends_all();
    apb.apb_read(REG_EPOCH_STATUS, status);
    if (!status[STATUS_DONE] && taken != go_sends) begin
      fail($sformatf("%s: %0d sends accepted during the change", what, taken - go_sends));
      go_sends = taken;
    end
  end while (!status[STATUS_DONE] && cycle - first < budget);

  if (!status[STATUS_DONE]) begin
    fail($sformatf(
         "%s: DONE not set after %0d cycles, EPOCH_STATUS 0x%08h", what, cycle - go_cycle, status));
    return;
  end
  epoch_bit = ~epoch_bit;
  epoch_count = (epoch_count + 1) % 65536;
  mesh_cfg = shadow_cfg;
  if (status !== idle_status()) begin
    fail($sformatf(
         "%s: EPOCH_STATUS 0x%08h after DONE, expected 0x%08h", what, status, idle_status()));
  end
endtask

task automatic check_active(string what);
  apb.apb_check(REG_MC_MODE_ACTIVE, mesh_cfg.mode, {"MC_MODE_ACTIVE ", what});
  apb.apb_check(REG_PART_ACTIVE, mesh_cfg.part, {"PART_ACTIVE ", what});
  for (int col = 0; col < COLUMNS; col++) begin
    apb.apb_check(elev_active_addr(col), mesh_cfg.elev[col], $sformatf(
                  "ELEV_ACTIVE[%0d] %s", col, what));
  end
endtask

task automatic epoch_change(cfg_t next, string what);
  write_shadow(next);
  start_go();
  wait_done(GO_BUDGET, what);
  check_active(what);
endtask

// zero-load change: nothing in flight before or after
task automatic quiet_change(cfg_t next, string what);
  drain(20000, {what, " before the change"});
  epoch_change(next, what);
endtask

// offered flits per node per cycle, with a share of snoops to 8 to 16 nodes
task automatic rate_traffic(real rate, int snoop_percent, int line_percent);
  real mean_flits;
  int  threshold;
  int  pick;

  mean_flits = snoop_percent / 100.0 + (100 - snoop_percent) / 100.0 *
      (0.5 + 0.5 * (1.0 + 4.0 * line_percent / 100.0));
  threshold = int'(1000000.0 * rate / mean_flits);
  load_stop = 1'b0;
  while (!load_stop) begin
    for (int n = 0; n < NODES; n++) begin
      if ($urandom_range(999999) >= threshold) continue;
      pick = $urandom_range(99);
      if (pick < snoop_percent) begin
        send_snp(n, random_mask($urandom_range(8, 16)), fresh_addr());
      end else if ($urandom_range(1) == 1) begin
        send_req(n, random_node(), fresh_addr());
      end else begin
        send_rsp(n, random_node(), $urandom_range(99) < line_percent, fresh_addr());
      end
    end
    @(posedge clk);
  end
endtask

// link counters
task automatic clear_counters();
  apb.apb_write(REG_CNT_CTRL, 1);
endtask

// every logged send, each under the configuration of its epoch
function automatic void model_links(bn_link_model links);
  message_t m;
  links.clear();
  for (int n = 0; n < NODES; n++) begin
    foreach (agents[n].tx_log[i]) begin
      m = agents[n].tx_log[i];
      links.add(cfg_at(m.accept_cycle), m.cls, m.src, m.mask, m.dst, m.line);
    end
  end
endfunction

task automatic check_counters(bn_link_model links, string what);
  bit [31:0] data;
  int wrong = 0;
  longint flits = 0;

  wait_cycles(10);
  for (int n = 0; n < NODES; n++) begin
    for (int p = 0; p < NUM_PORTS; p++) begin
      if (!port_exists(mesh_cfg, n, p)) continue;
      apb.apb_read(link_cnt_addr(n, p), data);
      flits += data;
      if (data !== links.cnt[n][p]) begin
        wrong++;
        fail($sformatf(
             "%s: LINK_CNT[%0d][%0d] reads %0d, model %0d", what, n, p, data, links.cnt[n][p]));
      end
    end
  end
  $display("%s: %0d traversals counted, model %0d, %0d counters differ", what, flits,
           links.total(), wrong);
endtask

task automatic check_counters_zero(string what);
  bn_link_model empty = new();
  check_counters(empty, what);
endtask

// sends one message at zero load and waits for its copies
task automatic send_quiet(message_t m, string what);
  int copies = (m.cls == CLS_SNP) ? count_bits(in_mesh(mesh_cfg, m.mask)) : 1;
  int logged = rx_logged();
  agents[m.src].tx_queue[m.cls].push_back(m);
  wait_rx_logged(logged + copies, 600, what);
  wait_cycles(20);
  if (rx_logged() != logged + copies) begin
    fail($sformatf("%s: %0d copies, expected %0d", what, rx_logged() - logged, copies));
  end
endtask

function automatic bit [63:0] mask_of(int nodes[$]);
  bit [63:0] mask = '0;
  foreach (nodes[i]) mask[nodes[i]] = 1'b1;
  return mask;
endfunction

// copies of one send at one node, from the receive logs
function automatic int copies_at(int node, int src, bit [39:0] addr);
  message_t unused;
  return find_rx(node, src, addr, unused);
endfunction

// every masked node took one copy and no other node any
function automatic void check_exact(message_t m, string what);
  int copies;
  for (int n = 0; n < NODES; n++) begin
    copies = copies_at(n, m.src, m.addr);
    if (copies != ((m.cls == CLS_SNP) ? int'(m.mask[n]) : int'(m.dst == n))) begin
      fail($sformatf(
           "%s: node %0d took %0d copies of %s from %0d", what, n, copies, class_name(m.cls), m.src
           ));
    end
  end
endfunction

// a receive port held low with its first message waiting
task automatic hold_with_waiting(int node, int cls, int src, string what, output message_t m);
  agents[node].set_rx(cls, RX_HOLD);
  wait_cycles(2);
  if (cls == CLS_SNP) m = make_message(cls, src, -1, mask_of('{node}), 1'b0);
  else m = make_message(cls, src, node, '0, 1'b0);
  agents[src].tx_queue[cls].push_back(m);
  wait_for_valid(node, cls, 400, what);
endtask

function automatic bit rx_valid_of(int node, int cls);
  case (cls)
    CLS_REQ: return req_rx_valid[node];
    CLS_SNP: return snp_rx_valid[node];
    default: return rsp_rx_valid[node];
  endcase
endfunction

task automatic wait_for_valid(int node, int cls, int budget, string what);
  int waited = 0;
  while (rx_valid_of(
      node, cls
  ) !== 1'b1 && waited < budget) begin
    @(posedge clk);
    waited++;
  end
  if (rx_valid_of(node, cls) !== 1'b1) begin
    fail($sformatf(
         "%s: no %s waiting at node %0d after %0d cycles", what, class_name(cls), node, budget));
  end
endtask

// polls while a port holds the change; DONE must stay clear, and STATE settle in DRAIN if asked
task automatic poll_held(int cycles, string what, bit need_drain = 1'b1);
  bit [31:0] status;
  int drain_reads = 0;
  int last_state = STATE_STOP;
  longint first = cycle;

  while (cycle - first < cycles) begin
    apb.apb_read(REG_EPOCH_STATUS, status);
    if (status[STATUS_DONE]) fail($sformatf("%s: DONE set while the port is held", what));
    if (status[STATUS_CFG_ERR]) fail($sformatf("%s: CFG_ERR set after an accepted GO", what));
    if (status[2:0] < last_state || status[2:0] > STATE_DRAIN) begin
      fail($sformatf("%s: STATE %0d after %0d while held", what, status[2:0], last_state));
    end
    last_state = status[2:0];
    if (status[2:0] == STATE_DRAIN) drain_reads++;
    if (status[31:16] != 16'(epoch_count) || status[STATUS_EPOCH] != epoch_bit) begin
      fail($sformatf("%s: EPOCH_STATUS 0x%08h counts a change that has not ended", what, status));
    end
  end
  if (need_drain && (last_state != STATE_DRAIN || drain_reads < 4)) begin
    fail($sformatf("%s: STATE %0d, %0d reads of DRAIN while held", what, last_state, drain_reads));
  end
endtask

// a random snoop from source whose share in the contact's partition goes to that contact
function automatic bit [63:0] mask_through(int source, int contact);
  copy_t copies[$];
  bit [63:0] mask;

  for (int tries = 0; tries < 200; tries++) begin
    mask = '0;
    mask[contact] = 1'b1;
    for (int n = 0; n < NODES; n++) begin
      if ($urandom_range(99) < 15) mask[n] = 1'b1;
    end
    plan(mesh_cfg, source, mask, copies);
    foreach (copies[i]) begin
      if (copies[i].contact == contact) return mask;
    end
  end
  return mask_of('{contact});
endfunction

function automatic bit same_cfg(cfg_t a, cfg_t b);
  if (a.mode != b.mode || a.part != b.part) return 1'b0;
  foreach (a.elev[col]) if (a.elev[col] != b.elev[col]) return 1'b0;
  return 1'b1;
endfunction

task automatic check_shadow(string what);
  apb.apb_check(REG_MC_MODE_SHADOW, shadow_cfg.mode, {"MC_MODE_SHADOW ", what});
  apb.apb_check(REG_PART_SHADOW, shadow_cfg.part, {"PART_SHADOW ", what});
  for (int col = 0; col < COLUMNS; col++) begin
    apb.apb_check(elev_shadow_addr(col), shadow_cfg.elev[col], $sformatf(
                  "ELEV_SHADOW[%0d] %s", col, what));
  end
endtask

function automatic int node_outside(int part);
  int node;
  do node = random_node(); while (partition_of(mesh_cfg, node_col(mesh_cfg, node)) == part);
  return node;
endfunction

// a GO that returns as soon as its access ends, with the models switched in the background
task automatic launch_go();
  apb.apb_write(REG_EPOCH_CMD, 1);
  book_go();
endtask

// bookkeeping of a GO whose access has just ended, as start_go does it
task automatic book_go();
  book_go_at(cycle - 1);
endtask

task automatic book_go_at(longint at);
  go_cycle = at;
  go_sends = sends_all();
  resume_cycle = -1;
  go_index++;
  fork
    switch_models(shadow_cfg, go_cycle, go_index);
  join_none
endtask

task automatic switch_models(cfg_t next, longint at, int index);
  while (cycle < at + 5) @(negedge clk);
  scoreboard.set_cfg(next);
  epoch_cfgs.push_back(next);
  epoch_starts.push_back(at + 5);
  if (index == go_index) go_sends = sends_all();
endtask
