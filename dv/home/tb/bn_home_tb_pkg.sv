package bn_home_tb_pkg;
  import bn_home_ref_pkg::*;

  // message classes
  localparam int CLS_REQ = 0;
  localparam int CLS_SNP = 1;
  localparam int CLS_RSP = 2;
  localparam int NUM_CLASSES = 3;

  typedef struct {
    int cls;
    int src;
    int dst;
    bit [63:0] mask;
    bit [7:0] tag;
    bit [39:0] addr;
    bit line;
    bit [511:0] data;
    longint due;
    longint stamp;
  } hmsg_t;

  function automatic hmsg_t make_msg(int cls, int src, int dst, bit [7:0] tag, bit [39:0] addr,
                                     bit line = 1'b0, bit [511:0] data = '0);
    hmsg_t m;
    m.cls   = cls;
    m.src   = src;
    m.dst   = dst;
    m.mask  = '0;
    m.tag   = tag;
    m.addr  = addr;
    m.line  = line;
    m.data  = line ? data : '0;
    m.due   = 0;
    m.stamp = -1;
    return m;
  endfunction

  function automatic bit [7:0] make_tag(int op, int index);
    return {3'(op), 5'(index)};
  endfunction

  // system: which node serves which slice of the line addresses
  class bn_home_system;
    int sets_log2;
    int max_out;
    bit [2:0] slice_mask;
    int slice_home[8];
    bit [63:0] cache_nodes;
    bit [63:0] home_nodes;

    function new(int sets, int max_out, int home);
      sets_log2 = $clog2(sets);
      this.max_out = max_out;
      slice_mask = '0;
      for (int s = 0; s < 8; s++) slice_home[s] = home;
      home_nodes  = node_bit(home);
      cache_nodes = ~home_nodes;
    endfunction

    function int home_of(bit [39:0] addr);
      bit [2:0] bits = 3'(addr >> sets_log2);
      return slice_home[bits&slice_mask];
    endfunction

    function bit [39:0] line_addr(bit [39:0] high, int set);
      bit [39:0] addr = high << sets_log2;
      return addr | 40'(set);
    endfunction
  endclass

  bn_home_system system;

  longint cycle = 0;

  typedef struct {
    int op;
    bit [39:0] addr;
    int home;
    bit invalidated;
    bit raw;
    longint stamp;
  } outstanding_t;

  class bn_home_cache;
    int node;

    mesi_t state[bit [39:0]];
    bit [511:0] data[bit [39:0]];
    bit wb_held[bit [39:0]];
    bit wb_has_data[bit [39:0]];
    bit [511:0] wb_data[bit [39:0]];
    outstanding_t outstanding[bit [39:0]];
    int out_count[64];

    hmsg_t req_queue[$];
    hmsg_t rsp_queue[$];

    // directed controls
    bit hold_acks;
    bit hold_comp;
    bit hold_wb;
    hmsg_t held_acks[$];
    hmsg_t held_comp[$];
    hmsg_t held_wb[$];
    hmsg_t snp_log[$];
    hmsg_t rsp_log[$];
    bit expect_err;

    // random traffic
    bit random_on;
    bit flushing;
    bit keep_loaded;
    int think_min;
    int think_max;
    int think_left;
    bit [39:0] pool[$];
    int snp_ready_percent;
    int rsp_ready_percent;

    longint requests_sent;
    longint grants;
    longint stores;
    longint snoops;

    function new(int node);
      this.node = node;
      snp_ready_percent = 100;
      rsp_ready_percent = 100;
      think_min = 0;
      think_max = 8;
      reset();
    endfunction

    function void reset();
      state.delete();
      data.delete();
      wb_held.delete();
      wb_has_data.delete();
      wb_data.delete();
      outstanding.delete();
      foreach (out_count[h]) out_count[h] = 0;
      req_queue.delete();
      rsp_queue.delete();
      held_acks.delete();
      held_comp.delete();
      held_wb.delete();
      snp_log.delete();
      rsp_log.delete();
      hold_acks = 1'b0;
      hold_comp = 1'b0;
      hold_wb = 1'b0;
      expect_err = 1'b0;
      random_on = 1'b0;
      flushing = 1'b0;
      keep_loaded = 1'b0;
      think_left = 0;
      requests_sent = 0;
      grants = 0;
      stores = 0;
      snoops = 0;
    endfunction

    function string who();
      return $sformatf("cache %0d", node);
    endfunction

    function mesi_t state_of(bit [39:0] addr);
      return state.exists(addr) ? state[addr] : ST_I;
    endfunction

    function void set_state(bit [39:0] addr, mesi_t next, string why);
      state[addr] = next;
      truth.set_state(node, addr, next, why);
    endfunction

    function bit busy_line(bit [39:0] addr);
      return outstanding.exists(addr) || (wb_held.exists(addr) && wb_held[addr]);
    endfunction

    function bit idle();
      return outstanding.size() == 0 && req_queue.size() == 0 && rsp_queue.size() == 0 &&
          held_acks.size() == 0 && held_comp.size() == 0 && held_wb.size() == 0;
    endfunction

    function bit holds_any();
      foreach (state[addr]) if (state[addr] != ST_I) return 1'b1;
      return 1'b0;
    endfunction

    // a request under the cache rules; returns 0 when the rules forbid it now
    function bit request(int op, bit [39:0] addr);
      int home = system.home_of(addr);
      mesi_t now_state = state_of(addr);
      outstanding_t entry;
      if (busy_line(addr) || out_count[home] >= system.max_out) return 1'b0;
      case (op)
        RD_SHARED, RD_UNIQUE: if (now_state != ST_I) return 1'b0;
        CLEAN_UNIQUE, EVICT:
        if (now_state != ST_S && !(op == EVICT && now_state == ST_E)) return 1'b0;
        WRITE_BACK: if (now_state != ST_E && now_state != ST_M) return 1'b0;
        default: return 1'b0;
      endcase

      // the line leaves the cache with its request
      if (op == EVICT) set_state(addr, ST_I, "sends EVICT");
      if (op == WRITE_BACK) begin
        wb_held[addr] = 1'b1;
        wb_has_data[addr] = 1'b1;
        wb_data[addr] = data[addr];
        truth.set_buffered(node, addr, 1'b1);
        set_state(addr, ST_I, "sends WRITE_BACK");
      end

      entry.op = op;
      entry.addr = addr;
      entry.home = home;
      entry.invalidated = 1'b0;
      entry.raw = 1'b0;
      entry.stamp = cycle;
      outstanding[addr] = entry;
      out_count[home]++;
      req_queue.push_back(make_msg(CLS_REQ, node, home, make_tag(op, 0), addr));
      requests_sent++;
      return 1'b1;
    endfunction

    // a request that breaks the rules on purpose; its ERR is expected
    function void raw_request(int op, bit [39:0] addr, int dst, int index = 0);
      outstanding_t entry;
      entry.op = op;
      entry.addr = addr;
      entry.home = dst;
      entry.invalidated = 1'b0;
      entry.raw = 1'b1;
      entry.stamp = cycle;
      if (!outstanding.exists(addr)) begin
        outstanding[addr] = entry;
        out_count[dst]++;
      end
      req_queue.push_back(make_msg(CLS_REQ, node, dst, make_tag(op, index), addr));
    endfunction

    function void raw_response(int op, int index, bit [39:0] addr, bit line = 1'b0,
                               bit [511:0] line_data = '0, int dst = -1);
      if (dst < 0) dst = system.home_of(addr);
      rsp_queue.push_back(make_msg(CLS_RSP, node, dst, make_tag(op, index), addr, line, line_data));
    endfunction

    function bit store(bit [39:0] addr);
      mesi_t now_state = state_of(addr);
      if (now_state != ST_E && now_state != ST_M) return 1'b0;
      set_state(addr, ST_M, "stores");
      data[addr] = truth.store(node, addr);
      stores++;
      return 1'b1;
    endfunction

    function void answer(hmsg_t m, int kind);
      if (kind == SNP_ACK && hold_acks) held_acks.push_back(m);
      else if (kind == COMP_ACK && hold_comp) held_comp.push_back(m);
      else if (kind == WB_DATA && hold_wb) held_wb.push_back(m);
      else rsp_queue.push_back(m);
    endfunction

    function void release_acks();
      foreach (held_acks[i]) rsp_queue.push_back(held_acks[i]);
      held_acks.delete();
    endfunction

    function void release_comp();
      foreach (held_comp[i]) rsp_queue.push_back(held_comp[i]);
      held_comp.delete();
    endfunction

    function void release_wb();
      foreach (held_wb[i]) rsp_queue.push_back(held_wb[i]);
      held_wb.delete();
    endfunction

    function void on_snoop(int src, bit [7:0] tag, bit [39:0] addr);
      hmsg_t seen = make_msg(CLS_SNP, src, node, tag, addr);
      hmsg_t ack;
      int op = tag[7:5];
      mesi_t was = state_of(addr);
      bit give_data = 1'b0;
      bit [511:0] line_data = '0;
      seen.stamp = cycle;
      snp_log.push_back(seen);
      snoops++;
      if (src != system.home_of(addr)) begin
        fail($sformatf(
             "%s: snoop of 0x%010h from node %0d, its home is %0d",
             who(),
             addr,
             src,
             system.home_of(
                 addr
             )
             ));
      end

      if (was == ST_M) begin
        give_data = 1'b1;
        line_data = data[addr];
      end else if (was == ST_I && wb_held.exists(addr) && wb_held[addr] && wb_has_data[addr]) begin
        give_data = 1'b1;
        line_data = wb_data[addr];
        wb_has_data[addr] = 1'b0;
        truth.set_buffered(node, addr, 1'b0);
      end

      if (was != ST_I) begin
        if (op == SNP_SHARE) begin
          set_state(addr, ST_S, "takes SNP_SHARE");
        end else begin
          set_state(addr, ST_I, "takes SNP_INV");
          if (outstanding.exists(addr) && outstanding[addr].op == CLEAN_UNIQUE) begin
            outstanding[addr].invalidated = 1'b1;
          end
        end
      end
      ack = make_msg(CLS_RSP, node, src, make_tag(SNP_ACK, tag[4:0]), addr, give_data, line_data);
      answer(ack, SNP_ACK);
    endfunction

    function void on_response(int src, bit [7:0] tag, bit [39:0] addr, bit line,
                              bit [511:0] line_data);
      hmsg_t seen = make_msg(CLS_RSP, src, node, tag, addr, line, line_data);
      outstanding_t entry;
      int op = tag[7:5];
      bit fits;
      string what = $sformatf("%s: %s index %0d for 0x%010h", who(), rsp_name(op), tag[4:0], addr);
      seen.stamp = cycle;
      rsp_log.push_back(seen);
      if (!outstanding.exists(addr)) begin
        fail({what, " with no request outstanding on the line"});
        return;
      end
      entry = outstanding[addr];
      if (src != entry.home)
        fail($sformatf("%s from node %0d, sent to %0d", what, src, entry.home));

      case (op)
        DATA_S: fits = entry.op == RD_SHARED;
        DATA_E:
        fits = entry.op == RD_SHARED || entry.op == RD_UNIQUE ||
            (entry.op == CLEAN_UNIQUE && (entry.invalidated || entry.raw));
        GRANT_E: fits = entry.op == CLEAN_UNIQUE && !entry.invalidated && state_of(addr) == ST_S;
        WB_GO: fits = entry.op == WRITE_BACK;
        EVICT_ACK: fits = entry.op == EVICT;
        ERR: fits = entry.raw || expect_err;
        default: fits = 1'b0;
      endcase
      if (!fits) begin
        fail($sformatf(
             "%s answers %s%s",
             what,
             req_name(
                 entry.op
             ),
             entry.invalidated ? " whose copy was invalidated" : ""
             ));
      end else begin
        pass();
      end

      outstanding.delete(addr);
      out_count[entry.home]--;
      case (op)
        DATA_S, DATA_E, GRANT_E: begin
          if (op != GRANT_E) data[addr] = line_data;
          set_state(addr, op == DATA_S ? ST_S : ST_E, $sformatf("takes %s", rsp_name(op)));
          answer(make_msg(CLS_RSP, node, src, make_tag(COMP_ACK, tag[4:0]), addr), COMP_ACK);
          grants++;
        end
        WB_GO: begin
          bit with_data = wb_has_data.exists(addr) && wb_has_data[addr];
          answer(make_msg(
                 CLS_RSP,
                 node,
                 src,
                 make_tag(
                     WB_DATA, tag[4:0]
                 ),
                 addr,
                 with_data,
                 with_data ? wb_data[addr] : '0
                 ), WB_DATA);
          if (with_data) truth.set_buffered(node, addr, 1'b0);
          wb_held.delete(addr);
          wb_has_data.delete(addr);
          wb_data.delete(addr);
        end
        default: ;
      endcase
    endfunction

    // random traffic and flushing, one decision per cycle
    function void step();
      bit [39:0] addr;
      mesi_t now_state;
      int pick;
      if (flushing) begin
        flush_some();
        return;
      end
      if (!random_on || pool.size() == 0) return;
      if (think_left > 0) begin
        think_left--;
        return;
      end
      think_left = $urandom_range(think_max, think_min);
      for (int attempt = 0; attempt < (keep_loaded ? 4 : 1); attempt++) begin
        addr = pool[$urandom_range(pool.size()-1)];
        if (busy_line(addr)) continue;
        now_state = state_of(addr);
        pick = $urandom_range(99);
        case (now_state)
          ST_I: void'(request(pick < 50 ? RD_SHARED : RD_UNIQUE, addr));
          ST_S:
          if (pick < 45) void'(request(CLEAN_UNIQUE, addr));
          else if (pick < 75) void'(request(EVICT, addr));
          ST_E:
          if (pick < 40) void'(store(addr));
          else if (pick < 65) void'(request(EVICT, addr));
          else if (pick < 90) void'(request(WRITE_BACK, addr));
          default: begin
            if (pick < 50) void'(store(addr));
            else void'(request(WRITE_BACK, addr));
          end
        endcase
      end
    endfunction

    function void flush_some();
      foreach (state[addr]) begin
        if (state[addr] == ST_I || busy_line(addr)) continue;
        if (out_count[system.home_of(addr)] >= system.max_out) continue;
        if (state[addr] == ST_M || (state[addr] == ST_E && $urandom_range(1) == 0)) begin
          void'(request(WRITE_BACK, addr));
        end else begin
          void'(request(EVICT, addr));
        end
        return;
      end
    endfunction
  endclass

  bn_home_cache caches[64];

  // memory image of one home
  class bn_home_memory;
    bit [511:0] image[bit [39:0]];
    int ready_percent;
    int latency_min;
    int latency_max;
    longint reads;
    longint writes;

    function new();
      ready_percent = 100;
      latency_min = 2;
      latency_max = 30;
      reads = 0;
      writes = 0;
    endfunction

    function bit [511:0] read(bit [39:0] addr);
      return image.exists(addr) ? image[addr] : initial_line(addr);
    endfunction

    function void write(bit [39:0] addr, bit [511:0] line);
      image[addr] = line;
    endfunction
  endclass

  bn_home_memory memories[64];

  // network options and directed holds
  class bn_home_net_ctl;
    int delay_min;
    int delay_max;
    int long_percent;
    int long_max;
    int send_ready_percent;
    int home_send_ready_percent;
    bit streaming;
    bit zero_delay;
    bit held[NUM_CLASSES][64][64];
    bit rsp_send_stalled[64];
    hmsg_t preload[$];
    longint delivered[NUM_CLASSES];
    longint accepted[NUM_CLASSES];
    longint in_flight;

    function new();
      delay_min = 0;
      delay_max = 12;
      long_percent = 5;
      long_max = 80;
      send_ready_percent = 80;
      home_send_ready_percent = 80;
      streaming = 1'b0;
      zero_delay = 1'b0;
      in_flight = 0;
      foreach (delivered[c]) delivered[c] = 0;
      foreach (accepted[c]) accepted[c] = 0;
    endfunction

    function int delay();
      if (zero_delay) return 0;
      if ($urandom_range(99) < long_percent) return $urandom_range(long_max, delay_max);
      return $urandom_range(delay_max, delay_min);
    endfunction

    function void hold(int cls, int src, int dst);
      held[cls][src][dst] = 1'b1;
    endfunction

    function void release_pair(int cls, int src, int dst);
      held[cls][src][dst] = 1'b0;
    endfunction

    function void quiet();
      zero_delay = 1'b1;
      send_ready_percent = 100;
      home_send_ready_percent = 100;
    endfunction
  endclass

  bn_home_net_ctl net_ctl;

endpackage
