package bn_home_ref_pkg;

  localparam int NODES = 64;
  localparam int ENTRIES = 32;
  localparam int BINV_ENTRIES = 8;
  localparam int REQ_ENTRIES = ENTRIES - BINV_ENTRIES;
  localparam int LOG_DELAY = 8;

  // REQ opcodes
  localparam int RD_SHARED = 0;
  localparam int RD_UNIQUE = 1;
  localparam int CLEAN_UNIQUE = 2;
  localparam int WRITE_BACK = 3;
  localparam int EVICT = 4;

  // SNP opcodes
  localparam int SNP_INV = 0;
  localparam int SNP_SHARE = 1;

  // RSP opcodes, home to cache
  localparam int DATA_S = 0;
  localparam int DATA_E = 1;
  localparam int GRANT_E = 2;
  localparam int WB_GO = 3;
  localparam int EVICT_ACK = 4;
  localparam int ERR = 5;

  // RSP opcodes, cache to home
  localparam int SNP_ACK = 0;
  localparam int COMP_ACK = 1;
  localparam int WB_DATA = 2;

  // error kinds, ERR_STATUS bit order
  localparam int NUM_KINDS = 8;
  localparam int E_REQ_OPCODE = 0;
  localparam int E_REQ_SLICE = 1;
  localparam int E_REQ_OWNER = 2;
  localparam int E_RSP_OPCODE = 3;
  localparam int E_RSP_IDLE = 4;
  localparam int E_RSP_MISMATCH = 5;
  localparam int E_RSP_UNEXPECTED = 6;
  localparam int E_RSP_EXTRA_ACK = 7;

  // counters
  localparam int NUM_COUNTERS = 11;
  localparam int CNT_SNOOPS = 5;
  localparam int CNT_TARGETS = 6;
  localparam int CNT_BACK_INVALS = 7;
  localparam int CNT_RETRIES = 8;
  localparam int CNT_MEM_READS = 9;
  localparam int CNT_MEM_WRITES = 10;

  // registers
  localparam bit [11:0] REG_HOME_INFO = 12'h000;
  localparam bit [11:0] REG_SLICE = 12'h004;
  localparam bit [11:0] REG_STATUS = 12'h008;
  localparam bit [11:0] REG_ERR_STATUS = 12'h00c;
  localparam bit [11:0] REG_ERR_INFO = 12'h010;
  localparam bit [11:0] REG_ERR_ADDR_LO = 12'h014;
  localparam bit [11:0] REG_ERR_ADDR_HI = 12'h018;
  localparam bit [11:0] REG_CNT_CTRL = 12'h01c;
  localparam bit [11:0] REG_CNT = 12'h040;

  typedef enum int {
    ST_I = 0,
    ST_S = 1,
    ST_E = 2,
    ST_M = 3
  } mesi_t;

  // directory states
  localparam int DIR_I = 0;
  localparam int DIR_S = 1;
  localparam int DIR_X = 2;

  // first outputs of a transaction
  localparam int EV_SNP = 0;
  localparam int EV_READ = 1;
  localparam int EV_RSP = 2;

  // errors printed in full before the rest are only counted
  localparam int PRINT_LIMIT = 60;

  longint checks_passed = 0;
  longint checks_failed = 0;

  // rising-edge count, written by the testbench before it reports the events of an edge
  longint now = 0;

  function automatic void fail(string text);
    checks_failed++;
    if (checks_failed <= PRINT_LIMIT) begin
      $display("%0t ERROR: cycle %0d: %s", $realtime, now, text);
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

  function automatic string req_name(int op);
    case (op)
      RD_SHARED: return "RD_SHARED";
      RD_UNIQUE: return "RD_UNIQUE";
      CLEAN_UNIQUE: return "CLEAN_UNIQUE";
      WRITE_BACK: return "WRITE_BACK";
      EVICT: return "EVICT";
      default: return $sformatf("REQ%0d", op);
    endcase
  endfunction

  function automatic string rsp_name(int op);
    case (op)
      DATA_S: return "DATA_S";
      DATA_E: return "DATA_E";
      GRANT_E: return "GRANT_E";
      WB_GO: return "WB_GO";
      EVICT_ACK: return "EVICT_ACK";
      ERR: return "ERR";
      default: return $sformatf("RSP%0d", op);
    endcase
  endfunction

  function automatic string ack_name(int op);
    case (op)
      SNP_ACK:  return "SNP_ACK";
      COMP_ACK: return "COMP_ACK";
      WB_DATA:  return "WB_DATA";
      default:  return $sformatf("RSP%0d", op);
    endcase
  endfunction

  function automatic string kind_name(int kind);
    case (kind)
      E_REQ_OPCODE: return "REQ_OPCODE";
      E_REQ_SLICE: return "REQ_SLICE";
      E_REQ_OWNER: return "REQ_OWNER";
      E_RSP_OPCODE: return "RSP_OPCODE";
      E_RSP_IDLE: return "RSP_IDLE";
      E_RSP_MISMATCH: return "RSP_MISMATCH";
      E_RSP_UNEXPECTED: return "RSP_UNEXPECTED";
      E_RSP_EXTRA_ACK: return "RSP_EXTRA_ACK";
      default: return "?";
    endcase
  endfunction

  function automatic int count_bits(bit [63:0] mask);
    return $countones(mask);
  endfunction

  function automatic bit [63:0] node_bit(int node);
    bit [63:0] mask = '0;
    mask[node] = 1'b1;
    return mask;
  endfunction

  // line values: memory starts from a hash of the address, every store writes a value never used before
  function automatic bit [31:0] mix(bit [31:0] value);
    value = value ^ (value >> 16);
    value = value * 32'h7feb352d;
    value = value ^ (value >> 15);
    value = value * 32'h846ca68b;
    return value ^ (value >> 16);
  endfunction

  function automatic bit [511:0] initial_line(bit [39:0] addr);
    bit [511:0] line;
    for (int w = 0; w < 16; w++)
    line[w*32+:32] = mix(addr[31:0] ^ mix({addr[39:32], 20'd0, w[3:0]}));
    line[31:0] = 32'h1417_0000 | 32'(addr[15:0]);
    return line;
  endfunction

  function automatic bit [511:0] store_line(int node, int serial, bit [39:0] addr);
    bit [511:0] line;
    for (int w = 0; w < 16; w++) line[w*32+:32] = mix(32'(serial) * 16 + w) ^ addr[31:0];
    line[31:0]  = 32'h5700_0000 | (32'(node) << 16) | 32'(serial[15:0]);
    line[63:32] = 32'(serial);
    return line;
  endfunction

  function automatic string short_line(bit [511:0] line);
    return $sformatf("%08h_%08h..", line[63:32], line[31:0]);
  endfunction

  // what the caches hold, as they report it, and the last value written to each line
  class bn_home_truth;
    bit [511:0] value[bit [39:0]];
    bit [63:0] shared[bit [39:0]];
    bit [63:0] owned[bit [39:0]];
    bit [63:0] buffered[bit [39:0]];
    int store_count;

    function new();
      store_count = 0;
    endfunction

    function void touch(bit [39:0] addr);
      if (!value.exists(addr)) begin
        value[addr] = initial_line(addr);
        shared[addr] = '0;
        owned[addr] = '0;
        buffered[addr] = '0;
      end
    endfunction

    function bit [511:0] last_value(bit [39:0] addr);
      touch(addr);
      return value[addr];
    endfunction

    function bit [63:0] holders(bit [39:0] addr);
      touch(addr);
      return shared[addr] | owned[addr] | buffered[addr];
    endfunction

    // after a reset the caches hold nothing and the line is what memory holds
    function void reload(bit [39:0] addr, bit [511:0] data);
      touch(addr);
      value[addr] = data;
      shared[addr] = '0;
      owned[addr] = '0;
      buffered[addr] = '0;
    endfunction

    function void check_line(bit [39:0] addr, string why);
      bit [63:0] writers = owned[addr] | buffered[addr];
      if (count_bits(writers) > 1 || (writers != 0 && shared[addr] != 0)) begin
        fail($sformatf(
             "single writer broken on line 0x%010h after %s: M/E %016h, write-back %016h, S %016h",
             addr,
             why,
             owned[addr],
             buffered[addr],
             shared[addr]
             ));
      end else begin
        pass();
      end
    endfunction

    function void set_state(int node, bit [39:0] addr, mesi_t state, string why);
      touch(addr);
      shared[addr][node] = state == ST_S;
      owned[addr][node]  = state == ST_E || state == ST_M;
      check_line(addr, $sformatf("node %0d %s", node, why));
    endfunction

    function void set_buffered(int node, bit [39:0] addr, bit holds);
      touch(addr);
      buffered[addr][node] = holds;
      check_line(addr, $sformatf("node %0d write-back buffer %0b", node, holds));
    endfunction

    function bit [511:0] store(int node, bit [39:0] addr);
      touch(addr);
      if (!owned[addr][node])
        fail($sformatf("node %0d stores to 0x%010h without E or M", node, addr));
      store_count++;
      value[addr] = store_line(node, store_count, addr);
      return value[addr];
    endfunction

    function void clear_all();
      value.delete();
      shared.delete();
      owned.delete();
      buffered.delete();
    endfunction
  endclass

  bn_home_truth truth = new();

  typedef struct {
    int src;
    int op;
    bit [39:0] addr;
    longint stamp;
  } home_req_t;

  class bn_home_line;
    bit [39:0] addr;
    int dir_kind;
    bit [63:0] dir_vec;
    home_req_t pending[$];
    int cur;
    longint free_edge;

    function new(bit [39:0] addr);
      this.addr = addr;
      dir_kind = DIR_I;
      dir_vec = '0;
      cur = -1;
      free_edge = -1;
    endfunction
  endclass

  class bn_home_txn;
    int index;
    bit binv;
    bit maybe_binv;
    bit [39:0] addr;
    home_req_t req;
    int dir_kind;
    bit [63:0] dir_vec;

    // what the action table asks for
    bit plan_snoop;
    int plan_snp_op;
    bit [63:0] plan_mask;
    int plan_rsp;
    bit plan_read;
    bit plan_owner;
    bit plan_wb_owner;
    int new_kind;
    bit [63:0] new_vec;

    // progress
    longint start_edge;
    bit snp_sent;
    longint snp_edge;
    int acks;
    int acks_expected;
    longint last_ack_edge;
    bit dirty;
    bit [511:0] dirty_data;
    longint dirty_edge;
    bit owner_clean;
    longint owner_edge;
    bit rd_issued;
    bit rd_done;
    longint rd_done_edge;
    bit [511:0] rd_data;
    bit wr_issued;
    bit wr_done;
    longint wr_done_edge;
    bit rsp_sent;
    bit comp_ack;
    bit wb_in;
    bit wb_line;
    bit [511:0] wb_data;
    longint wb_edge;

    function new(int index, bit [39:0] addr);
      this.index = index;
      this.addr = addr;
      binv = 1'b0;
      maybe_binv = 1'b0;
      plan_snoop = 1'b0;
      plan_snp_op = SNP_INV;
      plan_mask = '0;
      plan_rsp = -1;
      plan_read = 1'b0;
      plan_owner = 1'b0;
      plan_wb_owner = 1'b0;
      start_edge = now;
      snp_sent = 1'b0;
      acks = 0;
      acks_expected = 0;
      last_ack_edge = -1;
      dirty = 1'b0;
      owner_clean = 1'b0;
      rd_issued = 1'b0;
      rd_done = 1'b0;
      wr_issued = 1'b0;
      wr_done = 1'b0;
      rsp_sent = 1'b0;
      comp_ack = 1'b0;
      wb_in = 1'b0;
      wb_line = 1'b0;
    endfunction

    function string name();
      if (binv) return $sformatf("back-invalidation %0d of 0x%010h", index, addr);
      return $sformatf("%s %0d of node %0d for 0x%010h", req_name(req.op), index, req.src, addr);
    endfunction
  endclass

  class bn_home_ref;
    int home;
    int sets_log2;
    int sets;
    int ways;
    bit [63:0] cache_nodes;

    bn_home_line lines[bit [39:0]];
    bn_home_txn txns[ENTRIES];
    home_req_t early_errors[$];

    bit [2:0] slice_mask;
    bit [2:0] slice_id;
    longint released_edge;
    longint idle_since;

    // counters as the home should count them, with the edge of their last change
    longint counts[NUM_COUNTERS];
    longint count_edge[NUM_COUNTERS];
    int ambiguous;
    longint lookups;
    longint snooping_retired;

    // error log as the home should hold it
    bit [7:0] err_status;
    bit first_valid;
    int first_kind;
    int first_src;
    int first_op;
    bit [39:0] first_addr;
    longint err_edge;
    int errors_predicted;

    function new(int home, int sets, int ways, bit [63:0] cache_nodes);
      this.home = home;
      this.sets = sets;
      this.ways = ways;
      this.cache_nodes = cache_nodes;
      sets_log2 = $clog2(sets);
      reset();
    endfunction

    function void reset();
      lines.delete();
      for (int i = 0; i < ENTRIES; i++) txns[i] = null;
      early_errors.delete();
      slice_mask = '0;
      slice_id = '0;
      released_edge = -1;
      idle_since = now;
      for (int k = 0; k < NUM_COUNTERS; k++) begin
        counts[k] = 0;
        count_edge[k] = -1;
      end
      ambiguous = 0;
      lookups = 0;
      snooping_retired = 0;
      err_status = '0;
      first_valid = 1'b0;
      err_edge = -1;
      errors_predicted = 0;
    endfunction

    function void released(longint stamp);
      released_edge = stamp;
    endfunction

    function bn_home_line line_of(bit [39:0] addr);
      if (!lines.exists(addr)) lines[addr] = new(addr);
      return lines[addr];
    endfunction

    function void count(int k, longint amount = 1);
      counts[k] += amount;
      count_edge[k] = now;
    endfunction

    function bit busy();
      if (early_errors.size() != 0) return 1'b1;
      for (int i = 0; i < ENTRIES; i++) if (txns[i] != null) return 1'b1;
      foreach (lines[addr]) if (lines[addr].pending.size() != 0) return 1'b1;
      return 1'b0;
    endfunction

    function void note_activity();
      idle_since = -1;
    endfunction

    function void log_error(int kind, int src, int op, bit [39:0] addr, longint stamp);
      if (err_status == 0) begin
        first_valid = 1'b1;
        first_kind = kind;
        first_src = src;
        first_op = op;
        first_addr = addr;
      end
      err_status[kind] = 1'b1;
      err_edge = stamp;
      errors_predicted++;
    endfunction

    function bit in_slice(bit [39:0] addr);
      bit [2:0] bits = 3'(addr >> sets_log2);
      return ((bits ^ slice_id) & slice_mask) == 0;
    endfunction

    // directory after "r removed"
    function void remove_holder(bn_home_line line, int r);
      if (line.dir_kind == DIR_I || !line.dir_vec[r]) return;
      line.dir_vec[r] = 1'b0;
      if (line.dir_vec == 0) line.dir_kind = DIR_I;
      else if (line.dir_kind == DIR_X) line.dir_kind = DIR_I;
    endfunction

    // the action table for one request against the directory state it meets at its lookup
    function void plan(bn_home_txn t, home_req_t request, int kind, bit [63:0] vec);
      int r = request.src;
      bit [63:0] rbit = node_bit(r);
      bit owner_is_r = kind == DIR_X && vec == rbit;
      int op = request.op;
      t.req = request;
      t.dir_kind = kind;
      t.dir_vec = vec;
      t.new_kind = kind;
      t.new_vec = vec;
      if (op == CLEAN_UNIQUE && !(kind == DIR_S && vec[r]) && !owner_is_r) op = RD_UNIQUE;
      if ((op == RD_SHARED || op == RD_UNIQUE || op == CLEAN_UNIQUE) && owner_is_r) begin
        t.plan_rsp = ERR;
        return;
      end
      case (op)
        RD_SHARED: begin
          t.plan_rsp = kind == DIR_I ? DATA_E : DATA_S;
          if (kind == DIR_X) begin
            t.plan_snoop  = 1'b1;
            t.plan_snp_op = SNP_SHARE;
            t.plan_mask   = vec;
            t.plan_owner  = 1'b1;
          end else begin
            t.plan_read = 1'b1;
          end
          t.new_kind = kind == DIR_I ? DIR_X : DIR_S;
          t.new_vec  = vec | rbit;
        end
        RD_UNIQUE: begin
          t.plan_rsp = DATA_E;
          if (kind == DIR_X) begin
            t.plan_snoop = 1'b1;
            t.plan_mask  = vec;
            t.plan_owner = 1'b1;
          end else begin
            t.plan_read  = 1'b1;
            t.plan_mask  = vec & ~rbit;
            t.plan_snoop = t.plan_mask != 0;
          end
          t.new_kind = DIR_X;
          t.new_vec  = rbit;
        end
        CLEAN_UNIQUE: begin
          t.plan_rsp = GRANT_E;
          t.plan_mask = vec & ~rbit;
          t.plan_snoop = t.plan_mask != 0;
          t.new_kind = DIR_X;
          t.new_vec = rbit;
        end
        WRITE_BACK: begin
          t.plan_rsp = WB_GO;
          t.plan_wb_owner = owner_is_r;
        end
        EVICT:   t.plan_rsp = EVICT_ACK;
        default: fail($sformatf("model: no plan for opcode %0d", op));
      endcase
    endfunction

    function void apply_plan(bn_home_line line, bn_home_txn t);
      if (t.plan_rsp == ERR) return;
      if (t.req.op == WRITE_BACK || t.req.op == EVICT) begin
        remove_holder(line, t.req.src);
        return;
      end
      line.dir_kind = t.new_kind;
      line.dir_vec  = t.new_vec;
    endfunction

    function bit first_output_fits(bn_home_txn t, int event_kind, int op, bit [63:0] mask, int dst);
      case (event_kind)
        EV_SNP:  return t.plan_snoop && t.plan_snp_op == op && t.plan_mask == mask;
        EV_READ: return t.plan_read;
        EV_RSP:  return !t.plan_snoop && !t.plan_read && t.plan_rsp == op && t.req.src == dst;
        default: return 1'b0;
      endcase
    endfunction

    function bit binv_complete(bn_home_txn t);
      return t.snp_sent && t.acks == t.acks_expected && (!t.dirty || t.wr_done) && !t.rd_issued &&
          !t.rsp_sent;
    endfunction

    function void retire(bn_home_txn t, longint stamp);
      bn_home_line line = line_of(t.addr);
      if (t.plan_snoop) snooping_retired++;
      line.cur = -1;
      line.free_edge = stamp;
      txns[t.index] = null;
      if (!busy()) idle_since = now;
    endfunction

    // an unresolved snoop turns out to have been a back-invalidation: the request goes back to the
    // head of its line and meets the line invalid
    function void settle_as_binv(bn_home_line line, bn_home_txn t);
      longint stamp = t.last_ack_edge;
      if (t.dirty && t.wr_done_edge > stamp) stamp = t.wr_done_edge;
      line.pending.push_front(t.req);
      line.dir_kind = DIR_I;
      line.dir_vec = '0;
      t.binv = 1'b1;
      t.maybe_binv = 1'b0;
      t.plan_rsp = -1;
      count(CNT_BACK_INVALS);
      ambiguous--;
      retire(t, stamp);
    endfunction

    function void check_holders(bn_home_txn t, bit [63:0] mask);
      bit [63:0] held = truth.holders(t.addr);
      bit [63:0] missed;
      if (!t.binv) held[t.req.src] = 1'b0;
      missed = held & ~mask;
      if (missed != 0) begin
        fail($sformatf("%s: snoop mask %016h misses holders %016h", t.name(), mask, missed));
      end else begin
        pass();
      end
    endfunction

    // the transaction that an output of the home on a line belongs to, opened at its first output
    function bn_home_txn txn_for(bit [39:0] addr, int index, int event_kind, int op,
                                 bit [63:0] mask, int dst, string what);
      bn_home_line line = line_of(addr);
      bn_home_txn t;
      bit as_request;
      bit as_binv;

      note_activity();
      if (line.cur >= 0) begin
        t = txns[line.cur];
        if (t.index == index) begin
          if (t.maybe_binv && (event_kind == EV_READ || event_kind == EV_RSP)) begin
            if (event_kind == EV_READ && t.dirty) begin
              settle_as_binv(line, t);
            end else begin
              // a read after every ack also fits a back-invalidation followed by a new lookup
              // that took the same index, so the counter check keeps a margin for it
              if (!(event_kind == EV_READ && binv_complete(t))) ambiguous--;
              t.maybe_binv = 1'b0;
              return t;
            end
          end else begin
            return t;
          end
        end else if (t.maybe_binv && binv_complete(t)) begin
          settle_as_binv(line, t);
        end else begin
          fail($sformatf(
               "%s with index %0d while %s is in progress on its line", what, index, t.name()));
          return null;
        end
      end

      if (line.free_edge >= now) begin
        fail($sformatf(
             "%s in the edge at which the previous transaction on its line completed", what));
      end
      // a snoop left unresolved ends as a back-invalidation once its index is taken again
      if (txns[index] != null && txns[index].maybe_binv && binv_complete(txns[index])) begin
        settle_as_binv(line_of(txns[index].addr), txns[index]);
      end
      if (txns[index] != null) begin
        fail($sformatf("%s reuses index %0d of %s", what, index, txns[index].name()));
        return null;
      end

      t = new(index, addr);
      as_request = 1'b0;
      if (line.pending.size() != 0) begin
        plan(t, line.pending[0], line.dir_kind, line.dir_vec);
        as_request = first_output_fits(t, event_kind, op, mask, dst);
      end
      as_binv = event_kind == EV_SNP && op == SNP_INV && line.dir_kind != DIR_I &&
          mask == line.dir_vec;

      if (!as_request && !as_binv) begin
        if (line.pending.size() != 0) begin
          fail($sformatf(
               "%s does not fit %s of node %0d at directory %0d/%016h (snoop %0b op %0d mask %016h, read %0b, response %s)",
               what,
               req_name(
                   line.pending[0].op
               ),
               line.pending[0].src,
               line.dir_kind,
               line.dir_vec,
               t.plan_snoop,
               t.plan_snp_op,
               t.plan_mask,
               t.plan_read,
               rsp_name(
                   t.plan_rsp
               )
               ));
        end else begin
          fail($sformatf(
               "%s for a line with no request waiting (directory %0d/%016h)",
               what,
               line.dir_kind,
               line.dir_vec
               ));
        end
        return null;
      end

      if (as_request) begin
        void'(line.pending.pop_front());
        apply_plan(line, t);
        lookups++;
        if (as_binv) begin
          t.maybe_binv = 1'b1;
          ambiguous++;
        end
      end else begin
        t = new(index, addr);
        t.binv = 1'b1;
        t.dir_kind = line.dir_kind;
        t.dir_vec = line.dir_vec;
        t.plan_snoop = 1'b1;
        t.plan_snp_op = SNP_INV;
        t.plan_mask = line.dir_vec;
        t.plan_owner = line.dir_kind == DIR_X;
        line.dir_kind = DIR_I;
        line.dir_vec = '0;
        count(CNT_BACK_INVALS);
      end
      line.cur = index;
      txns[index] = t;
      check_entries();
      return t;
    endfunction

    function void check_entries();
      int total = 0;
      int requests = 0;
      for (int i = 0; i < ENTRIES; i++) begin
        if (txns[i] == null) continue;
        total++;
        if (!txns[i].binv) requests++;
      end
      if (requests > REQ_ENTRIES) begin
        fail($sformatf("%0d requests in progress, at most %0d may be", requests, REQ_ENTRIES));
      end
    endfunction

    function void try_complete(bn_home_txn t, longint stamp);
      bit done;
      if (t.binv) begin
        done = t.snp_sent && t.acks == t.acks_expected && (!t.dirty || t.wr_done);
      end else if (t.maybe_binv) begin
        done = 1'b0;
      end else begin
        case (t.plan_rsp)
          DATA_S, DATA_E, GRANT_E: done = t.rsp_sent && t.comp_ack && (!t.dirty || t.wr_done);
          WB_GO: done = t.rsp_sent && t.wb_in && (!(t.wb_line && t.plan_wb_owner) || t.wr_done);
          default: done = t.rsp_sent;
        endcase
      end
      if (done) retire(t, stamp);
    endfunction

    // REQ receive
    function void on_req(int src, bit [7:0] tag, bit [39:0] addr);
      home_req_t request;
      int op = tag[7:5];
      request.src = src;
      request.op = op;
      request.addr = addr;
      request.stamp = now;
      note_activity();
      if (op > EVICT) begin
        log_error(E_REQ_OPCODE, src, op, addr, now);
        early_errors.push_back(request);
        return;
      end
      count(op);
      if (!in_slice(addr)) begin
        log_error(E_REQ_SLICE, src, op, addr, now);
        early_errors.push_back(request);
        return;
      end
      truth.touch(addr);
      line_of(addr).pending.push_back(request);
    endfunction

    // SNP send
    function void on_snp(bit [63:0] mask, bit [7:0] tag, bit [39:0] addr);
      bn_home_txn t;
      int op = tag[7:5];
      string what = $sformatf(
          "SNP op %0d index %0d mask %016h for 0x%010h", op, tag[4:0], mask, addr
      );
      count(CNT_SNOOPS);
      count(CNT_TARGETS, count_bits(mask));
      check(op == SNP_INV || op == SNP_SHARE, {what, ": reserved snoop opcode"});
      check(mask != 0, {what, ": empty mask"});
      check(!mask[home], {what, ": mask names the home's node"});
      check((mask & ~cache_nodes) == 0, {what, ": mask names a node without a cache"});
      t = txn_for(addr, tag[4:0], EV_SNP, op, mask, -1, what);
      if (t == null) return;
      if (t.snp_sent) begin
        fail({what, ": second snoop of ", t.name()});
        return;
      end
      if (t.plan_snp_op != op || t.plan_mask != mask || !t.plan_snoop) begin
        fail($sformatf(
             "%s: %s expects snoop %0b op %0d mask %016h",
             what,
             t.name(),
             t.plan_snoop,
             t.plan_snp_op,
             t.plan_mask
             ));
      end else begin
        pass();
      end
      t.snp_sent = 1'b1;
      t.snp_edge = now;
      t.acks_expected = count_bits(mask);
      check_holders(t, mask);
    endfunction

    // ERR answers a refused request; REQ_OPCODE and REQ_SLICE ones are matched first
    function void on_err(int dst, bit [39:0] addr, bit line_flag, longint offer_edge);
      bn_home_line line;
      bn_home_txn t;
      string what = $sformatf("ERR to node %0d for 0x%010h", dst, addr);
      check(!line_flag, {what, ": line flag set"});
      foreach (early_errors[i]) begin
        if (early_errors[i].src == dst && early_errors[i].addr == addr) begin
          early_errors.delete(i);
          pass();
          if (!busy()) idle_since = now;
          return;
        end
      end
      line = line_of(addr);
      if (line.cur >= 0) begin
        t = txns[line.cur];
        if (t.maybe_binv && binv_complete(t)) settle_as_binv(line, t);
      end
      if (line.cur >= 0) begin
        fail($sformatf("%s while %s is in progress", what, txns[line.cur].name()));
        return;
      end
      if (line.pending.size() == 0) begin
        fail({what, ": no request waits on the line"});
        return;
      end
      t = new(0, addr);
      plan(t, line.pending[0], line.dir_kind, line.dir_vec);
      if (t.plan_rsp != ERR || t.req.src != dst) begin
        fail($sformatf(
             "%s: %s of node %0d meets directory %0d/%016h and expects %s",
             what,
             req_name(
                 line.pending[0].op
             ),
             line.pending[0].src,
             line.dir_kind,
             line.dir_vec,
             rsp_name(
                 t.plan_rsp
             )
             ));
        return;
      end
      pass();
      void'(line.pending.pop_front());
      lookups++;
      log_error(E_REQ_OWNER, dst, t.req.op, addr, offer_edge);
      line.free_edge = now;
      if (!busy()) idle_since = now;
    endfunction

    // RSP send
    function void on_rsp_out(int dst, bit [7:0] tag, bit [39:0] addr, bit line_flag,
                             bit [511:0] data, longint offer_edge);
      bn_home_txn t;
      int op = tag[7:5];
      bit carries = op == DATA_S || op == DATA_E;
      bit [511:0] expected;
      string what = $sformatf(
          "%s index %0d to node %0d for 0x%010h", rsp_name(op), tag[4:0], dst, addr
      );
      if (op > ERR) begin
        fail({what, ": reserved response opcode"});
        return;
      end
      if (op == ERR) begin
        on_err(dst, addr, line_flag, offer_edge);
        return;
      end
      t = txn_for(addr, tag[4:0], EV_RSP, op, '0, dst, what);
      if (t == null) return;
      if (t.binv || t.rsp_sent || t.plan_rsp != op || t.req.src != dst) begin
        fail($sformatf(
             "%s does not fit %s (planned %s, sent before %0b)",
             what,
             t.name(),
             rsp_name(
                 t.plan_rsp
             ),
             t.rsp_sent
             ));
        return;
      end
      check(line_flag == carries, $sformatf("%s: line flag %0b", what, line_flag));
      if (t.plan_snoop) begin
        if (!t.snp_sent || t.acks != t.acks_expected || offer_edge <= t.last_ack_edge) begin
          fail($sformatf(
               "%s offered at cycle %0d before its snoop and acks (sent %0b, %0d of %0d acks, last at %0d)",
               what,
               offer_edge,
               t.snp_sent,
               t.acks,
               t.acks_expected,
               t.last_ack_edge
               ));
        end else begin
          pass();
        end
      end
      if (carries) begin
        expected = truth.last_value(addr);
        if (data != expected) begin
          fail($sformatf(
               "%s carries %s, the line's last written value is %s",
               what,
               short_line(
                   data
               ),
               short_line(
                   expected
               )
               ));
        end else begin
          pass();
        end
        if (t.dirty) begin
          check(data == t.dirty_data, {what, ": data differs from the owner's dirty data"});
          check(!t.rd_issued, {what, ": memory was read although the owner gave data"});
        end else if (!t.rd_done || offer_edge <= t.rd_done_edge) begin
          fail($sformatf(
               "%s offered at cycle %0d before its memory data (read done %0b)",
               what,
               offer_edge,
               t.rd_done
               ));
        end else begin
          check(data == t.rd_data, {what, ": data differs from the memory read"});
        end
      end else if (op == GRANT_E) begin
        check(!t.rd_issued && !t.wr_issued, {what, ": GRANT_E transaction used memory"});
      end
      t.rsp_sent = 1'b1;
      try_complete(t, now);
    endfunction

    // RSP receive: errors predicted in the order of their kinds, and the message's effect
    function void on_rsp_in(int src, bit [7:0] tag, bit [39:0] addr, bit line_flag,
                            bit [511:0] data);
      bn_home_txn t;
      int op = tag[7:5];
      int index = tag[4:0];
      bit expected_now;
      note_activity();
      if (op > WB_DATA) begin
        log_error(E_RSP_OPCODE, src, op, addr, now);
        return;
      end
      t = txns[index];
      if (t == null) begin
        log_error(E_RSP_IDLE, src, op, addr, now);
        return;
      end
      if (addr != t.addr || (op != SNP_ACK && (t.binv || t.maybe_binv || src != t.req.src))) begin
        log_error(E_RSP_MISMATCH, src, op, addr, now);
        return;
      end
      case (op)
        COMP_ACK:
        expected_now = t.rsp_sent && !t.comp_ack &&
            (t.plan_rsp == DATA_S || t.plan_rsp == DATA_E || t.plan_rsp == GRANT_E);
        WB_DATA: expected_now = t.rsp_sent && !t.wb_in && t.plan_rsp == WB_GO;
        default: expected_now = 1'b1;
      endcase
      if (!expected_now) begin
        log_error(E_RSP_UNEXPECTED, src, op, addr, now);
        return;
      end
      if (op == SNP_ACK && (!t.snp_sent || t.acks >= t.acks_expected)) begin
        log_error(E_RSP_EXTRA_ACK, src, op, addr, now);
        return;
      end

      case (op)
        SNP_ACK: begin
          t.acks++;
          t.last_ack_edge = now;
          if (line_flag && t.plan_owner && !t.dirty) begin
            t.dirty = 1'b1;
            t.dirty_data = data;
            t.dirty_edge = now;
          end else if (line_flag) begin
            log_error(E_RSP_UNEXPECTED, src, op, addr, now);
          end else if (t.plan_owner && !t.dirty) begin
            t.owner_clean = 1'b1;
            t.owner_edge  = now;
          end
        end
        COMP_ACK: begin
          if (line_flag) log_error(E_RSP_UNEXPECTED, src, op, addr, now);
          t.comp_ack = 1'b1;
        end
        default: begin
          t.wb_in   = 1'b1;
          t.wb_edge = now;
          t.wb_line = line_flag && t.plan_wb_owner;
          t.wb_data = data;
          if (line_flag && !t.plan_wb_owner) log_error(E_RSP_UNEXPECTED, src, op, addr, now);
        end
      endcase
      try_complete(t, now);
    endfunction

    // memory ports
    function void on_mem_read(bit [39:0] addr, int id);
      bn_home_txn t;
      string what = $sformatf("memory read id %0d of 0x%010h", id, addr);
      count(CNT_MEM_READS);
      t = txn_for(addr, id, EV_READ, 0, '0, -1, what);
      if (t == null) return;
      if (t.binv || t.rd_issued) begin
        fail($sformatf("%s: %s reads memory (read before %0b)", what, t.name(), t.rd_issued));
        return;
      end
      if (t.plan_read) begin
        pass();
      end else if (t.plan_owner && t.owner_clean && now > t.owner_edge) begin
        pass();
      end else begin
        fail($sformatf(
             "%s: %s may not read now (owner ack clean %0b, dirty %0b)",
             what,
             t.name(),
             t.owner_clean,
             t.dirty
             ));
      end
      t.rd_issued = 1'b1;
    endfunction

    function void on_mem_read_data(int id, bit [511:0] data);
      bn_home_txn t = txns[id];
      if (t == null || !t.rd_issued || t.rd_done) begin
        fail($sformatf("memory read data for id %0d, which has no read outstanding", id));
        return;
      end
      t.rd_done = 1'b1;
      t.rd_done_edge = now;
      t.rd_data = data;
    endfunction

    function void on_mem_write(bit [39:0] addr, int id, bit [511:0] data);
      bn_home_txn t = txns[id];
      string what = $sformatf("memory write id %0d of 0x%010h", id, addr);
      count(CNT_MEM_WRITES);
      if (t == null || t.addr != addr) begin
        fail({what, ": no transaction on that line holds the index"});
        return;
      end
      if (t.wr_issued) begin
        fail({what, ": second write of ", t.name()});
        return;
      end
      t.wr_issued = 1'b1;
      if (t.dirty && now > t.dirty_edge) begin
        if (data != t.dirty_data) begin
          fail($sformatf(
               "%s writes %s, the owner's ack carried %s",
               what,
               short_line(
                   data
               ),
               short_line(
                   t.dirty_data
               )
               ));
        end else begin
          pass();
        end
      end else if (t.wb_line && now > t.wb_edge) begin
        if (data != t.wb_data) begin
          fail($sformatf(
               "%s writes %s, WB_DATA carried %s", what, short_line(data), short_line(t.wb_data)));
        end else begin
          pass();
        end
      end else begin
        fail($sformatf("%s: %s has no dirty data to write", what, t.name()));
      end
    endfunction

    function void on_mem_write_done(int id);
      bn_home_txn t = txns[id];
      if (t == null || !t.wr_issued || t.wr_done) begin
        fail($sformatf("memory write response for id %0d, which has no write outstanding", id));
        return;
      end
      t.wr_done = 1'b1;
      t.wr_done_edge = now;
      try_complete(t, now);
    endfunction

    // APB: pslverr for every access, read data where the specification fixes it
    function bit expect_pslverr(bit write, bit [11:0] addr, bit [31:0] wdata);
      if (addr[1:0] != 0) return 1'b1;
      if (addr >= REG_CNT && addr < REG_CNT + 4 * NUM_COUNTERS) return write;
      case (addr)
        REG_HOME_INFO, REG_STATUS, REG_ERR_INFO, REG_ERR_ADDR_LO, REG_ERR_ADDR_HI: return write;
        REG_SLICE: return write && (wdata & ~32'h77) != 0;
        REG_ERR_STATUS: return 1'b0;
        REG_CNT_CTRL: return !write || wdata != 1;
        default: return 1'b1;
      endcase
    endfunction

    function bit settled(longint since, longint start);
      return since < start - LOG_DELAY;
    endfunction

    function void on_apb(bit write, bit [11:0] addr, bit [31:0] wdata, bit [31:0] rdata, bit error,
                         longint start);
      bit expected_error = expect_pslverr(write, addr, wdata);
      string what = $sformatf(
          "apb %s 0x%03h (data 0x%08h)", write ? "write" : "read", addr, write ? wdata : rdata
      );
      check_value({what, ": pslverr"}, error, expected_error);
      if (expected_error) return;
      if (write) begin
        case (addr)
          REG_SLICE: begin
            slice_mask = wdata[2:0];
            slice_id   = wdata[6:4];
          end
          REG_ERR_STATUS: begin
            err_status &= ~wdata[7:0];
            if (err_status == 0) first_valid = 1'b0;
          end
          REG_CNT_CTRL: begin
            for (int k = 0; k < NUM_COUNTERS; k++) begin
              counts[k] = 0;
              count_edge[k] = now;
            end
            ambiguous = 0;
            lookups   = 0;
          end
          default: ;
        endcase
        return;
      end
      case (addr)
        REG_HOME_INFO:
        check_value({what, ": HOME_INFO"}, rdata, sets | (ways << 16) | (ENTRIES << 24));
        REG_SLICE: check_value({what, ": SLICE"}, rdata, slice_mask | (slice_id << 4));
        REG_STATUS: check_status(what, rdata, start);
        REG_ERR_STATUS:
        if (settled(err_edge, start)) check_value({what, ": ERR_STATUS"}, rdata, err_status);
        REG_ERR_INFO:
        if (settled(err_edge, start)) begin
          check_value({what, ": ERR_INFO"}, rdata,
                      first_valid ? (first_kind | (first_src << 8) | (first_op << 16)) : 0);
        end
        REG_ERR_ADDR_LO:
        if (settled(err_edge, start)) begin
          check_value({what, ": ERR_ADDR_LO"}, rdata, first_valid ? first_addr[31:0] : 0);
        end
        REG_ERR_ADDR_HI:
        if (settled(err_edge, start)) begin
          check_value({what, ": ERR_ADDR_HI"}, rdata, first_valid ? first_addr[39:32] : 0);
        end
        default: if (addr >= REG_CNT) check_counter(what, (addr - REG_CNT) / 4, rdata, start);
      endcase
    endfunction

    function void check_status(string what, bit [31:0] rdata, longint start);
      bit quiet = idle_since >= 0 && settled(idle_since, start);
      if (released_edge >= 0 && start < released_edge + sets) begin
        check_value({what, ": INIT_DONE during the walk"}, rdata[0], 0);
      end else if (released_edge >= 0 && start >= released_edge + sets + LOG_DELAY) begin
        check_value({what, ": INIT_DONE"}, rdata[0], 1);
      end
      if (quiet) check_value({what, ": STATUS bits 31:1 when idle"}, rdata[31:1], 0);
      else check_value({what, ": STATUS reserved bits"}, rdata & 32'h00c0_c0fe, 0);
    endfunction

    function void check_counter(string what, int k, bit [31:0] rdata, longint start);
      if (!settled(count_edge[k], start)) return;
      if (k == CNT_RETRIES) begin
        if (rdata > 32 * (lookups + 1))
          fail($sformatf("%s: RETRIES %0d for %0d lookups", what, rdata, lookups));
        else pass();
      end else if (k == CNT_BACK_INVALS) begin
        if (rdata < counts[k] || rdata > counts[k] + ambiguous) begin
          fail($sformatf(
               "%s: BACK_INVALS %0d, expected %0d (up to %0d unresolved)",
               what,
               rdata,
               counts[k],
               ambiguous
               ));
        end else begin
          pass();
        end
      end else begin
        check_value($sformatf("%s: CNT[%0d]", what, k), rdata, counts[k]);
      end
    endfunction

    // end of a test: every request answered, every transaction complete
    function void check_idle(string when);
      foreach (lines[addr]) begin
        if (lines[addr].pending.size() != 0) begin
          fail($sformatf(
               "%s: %0d requests for 0x%010h never looked up (first %s of node %0d)",
               when,
               lines[addr].pending.size(),
               addr,
               req_name(
                   lines[addr].pending[0].op
               ),
               lines[addr].pending[0].src
               ));
        end
      end
      for (int i = 0; i < ENTRIES; i++) begin
        if (txns[i] != null) fail($sformatf("%s: %s never completed", when, txns[i].name()));
      end
      foreach (early_errors[i]) begin
        fail($sformatf(
             "%s: no ERR for %s of node %0d, 0x%010h",
             when,
             req_name(
                 early_errors[i].op
             ),
             early_errors[i].src,
             early_errors[i].addr
             ));
      end
      pass();
    endfunction

    // after every cache gave up its lines the directory holds nothing
    function void check_empty(string when);
      foreach (lines[addr]) begin
        if (lines[addr].dir_kind != DIR_I) begin
          fail($sformatf(
               "%s: model directory keeps 0x%010h in state %0d/%016h",
               when,
               addr,
               lines[addr].dir_kind,
               lines[addr].dir_vec
               ));
        end
      end
      pass();
    endfunction
  endclass

endpackage
