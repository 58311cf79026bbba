task automatic retire_traffic(int cycles, string what);
  set_rx_random(30, 100);
  random_traffic(cycles, 24);
  set_rx_all(RX_READY);
  drain(30000, what);
endtask

// zero-load tree broadcast from one source, checked copy by copy
task automatic timed_broadcast(int source, output int complete, output int deepest);
  message_t m = make_message(CLS_SNP, source, -1, mesh_mask(), 1'b0);
  message_t sent;
  message_t rx;

  probe(m, $sformatf("broadcast from %0d under %s", source, cfg_name(mesh_cfg)));
  complete = 0;
  deepest  = 0;
  if (agents[source].tx_log.size() == 0) return;
  sent = agents[source].tx_log[0];
  for (int d = 0; d < NODES; d++) begin
    if (find_rx(d, source, m.addr, rx) != 0 && rx.valid_cycle - sent.accept_cycle > complete) begin
      complete = int'(rx.valid_cycle - sent.accept_cycle);
    end
    if (hops(mesh_cfg, source, d) > deepest) deepest = hops(mesh_cfg, source, d);
  end
  if (complete != 4 * deepest + 4) begin
    fail($sformatf(
         "broadcast from %0d under %s complete after %0d cycles, expected %0d",
         source,
         cfg_name(
             mesh_cfg
         ),
         complete,
         4 * deepest + 4
         ));
  end
endtask

task automatic test_retire_column();
  localparam int COLUMN = 6;
  localparam int SPARE = 7;
  localparam int TOP = COLUMN + 48;
  cfg_t retired;
  cfg_t distant;
  message_t lines[$];
  bn_link_model links = new();
  int vertical[$];
  longint taken;
  bit [31:0] data;
  int complete;
  int deepest;
  int worst = 0;
  int worst_source = 0;
  int far_source = 0;
  int far_hops = 0;
  int old_lines = 0;
  int sources[$];

  epoch_reset();
  retired = make_cfg(MODE_TREE, PART_QUAD);
  retired.elev[COLUMN] = SPARE;
  if (!cfg_valid(retired)) fail("model refuses ELEV[6]=7");
  write_shadow(retired);

  // line RSPs up and down column 6, the first ones taken just before the GO
  start_logs();
  for (int i = 0; i < 4; i++) begin
    lines.push_back(make_message(CLS_RSP, COLUMN, TOP, '0, 1'b1));
    lines.push_back(make_message(CLS_RSP, TOP, COLUMN, '0, 1'b1));
  end
  taken = agents[COLUMN].tx_messages[CLS_RSP];
  foreach (lines[i]) agents[lines[i].src].tx_queue[CLS_RSP].push_back(lines[i]);
  while (agents[COLUMN].tx_messages[CLS_RSP] == taken) @(negedge clk);
  wait_cycles(3);
  start_go();
  wait_done(GO_BUDGET, "retire column 6");
  check_active("after retiring column 6");
  drain(4000, "line RSPs across the retirement");
  foreach (lines[i]) check_exact(lines[i], "line RSP across the retirement");
  foreach (agents[COLUMN].tx_log[i])
    old_lines += agents[COLUMN].tx_log[i].accept_cycle < go_cycle + 5;
  foreach (agents[TOP].tx_log[i]) old_lines += agents[TOP].tx_log[i].accept_cycle < go_cycle + 5;
  $display("retire_column: %0d of %0d line RSPs taken under the old map", old_lines, lines.size());
  if (old_lines == 0) fail("no line RSP was taken before the GO");

  // traffic in every mode under the new map, counted from a clear
  clear_counters();
  wait_cycles(10);
  check_counters_zero("counters after CNT_CTRL");
  start_logs();
  retire_traffic(600, "TREE traffic with column 6 retired");
  retired.mode = MODE_CP;
  epoch_change(retired, "column 6 retired, COLUMN_PARTITION");
  retire_traffic(600, "COLUMN_PARTITION traffic with column 6 retired");
  retired.mode = MODE_SERIAL;
  epoch_change(retired, "column 6 retired, SERIAL");
  retire_traffic(400, "SERIAL traffic with column 6 retired");
  stop_logs();
  model_links(links);

  vertical = '{
      COLUMN,
      PORT_UP,
      COLUMN + 16,
      PORT_UP,
      COLUMN + 16,
      PORT_DOWN,
      COLUMN + 32,
      PORT_UP,
      COLUMN + 32,
      PORT_DOWN,
      TOP,
      PORT_DOWN
  };
  for (int i = 0; i < vertical.size(); i += 2) begin
    if (links.cnt[vertical[i]][vertical[i+1]] != 0) begin
      fail($sformatf(
           "model routes over LINK_CNT[%0d][%0d] of the retired column", vertical[i], vertical[i+1]
           ));
    end
    apb.apb_read(link_cnt_addr(vertical[i], vertical[i+1]), data);
    if (data != 0) begin
      fail($sformatf(
           "retired column: LINK_CNT[%0d][%0d] reads %0d", vertical[i], vertical[i+1], data));
    end
  end
  check_counters(links, "retire_column counters");

  // zero-load broadcasts with column 6 retired
  retired.mode = MODE_TREE;
  quiet_change(retired, "column 6 retired, TREE");
  for (int tier = 0; tier < MESH_Z; tier++) begin
    sources.push_back(COLUMN + COLUMNS * tier);
    sources.push_back(SPARE + COLUMNS * tier);
    sources.push_back(COLUMNS * tier);
    sources.push_back(COLUMNS * tier + COLUMNS - 1);
  end
  for (int i = 0; i < 4; i++) sources.push_back(random_node());
  foreach (sources[i]) begin
    timed_broadcast(sources[i], complete, deepest);
    if (complete > 48) begin
      fail($sformatf("broadcast from %0d took %0d cycles, limit 48", sources[i], complete));
    end
    if (complete > worst) begin
      worst = complete;
      worst_source = sources[i];
    end
  end
  $display("retire_column: worst broadcast with column 6 retired %0d cycles (source %0d)", worst,
           worst_source);

  // one elevator column for the whole tier, in a corner
  distant = make_cfg(MODE_TREE, PART_ONE);
  for (int col = 0; col < COLUMNS; col++) distant.elev[col] = 0;
  if (!cfg_valid(distant)) fail("model refuses a single elevator in column 0");
  for (int s = 0; s < NODES; s++) begin
    for (int d = 0; d < NODES; d++) begin
      if (hops(distant, s, d) > far_hops) begin
        far_hops   = hops(distant, s, d);
        far_source = s;
      end
    end
  end
  quiet_change(distant, "single elevator in column 0");
  timed_broadcast(far_source, complete, deepest);
  $display(
      "retire_column: with every column served by column 0, a broadcast from %0d takes %0d cycles (H %0d)",
      far_source, complete, deepest);
endtask
