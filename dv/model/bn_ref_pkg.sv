package bn_ref_pkg;

  // multicast modes and partitions
  localparam int MODE_TREE = 0;
  localparam int MODE_CP = 1;
  localparam int MODE_SERIAL = 2;

  localparam int PART_ONE = 0;
  localparam int PART_HALF = 1;
  localparam int PART_QUAD = 2;

  // message classes
  localparam int CLS_REQ = 0;
  localparam int CLS_SNP = 1;
  localparam int CLS_RSP = 2;
  localparam int NUM_CLASSES = 3;

  // router ports
  localparam int PORT_LOCAL = 0;
  localparam int PORT_EAST = 1;
  localparam int PORT_WEST = 2;
  localparam int PORT_NORTH = 3;
  localparam int PORT_SOUTH = 4;
  localparam int PORT_UP = 5;
  localparam int PORT_DOWN = 6;
  localparam int NUM_PORTS = 7;

  localparam int MAX_NODES = 64;
  localparam int MAX_COLUMNS = 16;
  localparam int LINE_FLITS = 5;

  // register map
  localparam bit [11:0] REG_MC_MODE_SHADOW = 12'h000;
  localparam bit [11:0] REG_MC_MODE_ACTIVE = 12'h004;
  localparam bit [11:0] REG_PART_SHADOW = 12'h008;
  localparam bit [11:0] REG_PART_ACTIVE = 12'h00C;
  localparam bit [11:0] REG_EPOCH_CMD = 12'h010;
  localparam bit [11:0] REG_EPOCH_STATUS = 12'h014;
  localparam bit [11:0] REG_ERR_STATUS = 12'h018;
  localparam bit [11:0] REG_CNT_CTRL = 12'h01C;
  localparam bit [11:0] REG_MESH_INFO = 12'h020;
  localparam bit [11:0] REG_ELEV_SHADOW = 12'h040;
  localparam bit [11:0] REG_ELEV_ACTIVE = 12'h080;
  localparam bit [11:0] REG_LINK_CNT = 12'h800;

  localparam int STATE_IDLE = 0;
  localparam int STATE_STOP = 1;
  localparam int STATE_LOAD = 2;
  localparam int STATE_DRAIN = 3;
  localparam int STATE_SWITCH = 4;

  typedef struct {
    int mesh_x;
    int mesh_y;
    int mesh_z;
    int mode;
    int part;
    int elev[16];
  } cfg_t;

  typedef struct {
    int contact;
    bit [63:0] share;
  } copy_t;

  // geometry
  function automatic cfg_t reset_cfg(int mx, int my, int mz);
    cfg_t c;
    c.mesh_x = mx;
    c.mesh_y = my;
    c.mesh_z = mz;
    c.mode   = MODE_TREE;
    c.part   = PART_QUAD;
    for (int i = 0; i < MAX_COLUMNS; i++) c.elev[i] = i;
    return c;
  endfunction

  function automatic int num_nodes(cfg_t c);
    return c.mesh_x * c.mesh_y * c.mesh_z;
  endfunction

  function automatic int num_cols(cfg_t c);
    return c.mesh_x * c.mesh_y;
  endfunction

  function automatic int node_id(cfg_t c, int x, int y, int t);
    return c.mesh_x * c.mesh_y * t + c.mesh_x * y + x;
  endfunction

  function automatic int node_x(cfg_t c, int n);
    return n % c.mesh_x;
  endfunction

  function automatic int node_y(cfg_t c, int n);
    return (n / c.mesh_x) % c.mesh_y;
  endfunction

  function automatic int node_tier(cfg_t c, int n);
    return n / (c.mesh_x * c.mesh_y);
  endfunction

  function automatic int node_col(cfg_t c, int n);
    return n % (c.mesh_x * c.mesh_y);
  endfunction

  function automatic int col_x(cfg_t c, int col);
    return col % c.mesh_x;
  endfunction

  function automatic int col_y(cfg_t c, int col);
    return col / c.mesh_x;
  endfunction

  function automatic int distance(int a, int b);
    return (a > b) ? a - b : b - a;
  endfunction

  function automatic bit [63:0] in_mesh(cfg_t c, bit [63:0] mask);
    bit [63:0] valid_bits;
    valid_bits = '0;
    for (int n = 0; n < num_nodes(c); n++) valid_bits[n] = 1'b1;
    return mask & valid_bits;
  endfunction

  function automatic int count_bits(bit [63:0] mask);
    int total = 0;
    for (int n = 0; n < MAX_NODES; n++) total += mask[n];
    return total;
  endfunction

  function automatic string class_name(int cls);
    case (cls)
      CLS_REQ: return "REQ";
      CLS_SNP: return "SNP";
      CLS_RSP: return "RSP";
      default: return $sformatf("CLS%0d", cls);
    endcase
  endfunction

  // ports and neighbours
  function automatic bit port_exists(cfg_t c, int n, int p);
    case (p)
      PORT_LOCAL: return 1'b1;
      PORT_EAST: return node_x(c, n) < c.mesh_x - 1;
      PORT_WEST: return node_x(c, n) > 0;
      PORT_NORTH: return node_y(c, n) < c.mesh_y - 1;
      PORT_SOUTH: return node_y(c, n) > 0;
      PORT_UP: return node_tier(c, n) < c.mesh_z - 1;
      PORT_DOWN: return node_tier(c, n) > 0;
      default: return 1'b0;
    endcase
  endfunction

  function automatic int neighbor(cfg_t c, int n, int p);
    case (p)
      PORT_EAST: return n + 1;
      PORT_WEST: return n - 1;
      PORT_NORTH: return n + c.mesh_x;
      PORT_SOUTH: return n - c.mesh_x;
      PORT_UP: return n + num_cols(c);
      PORT_DOWN: return n - num_cols(c);
      default: return n;
    endcase
  endfunction

  // routing
  function automatic int hops(cfg_t c, int s, int d);
    int elevator;
    if (node_tier(c, s) == node_tier(c, d)) begin
      return distance(node_x(c, s), node_x(c, d)) + distance(node_y(c, s), node_y(c, d));
    end
    elevator = c.elev[node_col(c, d)];
    return distance(
        node_x(c, s), col_x(c, elevator)
    ) + distance(
        node_y(c, s), col_y(c, elevator)
    ) + distance(
        node_tier(c, s), node_tier(c, d)
    ) + distance(
        col_x(c, elevator), node_x(c, d)
    ) + distance(
        col_y(c, elevator), node_y(c, d)
    );
  endfunction

  function automatic int out_port(cfg_t c, int at, int d);
    int elevator;
    int target_x;
    int target_y;
    if (at == d) return PORT_LOCAL;

    if (node_tier(c, at) != node_tier(c, d)) begin
      elevator = c.elev[node_col(c, d)];
      if (node_col(c, at) == elevator) begin
        return (node_tier(c, d) > node_tier(c, at)) ? PORT_UP : PORT_DOWN;
      end
      target_x = col_x(c, elevator);
      target_y = col_y(c, elevator);
    end else begin
      target_x = node_x(c, d);
      target_y = node_y(c, d);
    end

    if (target_x > node_x(c, at)) return PORT_EAST;
    if (target_x < node_x(c, at)) return PORT_WEST;
    if (target_y > node_y(c, at)) return PORT_NORTH;
    return PORT_SOUTH;
  endfunction

  // destinations of mask that router 'at' sends through port p
  function automatic bit [63:0] branch_mask(cfg_t c, int at, bit [63:0] mask, int p);
    bit [63:0] branch = '0;
    for (int n = 0; n < num_nodes(c); n++) begin
      if (mask[n] && out_port(c, at, n) == p) branch[n] = 1'b1;
    end
    return branch;
  endfunction

  function automatic int zero_load_latency(cfg_t c, int cls, int s, int d, bit line);
    int base;
    if (cls == CLS_SNP && c.mode != MODE_TREE) return -1;
    base = 4 * hops(c, s, d) + 4;
    if (cls == CLS_RSP && line) base += 4;
    return base;
  endfunction

  // partitions
  function automatic int num_parts(cfg_t c);
    case (c.part)
      PART_ONE:  return 1;
      PART_HALF: return 2;
      default:   return 4;
    endcase
  endfunction

  function automatic int partition_of(cfg_t c, int col);
    int x = col_x(c, col);
    int y = col_y(c, col);
    case (c.part)
      PART_ONE:  return 0;
      PART_HALF: return (x >= c.mesh_x / 2) ? 1 : 0;
      default:   return 2 * ((y >= c.mesh_y / 2) ? 1 : 0) + ((x >= c.mesh_x / 2) ? 1 : 0);
    endcase
  endfunction

  // contact selection
  function automatic void plan(cfg_t c, int src, bit [63:0] mask, ref copy_t copies[$]);
    bit [63:0] live;
    int source_part;
    int source_tier;
    int tier_count[4];
    int best_tier;
    int best_span;
    int span;
    copy_t copy;

    copies.delete();
    live = in_mesh(c, mask);
    source_part = partition_of(c, node_col(c, src));
    source_tier = node_tier(c, src);

    for (int p = 0; p < num_parts(c); p++) begin
      copy.share   = '0;
      copy.contact = -1;
      for (int n = 0; n < num_nodes(c); n++) begin
        if (live[n] && partition_of(c, node_col(c, n)) == p) copy.share[n] = 1'b1;
      end
      if (copy.share == '0) continue;

      if (p == source_part) begin
        copy.contact = src;
        copies.push_back(copy);
        continue;
      end

      // tier with most destinations, then nearest, then lower
      foreach (tier_count[t]) tier_count[t] = 0;
      for (int n = 0; n < num_nodes(c); n++) begin
        if (copy.share[n]) tier_count[node_tier(c, n)]++;
      end
      best_tier = -1;
      for (int t = 0; t < c.mesh_z; t++) begin
        if (tier_count[t] == 0) continue;
        if (best_tier < 0 || tier_count[t] > tier_count[best_tier] ||
            (tier_count[t] == tier_count[best_tier] &&
             distance(
                t, source_tier
            ) < distance(
                best_tier, source_tier
            ))) begin
          best_tier = t;
        end
      end

      // nearest destination on that tier, then lowest ID
      best_span = -1;
      for (int n = 0; n < num_nodes(c); n++) begin
        if (!copy.share[n] || node_tier(c, n) != best_tier) continue;
        span = distance(node_x(c, n), node_x(c, src)) + distance(node_y(c, n), node_y(c, src));
        if (best_span < 0 || span < best_span) begin
          best_span = span;
          copy.contact = n;
        end
      end
      copies.push_back(copy);
    end
  endfunction

  // GO check
  function automatic bit cfg_valid(cfg_t c);
    int elevator;
    if (c.mode < MODE_TREE || c.mode > MODE_SERIAL) return 1'b0;
    if (c.part < PART_ONE || c.part > PART_QUAD) return 1'b0;
    for (int col = 0; col < num_cols(c); col++) begin
      elevator = c.elev[col];
      if (elevator < 0 || elevator >= num_cols(c)) return 1'b0;
      if (c.elev[elevator] != elevator) return 1'b0;
      if (partition_of(c, elevator) != partition_of(c, col)) return 1'b0;
    end
    return 1'b1;
  endfunction

  // register addresses
  function automatic bit [11:0] elev_shadow_addr(int col);
    return REG_ELEV_SHADOW + 12'(4 * col);
  endfunction

  function automatic bit [11:0] elev_active_addr(int col);
    return REG_ELEV_ACTIVE + 12'(4 * col);
  endfunction

  function automatic bit [11:0] link_cnt_addr(int n, int p);
    return REG_LINK_CNT + 12'(4 * (8 * n + p));
  endfunction

  function automatic int reg_index(bit [11:0] addr, bit [11:0] base);
    return (int'(addr) - int'(base)) / 4;
  endfunction

  function automatic bit [31:0] mesh_info(cfg_t c);
    return {20'd0, 4'(c.mesh_z), 4'(c.mesh_y), 4'(c.mesh_x)};
  endfunction

  function automatic int num_counters(cfg_t c);
    int total = 0;
    for (int n = 0; n < num_nodes(c); n++) begin
      for (int p = 0; p < NUM_PORTS; p++) total += port_exists(c, n, p);
    end
    return total;
  endfunction

  // ERR_STATUS bits that a send logs, {OUT_OF_MESH, EMPTY_MASK}
  function automatic bit [1:0] send_errors(cfg_t c, int cls, bit [63:0] mask, int dst);
    bit [1:0] bits = 2'b00;
    if (cls == CLS_SNP) begin
      if (in_mesh(c, mask) != mask) bits[1] = 1'b1;
      if (in_mesh(c, mask) == '0) bits[0] = 1'b1;
    end else if (dst < 0 || dst >= num_nodes(c)) begin
      bits[1] = 1'b1;
    end
    return bits;
  endfunction

  class bn_link_model;
    int unsigned cnt[64][7];

    function new();
      clear();
    endfunction

    function void clear();
      foreach (cnt[n, p]) cnt[n][p] = 0;
    endfunction

    function void bump(int n, int p, int flits);
      longint unsigned sum = longint'(cnt[n][p]) + longint'(flits);
      cnt[n][p] = (sum > 64'hFFFF_FFFF) ? 32'hFFFF_FFFF : 32'(sum);
    endfunction

    function void add_unicast(cfg_t c, int s, int d, int flits);
      int at = s;
      int p;
      for (int step = 0; step <= MAX_NODES; step++) begin
        p = out_port(c, at, d);
        bump(at, p, flits);
        if (p == PORT_LOCAL) return;
        at = neighbor(c, at, p);
      end
      $error("link model: route %0d to %0d does not end", s, d);
    endfunction

    // every branch mask counts once on each port it leaves, also where branches meet again
    function void add_tree(cfg_t c, int root, bit [63:0] mask);
      add_branch(c, root, mask, 0);
    endfunction

    function void add_branch(cfg_t c, int at, bit [63:0] mask, int depth);
      bit [63:0] branch;
      if (depth > MAX_NODES) begin
        $error("link model: tree from router %0d does not end", at);
        return;
      end
      for (int p = 0; p < NUM_PORTS; p++) begin
        branch = branch_mask(c, at, mask, p);
        if (branch == '0) continue;
        bump(at, p, 1);
        if (p != PORT_LOCAL) add_branch(c, neighbor(c, at, p), branch, depth + 1);
      end
    endfunction

    function void add(cfg_t c, int cls, int src, bit [63:0] mask, int dst, bit line);
      bit [63:0] live;
      copy_t copies[$];

      if (cls != CLS_SNP) begin
        if (dst < 0 || dst >= num_nodes(c)) return;
        add_unicast(c, src, dst, (cls == CLS_RSP && line) ? LINE_FLITS : 1);
        return;
      end

      live = in_mesh(c, mask);
      if (live == '0) return;
      case (c.mode)
        MODE_SERIAL: begin
          for (int d = 0; d < num_nodes(c); d++) if (live[d]) add_unicast(c, src, d, 1);
        end
        MODE_CP: begin
          plan(c, src, live, copies);
          foreach (copies[i]) begin
            add_unicast(c, src, copies[i].contact, 1);
            add_tree(c, copies[i].contact, copies[i].share);
          end
        end
        default: add_tree(c, src, live);
      endcase
    endfunction

    function longint unsigned total();
      longint unsigned sum = 0;
      foreach (cnt[n, p]) sum += 64'(cnt[n][p]);
      return sum;
    endfunction
  endclass

  typedef struct {
    int src;
    bit [7:0] tag;
    bit [39:0] addr;
    bit line;
    bit [511:0] data;
    longint cycle;
    longint serial;
    bit ordered;
    int zero_load;
  } expect_t;

  typedef expect_t expect_queue_t[$];

  class bn_scoreboard;
    cfg_t cfg;

    // error messages go to $display instead of $error while set, for tests that inject faults
    bit log_only;
    bit check_latency;

    int errors;
    int err_unexpected;
    int err_duplicate;
    int err_order;
    int err_payload;
    int err_missing;
    int err_latency;

    int sends;
    int dropped;
    int expected;
    int delivered;
    longint max_latency;
    longint last_latency;
    longint total_latency;

    protected expect_queue_t pending[NUM_CLASSES][MAX_NODES];
    protected int unsigned seen[bit [61:0]];
    protected longint next_serial;

    function new(cfg_t c);
      cfg = c;
      log_only = 1'b0;
      check_latency = 1'b0;
      errors = 0;
      err_unexpected = 0;
      err_duplicate = 0;
      err_order = 0;
      err_payload = 0;
      err_missing = 0;
      err_latency = 0;
      sends = 0;
      dropped = 0;
      expected = 0;
      delivered = 0;
      max_latency = 0;
      last_latency = 0;
      total_latency = 0;
      next_serial = 0;
    endfunction

    function void set_cfg(cfg_t c);
      cfg = c;
    endfunction

    protected function void fail(string text);
      errors++;
      if (log_only) $display("scoreboard: %s", text);
      else $error("scoreboard: %s", text);
    endfunction

    protected function bit [61:0] key(int cls, int src, int node, bit [7:0] tag, bit [39:0] addr);
      return {2'(cls), 6'(src), 6'(node), tag, addr};
    endfunction

    protected function bit payload_match(int cls, expect_t entry, bit line, bit [511:0] data);
      if (cls != CLS_RSP) return 1'b1;
      if (entry.line != line) return 1'b0;
      return !line || entry.data == data;
    endfunction

    function void sent(int cls, int src, bit [63:0] mask, int dst, bit [7:0] tag, bit [39:0] addr,
                       bit line, bit [511:0] data, longint cycle);
      bit [63:0] targets = '0;
      expect_t entry;

      sends++;
      if (cls == CLS_SNP) targets = in_mesh(cfg, mask);
      else if (dst >= 0 && dst < num_nodes(cfg)) targets[dst] = 1'b1;
      if (targets == '0) begin
        dropped++;
        return;
      end

      entry.src = src;
      entry.tag = tag;
      entry.addr = addr;
      entry.line = (cls == CLS_RSP) ? line : 1'b0;
      entry.data = (cls == CLS_RSP && line) ? data : '0;
      entry.cycle = cycle;
      entry.serial = next_serial++;
      entry.ordered = (cls != CLS_SNP) || (cfg.mode == MODE_TREE);
      for (int n = 0; n < num_nodes(cfg); n++) begin
        if (!targets[n]) continue;
        entry.zero_load = zero_load_latency(cfg, cls, src, n, entry.line);
        pending[cls][n].push_back(entry);
        expected++;
      end
    endfunction

    function void received(int cls, int node, int src, bit [7:0] tag, bit [39:0] addr, bit line,
                           bit [511:0] data, longint cycle);
      int match = -1;
      int partial = -1;
      expect_t entry;
      longint latency;
      string what;

      what = $sformatf(
          "%s %0d->%0d tag 0x%02h addr 0x%010h at cycle %0d",
          class_name(
              cls
          ),
          src,
          node,
          tag,
          addr,
          cycle
      );
      if (cls < 0 || cls >= NUM_CLASSES || node < 0 || node >= num_nodes(cfg)) begin
        err_unexpected++;
        fail({"message at a port that does not exist: ", what});
        return;
      end

      // oldest copy with the same identity
      for (int i = 0; i < pending[cls][node].size(); i++) begin
        entry = pending[cls][node][i];
        if (entry.src != src || entry.tag != tag || entry.addr != addr) continue;
        if (payload_match(cls, entry, line, data)) begin
          match = i;
          break;
        end
        if (partial < 0) partial = i;
      end

      if (match < 0 && partial >= 0) begin
        err_payload++;
        entry = pending[cls][node][partial];
        fail($sformatf("payload differs: %s, line %0b expected %0b", what, line, entry.line));
        match = partial;
      end

      if (match < 0) begin
        if (seen.exists(key(cls, src, node, tag, addr))) begin
          err_duplicate++;
          fail({"duplicate copy: ", what});
        end else begin
          err_unexpected++;
          fail({"unexpected copy: ", what});
        end
        return;
      end

      // order per source and destination
      entry = pending[cls][node][match];
      if (entry.ordered) begin
        for (int j = 0; j < match; j++) begin
          if (pending[cls][node][j].src == src && pending[cls][node][j].ordered) begin
            err_order++;
            fail($sformatf(
                 "out of order: %s overtook tag 0x%02h addr 0x%010h sent at cycle %0d",
                 what,
                 pending[cls][node][j].tag,
                 pending[cls][node][j].addr,
                 pending[cls][node][j].cycle
                 ));
            break;
          end
        end
      end

      latency = cycle - entry.cycle;
      last_latency = latency;
      total_latency += latency;
      if (latency > max_latency) max_latency = latency;
      if (check_latency && entry.zero_load >= 0 && latency != longint'(entry.zero_load)) begin
        err_latency++;
        fail($sformatf("latency %0d, expected %0d: %s", latency, entry.zero_load, what));
      end

      seen[key(cls, src, node, tag, addr)]++;
      delivered++;
      pending[cls][node].delete(match);
    endfunction

    function int outstanding();
      int total = 0;
      for (int cls = 0; cls < NUM_CLASSES; cls++) begin
        for (int node = 0; node < MAX_NODES; node++) total += pending[cls][node].size();
      end
      return total;
    endfunction

    function void check_done();
      for (int cls = 0; cls < NUM_CLASSES; cls++) begin
        for (int node = 0; node < MAX_NODES; node++) begin
          for (int i = 0; i < pending[cls][node].size(); i++) begin
            err_missing++;
            fail($sformatf(
                 "never delivered: %s %0d->%0d tag 0x%02h addr 0x%010h sent at cycle %0d",
                 class_name(
                     cls
                 ),
                 pending[cls][node][i].src,
                 node,
                 pending[cls][node][i].tag,
                 pending[cls][node][i].addr,
                 pending[cls][node][i].cycle
                 ));
          end
        end
      end
    endfunction

    function void drop_all();
      for (int cls = 0; cls < NUM_CLASSES; cls++) begin
        for (int node = 0; node < MAX_NODES; node++) pending[cls][node].delete();
      end
      seen.delete();
    endfunction

    function void report();
      $display("scoreboard: %0d sends (%0d dropped), %0d of %0d copies delivered, max latency %0d",
               sends, dropped, delivered, expected, max_latency);
    endfunction
  endclass

  localparam int ACCESS_NONE = 0;
  localparam int ACCESS_RW = 1;
  localparam int ACCESS_RO = 2;
  localparam int ACCESS_WO = 3;
  localparam int ACCESS_W1C = 4;

  class bn_reg_model;
    cfg_t shadow;
    cfg_t active;
    bit changing;
    bit done;
    bit cfg_err;
    bit epoch;
    int count;
    bit [1:0] err_bits;
    int err_node;

    // cleared by CNT_CTRL and read through LINK_CNT when set
    bn_link_model links;

    function new(int mx, int my, int mz);
      shadow = reset_cfg(mx, my, mz);
      links  = null;
      reset();
    endfunction

    function void reset();
      shadow = reset_cfg(shadow.mesh_x, shadow.mesh_y, shadow.mesh_z);
      active = shadow;
      changing = 1'b0;
      done = 1'b1;
      cfg_err = 1'b0;
      epoch = 1'b0;
      count = 0;
      err_bits = 2'b00;
      err_node = 0;
      if (links != null) links.clear();
    endfunction

    function int access (bit [11:0] addr);
      int index;
      if (addr[1:0] != 2'b00) return ACCESS_NONE;
      case (addr)
        REG_MC_MODE_SHADOW, REG_PART_SHADOW: return ACCESS_RW;
        REG_MC_MODE_ACTIVE, REG_PART_ACTIVE, REG_EPOCH_STATUS, REG_MESH_INFO: return ACCESS_RO;
        REG_EPOCH_CMD, REG_CNT_CTRL: return ACCESS_WO;
        REG_ERR_STATUS: return ACCESS_W1C;
        default: ;
      endcase
      if (addr >= REG_ELEV_SHADOW && addr < REG_ELEV_ACTIVE) begin
        return (reg_index(addr, REG_ELEV_SHADOW) < num_cols(shadow)) ? ACCESS_RW : ACCESS_NONE;
      end
      if (addr >= REG_ELEV_ACTIVE && addr < REG_ELEV_ACTIVE + 12'h040) begin
        return (reg_index(addr, REG_ELEV_ACTIVE) < num_cols(shadow)) ? ACCESS_RO : ACCESS_NONE;
      end
      if (addr >= REG_LINK_CNT) begin
        index = reg_index(addr, REG_LINK_CNT);
        if (index / 8 < num_nodes(
                shadow
            ) && index % 8 < NUM_PORTS && port_exists(
                shadow, index / 8, index % 8
            )) begin
          return ACCESS_RO;
        end
      end
      return ACCESS_NONE;
    endfunction

    // expected pslverr of a write, applying its effect
    function bit write(bit [11:0] addr, bit [31:0] data);
      int kind = access (addr);
      int col;
      if (kind == ACCESS_NONE || kind == ACCESS_RO) return 1'b1;

      case (addr)
        REG_MC_MODE_SHADOW: begin
          if (data > 32'd2 || changing) return 1'b1;
          shadow.mode = int'(data);
        end
        REG_PART_SHADOW: begin
          if (data > 32'd2 || changing) return 1'b1;
          shadow.part = int'(data);
        end
        REG_EPOCH_CMD: begin
          if (data != 32'd1 || changing) return 1'b1;
          if (!cfg_valid(shadow)) begin
            cfg_err = 1'b1;
            return 1'b1;
          end
          changing = 1'b1;
          done = 1'b0;
          cfg_err = 1'b0;
        end
        REG_ERR_STATUS: begin
          err_bits &= ~data[1:0];
          if (err_bits == 2'b00) err_node = 0;
        end
        REG_CNT_CTRL: begin
          if (data != 32'd1) return 1'b1;
          if (links != null) links.clear();
        end
        default: begin
          col = reg_index(addr, REG_ELEV_SHADOW);
          if (data >= 32'(num_cols(shadow)) || changing) return 1'b1;
          shadow.elev[col] = int'(data);
        end
      endcase
      return 1'b0;
    endfunction

    // expected pslverr of a read, with the expected data
    function bit read(bit [11:0] addr, output bit [31:0] data);
      int kind = access (addr);
      int index;
      data = '0;
      if (kind == ACCESS_NONE || kind == ACCESS_WO) return 1'b1;

      case (addr)
        REG_MC_MODE_SHADOW: data = 32'(shadow.mode);
        REG_MC_MODE_ACTIVE: data = 32'(active.mode);
        REG_PART_SHADOW: data = 32'(shadow.part);
        REG_PART_ACTIVE: data = 32'(active.part);
        REG_EPOCH_STATUS: begin
          data[2:0] = 3'(STATE_IDLE);
          data[4] = done;
          data[5] = cfg_err;
          data[8] = epoch;
          data[31:16] = 16'(count);
        end
        REG_ERR_STATUS: begin
          data[1:0]  = err_bits;
          data[13:8] = 6'(err_node);
        end
        REG_MESH_INFO: data = mesh_info(shadow);
        default: begin
          if (addr >= REG_LINK_CNT) begin
            index = reg_index(addr, REG_LINK_CNT);
            if (links != null) data = links.cnt[index/8][index%8];
          end else if (addr >= REG_ELEV_ACTIVE) begin
            data = 32'(active.elev[reg_index(addr, REG_ELEV_ACTIVE)]);
          end else begin
            data = 32'(shadow.elev[reg_index(addr, REG_ELEV_SHADOW)]);
          end
        end
      endcase
      return 1'b0;
    endfunction

    // bits of a read that the model can predict at this point
    function bit [31:0] known(bit [11:0] addr);
      if (addr == REG_EPOCH_STATUS && changing) return ~32'hFFFF_0117;
      if (addr >= REG_LINK_CNT && links == null) return '0;
      return '1;
    endfunction

    // the testbench calls this once it has seen DONE after an accepted GO
    function void change_done();
      active = shadow;
      epoch = ~epoch;
      count = (count + 1) % 65536;
      done = 1'b1;
      changing = 1'b0;
    endfunction

    // errors of one cycle must be logged in ascending node order
    function void log_error(int node, bit [1:0] bits);
      if (bits == 2'b00) return;
      if (err_bits == 2'b00) err_node = node;
      err_bits |= bits;
    endfunction
  endclass

endpackage
