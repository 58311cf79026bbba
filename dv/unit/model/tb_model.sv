module tb_model;
  import bn_ref_pkg::*;

  int passed = 0;
  int failed = 0;

  function automatic void check(bit condition, string name);
    if (condition) begin
      passed++;
    end else begin
      failed++;
      $display("FAIL %s", name);
    end
  endfunction

  function automatic void check_int(int seen, int expected, string name);
    if (seen == expected) begin
      passed++;
    end else begin
      failed++;
      $display("FAIL %s: %0d, expected %0d", name, seen, expected);
    end
  endfunction

  function automatic bit [63:0] mask_of(int nodes[$]);
    bit [63:0] mask = '0;
    foreach (nodes[i]) mask[nodes[i]] = 1'b1;
    return mask;
  endfunction

  function automatic void check_plan(cfg_t c, int src, bit [63:0] mask, int contacts[$],
                                     bit [63:0] shares[$], string name);
    copy_t copies[$];
    plan(c, src, mask, copies);
    check_int(copies.size(), contacts.size(), {name, " copies"});
    foreach (contacts[i]) begin
      if (i >= copies.size()) break;
      check_int(copies[i].contact, contacts[i], $sformatf("%s contact %0d", name, i));
      check(copies[i].share == shares[i], $sformatf("%s share %0d", name, i));
    end
  endfunction

  function automatic int sum_port(bn_link_model links, int p);
    int total = 0;
    for (int n = 0; n < MAX_NODES; n++) total += links.cnt[n][p];
    return total;
  endfunction

  // worked example
  localparam int EXAMPLE_SOURCE = 45;
  bit [63:0] example_mask;

  task automatic test_geometry();
    cfg_t c = reset_cfg(4, 4, 4);
    cfg_t compact = reset_cfg(2, 2, 2);

    check_int(node_id(c, 1, 3, 2), 45, "node_id 4x4x4");
    check_int(node_x(c, 45), 1, "node_x");
    check_int(node_y(c, 45), 3, "node_y");
    check_int(node_tier(c, 45), 2, "node_tier");
    check_int(node_col(c, 45), 13, "node_col");
    check_int(node_id(compact, 1, 0, 1), 5, "node_id 2x2x2");
    check_int(node_y(compact, 6), 1, "node_y 2x2x2");
    check_int(node_tier(compact, 6), 1, "node_tier 2x2x2");

    check_int(c.mode, MODE_TREE, "reset mode");
    check_int(c.part, PART_QUAD, "reset partitions");
    check_int(c.elev[6], 6, "reset elevator");

    check_int(num_counters(c), 352, "counters at 4x4x4");
    check(!port_exists(c, 3, PORT_EAST), "no East at x=3");
    check(!port_exists(c, 63, PORT_UP), "no Up on the top tier");
    check(port_exists(c, 0, PORT_NORTH), "North at y=0");
    check_int(int'(link_cnt_addr(63, 6)), 'hFF8, "LINK_CNT[63][6] address");
    check_int(int'(elev_shadow_addr(15)), 'h07C, "ELEV_SHADOW[15] address");
    check_int(mesh_info(compact), 32'h222, "MESH_INFO 2x2x2");
  endtask

  task automatic test_partitions();
    cfg_t c = reset_cfg(4, 4, 4);
    cfg_t compact = reset_cfg(2, 2, 2);

    check_int(partition_of(c, 13), 2, "QUAD col 13");
    check_int(partition_of(c, 6), 1, "QUAD col 6");
    check_int(partition_of(c, 15), 3, "QUAD col 15");
    check_int(partition_of(c, 4), 0, "QUAD col 4");
    c.part = PART_HALF;
    check_int(partition_of(c, 13), 0, "HALF col 13");
    check_int(partition_of(c, 2), 1, "HALF col 2");
    c.part = PART_ONE;
    check_int(partition_of(c, 15), 0, "ONE col 15");

    check_int(partition_of(compact, 1), 1, "2x2x2 QUAD col 1");
    check_int(partition_of(compact, 2), 2, "2x2x2 QUAD col 2");
    check_int(partition_of(compact, 3), 3, "2x2x2 QUAD col 3");
    compact.part = PART_HALF;
    check_int(partition_of(compact, 2), 0, "2x2x2 HALF col 2");
    check_int(partition_of(compact, 3), 1, "2x2x2 HALF col 3");
  endtask

  task automatic test_planner();
    cfg_t c = reset_cfg(4, 4, 4);
    cfg_t compact = reset_cfg(2, 2, 2);
    int no_contacts[$];
    bit [63:0] no_shares[$];

    check_plan(
        c, EXAMPLE_SOURCE, example_mask, '{32, 22, 45, 63},
        '{mask_of('{5, 32}), mask_of('{2, 3, 22, 23, 51}), mask_of('{9, 12}), mask_of('{63})},
        "example QUAD");

    // tiers 1 and 3 tie on count and distance here, so the lower one wins
    c.part = PART_HALF;
    check_plan(c, EXAMPLE_SOURCE, example_mask, '{45, 22},
               '{mask_of('{5, 9, 12, 32}), mask_of('{2, 3, 22, 23, 51, 63})}, "example HALF");

    c.part = PART_ONE;
    check_plan(c, EXAMPLE_SOURCE, example_mask, '{45}, '{example_mask}, "example ONE");

    c.part = PART_QUAD;
    check_plan(c, 0, mask_of('{22, 19}), '{19}, '{mask_of('{19, 22})}, "contact distance tie");
    check_plan(c, 0, mask_of('{58, 63, 15}), '{58}, '{mask_of('{15, 58, 63})},
               "most destinations beat the source tier");
    check_plan(c, 0, mask_of('{1, 16}), '{0}, '{mask_of('{1, 16})},
               "own partition without the source");
    check_plan(c, 40, mask_of('{2, 50}), '{50}, '{mask_of('{2, 50})}, "tier tie to nearest");
    check_plan(c, 0, '1, '{0, 2, 8, 10},
               '{
                   64'h0033_0033_0033_0033,
                   64'h00CC_00CC_00CC_00CC,
                   64'h3300_3300_3300_3300,
                   64'hCC00_CC00_CC00_CC00
               },
               "broadcast QUAD");
    check_plan(c, 5, '0, no_contacts, no_shares, "empty mask");

    check_plan(compact, 0, 64'hFF, '{0, 1, 2, 3}, '{64'h11, 64'h22, 64'h44, 64'h88}, "2x2x2 QUAD");
    check_plan(compact, 7, 64'h0000_0000_0000_0111, '{4}, '{64'h11},
               "2x2x2 out-of-mesh bits ignored");
  endtask

  task automatic test_routing();
    cfg_t c = reset_cfg(4, 4, 4);

    check_int(hops(c, 0, 63), 9, "H 0->63");
    check_int(hops(c, 45, 2), 6, "H 45->2");
    check_int(hops(c, 5, 5), 0, "H 5->5");
    check_int(hops(c, 0, 3), 3, "H 0->3");
    check_int(hops(c, 63, 0), 9, "H 63->0");
    check_int(zero_load_latency(c, CLS_REQ, 0, 63, 1'b0), 40, "latency REQ 0->63");
    check_int(zero_load_latency(c, CLS_RSP, 0, 63, 1'b1), 44, "latency line RSP 0->63");
    check_int(zero_load_latency(c, CLS_REQ, 9, 9, 1'b0), 4, "latency to self");

    check_int(out_port(c, 0, 63), PORT_EAST, "0->63 leaves East");
    check_int(out_port(c, 3, 63), PORT_NORTH, "0->63 turns North");
    check_int(out_port(c, 15, 63), PORT_UP, "0->63 goes Up");
    check_int(out_port(c, 63, 0), PORT_WEST, "63->0 leaves West");
    check_int(out_port(c, 60, 0), PORT_SOUTH, "63->0 turns South");
    check_int(out_port(c, 48, 0), PORT_DOWN, "63->0 goes Down");
    check_int(out_port(c, 7, 7), PORT_LOCAL, "local");

    // column 6 served by column 7
    c.elev[6] = 7;
    check(cfg_valid(c), "ELEV[6]=7 passes the check");
    check_int(hops(c, 0, 22), 6, "H 0->22 via column 7");
    check_int(hops(c, 6, 54), 5, "H 6->54 via column 7");
    check_int(hops(c, 6, 55), 4, "H 6->55");
    check_int(hops(c, 0, 6), 3, "H 0->6 on one tier");
    check_int(hops(c, 22, 0), 4, "H 22->0 unaffected");
    check_int(out_port(c, 6, 54), PORT_EAST, "6->54 leaves East");
    check_int(out_port(c, 7, 54), PORT_UP, "6->54 goes Up at 7");
    check_int(out_port(c, 55, 54), PORT_WEST, "6->54 turns West on tier 3");
    check_int(out_port(c, 38, 54), PORT_EAST, "38->54 leaves its own column");

    check(branch_mask(c, 45, example_mask, PORT_EAST) == mask_of('{2, 3, 22, 23, 51, 63}),
          "branch East at 45");
    check(branch_mask(c, 45, example_mask, PORT_WEST) == mask_of('{12, 32}), "branch West at 45");
    check(branch_mask(c, 45, example_mask, PORT_SOUTH) == mask_of('{5, 9}), "branch South at 45");
  endtask

  task automatic test_go_check();
    cfg_t c = reset_cfg(4, 4, 4);
    cfg_t compact = reset_cfg(2, 2, 2);

    check(cfg_valid(c), "reset configuration");
    c.elev[6] = 8;
    check(!cfg_valid(c), "elevator in another partition");
    c.elev[6] = 7;
    c.elev[7] = 6;
    check(!cfg_valid(c), "elevator that does not serve itself");
    c = reset_cfg(4, 4, 4);
    c.elev[1] = 2;
    check(!cfg_valid(c), "ELEV[1]=2 under QUAD");
    c.part = PART_HALF;
    check(!cfg_valid(c), "ELEV[1]=2 under HALF");
    c.part = PART_ONE;
    check(cfg_valid(c), "ELEV[1]=2 under ONE");
    c = reset_cfg(4, 4, 4);
    c.part = PART_HALF;
    c.elev[0] = 1;
    check(cfg_valid(c), "ELEV[0]=1 under HALF");
    c = reset_cfg(4, 4, 4);
    c.elev[5] = 16;
    check(!cfg_valid(c), "elevator beyond the columns");
    c = reset_cfg(4, 4, 4);
    c.mode = 3;
    check(!cfg_valid(c), "mode 3");
    c = reset_cfg(4, 4, 4);
    c.part = 3;
    check(!cfg_valid(c), "partition encoding 3");

    compact.elev[0] = 1;
    check(!cfg_valid(compact), "2x2x2 ELEV[0]=1 under QUAD");
    compact.part = PART_HALF;
    check(!cfg_valid(compact), "2x2x2 ELEV[0]=1 under HALF");
    compact.part = PART_ONE;
    check(cfg_valid(compact), "2x2x2 ELEV[0]=1 under ONE");
    compact.elev[0] = 4;
    check(!cfg_valid(compact), "2x2x2 elevator beyond the columns");
  endtask

  task automatic test_links();
    cfg_t c = reset_cfg(4, 4, 4);
    cfg_t compact = reset_cfg(2, 2, 2);
    bn_link_model links = new();
    int route_nodes[$] = '{0, 1, 2, 3, 7, 11, 15, 31, 47, 63};
    int route_ports[$] = '{1, 1, 1, 3, 3, 3, 5, 5, 5, 0};
    bit on_route;
    bit route_ok = 1'b1;

    // REQ 0 -> 63
    links.add(c, CLS_REQ, 0, '0, 63, 1'b0);
    check_int(int'(links.total()), 10, "REQ 0->63 total");
    for (int n = 0; n < 64; n++) begin
      for (int p = 0; p < NUM_PORTS; p++) begin
        on_route = 1'b0;
        foreach (route_nodes[i]) if (route_nodes[i] == n && route_ports[i] == p) on_route = 1'b1;
        if (links.cnt[n][p] != (on_route ? 1 : 0)) route_ok = 1'b0;
      end
    end
    check(route_ok, "REQ 0->63 ports");

    links.clear();
    links.add(c, CLS_RSP, 0, '0, 63, 1'b1);
    check_int(int'(links.total()), 50, "line RSP 0->63 total");
    check_int(links.cnt[15][PORT_UP], 5, "line RSP 0->63 at 15 Up");
    links.clear();
    links.add(c, CLS_RSP, 0, '0, 63, 1'b0);
    check_int(int'(links.total()), 10, "short RSP 0->63 total");
    links.clear();
    links.add(c, CLS_REQ, 5, '0, 5, 1'b1);
    check_int(int'(links.total()), 1, "REQ to self total");
    check_int(links.cnt[5][PORT_LOCAL], 1, "REQ to self Local");
    links.clear();
    links.add(compact, CLS_REQ, 0, '0, 9, 1'b0);
    links.add(compact, CLS_SNP, 0, 64'hFF00, 0, 1'b0);
    check_int(int'(links.total()), 0, "dropped sends count nothing");

    // tree broadcast from 0
    links.clear();
    links.add(c, CLS_SNP, 0, '1, 0, 1'b0);
    check_int(int'(links.total()), 127, "tree broadcast total");
    check_int(sum_port(links, PORT_LOCAL), 64, "tree broadcast Locals");
    check(links.cnt[37][PORT_LOCAL] == 1 && links.cnt[63][PORT_LOCAL] == 1, "tree Local once");
    check_int(sum_port(links, PORT_UP), 48, "tree broadcast Up");
    check_int(sum_port(links, PORT_DOWN) + sum_port(links, PORT_WEST) + sum_port(links, PORT_SOUTH),
              0, "tree broadcast never turns back");
    check_int(sum_port(links, PORT_EAST), 3, "tree broadcast East");

    // serial broadcast from 0
    links.clear();
    c.mode = MODE_SERIAL;
    links.add(c, CLS_SNP, 0, '1, 0, 1'b0);
    check_int(int'(links.total()), 352, "serial broadcast total");
    check_int(links.cnt[0][PORT_EAST], 48, "serial broadcast 0 East");
    check_int(links.cnt[0][PORT_NORTH], 12, "serial broadcast 0 North");
    check_int(links.cnt[0][PORT_UP], 3, "serial broadcast 0 Up");
    check_int(links.cnt[0][PORT_LOCAL], 1, "serial broadcast 0 Local");

    // column-partition broadcast from 0
    links.clear();
    c.mode = MODE_CP;
    links.add(c, CLS_SNP, 0, '1, 0, 1'b0);
    check_int(int'(links.total()), 136, "CP broadcast total");
    check_int(links.cnt[0][PORT_LOCAL], 2, "CP broadcast source Local");
    check_int(links.cnt[10][PORT_LOCAL], 2, "CP broadcast contact Local");
    check_int(links.cnt[5][PORT_LOCAL], 1, "CP broadcast plain Local");
    check_int(links.cnt[0][PORT_EAST], 3, "CP broadcast 0 East");
    check_int(links.cnt[0][PORT_NORTH], 2, "CP broadcast 0 North");

    // worked example in every mode
    links.clear();
    c.mode = MODE_TREE;
    links.add(c, CLS_SNP, EXAMPLE_SOURCE, example_mask, 0, 1'b0);
    check_int(int'(links.total()), 38, "example TREE total");
    check_int(links.cnt[45][PORT_LOCAL], 0, "example TREE source Local");
    check_int(links.cnt[47][PORT_SOUTH], 1, "example TREE 47 South");
    check_int(links.cnt[35][PORT_UP], 1, "example TREE 35 Up");
    check_int(links.cnt[19][PORT_DOWN], 1, "example TREE 19 Down");
    check_int(links.cnt[19][PORT_UP], 0, "example TREE 19 Up");

    links.clear();
    c.mode = MODE_SERIAL;
    links.add(c, CLS_SNP, EXAMPLE_SOURCE, example_mask, 0, 1'b0);
    check_int(int'(links.total()), 55, "example SERIAL total");
    check_int(links.cnt[45][PORT_EAST], 6, "example SERIAL 45 East");

    links.clear();
    c.mode = MODE_CP;
    links.add(c, CLS_SNP, EXAMPLE_SOURCE, example_mask, 0, 1'b0);
    check_int(int'(links.total()), 42, "example CP total");
    check_int(links.cnt[45][PORT_LOCAL], 1, "example CP source Local");
    check_int(links.cnt[22][PORT_LOCAL], 2, "example CP contact 22 Local");
    check_int(links.cnt[63][PORT_LOCAL], 2, "example CP contact 63 Local");
    check_int(links.cnt[2][PORT_LOCAL], 1, "example CP 2 Local");

    // 2x2x2
    links.clear();
    links.add(compact, CLS_SNP, 0, 64'hFF, 0, 1'b0);
    check_int(int'(links.total()), 15, "2x2x2 tree broadcast total");
    check_int(sum_port(links, PORT_LOCAL), 8, "2x2x2 tree broadcast Locals");

    // branches that part and meet again under a remapped map
    c = reset_cfg(4, 4, 4);
    c.part = PART_ONE;
    c.elev[7] = 4;
    c.elev[6] = 5;
    check(cfg_valid(c), "ONE with ELEV[7]=4, ELEV[6]=5 passes the check");
    links.clear();
    links.add(c, CLS_SNP, 0, mask_of('{22, 23}), 0, 1'b0);
    check_int(int'(links.total()), 11, "remapped TREE 0->{22,23} total");
    check_int(links.cnt[21][PORT_EAST], 2, "remapped TREE 21 East carries both branches");
    check_int(links.cnt[22][PORT_EAST], 1, "remapped TREE 22 East");
    check_int(links.cnt[0][PORT_EAST], 1, "remapped TREE 0 East");
    check_int(links.cnt[0][PORT_NORTH], 1, "remapped TREE 0 North");
    check_int(links.cnt[5][PORT_UP] + links.cnt[4][PORT_UP], 2, "remapped TREE Up links");

    c.mode = MODE_CP;
    links.clear();
    links.add(c, CLS_SNP, 0, mask_of('{22, 23}), 0, 1'b0);
    check_int(int'(links.total()), 12, "remapped CP self contact total");
    check_int(links.cnt[0][PORT_LOCAL], 1, "remapped CP self contact Local");
    check_int(links.cnt[21][PORT_EAST], 2, "remapped CP 21 East");

    // phase-2 tree of a distant contact, parting at 2 and meeting at 22
    c = reset_cfg(4, 4, 4);
    c.mode = MODE_CP;
    c.part = PART_HALF;
    c.elev[10] = 6;
    c.elev[14] = 2;
    check(cfg_valid(c), "HALF with ELEV[10]=6, ELEV[14]=2 passes the check");
    check_plan(c, 0, mask_of('{3, 15, 26, 30}), '{3}, '{mask_of('{3, 15, 26, 30})},
               "remapped HALF contact");
    links.clear();
    links.add(c, CLS_SNP, 0, mask_of('{3, 15, 26, 30}), 0, 1'b0);
    check_int(int'(links.total()), 19, "remapped CP phase-2 total");
    check_int(links.cnt[22][PORT_NORTH], 2, "remapped CP 22 North carries both branches");
    check_int(links.cnt[26][PORT_NORTH], 1, "remapped CP 26 North");
    check_int(links.cnt[3][PORT_LOCAL], 2, "remapped CP contact Local");
    check_int(links.cnt[2][PORT_NORTH] + links.cnt[2][PORT_UP], 2, "remapped CP parting at 2");
    check_int(links.cnt[6][PORT_UP], 1, "remapped CP 6 Up");
    c.mode = MODE_TREE;
    links.clear();
    links.add(c, CLS_SNP, 3, mask_of('{3, 15, 26, 30}), 0, 1'b0);
    check_int(int'(links.total()), 15, "remapped TREE from 3 total");

    // saturation
    links.clear();
    links.cnt[4][PORT_LOCAL] = 32'hFFFF_FFFE;
    links.add(c, CLS_RSP, 4, '0, 4, 1'b1);
    check(links.cnt[4][PORT_LOCAL] == 32'hFFFF_FFFF, "counter saturates");
  endtask

  task automatic test_scoreboard();
    cfg_t c = reset_cfg(4, 4, 4);
    cfg_t compact = reset_cfg(2, 2, 2);
    bn_scoreboard board = new(c);
    bit [511:0] line_data;

    board.log_only = 1'b1;
    for (int i = 0; i < 16; i++) line_data[32*i+:32] = 32'h1000_0000 + i;

    // clean unicast
    board.sent(CLS_REQ, 0, '0, 5, 8'h11, 40'h12_3456_7890, 1'b0, '0, 10);
    check_int(board.outstanding(), 1, "one copy outstanding");
    board.received(CLS_REQ, 5, 0, 8'h11, 40'h12_3456_7890, 1'b0, '0, 30);
    check_int(board.errors, 0, "clean delivery");
    check_int(board.outstanding(), 0, "nothing outstanding");
    check_int(int'(board.last_latency), 20, "latency recorded");

    // duplicate
    board.received(CLS_REQ, 5, 0, 8'h11, 40'h12_3456_7890, 1'b0, '0, 31);
    check_int(board.err_duplicate, 1, "duplicate reported");

    // unexpected node and class
    board.sent(CLS_REQ, 1, '0, 6, 8'h22, 40'h1, 1'b0, '0, 40);
    board.received(CLS_REQ, 7, 1, 8'h22, 40'h1, 1'b0, '0, 60);
    check_int(board.err_unexpected, 1, "wrong node reported");
    board.received(CLS_RSP, 6, 1, 8'h22, 40'h1, 1'b0, '0, 60);
    check_int(board.err_unexpected, 2, "wrong class reported");
    board.received(CLS_REQ, 6, 1, 8'h22, 40'h1, 1'b0, '0, 61);
    check_int(board.outstanding(), 0, "right copy still matches");

    // reordered
    board.sent(CLS_REQ, 3, '0, 4, 8'h01, 40'h100, 1'b0, '0, 100);
    board.sent(CLS_REQ, 3, '0, 4, 8'h02, 40'h100, 1'b0, '0, 101);
    board.received(CLS_REQ, 4, 3, 8'h02, 40'h100, 1'b0, '0, 110);
    check_int(board.err_order, 1, "REQ reorder reported");
    board.received(CLS_REQ, 4, 3, 8'h01, 40'h100, 1'b0, '0, 111);
    check_int(board.err_order, 1, "late copy itself not reported again");

    // different sources are unordered
    board.sent(CLS_RSP, 1, '0, 4, 8'h05, 40'h200, 1'b0, '0, 120);
    board.sent(CLS_RSP, 2, '0, 4, 8'h06, 40'h200, 1'b0, '0, 121);
    board.received(CLS_RSP, 4, 2, 8'h06, 40'h200, 1'b0, '0, 130);
    board.received(CLS_RSP, 4, 1, 8'h05, 40'h200, 1'b0, '0, 131);
    check_int(board.err_order, 1, "different sources in any order");

    // classes are unordered against each other
    board.sent(CLS_REQ, 8, '0, 9, 8'h07, 40'h300, 1'b0, '0, 140);
    board.sent(CLS_RSP, 8, '0, 9, 8'h08, 40'h300, 1'b0, '0, 141);
    board.received(CLS_RSP, 9, 8, 8'h08, 40'h300, 1'b0, '0, 150);
    board.received(CLS_REQ, 9, 8, 8'h07, 40'h300, 1'b0, '0, 151);
    check_int(board.err_order, 1, "different classes in any order");

    // snoop order only in TREE mode
    board.sent(CLS_SNP, 10, 64'h1 << 11, 0, 8'h09, 40'h400, 1'b0, '0, 160);
    board.sent(CLS_SNP, 10, 64'h1 << 11, 0, 8'h0A, 40'h400, 1'b0, '0, 161);
    board.received(CLS_SNP, 11, 10, 8'h0A, 40'h400, 1'b0, '0, 170);
    board.received(CLS_SNP, 11, 10, 8'h09, 40'h400, 1'b0, '0, 171);
    check_int(board.err_order, 2, "TREE snoop reorder reported");
    c.mode = MODE_CP;
    board.set_cfg(c);
    board.sent(CLS_SNP, 10, 64'h1 << 11, 0, 8'h0B, 40'h400, 1'b0, '0, 180);
    board.sent(CLS_SNP, 10, 64'h1 << 11, 0, 8'h0C, 40'h400, 1'b0, '0, 181);
    board.received(CLS_SNP, 11, 10, 8'h0C, 40'h400, 1'b0, '0, 190);
    board.received(CLS_SNP, 11, 10, 8'h0B, 40'h400, 1'b0, '0, 191);
    check_int(board.err_order, 2, "CP snoops in any order");
    c.mode = MODE_TREE;
    board.set_cfg(c);

    // multicast with the source in its mask
    board.sent(CLS_SNP, EXAMPLE_SOURCE, example_mask | (64'h1 << EXAMPLE_SOURCE), 0, 8'h0D, 40'h500,
               1'b0, '0, 200);
    check_int(board.outstanding(), 11, "eleven copies expected");
    for (int n = 0; n < 64; n++) begin
      if (example_mask[n] || n == EXAMPLE_SOURCE) begin
        board.received(CLS_SNP, n, EXAMPLE_SOURCE, 8'h0D, 40'h500, 1'b0, '0, 240);
      end
    end
    check_int(board.outstanding(), 0, "every masked node served");
    board.received(CLS_SNP, 0, EXAMPLE_SOURCE, 8'h0D, 40'h500, 1'b0, '0, 241);
    check_int(board.err_unexpected, 3, "copy to an unmasked node reported");

    // line payload
    board.sent(CLS_RSP, 7, '0, 40, 8'h0E, 40'h600, 1'b1, line_data, 300);
    board.received(CLS_RSP, 40, 7, 8'h0E, 40'h600, 1'b1, line_data ^ (512'h1 << 300), 330);
    check_int(board.err_payload, 1, "corrupt line reported");
    check_int(board.outstanding(), 0, "corrupt copy consumed");
    board.sent(CLS_RSP, 7, '0, 40, 8'h0F, 40'h600, 1'b1, line_data, 340);
    board.received(CLS_RSP, 40, 7, 8'h0F, 40'h600, 1'b0, '0, 370);
    check_int(board.err_payload, 2, "missing line flag reported");
    board.sent(CLS_RSP, 7, '0, 40, 8'h10, 40'h600, 1'b0, line_data, 380);
    board.received(CLS_RSP, 40, 7, 8'h10, 40'h600, 1'b0, ~line_data, 400);
    check_int(board.err_payload, 2, "data of a short RSP ignored");

    // missing
    board.sent(CLS_REQ, 1, '0, 2, 8'h12, 40'h700, 1'b0, '0, 500);
    check_int(board.outstanding(), 1, "missing copy outstanding");
    board.check_done();
    check_int(board.err_missing, 1, "missing copy reported");

    // zero-load latency
    board.drop_all();
    check_int(board.outstanding(), 0, "drop_all forgets");
    board.check_latency = 1'b1;
    board.sent(CLS_REQ, 0, '0, 63, 8'h13, 40'h800, 1'b0, '0, 1000);
    board.received(CLS_REQ, 63, 0, 8'h13, 40'h800, 1'b0, '0, 1040);
    board.sent(CLS_RSP, 0, '0, 63, 8'h14, 40'h800, 1'b1, line_data, 1100);
    board.received(CLS_RSP, 63, 0, 8'h14, 40'h800, 1'b1, line_data, 1144);
    check_int(board.err_latency, 0, "zero-load latency met");
    board.sent(CLS_REQ, 0, '0, 63, 8'h15, 40'h800, 1'b0, '0, 1200);
    board.received(CLS_REQ, 63, 0, 8'h15, 40'h800, 1'b0, '0, 1241);
    check_int(board.err_latency, 1, "late delivery reported");
    check_int(int'(board.max_latency), 44, "max latency");

    // smaller mesh drops out-of-mesh targets
    board.set_cfg(compact);
    board.check_latency = 1'b0;
    board.sent(CLS_REQ, 0, '0, 9, 8'h16, 40'h900, 1'b0, '0, 1300);
    board.sent(CLS_SNP, 0, 64'hFF00, 0, 8'h17, 40'h900, 1'b0, '0, 1301);
    check_int(board.outstanding(), 0, "out-of-mesh sends dropped");
    board.sent(CLS_SNP, 0, 64'h0181, 0, 8'h18, 40'h900, 1'b0, '0, 1302);
    check_int(board.outstanding(), 2, "out-of-mesh bits ignored");
    check_int(board.dropped, 2, "dropped sends counted");

    check_int(board.errors,
              board.err_unexpected + board.err_duplicate + board.err_order +
              board.err_payload + board.err_missing + board.err_latency,
              "error total");
  endtask

  // walk every route and compare it with H
  function automatic void check_routes(cfg_t c, string name);
    int at;
    int p;
    int steps;
    int bad_length = 0;
    int bad_port = 0;
    int retired = 0;
    for (int s = 0; s < num_nodes(c); s++) begin
      for (int d = 0; d < num_nodes(c); d++) begin
        at = s;
        steps = 0;
        p = out_port(c, at, d);
        while (p != PORT_LOCAL && steps <= MAX_NODES) begin
          if (!port_exists(c, at, p)) bad_port++;
          if ((p == PORT_UP || p == PORT_DOWN) && c.elev[node_col(c, at)] != node_col(c, at)) begin
            retired++;
          end
          at = neighbor(c, at, p);
          steps++;
          p = out_port(c, at, d);
        end
        if (at != d || steps != hops(c, s, d)) bad_length++;
      end
    end
    check_int(bad_length, 0, {name, ": routes that end elsewhere or differ from H"});
    check_int(bad_port, 0, {name, ": hops through missing ports"});
    check_int(retired, 0, {name, ": hops on retired vertical links"});
  endfunction

  task automatic test_consistency();
    cfg_t c = reset_cfg(4, 4, 4);
    cfg_t compact = reset_cfg(2, 2, 2);

    check_routes(c, "4x4x4 reset map");
    c.elev[6]  = 7;
    c.elev[10] = 15;
    c.elev[11] = 15;
    c.elev[14] = 15;
    c.elev[0]  = 5;
    check(cfg_valid(c), "remapped QUAD passes the check");
    check_routes(c, "4x4x4 QUAD remapped");
    c = reset_cfg(4, 4, 4);
    c.part = PART_ONE;
    for (int col = 0; col < 16; col++) c.elev[col] = 9;
    check(cfg_valid(c), "one elevator for the whole tier passes the check");
    check_routes(c, "4x4x4 single elevator");
    check_routes(compact, "2x2x2 reset map");
    compact.part = PART_HALF;
    compact.elev[0] = 2;
    compact.elev[3] = 1;
    check(cfg_valid(compact), "2x2x2 HALF remapped passes the check");
    check_routes(compact, "2x2x2 HALF remapped");
  endtask

  task automatic test_registers();
    bn_reg_model regs = new(4, 4, 4);
    bn_reg_model compact = new(2, 2, 2);
    bn_link_model links = new();
    bit [31:0] data;
    int mapped;

    // reset values
    check(!regs.read(REG_MC_MODE_SHADOW, data) && data == 0, "MC_MODE_SHADOW reset");
    check(!regs.read(REG_PART_SHADOW, data) && data == 2, "PART_SHADOW reset");
    check(!regs.read(REG_PART_ACTIVE, data) && data == 2, "PART_ACTIVE reset");
    check(!regs.read(REG_EPOCH_STATUS, data) && data == 32'h10, "EPOCH_STATUS reset");
    check(!regs.read(REG_ERR_STATUS, data) && data == 0, "ERR_STATUS reset");
    check(!regs.read(REG_MESH_INFO, data) && data == 32'h444, "MESH_INFO 4x4x4");
    check(!regs.read(elev_shadow_addr(6), data) && data == 6, "ELEV_SHADOW[6] reset");
    check(!regs.read(elev_active_addr(15), data) && data == 15, "ELEV_ACTIVE[15] reset");

    // error responses
    check(regs.write(REG_PART_SHADOW, 3), "PART 3 refused");
    check(regs.write(REG_MC_MODE_SHADOW, 3), "MC_MODE 3 refused");
    check(regs.write(REG_MC_MODE_SHADOW, 32'h5), "bit above MC_MODE refused");
    check(regs.write(REG_MC_MODE_ACTIVE, 1), "write to MC_MODE_ACTIVE refused");
    check(regs.write(REG_MESH_INFO, 0), "write to MESH_INFO refused");
    check(regs.read(REG_EPOCH_CMD, data), "read of EPOCH_CMD refused");
    check(regs.read(REG_CNT_CTRL, data), "read of CNT_CTRL refused");
    check(regs.write(REG_CNT_CTRL, 2), "CNT_CTRL 2 refused");
    check(regs.write(REG_EPOCH_CMD, 2), "EPOCH_CMD 2 refused");
    check(regs.write(12'h002, 0), "unaligned address refused");
    check(regs.read(12'h024, data), "0x024 unmapped");
    check(regs.read(12'h0C0, data), "0x0C0 unmapped");
    check(regs.read(12'h7FC, data), "0x7FC unmapped");
    check(regs.write(elev_shadow_addr(3), 16), "elevator 16 refused");
    check(regs.read(link_cnt_addr(3, PORT_EAST), data), "LINK_CNT[3][East] unmapped");
    check(regs.read(link_cnt_addr(0, 7), data), "LINK_CNT port 7 unmapped");
    check(!regs.read(link_cnt_addr(0, PORT_EAST), data), "LINK_CNT[0][East] mapped");
    check(compact.read(elev_shadow_addr(4), data), "2x2x2 ELEV_SHADOW[4] unmapped");
    check(compact.write(elev_shadow_addr(1), 4), "2x2x2 elevator 4 refused");
    check(!compact.read(REG_MESH_INFO, data) && data == 32'h222, "MESH_INFO 2x2x2");
    check(!regs.read(REG_PART_SHADOW, data) && data == 2, "refused writes change nothing");

    mapped = 0;
    for (int addr = 'h800; addr < 'h1000; addr += 4)
      mapped += (regs.access(12'(addr)) == ACCESS_RO);
    check_int(mapped, 352, "LINK_CNT registers at 4x4x4");
    mapped = 0;
    for (int addr = 'h800; addr < 'h1000; addr += 4) begin
      mapped += (compact.access(12'(addr)) == ACCESS_RO);
    end
    check_int(mapped, 32, "LINK_CNT registers at 2x2x2");

    // GO check and change
    check(!regs.write(REG_PART_SHADOW, 1), "PART_SHADOW HALF");
    check(!regs.read(REG_PART_SHADOW, data) && data == 1, "PART_SHADOW reads HALF");
    check(!regs.read(REG_PART_ACTIVE, data) && data == 2, "PART_ACTIVE unchanged");
    check(!regs.write(elev_shadow_addr(6), 8), "ELEV_SHADOW[6] = 8 written");
    check(regs.write(REG_EPOCH_CMD, 1), "GO with a bad map refused");
    check(!regs.read(REG_EPOCH_STATUS, data) && data == 32'h30, "CFG_ERR set");
    check(!regs.write(elev_shadow_addr(6), 7), "ELEV_SHADOW[6] = 7 written");
    check(!regs.write(REG_MC_MODE_SHADOW, MODE_CP), "MC_MODE_SHADOW CP written");
    check(!regs.write(REG_EPOCH_CMD, 1), "GO accepted");
    check(!regs.read(REG_EPOCH_STATUS, data) && (data & regs.known(REG_EPOCH_STATUS)) == 0,
          "CFG_ERR cleared by GO");
    check(regs.write(REG_PART_SHADOW, 2), "shadow write during a change refused");
    check(regs.write(elev_shadow_addr(1), 1), "ELEV write during a change refused");
    check(regs.write(REG_EPOCH_CMD, 1), "GO during a change refused");
    check(!regs.write(REG_CNT_CTRL, 1), "CNT_CTRL during a change accepted");
    regs.change_done();
    check(!regs.read(REG_EPOCH_STATUS, data) && data == 32'h0001_0110,
          "EPOCH_STATUS after a change");
    check(!regs.read(REG_MC_MODE_ACTIVE, data) && data == MODE_CP, "MC_MODE_ACTIVE after a change");
    check(!regs.read(REG_PART_ACTIVE, data) && data == PART_HALF, "PART_ACTIVE after a change");
    check(!regs.read(elev_active_addr(6), data) && data == 7, "ELEV_ACTIVE[6] after a change");

    // error log
    regs.log_error(9, 2'b10);
    regs.log_error(3, 2'b01);
    check(!regs.read(REG_ERR_STATUS, data) && data == 32'h0903, "first error names NODE");
    check(!regs.write(REG_ERR_STATUS, 32'hFFFF_FF02), "ERR_STATUS clear accepted");
    check(!regs.read(REG_ERR_STATUS, data) && data == 32'h0901, "NODE kept while a bit is set");
    check(!regs.write(REG_ERR_STATUS, 1), "ERR_STATUS clear of bit 0");
    check(!regs.read(REG_ERR_STATUS, data) && data == 0, "NODE reads zero when clear");
    regs.log_error(12, 2'b01);
    regs.log_error(20, 2'b01);
    check(!regs.read(REG_ERR_STATUS, data) && data == 32'h0C01, "NODE of the first new error");

    check(send_errors(regs.shadow, CLS_SNP, '0, 0) == 2'b01, "empty mask");
    check(send_errors(regs.shadow, CLS_SNP, '1, 0) == 2'b00, "full mask at 4x4x4");
    check(send_errors(compact.shadow, CLS_SNP, 64'h100, 0) == 2'b11, "only out-of-mesh bits");
    check(send_errors(compact.shadow, CLS_SNP, 64'h101, 0) == 2'b10, "some out-of-mesh bits");
    check(send_errors(compact.shadow, CLS_REQ, '0, 8) == 2'b10, "REQ beyond the mesh");
    check(send_errors(compact.shadow, CLS_RSP, '0, 7) == 2'b00, "RSP inside the mesh");

    // counters through the register model
    regs.links = links;
    links.add(regs.active, CLS_RSP, 0, '0, 3, 1'b1);
    check(!regs.read(link_cnt_addr(1, PORT_EAST), data) && data == 5, "LINK_CNT[1][East]");
    check(!regs.write(REG_CNT_CTRL, 1), "CNT_CTRL clear");
    check(!regs.read(link_cnt_addr(1, PORT_EAST), data) && data == 0, "LINK_CNT cleared");

    regs.reset();
    check(!regs.read(REG_EPOCH_STATUS, data) && data == 32'h10, "EPOCH_STATUS after reset");
    check(!regs.read(elev_shadow_addr(6), data) && data == 6, "ELEV_SHADOW after reset");
  endtask

  initial begin
    example_mask = mask_of('{2, 3, 5, 9, 12, 22, 23, 32, 51, 63});

    test_geometry();
    test_partitions();
    test_planner();
    test_routing();
    test_go_check();
    test_links();
    test_scoreboard();
    test_consistency();
    test_registers();

    $display("%0d passed, %0d failed", passed, failed);
    if (failed != 0) $fatal(1, "model self-test failed");
    $finish;
  end

endmodule
