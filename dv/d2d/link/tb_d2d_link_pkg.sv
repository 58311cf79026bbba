`timescale 1ns / 1ps

package tb_d2d_link_pkg;

  `include "bn_defs.vh"

  localparam int NODES = 64;
  localparam int KEY_W = 32;
  localparam int NONE = -1;
  localparam int STREAMS = NODES * NODES * NUM_VCC;

  // one router link in the adapter's packing, flit down to vc
  typedef struct packed {
    logic [FLIT_W-1:0] flit;
    logic [NUM_PORTS-1:0] la;
    logic epoch;
    logic tail;
    logic head;
    logic [VC_W-1:0] vc;
  } link_t;

  // a flit owed at an exit of the two routers
  typedef struct {
    link_t link;
    int node;
    int port;
    int stream;
    int stamp;
  } expect_t;

  // results and time
  int checks_passed = 0;
  int checks_failed = 0;
  longint cycle = 0;
  string test_name = "bring-up";

  // the two routers of the column, and the configuration bank of each epoch
  int lower_node = 21;
  int upper_node = 37;
  bn_ref_pkg::cfg_t bank[2];
  int run_epoch = 0;

  // expected flits per source, destination and VC class, in send order
  expect_t streams[STREAMS][$];
  int outstanding = 0;
  int open_stream[NODES][NUM_PORTS][NUM_VC];
  int key_count = 0;
  int delivered = 0;

  // flits that crossed the link, by the node and port where they left
  int crossed[NODES][NUM_PORTS];

  function automatic void fail(string text);
    checks_failed++;
    $error("%s, cycle %0d: %s", test_name, cycle, text);
  endfunction

  function automatic void pass();
    checks_passed++;
  endfunction

  function automatic void check(bit good, string text);
    if (good) pass();
    else fail(text);
  endfunction

  function automatic void check_value(longint seen, longint expected, string what);
    if (seen == expected) pass();
    else fail($sformatf("%s is %0d, expected %0d", what, seen, expected));
  endfunction

  // configuration
  function automatic bn_ref_pkg::cfg_t reset_config();
    return bn_ref_pkg::reset_cfg(4, 4, 4);
  endfunction

  // The columns of partition 0 other than this column's ride its elevator, so traffic from one
  // router to those columns of the other tier crosses the link and leaves on horizontal ports.
  function automatic bn_ref_pkg::cfg_t moved_config();
    bn_ref_pkg::cfg_t moved = reset_config();
    int own = lower_node % 16;
    for (int col = 0; col < 16; col++) begin
      if (bn_ref_pkg::partition_of(moved, col) == bn_ref_pkg::partition_of(moved, own)) begin
        moved.elev[col] = own;
      end
    end
    return moved;
  endfunction

  function automatic logic [4*16-1:0] elev_bits(bn_ref_pkg::cfg_t c);
    logic [4*16-1:0] bits;
    for (int col = 0; col < 16; col++) bits[col*4+:4] = 4'(c.elev[col]);
    return bits;
  endfunction

  function automatic void clear_state();
    foreach (streams[index]) streams[index].delete();
    foreach (open_stream[node, port, vc]) open_stream[node][port][vc] = NONE;
    foreach (crossed[node, port]) crossed[node][port] = 0;
    outstanding = 0;
    bank[0] = reset_config();
    bank[1] = reset_config();
    run_epoch = 0;
  endfunction

  // routing
  function automatic bit crosses(int at, int port);
    return (at == lower_node && port == PORT_U) || (at == upper_node && port == PORT_D);
  endfunction

  function automatic int vc_class(int vc);
    return vc % NUM_VCC;
  endfunction

  function automatic int stream_of(int source, int dest, int vcc);
    return (source * NODES + dest) * NUM_VCC + vcc;
  endfunction

  function automatic logic [MASK_W-1:0] onehot(int node);
    logic [MASK_W-1:0] mask = '0;
    mask[node] = 1'b1;
    return mask;
  endfunction

  function automatic logic [NUM_PORTS-1:0] port_bit(int port);
    logic [NUM_PORTS-1:0] bits = '0;
    bits[port] = 1'b1;
    return bits;
  endfunction

  // lookahead set of a unicast head entering router 'at'
  function automatic logic [NUM_PORTS-1:0] lookahead(int epoch, int at, int dest);
    return port_bit(bn_ref_pkg::out_port(bank[epoch], at, dest));
  endfunction

  // A flit sent at the Local port of source leaves at the first output of the two routers that is
  // not the link between them. Its VC moves to the post-vertical set on the first Z hop.
  function automatic expect_t exit_of(link_t sent, int source, int dest);
    expect_t entry;
    int epoch = int'(sent.epoch);
    int at = source;
    int port = bn_ref_pkg::out_port(bank[epoch], at, dest);
    bit vertical = 1'b0;
    while (crosses(
        at, port
    )) begin
      vertical = 1'b1;
      at = bn_ref_pkg::neighbor(bank[epoch], at, port);
      port = bn_ref_pkg::out_port(bank[epoch], at, dest);
    end
    if (port == PORT_U || port == PORT_D) vertical = 1'b1;
    entry.link   = sent;
    entry.node   = at;
    entry.port   = port;
    entry.stream = stream_of(source, dest, vc_class(int'(sent.vc)));
    entry.stamp  = int'(cycle);
    if (port == PORT_L) begin
      entry.link.vc = VC_W'(vc_class(int'(sent.vc)));
      entry.link.la = '0;
    end else begin
      entry.link.vc = VC_W'(vc_class(int'(sent.vc)) + (vertical ? NUM_VCC : 0));
      if (sent.head) begin
        entry.link.la = lookahead(epoch, bn_ref_pkg::neighbor(bank[epoch], at, port), dest);
      end
    end
    return entry;
  endfunction

  // flits, each with a unique key in its low bits
  function automatic link_t make_head(int source, int dest, int vcc, bit tail);
    link_t link;
    link.flit = {$urandom, $urandom, $urandom, $urandom};
    link.flit[HDR_MASK_HI:HDR_MASK_LO] = onehot(dest);
    link.flit[HDR_SRC_HI:HDR_SRC_LO] = NODE_W'(source);
    link.flit[HDR_CONTACT_HI:HDR_CONTACT_LO] = NODE_W'(dest);
    link.flit[HDR_CLASS_HI:HDR_CLASS_LO] = (vcc == int'(VCC_REQ)) ? CLASS_REQ :
        (vcc == int'(VCC_RSP)) ? CLASS_RSP : CLASS_SNP;
    link.flit[HDR_PHASE] = vcc == int'(VCC_SNP2);
    link.flit[HDR_EPOCH] = run_epoch[0];
    link.flit[KEY_W-1:0] = key_count++;
    link.vc = VC_W'(vcc);
    link.head = 1'b1;
    link.tail = tail;
    link.epoch = run_epoch[0];
    link.la = lookahead(run_epoch, source, dest);
    return link;
  endfunction

  // Some bodies are all zeros or all ones around their key, which is what training words look
  // like on the lanes.
  function automatic link_t make_body(int vcc, bit tail);
    link_t link;
    int style = $urandom % 20;
    link.flit = {$urandom, $urandom, $urandom, $urandom};
    if (style == 0) link.flit = '0;
    if (style == 1) link.flit = '1;
    link.flit[KEY_W-1:0] = key_count++;
    link.vc = VC_W'(vcc);
    link.head = 1'b0;
    link.tail = tail;
    link.epoch = run_epoch[0];
    link.la = NUM_PORTS'($urandom);
    return link;
  endfunction

  // record a flit handed to the Local input of source
  function automatic void expect_flit(link_t sent, int source, int dest);
    expect_t entry = exit_of(sent, source, dest);
    streams[entry.stream].push_back(entry);
    outstanding++;
  endfunction

  function automatic string describe(link_t link);
    return $sformatf(
        "key %0d (%s vc %0d epoch %0d)",
        link.flit[KEY_W-1:0],
        link.head ? (link.tail ? "head-tail" : "head") : (link.tail ? "tail" : "body"),
        link.vc,
        link.epoch
    );
  endfunction

  function automatic bit same_link(link_t got, link_t want);
    if (want.head) return got == want;
    return got.flit == want.flit && got.vc == want.vc && got.head == want.head &&
        got.tail == want.tail && got.epoch == want.epoch;
  endfunction

  // a flit seen on an output of either router that the testbench consumes
  function automatic void check_exit(int node, int port, link_t got);
    int stream;
    int vc = int'(got.vc);
    expect_t want;
    int found = NONE;

    if (got.head) begin
      logic [MASK_W-1:0] mask = got.flit[HDR_MASK_HI:HDR_MASK_LO];
      int dest = NONE;
      for (int n = 0; n < NODES; n++) if (mask[n]) dest = n;
      if ($countones(mask) != 1) begin
        fail($sformatf("node %0d port %0d: head %s has mask %h", node, port, describe(got), mask));
        return;
      end
      if (open_stream[node][port][vc] != NONE) begin
        fail($sformatf("node %0d port %0d: head %s inside another packet", node, port, describe(got)
             ));
      end
      stream = stream_of(int'(got.flit[HDR_SRC_HI:HDR_SRC_LO]), dest, vc_class(vc));
    end else begin
      stream = open_stream[node][port][vc];
      if (stream == NONE) begin
        fail($sformatf("node %0d port %0d: body %s outside a packet", node, port, describe(got)));
        return;
      end
    end
    open_stream[node][port][vc] = got.tail ? NONE : stream;

    if (streams[stream].size() == 0) begin
      fail($sformatf("node %0d port %0d: %s was not sent or came twice", node, port, describe(got)
           ));
      return;
    end
    want = streams[stream][0];
    if (want.link.flit[KEY_W-1:0] != got.flit[KEY_W-1:0]) begin
      for (int i = 1; i < streams[stream].size(); i++) begin
        if (streams[stream][i].link.flit[KEY_W-1:0] == got.flit[KEY_W-1:0]) found = i;
      end
      if (found == NONE) begin
        fail($sformatf(
             "node %0d port %0d: %s was not sent or came twice, %s due",
             node,
             port,
             describe(
                 got
             ),
             describe(
                 want.link
             )
             ));
        return;
      end
      fail($sformatf(
           "node %0d port %0d: %s overtook %s of its stream",
           node,
           port,
           describe(
               got
           ),
           describe(
               want.link
           )
           ));
      want = streams[stream][found];
      streams[stream].delete(found);
    end else begin
      void'(streams[stream].pop_front());
    end
    outstanding--;
    delivered++;
    if (want.stream / (NODES * NUM_VCC) != node) crossed[node][port]++;

    if (node != want.node || port != want.port) begin
      fail($sformatf(
           "%s left node %0d port %0d, expected node %0d port %0d",
           describe(
               got
           ),
           node,
           port,
           want.node,
           want.port
           ));
    end else if (!same_link(got, want.link)) begin
      fail($sformatf(
           "node %0d port %0d: %s differs from what was sent, got %h expected %h",
           node,
           port,
           describe(
               got
           ),
           got,
           want.link
           ));
    end else begin
      pass();
    end
  endfunction

  function automatic void show_crossed();
    foreach (crossed[node, port]) begin
      if (crossed[node][port] != 0) begin
        $display("%0d flits crossed the link and left node %0d port %0d", crossed[node][port],
                 node, port);
      end
    end
  endfunction

  // every flit still owed fails once
  function automatic void report_lost(string what);
    int shown = 0;
    foreach (streams[index]) begin
      while (streams[index].size() > 0) begin
        expect_t lost = streams[index].pop_front();
        if (shown < 20) begin
          fail($sformatf(
               "%s: %s from node %0d to node %0d, sent at cycle %0d, never left node %0d port %0d",
               what,
               describe(
                   lost.link
               ),
               index / (NODES * NUM_VCC),
               (index / NUM_VCC) % NODES,
               lost.stamp,
               lost.node,
               lost.port
               ));
        end else begin
          checks_failed++;
        end
        shown++;
      end
    end
    outstanding = 0;
  endfunction

endpackage
