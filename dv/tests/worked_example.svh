task automatic test_worked_example();
  localparam int SOURCE = 45;
  bit [63:0] mask;
  int modes[3] = '{MODE_TREE, MODE_SERIAL, MODE_CP};
  int parts[3] = '{PART_ONE, PART_HALF, PART_QUAD};
  cfg_t next;
  message_t m;
  bn_link_model links = new();
  copy_t copies[$];

  epoch_reset();
  if (NODES != 64) begin
    fail("the worked example needs the 4x4x4 mesh");
    return;
  end
  mask = mask_of('{2, 3, 5, 9, 12, 22, 23, 32, 51, 63});

  foreach (modes[i]) begin
    foreach (parts[j]) begin
      next = make_cfg(modes[i], parts[j]);
      quiet_change(next, cfg_name(next));
      clear_counters();
      wait_cycles(10);
      start_logs();
      m = make_message(CLS_SNP, SOURCE, -1, mask, 1'b0);
      send_quiet(m, {"worked example under ", cfg_name(next)});
      stop_logs();
      check_exact(m, {"worked example under ", cfg_name(next)});
      if (next.mode == MODE_TREE && agents[SOURCE].tx_log.size() == 1) begin
        for (int d = 0; d < NODES; d++) begin
          if (mask[d]) check_copy(agents[SOURCE].tx_log[0], d, "worked example in TREE");
        end
      end
      model_links(links);
      check_counters(links, {"worked example under ", cfg_name(next)});
      if (next.mode == MODE_CP) begin
        plan(next, SOURCE, mask, copies);
        foreach (copies[k]) begin
          $display("worked_example: %s contact %0d share 0x%016h", cfg_name(next),
                   copies[k].contact, copies[k].share);
        end
      end
    end
  end
endtask
