// one directed case per row of the action table, each on a line of its own
int node_cursor = 0;
int row_count = 0;

function automatic int take_node();
  do node_cursor = node_cursor % 60 + 1; while (node_cursor == HOME);
  return node_cursor;
endfunction

function automatic bit [39:0] row_line();
  row_count++;
  return fresh_line(11 * row_count);
endfunction

// the request of the row, then what the home did for it
task automatic action_row(string row, int node, int op, bit [39:0] addr, bit raw, int snoop_op,
                          bit [63:0] snoop_mask, int response, int reads,
                          int writes);  /*verilator no_inline_task*/
  longint since = port_edge;
  $display("row: %s", row);
  if (raw) complete_raw_request(node, op, addr, row);
  else complete_request(node, op, addr, row);
  expect_response(node, response, row);
  if (snoop_op < 0) expect_no_snoop(addr, since, row);
  else expect_snoop(addr, snoop_op, snoop_mask, since, row);
  expect_memory(addr, since, reads, writes, row);
  if (response == DATA_S || response == DATA_E) begin
    check(caches[node].data[addr] == truth.last_value(addr), {row, ": grant carries the last write"
          });
  end
endtask

task automatic test_actions();  /*verilator no_inline_task*/
  bit [39:0] addr;
  bit [511:0] stored;
  int r;
  int o;
  int a;
  int b;
  int owner_ops[3] = '{RD_SHARED, RD_UNIQUE, CLEAN_UNIQUE};
  bit [63:0] mask;

  start_directed(120000);

  // RD_SHARED
  addr = row_line();
  r = take_node();
  action_row("RD_SHARED, I", r, RD_SHARED, addr, 0, -1, 0, DATA_E, 1, 0);
  probe_state(addr, DIR_X, node_bit(r), "RD_SHARED, I");

  addr = row_line();
  a = take_node();
  b = take_node();
  r = take_node();
  make_shared('{a, b}, addr, "RD_SHARED, S");
  action_row("RD_SHARED, S", r, RD_SHARED, addr, 0, -1, 0, DATA_S, 1, 0);
  probe_state(addr, DIR_S, nodes_mask('{a, b, r}), "RD_SHARED, S");

  addr = row_line();
  o = take_node();
  r = take_node();
  make_owner(o, addr, 0, "RD_SHARED, X clean");
  action_row("RD_SHARED, X clean", r, RD_SHARED, addr, 0, SNP_SHARE, node_bit(o), DATA_S, 1, 0);
  check(caches[o].state_of(addr) == ST_S, "RD_SHARED, X clean: owner keeps S");
  probe_state(addr, DIR_S, nodes_mask('{o, r}), "RD_SHARED, X clean");

  addr = row_line();
  o = take_node();
  r = take_node();
  make_owner(o, addr, 1, "RD_SHARED, X dirty");
  stored = truth.last_value(addr);
  action_row("RD_SHARED, X dirty", r, RD_SHARED, addr, 0, SNP_SHARE, node_bit(o), DATA_S, 0, 1);
  check(caches[r].data[addr] == stored && memories[HOME].read(addr) == stored,
        "RD_SHARED, X dirty: grant and memory hold the owner's data");
  probe_state(addr, DIR_S, nodes_mask('{o, r}), "RD_SHARED, X dirty");

  // RD_UNIQUE
  addr = row_line();
  r = take_node();
  action_row("RD_UNIQUE, I", r, RD_UNIQUE, addr, 0, -1, 0, DATA_E, 1, 0);
  probe_state(addr, DIR_X, node_bit(r), "RD_UNIQUE, I");

  addr = row_line();
  a = take_node();
  b = take_node();
  r = take_node();
  make_shared('{a, b}, addr, "RD_UNIQUE, S");
  action_row("RD_UNIQUE, S", r, RD_UNIQUE, addr, 0, SNP_INV, nodes_mask('{a, b}), DATA_E, 1, 0);
  probe_state(addr, DIR_X, node_bit(r), "RD_UNIQUE, S");

  // a sharer may ask for a unique copy; only the others are snooped
  addr = row_line();
  r = take_node();
  b = take_node();
  make_shared('{r, b}, addr, "RD_UNIQUE, S with the requester");
  action_row("RD_UNIQUE, S with the requester", r, RD_UNIQUE, addr, 1, SNP_INV, node_bit(b), DATA_E,
             1, 0);
  probe_state(addr, DIR_X, node_bit(r), "RD_UNIQUE, S with the requester");

  addr = row_line();
  r = take_node();
  b = take_node();
  make_single_sharer(r, b, addr, "RD_UNIQUE, S of the requester alone");
  action_row("RD_UNIQUE, S of the requester alone", r, RD_UNIQUE, addr, 1, -1, 0, DATA_E, 1, 0);
  probe_state(addr, DIR_X, node_bit(r), "RD_UNIQUE, S of the requester alone");

  addr = row_line();
  o = take_node();
  r = take_node();
  make_owner(o, addr, 0, "RD_UNIQUE, X clean");
  action_row("RD_UNIQUE, X clean", r, RD_UNIQUE, addr, 0, SNP_INV, node_bit(o), DATA_E, 1, 0);
  check(caches[o].state_of(addr) == ST_I, "RD_UNIQUE, X clean: owner invalidated");
  probe_state(addr, DIR_X, node_bit(r), "RD_UNIQUE, X clean");

  addr = row_line();
  o = take_node();
  r = take_node();
  make_owner(o, addr, 1, "RD_UNIQUE, X dirty");
  stored = truth.last_value(addr);
  action_row("RD_UNIQUE, X dirty", r, RD_UNIQUE, addr, 0, SNP_INV, node_bit(o), DATA_E, 0, 1);
  check(caches[r].data[addr] == stored && memories[HOME].read(addr) == stored,
        "RD_UNIQUE, X dirty: grant and memory hold the owner's data");
  probe_state(addr, DIR_X, node_bit(r), "RD_UNIQUE, X dirty");

  // CLEAN_UNIQUE
  addr = row_line();
  r = take_node();
  a = take_node();
  b = take_node();
  make_shared('{r, a, b}, addr, "CLEAN_UNIQUE, S with others");
  action_row("CLEAN_UNIQUE, S with others", r, CLEAN_UNIQUE, addr, 0, SNP_INV, nodes_mask('{a, b}),
             GRANT_E, 0, 0);
  probe_state(addr, DIR_X, node_bit(r), "CLEAN_UNIQUE, S with others");

  addr = row_line();
  r = take_node();
  b = take_node();
  make_single_sharer(r, b, addr, "CLEAN_UNIQUE, S alone");
  action_row("CLEAN_UNIQUE, S alone", r, CLEAN_UNIQUE, addr, 0, -1, 0, GRANT_E, 0, 0);
  probe_state(addr, DIR_X, node_bit(r), "CLEAN_UNIQUE, S alone");

  addr = row_line();
  r = take_node();
  action_row("CLEAN_UNIQUE, I", r, CLEAN_UNIQUE, addr, 1, -1, 0, DATA_E, 1, 0);
  probe_state(addr, DIR_X, node_bit(r), "CLEAN_UNIQUE, I");

  addr = row_line();
  a = take_node();
  b = take_node();
  r = take_node();
  make_shared('{a, b}, addr, "CLEAN_UNIQUE, S without the requester");
  mask = nodes_mask('{a, b});
  action_row("CLEAN_UNIQUE, S without the requester", r, CLEAN_UNIQUE, addr, 1, SNP_INV, mask,
             DATA_E, 1, 0);
  probe_state(addr, DIR_X, node_bit(r), "CLEAN_UNIQUE, S without the requester");

  addr = row_line();
  o = take_node();
  r = take_node();
  make_owner(o, addr, 0, "CLEAN_UNIQUE, X clean");
  action_row("CLEAN_UNIQUE, X clean", r, CLEAN_UNIQUE, addr, 1, SNP_INV, node_bit(o), DATA_E, 1, 0);
  probe_state(addr, DIR_X, node_bit(r), "CLEAN_UNIQUE, X clean");

  addr = row_line();
  o = take_node();
  r = take_node();
  make_owner(o, addr, 1, "CLEAN_UNIQUE, X dirty");
  stored = truth.last_value(addr);
  action_row("CLEAN_UNIQUE, X dirty", r, CLEAN_UNIQUE, addr, 1, SNP_INV, node_bit(o), DATA_E, 0, 1);
  check(caches[r].data[addr] == stored, "CLEAN_UNIQUE, X dirty: grant holds the owner's data");
  probe_state(addr, DIR_X, node_bit(r), "CLEAN_UNIQUE, X dirty");

  // the owner asks again: refused, nothing changes
  addr = row_line();
  o = take_node();
  make_owner(o, addr, 1, "owner's request");
  foreach (owner_ops[i]) begin
    int op = owner_ops[i];
    string row = $sformatf("%s, X of the requester", req_name(op));
    action_row(row, o, op, addr, 1, -1, 0, ERR, 0, 0);
    expect_error_log(E_REQ_OWNER, o, op, addr, row);
    check(caches[o].state_of(addr) == ST_M, {row, ": owner keeps its line"});
  end
  probe_state(addr, DIR_X, node_bit(o), "request of the owner");

  // WRITE_BACK
  addr = row_line();
  r = take_node();
  make_owner(r, addr, 1, "WRITE_BACK, X of the requester, M");
  stored = truth.last_value(addr);
  action_row("WRITE_BACK, X of the requester, M", r, WRITE_BACK, addr, 0, -1, 0, WB_GO, 0, 1);
  check(memories[HOME].read(addr) == stored, "WRITE_BACK, M: memory holds the data");
  probe_state(addr, DIR_I, 0, "WRITE_BACK, X of the requester, M");

  addr = row_line();
  r = take_node();
  make_owner(r, addr, 0, "WRITE_BACK, X of the requester, E");
  action_row("WRITE_BACK, X of the requester, E", r, WRITE_BACK, addr, 0, -1, 0, WB_GO, 0, 1);
  probe_state(addr, DIR_I, 0, "WRITE_BACK, X of the requester, E");

  // the owner's WB_DATA without data writes nothing
  addr = row_line();
  r = take_node();
  make_owner(r, addr, 0, "WRITE_BACK, WB_DATA without data");
  begin
    longint since = port_edge;
    $display("row: WRITE_BACK, X of the requester, WB_DATA without data");
    caches[r].hold_wb = 1'b1;
    check(caches[r].request(WRITE_BACK, addr), "WRITE_BACK, WB_DATA without data: request");
    wait_until_idle(r, addr, 4000, "WRITE_BACK, WB_DATA without data");
    caches[r].held_wb.delete();
    caches[r].hold_wb = 1'b0;
    caches[r].raw_response(WB_DATA, grant_index(r, addr), addr);
    wait_quiet(4000, "WRITE_BACK, WB_DATA without data");
    expect_response(r, WB_GO, "WRITE_BACK, WB_DATA without data");
    expect_memory(addr, since, 0, 0, "WRITE_BACK, WB_DATA without data");
  end
  probe_state(addr, DIR_I, 0, "WRITE_BACK, WB_DATA without data");

  addr = row_line();
  r = take_node();
  action_row("WRITE_BACK, I", r, WRITE_BACK, addr, 1, -1, 0, WB_GO, 0, 0);
  probe_state(addr, DIR_I, 0, "WRITE_BACK, I");

  addr = row_line();
  a = take_node();
  b = take_node();
  r = take_node();
  make_shared('{a, b}, addr, "WRITE_BACK, S without the requester");
  action_row("WRITE_BACK, S without the requester", r, WRITE_BACK, addr, 1, -1, 0, WB_GO, 0, 0);
  probe_state(addr, DIR_S, nodes_mask('{a, b}), "WRITE_BACK, S without the requester");

  // a sharer that gave its copy up with WRITE_BACK is removed
  addr = row_line();
  r = take_node();
  b = take_node();
  make_shared('{r, b}, addr, "WRITE_BACK, S with the requester");
  caches[r].set_state(addr, ST_I, "gives up its copy with WRITE_BACK");
  action_row("WRITE_BACK, S with the requester", r, WRITE_BACK, addr, 1, -1, 0, WB_GO, 0, 0);
  probe_state(addr, DIR_S, node_bit(b), "WRITE_BACK, S with the requester");

  addr = row_line();
  o = take_node();
  r = take_node();
  make_owner(o, addr, 1, "WRITE_BACK, X of another");
  action_row("WRITE_BACK, X of another", r, WRITE_BACK, addr, 1, -1, 0, WB_GO, 0, 0);
  probe_state(addr, DIR_X, node_bit(o), "WRITE_BACK, X of another");

  // EVICT
  addr = row_line();
  r = take_node();
  b = take_node();
  make_shared('{r, b}, addr, "EVICT, S with others");
  action_row("EVICT, S with others", r, EVICT, addr, 0, -1, 0, EVICT_ACK, 0, 0);
  probe_state(addr, DIR_S, node_bit(b), "EVICT, S with others");

  addr = row_line();
  r = take_node();
  b = take_node();
  make_single_sharer(r, b, addr, "EVICT, S alone");
  action_row("EVICT, S alone", r, EVICT, addr, 0, -1, 0, EVICT_ACK, 0, 0);
  probe_state(addr, DIR_I, 0, "EVICT, S alone");

  addr = row_line();
  r = take_node();
  make_owner(r, addr, 0, "EVICT, X of the requester");
  action_row("EVICT, X of the requester", r, EVICT, addr, 0, -1, 0, EVICT_ACK, 0, 0);
  probe_state(addr, DIR_I, 0, "EVICT, X of the requester");

  addr = row_line();
  o = take_node();
  r = take_node();
  make_owner(o, addr, 0, "EVICT, X of another");
  action_row("EVICT, X of another", r, EVICT, addr, 1, -1, 0, EVICT_ACK, 0, 0);
  probe_state(addr, DIR_X, node_bit(o), "EVICT, X of another");

  addr = row_line();
  r = take_node();
  action_row("EVICT, I", r, EVICT, addr, 1, -1, 0, EVICT_ACK, 0, 0);
  probe_state(addr, DIR_I, 0, "EVICT, I");

  addr = row_line();
  a = take_node();
  b = take_node();
  r = take_node();
  make_shared('{a, b}, addr, "EVICT, S without the requester");
  action_row("EVICT, S without the requester", r, EVICT, addr, 1, -1, 0, EVICT_ACK, 0, 0);
  probe_state(addr, DIR_S, nodes_mask('{a, b}), "EVICT, S without the requester");

  expect_counter(CNT_BACK_INVALS, 0, "actions: BACK_INVALS");
  expect_counter(CNT_RETRIES, 0, "actions: RETRIES");
  finish_directed("actions");
endtask
