task automatic test_mode_changes();
  cfg_t steps[$];
  longint resume;
  longint worst = 0;
  string worst_step;
  int between;

  if (!$value$plusargs("BETWEEN=%d", between)) between = 500;
  epoch_reset();

  // every mode transition both ways, and every partition change
  steps.push_back(make_cfg(MODE_CP, PART_QUAD));
  steps.push_back(make_cfg(MODE_SERIAL, PART_QUAD));
  steps.push_back(make_cfg(MODE_TREE, PART_QUAD));
  steps.push_back(make_cfg(MODE_SERIAL, PART_HALF));
  steps.push_back(make_cfg(MODE_CP, PART_HALF));
  steps.push_back(make_cfg(MODE_CP, PART_ONE));
  steps.push_back(make_cfg(MODE_TREE, PART_ONE));
  steps.push_back(make_cfg(MODE_CP, PART_QUAD));
  steps.push_back(make_cfg(MODE_CP, PART_HALF));
  steps.push_back(make_cfg(MODE_CP, PART_QUAD));
  steps.push_back(make_cfg(MODE_CP, PART_ONE));
  steps.push_back(make_cfg(MODE_TREE, PART_HALF));
  steps.push_back(make_cfg(MODE_TREE, PART_QUAD));

  fork
    rate_traffic(0.10, 10, 12);
    begin
      wait_cycles(between);
      foreach (steps[i]) begin
        write_shadow(steps[i]);
        start_go();
        wait_done(GO_BUDGET, $sformatf("change %0d to %s", i, cfg_name(steps[i])));
        while (resume_cycle < 0 && cycle - go_cycle < GO_BUDGET) @(negedge clk);
        resume = (resume_cycle < 0) ? cycle - go_cycle : resume_cycle - go_cycle;
        $display("mode_changes: %s after %0d cycles, sends resumed %0d cycles after GO", cfg_name(
                 steps[i]), cycle - go_cycle, resume);
        if (resume > 600) begin
          fail($sformatf(
               "sends resumed %0d cycles after the GO to %s, limit 600", resume, cfg_name(steps[i])
               ));
        end
        if (resume > worst) begin
          worst = resume;
          worst_step = cfg_name(steps[i]);
        end
        check_active(cfg_name(steps[i]));
        wait_cycles(between);
      end
      load_stop = 1'b1;
    end
  join

  drain(30000, "mode_changes");
  $display("mode_changes: %0d changes, worst resume %0d cycles (%s), limit 600", steps.size(),
           worst, worst_step);
endtask
