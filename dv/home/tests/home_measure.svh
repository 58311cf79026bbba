// latency, lookup rate, streaming and snoop counts, printed as MEASURE lines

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

// zero-load latencies, the worst of several lines
task automatic test_latency();  /*verilator no_inline_task*/
  int read_latency = 0;
  int data_latency = 0;
  int snoop_latency = 0;
  int ack_latency = 0;
  bit [39:0] addr;
  longint since;
  longint accepted;
  longint data_edge;
  longint last_ack;
  port_event_t acks[$];
  int requester;
  int sharers[$];
  int nodes[$];

  start_directed(40000);
  pick_nodes(60, nodes);
  memories[HOME].latency_min = 10;
  memories[HOME].latency_max = 10;
  for (int round = 0; round < 6; round++) begin

    // RD_SHARED of a line in I
    addr = fresh_line(3 + 29 * round);
    requester = nodes[round];
    since = port_edge;
    complete_request(requester, RD_SHARED, addr, "latency: RD_SHARED of a line in I");
    expect_response(requester, DATA_E, "latency: RD_SHARED of a line in I");
    accepted = first_port(PORT_REQ, addr, since);
    data_edge = first_port(PORT_READ_DATA, addr, since);
    read_latency = max_of(read_latency, first_port(PORT_READ_OFFER, addr, since) - accepted);
    data_latency = max_of(data_latency, first_port(PORT_RSP_OFFER, addr, since) - data_edge);

    // RD_UNIQUE of a line in S with two other holders, its memory data in before the last ack
    addr = fresh_line(5 + 29 * round);
    sharers = '{nodes[10+round], nodes[20+round]};
    requester = nodes[30+round];
    make_shared(sharers, addr, "latency: sharers");
    foreach (sharers[i]) caches[sharers[i]].hold_acks = 1'b1;
    since = port_edge;
    check(caches[requester].request(RD_UNIQUE, addr), "latency: RD_UNIQUE of a line in S");
    while (count_port(PORT_READ_DATA, addr, since) == 0 && port_edge < since + 1000) @(posedge clk);
    wait_cycles(5);
    foreach (sharers[i]) begin
      caches[sharers[i]].hold_acks = 1'b0;
      caches[sharers[i]].release_acks();
    end
    wait_quiet(4000, "latency: RD_UNIQUE of a line in S");
    expect_response(requester, DATA_E, "latency: RD_UNIQUE of a line in S");
    accepted = first_port(PORT_REQ, addr, since);
    find_port(PORT_RSP_IN, addr, since, acks);
    last_ack = -1;
    foreach (acks[i]) if (acks[i].tag[7:5] == SNP_ACK) last_ack = acks[i].stamp;
    check(last_ack > first_port(PORT_READ_DATA, addr, since),
          "latency: memory data accepted before the last ack");
    snoop_latency = max_of(snoop_latency, first_port(PORT_SNP_OFFER, addr, since) - accepted);
    ack_latency   = max_of(ack_latency, first_port(PORT_RSP_OFFER, addr, since) - last_ack);
  end

  check_figure("latency_rd_shared_req_to_mem_read", read_latency, 8, 1'b0);
  check_figure("latency_rd_shared_mem_data_to_rsp", data_latency, 4, 1'b0);
  check_figure("latency_rd_unique_req_to_snp", snoop_latency, 8, 1'b0);
  check_figure("latency_rd_unique_last_ack_to_rsp", ack_latency, 4, 1'b0);
  finish_directed("latency");
endtask

function automatic longint max_of(longint a, longint b);
  return a > b ? a : b;
endfunction

// 24 requests for lines of different sets, arriving one per cycle; the memory reads that the
// lookups issue show the lookup rate
task automatic test_lookup_rate();  /*verilator no_inline_task*/
  int nodes[$];
  bit [39:0] lines[$];
  port_event_t reads[$];
  port_event_t accepted[$];
  longint since;
  real rate;

  start_directed(20000);
  memories[HOME].latency_min = 200;
  memories[HOME].latency_max = 200;
  pick_nodes(REQ_ENTRIES / MAX_OUT, nodes);
  foreach (nodes[i]) hold_requests(nodes[i]);
  for (int k = 0; k < REQ_ENTRIES; k++) begin
    lines.push_back(fresh_line(7 * k + 1));
    check(caches[nodes[k%nodes.size()]].request(RD_SHARED, lines[k]), "lookup_rate: request");
  end
  wait_cycles(20);
  since = port_edge;
  between_edges();
  foreach (nodes[i]) release_requests(nodes[i]);
  wait_port(PORT_READ_OFFER, ANY_LINE, since, REQ_ENTRIES, 2000);
  find_port(PORT_READ_OFFER, ANY_LINE, since, reads);
  find_port(PORT_REQ, ANY_LINE, since, accepted);
  check_value("lookup_rate: memory reads", reads.size(), REQ_ENTRIES);
  if (reads.size() == REQ_ENTRIES) begin
    measure("lookup_rate_req_accepted_per_cycle",
            real'(REQ_ENTRIES - 1) / real'(accepted[$].stamp - accepted[0].stamp));
    rate = real'(REQ_ENTRIES - 1) / real'(reads[$].stamp - reads[0].stamp);
    check_figure("lookup_rate_different_sets", rate, 0.5, 1'b1);
  end
  wait_quiet(4000, "lookup_rate");
  finish_directed("lookup_rate");
endtask

// RD_SHARED misses to distinct lines from 30 caches, each keeping MAX_OUT outstanding, with a
// send side of one flit per cycle and a memory that answers after 40 cycles
task automatic test_stream();  /*verilator no_inline_task*/
  string filter = "free";
  int streamers[$];
  bit [39:0] pending[int][$];
  bit [39:0] kept[int][$];
  int keep_lines = 4;
  int warm_cycles = 600;
  int window = 4000;
  int prefill;
  int issued = 0;
  int granted = 0;
  longint start_edge;
  longint end_edge;
  port_event_t sent[$];
  int grants;
  int snoops;
  int flits;
  longint outstanding_sum = 0;
  bit [31:0] status_mid;
  real rate;

  void'($value$plusargs("FILTER=%s", filter));
  void'($value$plusargs("WINDOW=%d", window));
  start_directed(150000);
  net_ctl.streaming = 1'b1;

  // the response arrives one edge after its due edge, so 39 gives 40 cycles from request to data
  memories[HOME].latency_min = 39;
  memories[HOME].latency_max = 39;
  pick_nodes(30, streamers);
  prefill = filter == "full" ? SETS * WAYS : 0;

  start_edge = -1;
  end_edge = -1;
  while (end_edge < 0) begin
    between_edges();
    if (start_edge < 0 && granted >= prefill) begin
      warm_cycles--;
      if (warm_cycles == 0) start_edge = port_edge;
    end
    if (start_edge >= 0 && port_edge >= start_edge + window) end_edge = port_edge;
    if (start_edge >= 0 && port_edge == start_edge + window / 2) begin
      fork
        reg_read(REG_STATUS, status_mid);
      join_none
    end
    foreach (streamers[i]) begin
      int node = streamers[i];
      if (start_edge >= 0 && end_edge < 0) outstanding_sum += caches[node].out_count[HOME];

      // lines granted move to the kept list
      while (pending[node].size() != 0) begin
        if (caches[node].outstanding.exists(pending[node][0])) break;
        kept[node].push_back(pending[node].pop_front());
        granted++;
      end
      if (filter == "evict") begin
        while (kept[node].size() > keep_lines && caches[node].out_count[HOME] < MAX_OUT) begin
          bit [39:0] old = kept[node].pop_front();
          if (caches[node].state_of(old) != ST_I) void'(caches[node].request(EVICT, old));
        end
      end
      while (caches[node].out_count[HOME] < MAX_OUT) begin
        bit [39:0] addr = fresh_line(issued);
        check(caches[node].request(RD_SHARED, addr), "stream: request");
        pending[node].push_back(addr);
        issued++;
      end
    end
  end

  find_port(PORT_RSP, ANY_LINE, start_edge, sent);
  grants = 0;
  flits  = 0;
  foreach (sent[i]) begin
    if (sent[i].stamp > end_edge) continue;
    if (sent[i].line) grants++;
    flits += sent[i].line ? 5 : 1;
  end
  snoops = count_port(PORT_SNP, ANY_LINE, start_edge) - count_port(PORT_SNP, ANY_LINE, end_edge);
  flits += snoops;
  rate = real'(grants) / real'(end_edge - start_edge);
  measure({"stream_", filter, "_snoops_per_grant"},
          grants == 0 ? 0 : real'(snoops) / real'(grants));
  measure({"stream_", filter, "_send_flits_per_cycle"},
          real'(flits) / real'(end_edge - start_edge));
  measure({"stream_", filter, "_requests_outstanding"}, real'(outstanding_sum) / real'(window));
  measure({"stream_", filter, "_entries_in_use"}, status_mid[13:8]);
  measure({"stream_", filter, "_intake_occupancy"}, status_mid[31:24]);
  case (filter)
    "free":  check_figure("stream_free_ways_line_grants_per_cycle", rate, 0.18, 1'b1);
    "evict": check_figure("stream_evicting_line_grants_per_cycle", rate, 0.15, 1'b1);
    default: measure("stream_full_filter_line_grants_per_cycle", rate);
  endcase

  net_ctl.streaming = 1'b0;
  quiet_environment();
  wait_quiet(20000, "stream drain");
  finish_directed({"stream ", filter}, filter != "full");
endtask

// one SNP send per snooping transaction under random traffic
task automatic test_snoops();  /*verilator no_inline_task*/
  bit [39:0] pool[$];
  port_event_t sent[$];
  longint targets = 0;
  longint since;
  int traffic = 8000;

  start_directed(120000);
  random_environment();
  make_pool(24, 4, pool);
  since = port_edge;
  start_traffic(pool, 63, 1'b0);
  wait_cycles(traffic);
  stop_traffic();
  wait_quiet(30000, "snoops: drain");
  find_port(PORT_SNP, ANY_LINE, since, sent);
  foreach (sent[i]) targets += $countones(sent[i].mask);
  measure("snoop_sends", sent.size());
  measure("snooping_transactions", model.snooping_retired);
  measure("snoop_targets_per_send", sent.size() == 0 ? 0 : real'(targets) / real'(sent.size()));
  check(sent.size() > 100, "snoops: enough snoops to judge");
  measure("snoop_sends_per_snooping_transaction",
          model.snooping_retired == 0 ? 0 : real'(sent.size()) / real'(model.snooping_retired));
  check_value("snoops: one SNP send per snooping transaction", sent.size(), model.snooping_retired);
  finish_directed("snoops");
endtask
