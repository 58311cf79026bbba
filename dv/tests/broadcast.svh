task automatic test_broadcast();
  message_t m;
  message_t sent;
  message_t rx;
  int worst;
  int worst_source;
  int complete;
  int deepest;

  worst = 0;
  worst_source = 0;
  for (int s = 0; s < NODES; s++) begin
    m = make_message(CLS_SNP, s, -1, mesh_mask(), 1'b0);
    probe(m, $sformatf("broadcast from %0d", s));

    sent = agents[s].tx_log.size() != 0 ? agents[s].tx_log[0] : m;
    complete = 0;
    deepest = 0;
    for (int d = 0; d < NODES; d++) begin
      if (find_rx(d, s, m.addr, rx) != 0 && rx.valid_cycle - sent.accept_cycle > complete) begin
        complete = int'(rx.valid_cycle - sent.accept_cycle);
      end
      if (hops(mesh_cfg, s, d) > deepest) deepest = hops(mesh_cfg, s, d);
    end
    deepest = 4 * deepest + 4;
    if (complete != deepest) begin
      fail($sformatf("broadcast from %0d complete after %0d, expected %0d", s, complete, deepest));
    end
    if (complete > 48) begin
      fail($sformatf("broadcast from %0d complete after %0d cycles, limit 48", s, complete));
    end
    if (complete > worst) begin
      worst = complete;
      worst_source = s;
    end
  end

  $display("broadcast: worst completion %0d cycles (source %0d), limit 48", worst, worst_source);
endtask
