package bn_tb_pkg;
  import bn_ref_pkg::*;

  // receive backpressure modes
  localparam int RX_READY = 0;
  localparam int RX_RANDOM = 1;
  localparam int RX_HOLD = 2;

  // errors printed in full before the rest are only counted
  localparam int PRINT_LIMIT = 40;

  typedef struct {
    int cls;
    int src;
    int dst;
    bit [63:0] mask;
    bit [7:0] tag;
    bit [39:0] addr;
    bit line;
    bit [511:0] data;
    longint valid_cycle;
    longint accept_cycle;
  } message_t;

  class bn_agent;
    int node;
    message_t tx_queue[NUM_CLASSES][$];
    message_t tx_log[$];
    message_t rx_log[$];
    bit logging;
    int rx_mode[NUM_CLASSES];
    int rx_percent[NUM_CLASSES];
    longint tx_flits;
    longint rx_flits;
    longint tx_messages[NUM_CLASSES];
    longint rx_messages[NUM_CLASSES];

    function new(int node);
      this.node = node;
      logging   = 1'b0;
      tx_flits  = 0;
      rx_flits  = 0;
      for (int cls = 0; cls < NUM_CLASSES; cls++) begin
        rx_mode[cls] = RX_READY;
        rx_percent[cls] = 100;
        tx_messages[cls] = 0;
        rx_messages[cls] = 0;
      end
    endfunction

    function message_t blank(int cls);
      message_t m;
      m.cls = cls;
      m.src = node;
      m.dst = -1;
      m.mask = '0;
      m.tag = '0;
      m.addr = '0;
      m.line = 1'b0;
      m.data = '0;
      m.valid_cycle = -1;
      m.accept_cycle = -1;
      return m;
    endfunction

    function void send_req(int dst, bit [7:0] tag, bit [39:0] addr);
      message_t m = blank(CLS_REQ);
      m.dst  = dst;
      m.tag  = tag;
      m.addr = addr;
      tx_queue[CLS_REQ].push_back(m);
    endfunction

    function void send_snp(bit [63:0] mask, bit [7:0] tag, bit [39:0] addr);
      message_t m = blank(CLS_SNP);
      m.mask = mask;
      m.tag  = tag;
      m.addr = addr;
      tx_queue[CLS_SNP].push_back(m);
    endfunction

    function void send_rsp(int dst, bit [7:0] tag, bit [39:0] addr, bit line, bit [511:0] data);
      message_t m = blank(CLS_RSP);
      m.dst  = dst;
      m.tag  = tag;
      m.addr = addr;
      m.line = line;
      m.data = line ? data : '0;
      tx_queue[CLS_RSP].push_back(m);
    endfunction

    function int queued();
      int total = 0;
      for (int cls = 0; cls < NUM_CLASSES; cls++) total += tx_queue[cls].size();
      return total;
    endfunction

    function void set_rx(int cls, int mode, int percent = 100);
      rx_mode[cls] = mode;
      rx_percent[cls] = percent;
    endfunction

    function void flush();
      for (int cls = 0; cls < NUM_CLASSES; cls++) tx_queue[cls].delete();
    endfunction

    function void clear_logs();
      tx_log.delete();
      rx_log.delete();
    endfunction
  endclass

  bn_agent agents[MAX_NODES];
  bn_scoreboard scoreboard;
  cfg_t mesh_cfg;
  int nodes;
  int errors = 0;
  bit [31:0] addr_sequence = 0;

  // triggered at every rising clock edge by the testbench top
  event tick;

  // reset outputs are checked from the second clock edge on, because from a random start state
  // an internal reset can be low from time zero and its flops then see no edge until the clock
  bit reset_checks = 1'b0;

  function automatic bn_agent agent_of(int node);
    if (agents[node] == null) agents[node] = new(node);
    return agents[node];
  endfunction

  class bn_report;
    // counted here and raised once at the end, because an early $error ends some simulators
    static function void error(string text);
      errors++;
      if (errors <= PRINT_LIMIT) $display("%t ERROR: %s", $realtime, text);
      else if (errors == PRINT_LIMIT + 1)
        $display("%t ERROR: further errors are only counted", $realtime);
    endfunction
  endclass

  function automatic void fail(string text);
    bn_report::error(text);
  endfunction

  function automatic int flits_of(message_t m);
    return (m.cls == CLS_RSP && m.line) ? LINE_FLITS : 1;
  endfunction

  // helpers live in a class because Verilator copies package and module routines into every
  // call site, while class methods stay out of line
  class bn_tb;

    // stimulus
    static function bit [39:0] fresh_addr();
      addr_sequence++;
      return {8'($urandom), addr_sequence};
    endfunction

    static function bit [7:0] random_tag();
      return 8'($urandom);
    endfunction

    static function bit [511:0] random_line();
      bit [511:0] line;
      for (int w = 0; w < 16; w++) line[w*32+:32] = $urandom;
      return line;
    endfunction

    static function int random_node();
      return $urandom_range(nodes - 1);
    endfunction

    static function bit [63:0] mesh_mask();
      return in_mesh(mesh_cfg, '1);
    endfunction

    static function bit [63:0] random_mask(int count);
      bit [63:0] mask = '0;
      if (count >= nodes) return mesh_mask();
      while (count_bits(mask) < count) mask[random_node()] = 1'b1;
      return mask;
    endfunction

    static function void send_req(int src, int dst, bit [39:0] addr);
      agents[src].send_req(dst, random_tag(), addr);
    endfunction

    static function void send_snp(int src, bit [63:0] mask, bit [39:0] addr);
      agents[src].send_snp(mask, random_tag(), addr);
    endfunction

    static function void send_rsp(int src, int dst, bit line, bit [39:0] addr);
      agents[src].send_rsp(dst, random_tag(), addr, line, line ? random_line() : '0);
    endfunction

    static function void send_random(int src, int snp_max);
      int pick = $urandom_range(99);
      if (pick < 35) begin
        send_req(src, random_node(), fresh_addr());
      end else if (pick < 70) begin
        send_rsp(src, random_node(), $urandom_range(3) == 0, fresh_addr());
      end else begin
        send_snp(src, random_mask($urandom_range(1, snp_max)), fresh_addr());
      end
    endfunction

    // snoop size drawn small, medium or near broadcast
    static function int random_snoop_size();
      int pick = $urandom_range(99);
      if (pick < 45) return $urandom_range(1, 4);
      if (pick < 85) return $urandom_range(5, 32);
      return $urandom_range(33, 64);
    endfunction

    static function message_t make_message(int cls, int src, int dst, bit [63:0] mask, bit line);
      message_t m = agents[src].blank(cls);
      m.dst  = dst;
      m.mask = mask;
      m.tag  = random_tag();
      m.addr = fresh_addr();
      m.line = line;
      m.data = line ? random_line() : '0;
      return m;
    endfunction

    static function void top_up(int n, bit mixed);
      bn_agent source = agents[n];
      while (source.tx_queue[CLS_REQ].size() < 2) send_req(n, random_node(), fresh_addr());
      while (source.tx_queue[CLS_RSP].size() < 2) begin
        send_rsp(n, random_node(), mixed && $urandom_range(3) == 0, fresh_addr());
      end
      if (mixed) begin
        while (source.tx_queue[CLS_SNP].size() < 2) begin
          send_snp(n, random_mask($urandom_range(1, 8)), fresh_addr());
        end
      end
    endfunction

    // receive side
    static function void set_rx_all(int mode, int percent = 100);
      for (int n = 0; n < nodes; n++) begin
        for (int cls = 0; cls < NUM_CLASSES; cls++) agents[n].set_rx(cls, mode, percent);
      end
    endfunction

    static function void set_rx_random(int low, int high);
      for (int n = 0; n < nodes; n++) begin
        for (int cls = 0; cls < NUM_CLASSES; cls++) begin
          agents[n].set_rx(cls, RX_RANDOM, $urandom_range(low, high));
        end
      end
    endfunction

    // logs and counts
    static function void start_logs();
      for (int n = 0; n < nodes; n++) begin
        agents[n].clear_logs();
        agents[n].logging = 1'b1;
      end
    endfunction

    static function void stop_logs();
      for (int n = 0; n < nodes; n++) agents[n].logging = 1'b0;
    endfunction

    static function int rx_logged();
      int total = 0;
      for (int n = 0; n < nodes; n++) total += agents[n].rx_log.size();
      return total;
    endfunction

    static function int queued_all();
      int total = 0;
      for (int n = 0; n < nodes; n++) total += agents[n].queued();
      return total;
    endfunction

    static function longint tx_flits_all();
      longint total = 0;
      for (int n = 0; n < nodes; n++) total += agents[n].tx_flits;
      return total;
    endfunction

    // accept cycle of a logged send, found by its address
    static function longint accept_cycle_of(int src, bit [39:0] addr);
      bn_agent source = agents[src];
      foreach (source.tx_log[i]) begin
        if (source.tx_log[i].addr == addr) return source.tx_log[i].accept_cycle;
      end
      return -1;
    endfunction

    // copies of one send logged at a node, the first returned in found
    static function int find_rx(int node, int src, bit [39:0] addr, ref message_t found);
      bn_agent sink = agents[node];
      int copies = 0;
      foreach (sink.rx_log[i]) begin
        if (sink.rx_log[i].src == src && sink.rx_log[i].addr == addr) begin
          if (copies == 0) found = sink.rx_log[i];
          copies++;
        end
      end
      return copies;
    endfunction

    // latency and payload of one copy against the model's zero-load figure
    static function void check_copy(message_t tx, int node, string what);
      message_t rx;
      int copies = find_rx(node, tx.src, tx.addr, rx);
      int expected = zero_load_latency(mesh_cfg, tx.cls, tx.src, node, tx.line);
      longint latency = rx.valid_cycle - tx.accept_cycle;
      string pair = $sformatf("%s: %s %0d->%0d", what, class_name(tx.cls), tx.src, node);
      if (copies != 1) begin
        fail($sformatf("%s arrived %0d times", pair, copies));
        return;
      end
      if (latency != expected) begin
        fail($sformatf("%s latency %0d, expected %0d", pair, latency, expected));
      end
      if (tx.cls == CLS_RSP && (rx.line != tx.line || (tx.line && rx.data != tx.data))) begin
        fail({pair, " payload differs"});
      end
    endfunction

    // router input and output ports on a route, as keys 2*(8*router + port) + direction
    static function int opposite_port(int p);
      return (p % 2 == 1) ? p + 1 : p - 1;
    endfunction

    static function void route_ports(int s, int d, ref int keys[$]);
      int at = s;
      int in_port = PORT_LOCAL;
      int p;
      keys.delete();
      for (int step = 0; step <= 2 * MAX_NODES; step++) begin
        p = out_port(mesh_cfg, at, d);
        keys.push_back(2 * (8 * at + in_port));
        keys.push_back(2 * (8 * at + p) + 1);
        if (p == PORT_LOCAL) return;
        at = neighbor(mesh_cfg, at, p);
        in_port = opposite_port(p);
      end
      fail($sformatf("route %0d to %0d does not end", s, d));
    endfunction

    static function void check_error(bit write, bit [11:0] addr, bit [31:0] data, bit error,
                                     bit expect_error);
      string access = $sformatf("apb %s 0x%03h", write ? "write" : "read", addr);
      if (error != expect_error) begin
        fail($sformatf("%s (0x%08h): pslverr %0b, not %0b", access, data, error, expect_error));
      end
    endfunction

    static function void compare(bit [11:0] addr, bit [31:0] data, bit [31:0] expected,
                                 string what);
      if (data !== expected) begin
        fail($sformatf("%s (0x%03h) reads 0x%08h, expected 0x%08h", what, addr, data, expected));
      end
    endfunction

    // waiting
    static task wait_ticks(int count);
      repeat (count) @(tick);
    endtask

    static task wait_rx_logged(int count, int budget, string what);
      int waited = 0;
      while (rx_logged() < count && waited < budget) begin
        @(tick);
        waited++;
      end
      if (rx_logged() < count) begin
        fail($sformatf("%s: %0d of %0d copies in %0d cycles", what, rx_logged(), count, budget));
      end
    endtask

    static task drain(int budget, string what);
      int waited = 0;
      int queued;
      int missing;
      while ((queued_all() != 0 || scoreboard.outstanding() != 0) && waited < budget) begin
        @(tick);
        waited++;
      end
      queued  = queued_all();
      missing = scoreboard.outstanding();
      if (queued != 0 || missing != 0) begin
        fail($sformatf("%s: %0d queued, %0d missing at %0d cycles", what, queued, missing, budget));
      end
    endtask

    // one send at zero load, checked at every destination
    static task probe(message_t tx, string what);
      int copies = 0;
      message_t sent;
      bn_agent source = agents[tx.src];

      for (int n = 0; n < nodes; n++) begin
        if (tx.cls == CLS_SNP) copies += tx.mask[n];
      end
      if (tx.cls != CLS_SNP) copies = 1;

      start_logs();
      source.tx_queue[tx.cls].push_back(tx);
      wait_rx_logged(copies, 400, what);
      stop_logs();
      if (source.tx_log.size() != 1) begin
        fail($sformatf("%s: send from %0d not accepted", what, tx.src));
        return;
      end
      sent = source.tx_log[0];
      if (rx_logged() != copies) begin
        fail($sformatf("%s: %0d copies, expected %0d", what, rx_logged(), copies));
      end
      for (int n = 0; n < nodes; n++) begin
        if ((tx.cls == CLS_SNP && tx.mask[n]) || (tx.cls != CLS_SNP && tx.dst == n)) begin
          check_copy(sent, n, what);
        end
      end
    endtask

    // saturating load with every receive ready, accepted flits per node per cycle
    static task offer_load(input bit mixed, input int warmup, input int window, output real rate);
      bit stop = 1'b0;
      longint first = 0;
      longint last = 0;

      fork
        begin
          while (!stop) begin
            for (int n = 0; n < nodes; n++) top_up(n, mixed);
            @(tick);
          end
        end
        begin
          wait_ticks(warmup);
          first = tx_flits_all();
          wait_ticks(window);
          last = tx_flits_all();
          stop = 1'b1;
        end
      join
      rate = real'(last - first) / real'(nodes * window);
    endtask

  endclass

endpackage
