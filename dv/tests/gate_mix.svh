task automatic test_gate_mix();
  cfg_t next;
  message_t snoop;
  longint resume;
  bn_link_model links = new();

  epoch_reset();

  // one of each kind at zero load, latency and payload against the model
  probe(make_message(CLS_REQ, 0, NODES - 1, '0, 1'b0), "gate_mix REQ");
  probe(make_message(CLS_RSP, NODES - 1, 1, '0, 1'b1), "gate_mix line RSP");
  probe(make_message(CLS_SNP, NODES / 2 + 1, -1, mesh_mask(), 1'b0), "gate_mix broadcast");

  // GO to column partition under traffic
  next = make_cfg(MODE_CP, PART_QUAD);
  fork
    rate_traffic(0.10, 10, 12);
    begin
      wait_cycles(300);
      write_shadow(next);
      start_go();
      wait_done(GO_BUDGET, {"gate_mix change to ", cfg_name(next)});
      while (resume_cycle < 0 && cycle - go_cycle < GO_BUDGET) @(negedge clk);
      resume = (resume_cycle < 0) ? cycle - go_cycle : resume_cycle - go_cycle;
      $display("gate_mix: sends resumed %0d cycles after GO", resume);
      if (resume > 600) fail($sformatf("sends resumed %0d cycles after GO, limit 600", resume));
      check_active("after the gate_mix change");
      wait_cycles(300);
      load_stop = 1'b1;
    end
  join
  drain(20000, "gate_mix traffic");

  // a broadcast in the new mode, counted port by port
  clear_counters();
  wait_cycles(10);
  start_logs();
  snoop = make_message(CLS_SNP, NODES / 2 + 1, -1, mesh_mask(), 1'b0);
  send_quiet(snoop, "gate_mix broadcast in COLUMN_PARTITION");
  stop_logs();
  check_exact(snoop, "gate_mix broadcast in COLUMN_PARTITION");
  model_links(links);
  check_counters(links, "gate_mix counters in COLUMN_PARTITION");
endtask
