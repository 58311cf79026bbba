// transfers and first offers at the home's ports
typedef enum int {
  PORT_REQ,
  PORT_REQ_REFUSED,
  PORT_RSP_IN,
  PORT_SNP_OFFER,
  PORT_SNP,
  PORT_RSP_OFFER,
  PORT_RSP,
  PORT_READ_OFFER,
  PORT_READ,
  PORT_READ_DATA,
  PORT_WRITE_OFFER,
  PORT_WRITE,
  PORT_WRITE_DONE
} port_kind_t;

typedef struct {
  longint stamp;
  port_kind_t kind;
  int node;
  bit [7:0] tag;
  bit [39:0] addr;
  bit [63:0] mask;
  bit line;
  bit [511:0] data;
} port_event_t;

localparam bit [39:0] ANY_LINE = '1;

port_event_t port_log[$];
longint port_edge = 0;
bit snp_waiting = 1'b0;
bit rsp_waiting = 1'b0;
bit read_waiting = 1'b0;
bit write_waiting = 1'b0;
bit [39:0] read_line_of[32];
bit [39:0] write_line_of[32];
int serial_next = 0;

function automatic void log_port(port_kind_t kind, int node, bit [7:0] tag, bit [39:0] addr,
                                 bit [63:0] mask = '0, bit line = 1'b0, bit [511:0] data = '0);
  port_event_t entry;
  entry.stamp = port_edge;
  entry.kind  = kind;
  entry.node  = node;
  entry.tag   = tag;
  entry.addr  = addr;
  entry.mask  = mask;
  entry.line  = line;
  entry.data  = data;
  port_log.push_back(entry);
endfunction

// sampled like the monitor, before the edge's own updates
always @(posedge clk) begin
  if (!running) begin
    snp_waiting   = 1'b0;
    rsp_waiting   = 1'b0;
    read_waiting  = 1'b0;
    write_waiting = 1'b0;
  end else begin
    port_edge++;
    if (home_req_rx_valid && home_req_rx_ready) begin
      log_port(PORT_REQ, home_req_rx_src, home_req_rx_tag, home_req_rx_addr);
    end else if (home_req_rx_valid) begin
      log_port(PORT_REQ_REFUSED, home_req_rx_src, home_req_rx_tag, home_req_rx_addr);
    end
    if (home_rsp_rx_valid && home_rsp_rx_ready) begin
      log_port(PORT_RSP_IN, home_rsp_rx_src, home_rsp_rx_tag, home_rsp_rx_addr, '0,
               home_rsp_rx_line, home_rsp_rx_data);
    end

    if (home_snp_tx_valid && !snp_waiting) begin
      log_port(PORT_SNP_OFFER, -1, home_snp_tx_tag, home_snp_tx_addr, home_snp_tx_mask);
    end
    if (home_snp_tx_valid && home_snp_tx_ready) begin
      log_port(PORT_SNP, -1, home_snp_tx_tag, home_snp_tx_addr, home_snp_tx_mask);
    end
    snp_waiting = home_snp_tx_valid && !home_snp_tx_ready;

    if (home_rsp_tx_valid && !rsp_waiting) begin
      log_port(PORT_RSP_OFFER, home_rsp_tx_dst, home_rsp_tx_tag, home_rsp_tx_addr, '0,
               home_rsp_tx_line);
    end
    if (home_rsp_tx_valid && home_rsp_tx_ready) begin
      log_port(PORT_RSP, home_rsp_tx_dst, home_rsp_tx_tag, home_rsp_tx_addr, '0, home_rsp_tx_line,
               home_rsp_tx_data);
    end
    rsp_waiting = home_rsp_tx_valid && !home_rsp_tx_ready;

    if (mem_rd_req_valid && !read_waiting) begin
      log_port(PORT_READ_OFFER, -1, 8'(mem_rd_req_id), mem_rd_req_addr);
    end
    if (mem_rd_req_valid && mem_rd_req_ready) begin
      log_port(PORT_READ, -1, 8'(mem_rd_req_id), mem_rd_req_addr);
      read_line_of[mem_rd_req_id] = mem_rd_req_addr;
    end
    read_waiting = mem_rd_req_valid && !mem_rd_req_ready;
    if (mem_rd_rsp_valid && mem_rd_rsp_ready) begin
      log_port(PORT_READ_DATA, -1, 8'(mem_rd_rsp_id), read_line_of[mem_rd_rsp_id], '0, 1'b1,
               mem_rd_rsp_data);
    end

    if (mem_wr_req_valid && !write_waiting) begin
      log_port(PORT_WRITE_OFFER, -1, 8'(mem_wr_req_id), mem_wr_req_addr);
    end
    if (mem_wr_req_valid && mem_wr_req_ready) begin
      log_port(PORT_WRITE, -1, 8'(mem_wr_req_id), mem_wr_req_addr, '0, 1'b1, mem_wr_req_data);
      write_line_of[mem_wr_req_id] = mem_wr_req_addr;
    end
    write_waiting = mem_wr_req_valid && !mem_wr_req_ready;
    if (mem_wr_rsp_valid && mem_wr_rsp_ready) begin
      log_port(PORT_WRITE_DONE, -1, 8'(mem_wr_rsp_id), write_line_of[mem_wr_rsp_id]);
    end
  end
end

// port log queries; an edge is counted when it is later than since
function automatic void find_port(port_kind_t kind, bit [39:0] addr, longint since,
                                  ref port_event_t found[$]);
  found.delete();
  for (int i = port_log.size() - 1; i >= 0 && port_log[i].stamp > since; i--) begin
    if (port_log[i].kind == kind && (addr == ANY_LINE || port_log[i].addr == addr)) begin
      found.push_front(port_log[i]);
    end
  end
endfunction

function automatic int count_port(port_kind_t kind, bit [39:0] addr, longint since);
  port_event_t found[$];
  find_port(kind, addr, since, found);
  return found.size();
endfunction

function automatic longint first_port(port_kind_t kind, bit [39:0] addr, longint since);
  port_event_t found[$];
  find_port(kind, addr, since, found);
  return found.size() == 0 ? -1 : found[0].stamp;
endfunction

function automatic longint last_port(port_kind_t kind, bit [39:0] addr, longint since);
  port_event_t found[$];
  find_port(kind, addr, since, found);
  return found.size() == 0 ? -1 : found[$].stamp;
endfunction

// home outputs of any kind since an edge
function automatic int count_outputs(bit [39:0] addr, longint since, bit with_writes = 1'b1);
  return count_port(PORT_SNP_OFFER, addr, since) + count_port(PORT_RSP_OFFER, addr, since) +
      count_port(PORT_READ_OFFER, addr, since) +
      (with_writes ? count_port(PORT_WRITE_OFFER, addr, since) : 0);
endfunction

// the one snoop of a line since an edge, with its opcode and mask
function automatic void expect_snoop(bit [39:0] addr, int op, bit [63:0] mask, longint since,
                                     string what);
  port_event_t found[$];
  find_port(PORT_SNP, addr, since, found);
  if (found.size() != 1) begin
    fail($sformatf("%s: %0d snoops of 0x%010h, expected one", what, found.size(), addr));
    return;
  end
  if (found[0].tag[7:5] != op || found[0].mask != mask) begin
    fail($sformatf(
         "%s: snoop op %0d mask %016h of 0x%010h, expected op %0d mask %016h",
         what,
         found[0].tag[7:5],
         found[0].mask,
         addr,
         op,
         mask
         ));
  end else begin
    pass();
  end
endfunction

function automatic void expect_no_snoop(bit [39:0] addr, longint since, string what);
  int snoops = count_port(PORT_SNP_OFFER, addr, since);
  check_value($sformatf("%s: snoops of 0x%010h", what, addr), snoops, 0);
endfunction

function automatic void expect_memory(bit [39:0] addr, longint since, int reads, int writes,
                                      string what);
  int seen_reads = count_port(PORT_READ, addr, since);
  int seen_writes = count_port(PORT_WRITE, addr, since);
  check_value($sformatf("%s: memory reads of 0x%010h", what, addr), seen_reads, reads);
  check_value($sformatf("%s: memory writes of 0x%010h", what, addr), seen_writes, writes);
endfunction

function automatic bit [63:0] nodes_mask(int nodes[$]);
  bit [63:0] mask = '0;
  foreach (nodes[i]) mask[nodes[i]] = 1'b1;
  return mask;
endfunction

// a line never used before in this run, in the given set
function automatic bit [39:0] fresh_line(int set);
  serial_next++;
  return system.line_addr(40'(4096 + serial_next) << 3, set % SETS);
endfunction

task automatic between_edges();  /*verilator no_inline_task*/
  @(posedge clk);
  #(0.2ns);
endtask

task automatic wait_until_idle(int node, bit [39:0] addr, int budget,
                               string what);  /*verilator no_inline_task*/
  for (int waited = 0; waited < budget; waited++) begin
    if (!caches[node].outstanding.exists(addr)) break;
    @(posedge clk);
  end
  check(!caches[node].outstanding.exists(addr), $sformatf(
        "%s: cache %0d has no answer for 0x%010h after %0d cycles", what, node, addr, budget));
endtask

// reset of the home and its whole environment, then the init walk
task automatic fresh_start(string what);  /*verilator no_inline_task*/
  reset_all(8);
  wait_start();
  wait_cycles(SETS + LOG_DELAY + 4);
  port_log.delete();
  shadow_reset();
  foreach (caches[n]) begin
    if (caches[n] == null) continue;
    caches[n].hold_acks = 1'b0;
    caches[n].hold_comp = 1'b0;
    caches[n].hold_wb   = 1'b0;
  end
  for (int c = 0; c < NUM_CLASSES; c++) begin
    for (int s = 0; s < NODES; s++) begin
      for (int d = 0; d < NODES; d++) net_ctl.held[c][s][d] = 1'b0;
    end
  end
  $display("%s: fresh start at cycle %0d", what, cycle_count);
endtask

// directed tests run without network delay and with every ready high, unless they change it
function automatic void quiet_environment();
  net_ctl.quiet();
  net_ctl.streaming = 1'b0;
  memories[HOME].ready_percent = 100;
  memories[HOME].latency_min = 2;
  memories[HOME].latency_max = 12;
endfunction

// a test starts once the init walk is over, so that STATUS and timing are those of operation
task automatic start_directed(longint budget);  /*verilator no_inline_task*/
  cycle_budget = budget;
  quiet_environment();
  wait_cycles(SETS + LOG_DELAY + 4);
endtask

// A request under the cache rules, answered, and its transaction complete at the home.
task automatic complete_request(int node, int op, bit [39:0] addr,
                                string what);  /*verilator no_inline_task*/
  serve(node, op, addr, what);
  wait_quiet(4000, what);
endtask

// the same for a request that the cache BFM would not send by itself
task automatic complete_raw_request(int node, int op, bit [39:0] addr,
                                    string what);  /*verilator no_inline_task*/
  caches[node].raw_request(op, addr, HOME);
  wait_until_idle(node, addr, 4000, what);
  wait_quiet(4000, what);
endtask

// every node in the list holds the line in S (first one reads, the rest share)
task automatic make_shared(int nodes[$], bit [39:0] addr,
                           string what);  /*verilator no_inline_task*/
  foreach (nodes[i]) complete_request(nodes[i], RD_SHARED, addr, what);
  foreach (nodes[i]) begin
    if (nodes.size() > 1) begin
      check(caches[nodes[i]].state_of(addr) == ST_S, $sformatf(
            "%s: cache %0d holds 0x%010h in S", what, nodes[i], addr));
    end
  end
endtask

// S with exactly one holder: two share, the second evicts
task automatic make_single_sharer(int node, int helper, bit [39:0] addr,
                                  string what);  /*verilator no_inline_task*/
  complete_request(node, RD_SHARED, addr, what);
  complete_request(helper, RD_SHARED, addr, what);
  complete_request(helper, EVICT, addr, what);
endtask

task automatic make_owner(int node, bit [39:0] addr, bit dirty,
                          string what);  /*verilator no_inline_task*/
  complete_request(node, RD_UNIQUE, addr, what);
  if (dirty) check(caches[node].store(addr), $sformatf("%s: store by cache %0d", what, node));
endtask

task automatic read_counter(int k, output bit [31:0] value);  /*verilator no_inline_task*/
  wait_cycles(LOG_DELAY + 4);
  reg_read(REG_CNT + 12'(4 * k), value);
endtask

task automatic expect_counter(int k, longint expected, string what);  /*verilator no_inline_task*/
  bit [31:0] value;
  read_counter(k, value);
  check_value(what, value, expected);
endtask

task automatic read_status(output bit [31:0] value);  /*verilator no_inline_task*/
  wait_cycles(LOG_DELAY + 4);
  reg_read(REG_STATUS, value);
endtask

task automatic expect_status(int entries, int binv_entries, int intake,
                             string what);  /*verilator no_inline_task*/
  bit [31:0] value;
  read_status(value);
  check_value({what, ": STATUS entries in use"}, value[13:8], entries);
  check_value({what, ": STATUS back-invalidation entries"}, value[21:16], binv_entries);
  check_value({what, ": STATUS intake occupancy"}, value[31:24], intake);
  check_value({what, ": STATUS INIT_DONE"}, value[0], 1);
endtask

// The state of a line, as a later request sees it: a RD_SHARED from one probe cache shows
// I (DATA_E), S (DATA_S without snoop) or X (SNP_SHARE to the owner), and a RD_UNIQUE from a
// second probe cache then shows the holders in its SNP_INV mask.
localparam int PROBE_A = 61;
localparam int PROBE_B = 62;

task automatic probe_state(bit [39:0] addr, int kind, bit [63:0] holders,
                           string what);  /*verilator no_inline_task*/
  longint since = port_edge;
  bit [63:0] after_share;
  string name = {what, ", later RD_SHARED"};

  complete_request(PROBE_A, RD_SHARED, addr, name);
  case (kind)
    DIR_I: begin
      expect_response(PROBE_A, DATA_E, name);
      expect_no_snoop(addr, since, name);
    end
    DIR_S: begin
      expect_response(PROBE_A, DATA_S, name);
      expect_no_snoop(addr, since, name);
    end
    default: begin
      expect_response(PROBE_A, DATA_S, name);
      expect_snoop(addr, SNP_SHARE, holders, since, name);
    end
  endcase
  after_share = holders | node_bit(PROBE_A);

  since = port_edge;
  name = {what, ", later RD_UNIQUE"};
  complete_request(PROBE_B, RD_UNIQUE, addr, name);
  expect_response(PROBE_B, DATA_E, name);
  expect_snoop(addr, SNP_INV, after_share, since, name);
endtask

// Way choice as the specification states it, for sets filled in a known order: the lowest
// invalid way, else the first way at or after the pointer whose line has no transaction.
bit [39:0] shadow_line[int][int];
int victim_pointer = 0;

function automatic void shadow_reset();
  shadow_line.delete();
  victim_pointer = 0;
endfunction

function automatic int shadow_set(bit [39:0] addr);
  return int'(addr & 40'(SETS - 1));
endfunction

function automatic int shadow_way(bit [39:0] addr);
  int set = shadow_set(addr);
  if (!shadow_line.exists(set)) return -1;
  foreach (shadow_line[set][way]) if (shadow_line[set][way] == addr) return way;
  return -1;
endfunction

function automatic void shadow_free(bit [39:0] addr);
  int way = shadow_way(addr);
  if (way >= 0) shadow_line[shadow_set(addr)].delete(way);
endfunction

// returns the line to back-invalidate, or ANY_LINE when an invalid way is taken
function automatic bit [39:0] shadow_allocate(bit [39:0] addr, bit [39:0] busy[$]);
  int set = shadow_set(addr);
  bit [39:0] victim;
  bit held;
  for (int way = 0; way < WAYS; way++) begin
    if (!shadow_line.exists(set) || !shadow_line[set].exists(way)) begin
      shadow_line[set][way] = addr;
      return ANY_LINE;
    end
  end
  for (int offset = 0; offset < WAYS; offset++) begin
    int way = (victim_pointer + offset) % WAYS;
    victim = shadow_line[set][way];
    held   = 1'b0;
    foreach (busy[i]) if (busy[i] == victim) held = 1'b1;
    if (held) continue;
    shadow_line[set][way] = addr;
    victim_pointer = (way + 1) % WAYS;
    return victim;
  end
  fail($sformatf("shadow: every way of set %0d is held", set));
  return ANY_LINE;
endfunction

// lines of one set, filled in order so that line i takes way i
task automatic fill_set_in_order(ref bit [39:0] lines[$], input int set, input int owners[$],
                                 input bit dirty_first,
                                 input string what);  /*verilator no_inline_task*/
  bit [39:0] busy[$];
  lines.delete();
  for (int way = 0; way < WAYS; way++) begin
    lines.push_back(fresh_line(set));
    make_owner(owners[way%owners.size()], lines[way], dirty_first && way == 0, what);
    check(shadow_allocate(lines[way], busy) == ANY_LINE, {what, ": shadow fill"});
  end
endtask

// Read requests of several caches at once, line i from node i modulo the number of nodes, each
// node keeping MAX_OUT outstanding, until every line is granted. Ways are taken in any order.
task automatic fill_lines(int nodes[$], ref bit [39:0] lines[$], input int op,
                          input string what);  /*verilator no_inline_task*/
  int cursor[$];
  int waited = 0;
  bit busy = 1'b1;
  foreach (nodes[k]) cursor.push_back(k);
  while (busy && waited < 20000 + 200 * lines.size()) begin
    between_edges();
    waited++;
    busy = 1'b0;
    foreach (nodes[k]) begin
      while (cursor[k] < lines.size() && caches[nodes[k]].out_count[HOME] < MAX_OUT) begin
        bit [39:0] addr = lines[cursor[k]];
        if (!caches[nodes[k]].request(op, addr)) begin
          fail($sformatf("%s: cache %0d may not request 0x%010h", what, nodes[k], addr));
        end
        cursor[k] += nodes.size();
      end
      if (cursor[k] < lines.size() || caches[nodes[k]].outstanding.size() != 0) busy = 1'b1;
    end
  end
  check(!busy, $sformatf(
        "%s: %0d lines not all granted after %0d cycles", what, lines.size(), waited));
  wait_quiet(20000, what);
endtask

task automatic wait_until_any_snoop(int node, int budget,
                                    string what);  /*verilator no_inline_task*/
  int waited = 0;
  while (caches[node].snp_log.size() == 0 && waited < budget) begin
    @(posedge clk);
    waited++;
  end
  check(caches[node].snp_log.size() != 0, $sformatf(
        "%s: no snoop at cache %0d in %0d cycles", what, node, budget));
endtask

// end of a directed test: the caches give up everything and the home is left empty
task automatic finish_directed(string what, bit probe = 1'b1);  /*verilator no_inline_task*/
  foreach (caches[n]) begin
    if (caches[n] == null) continue;
    caches[n].hold_acks = 1'b0;
    caches[n].hold_comp = 1'b0;
    caches[n].hold_wb   = 1'b0;
    caches[n].release_acks();
    caches[n].release_comp();
    caches[n].release_wb();
  end
  for (int c = 0; c < NUM_CLASSES; c++) begin
    for (int s = 0; s < NODES; s++) begin
      for (int d = 0; d < NODES; d++) net_ctl.held[c][s][d] = 1'b0;
    end
  end
  wait_quiet(30000, {what, " drain"});
  flush_caches(30000, {what, " flush"});
  check_memory(what);
  if (probe) begin
    probe_directory({what, " probe"});
    check_memory({what, " after the probe"});
  end
  model.check_idle(what);
  model.check_empty(what);
  check_registers_idle();
endtask

// the first RSP of one opcode from one cache for a line, or -1
function automatic longint rsp_in_edge(int node, int op, bit [39:0] addr, longint since,
                                       output bit line);
  port_event_t found[$];
  find_port(PORT_RSP_IN, addr, since, found);
  line = 1'b0;
  foreach (found[i]) begin
    if (found[i].node == node && found[i].tag[7:5] == op) begin
      line = found[i].line;
      return found[i].stamp;
    end
  end
  return -1;
endfunction

// waits until no request for the line is outstanding and the model has nothing open on it
task automatic wait_line_done(bit [39:0] addr, int budget,
                              string what);  /*verilator no_inline_task*/
  int waited = 0;
  bit busy = 1'b1;
  bn_home_line line = model.line_of(addr);
  while (busy && waited < budget) begin
    @(posedge clk);
    waited++;
    busy = line.cur >= 0 || line.pending.size() != 0;
    foreach (caches[n]) if (caches[n] != null && caches[n].outstanding.exists(addr)) busy = 1'b1;
  end
  wait_cycles(4);
  check(!busy, $sformatf("%s: 0x%010h still busy after %0d cycles", what, addr, budget));
endtask

task automatic hold_requests(int node);  /*verilator no_inline_task*/
  net_ctl.hold(CLS_REQ, node, HOME);
endtask

task automatic release_requests(int node);  /*verilator no_inline_task*/
  net_ctl.release_pair(CLS_REQ, node, HOME);
endtask

// waits until the model has no transaction open and no request waiting on the line
task automatic wait_model_free(bit [39:0] addr, int budget,
                               string what);  /*verilator no_inline_task*/
  int waited = 0;
  bn_home_line line = model.line_of(addr);
  while ((line.cur >= 0 || line.pending.size() != 0) && waited < budget) begin
    @(posedge clk);
    waited++;
  end
  wait_cycles(4);
  check(line.cur < 0 && line.pending.size() == 0, $sformatf(
        "%s: transaction on 0x%010h open after %0d cycles", what, addr, budget));
endtask

// Every response for the line goes to the requesters in the order in which the home accepted
// them, and nothing is sent for a request between the grant of the one before and its COMP_ACK.
// A memory write in that window may still belong to the earlier transaction.
function automatic void check_served_in_order(bit [39:0] addr, longint since, int count,
                                              string what);
  port_event_t accepted[$];
  port_event_t answered[$];
  longint comp_edge;
  int early;
  bit line;
  find_port(PORT_REQ, addr, since, accepted);
  find_port(PORT_RSP, addr, since, answered);
  check_value({what, ": requests accepted"}, accepted.size(), count);
  check_value({what, ": responses sent"}, answered.size(), count);
  if (accepted.size() != count || answered.size() != count) return;
  foreach (accepted[i]) begin
    check_value($sformatf("%s: response %0d goes to the requester accepted %0d", what, i, i),
                answered[i].node, accepted[i].node);
    if (i == 0 || answered[i-1].tag[7:5] > GRANT_E) continue;
    comp_edge = rsp_in_edge(accepted[i-1].node, COMP_ACK, addr, answered[i-1].stamp - 1, line);
    check(comp_edge > 0, $sformatf("%s: COMP_ACK of request %0d", what, i - 1));
    early = count_outputs(addr, answered[i-1].stamp, 1'b0);
    early -= count_outputs(addr, comp_edge - 1, 1'b0);
    check_value($sformatf("%s: outputs for request %0d before %0d completes", what, i, i - 1),
                early, 0);
  end
endfunction

function automatic void expect_count(string what, port_kind_t kind, bit [39:0] addr, longint since,
                                     int expected);
  check_value(what, count_port(kind, addr, since), expected);
endfunction

task automatic wait_port(port_kind_t kind, bit [39:0] addr, longint since, int count,
                         int budget);  /*verilator no_inline_task*/
  for (int waited = 0; waited < budget; waited++) begin
    if (count_port(kind, addr, since) >= count) break;
    @(posedge clk);
  end
endtask
