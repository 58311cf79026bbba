task automatic test_cp_busy_contact();
  int contact = 22 % NODES;
  int hold_cycles;
  int contact_part;
  int source;
  int target;
  longint release_cycle;
  longint own_before;
  message_t background[$];
  message_t m;
  message_t rx;
  int late = 0;

  if (!$value$plusargs("HOLD_CYCLES=%d", hold_cycles)) hold_cycles = 1500;
  epoch_reset();
  quiet_change(make_cfg(MODE_CP, PART_QUAD), "COLUMN_PARTITION");
  contact_part = partition_of(mesh_cfg, node_col(mesh_cfg, contact));
  agents[contact].set_rx(CLS_SNP, RX_HOLD);
  start_logs();
  own_before = agents[contact].tx_messages[CLS_SNP];

  // phase-1 copies pile up at the contact while it sends its own snoops
  for (int t = 0; t < hold_cycles; t++) begin
    if (t < hold_cycles / 2 && t % 4 == 0) begin
      source = node_outside(contact_part);
      send_snp(source, mask_through(source, contact), fresh_addr());
    end
    if (t % 8 == 0 && agents[contact].tx_queue[CLS_SNP].size() < 4) begin
      send_snp(contact, random_mask($urandom_range(1, 16)), fresh_addr());
    end
    if (t % 16 == 0) send_req(contact, random_node(), fresh_addr());
    if (t % 3 == 0) begin
      do source = random_node(); while (source == contact);
      do target = random_node(); while (target == contact);
      m = make_message(CLS_REQ, source, target, '0, 1'b0);
      if (t < hold_cycles - 400) background.push_back(m);
      agents[source].tx_queue[CLS_REQ].push_back(m);
    end
    @(posedge clk);
  end

  // REQs among other nodes do not wait for the held snoop port
  foreach (background[i]) begin
    if (find_rx(background[i].dst, background[i].src, background[i].addr, rx) != 1) late++;
  end
  if (late != 0) begin
    fail($sformatf("%0d of %0d REQs between other nodes held up", late, background.size()));
  end
  $display("cp_busy_contact: %0d copies waiting, contact took %0d own snoops during the hold",
           scoreboard.outstanding(), agents[contact].tx_messages[CLS_SNP] - own_before);

  release_cycle = cycle;
  agents[contact].set_rx(CLS_SNP, RX_READY);
  drain(20000, "cp_busy_contact after the release");
  $display("cp_busy_contact: drained %0d cycles after the release", cycle - release_cycle);
  stop_logs();
endtask
