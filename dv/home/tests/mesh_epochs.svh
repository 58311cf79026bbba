// configuration changes under coherence traffic, with a column retired and restored
localparam int RETIRED_COLUMN = 6;
localparam int SPARE_COLUMN = 7;

// a line RSP on its way to another tier of the column, so its body can be on a vertical link
task automatic wait_line_into_column(int column, int budget, output bit found);
  int waited = 0;
  found = 1'b0;
  while (!found && waited < budget) begin
    @(posedge clk);
    waited++;
    for (int n = 0; n < NODES && !found; n++) begin
      int dst = rsp_tx_dst[n*6+:6];
      if (rsp_tx_valid[n] && rsp_tx_ready[n] && rsp_tx_line[n] && dst % (MESH_X * MESH_Y) == column &&
          dst / (MESH_X * MESH_Y) != n / (MESH_X * MESH_Y)) begin
        found = 1'b1;
      end
    end
  end
endtask

task automatic test_mesh_epochs();
  bn_ref_pkg::cfg_t steps[$];
  bn_ref_pkg::cfg_t retired;
  bit [39:0] pool[$];
  int per_home = 4;
  int sets_used = 1;
  int between = 800;
  bit found;
  int in_progress;
  int copies;
  int copies_at_go = 0;

  void'($value$plusargs("LINES=%d", per_home));
  void'($value$plusargs("SETS_USED=%d", sets_used));
  void'($value$plusargs("BETWEEN=%d", between));
  epoch_reset();
  retired = make_cfg(bn_ref_pkg::MODE_TREE, bn_ref_pkg::PART_QUAD);
  retired.elev[RETIRED_COLUMN] = SPARE_COLUMN;

  steps.push_back(make_cfg(bn_ref_pkg::MODE_CP, bn_ref_pkg::PART_QUAD));
  steps.push_back(make_cfg(bn_ref_pkg::MODE_SERIAL, bn_ref_pkg::PART_QUAD));
  steps.push_back(make_cfg(bn_ref_pkg::MODE_CP, bn_ref_pkg::PART_HALF));
  steps.push_back(make_cfg(bn_ref_pkg::MODE_TREE, bn_ref_pkg::PART_HALF));
  steps.push_back(retired);
  retired.mode = bn_ref_pkg::MODE_CP;
  steps.push_back(retired);
  retired.mode = bn_ref_pkg::MODE_SERIAL;
  steps.push_back(retired);
  steps.push_back(make_cfg(bn_ref_pkg::MODE_TREE, bn_ref_pkg::PART_QUAD));

  random_environment();
  make_pool(per_home, sets_used, pool);
  $display("mesh_epochs: %0d lines per home in %0d sets, %0d changes %0d cycles apart", per_home,
           sets_used, steps.size(), between);
  start_traffic(pool, 1'b0);

  foreach (steps[i]) begin
    string name = cfg_name(steps[i]);
    wait_cycles(between);
    write_shadow(steps[i]);

    // the retirement starts while a line crosses tiers in the column it takes away
    if (steps[i].elev[RETIRED_COLUMN] != active_cfg.elev[RETIRED_COLUMN] &&
        steps[i].elev[RETIRED_COLUMN] != RETIRED_COLUMN) begin
      wait_line_into_column(RETIRED_COLUMN, 5000, found);
      check(found, {name, ": a line RSP into the column before the GO"});
      wait_cycles(3);
    end

    in_progress = open_transactions();
    start_go();
    copies = snoop_copies_in_flight();
    copies_at_go += copies;
    check(in_progress > 0, {name, ": transactions in progress at the GO"});
    wait_done(GO_BUDGET, {"change to ", name});
    $display(
        "mesh_epochs: %s with %0d transactions in progress and %0d snoop copies in the network",
        name, in_progress, copies);
    check_active(name);
  end
  check(copies_at_go > 0, "snoop copies in the network during the changes");
  wait_cycles(between);
  stop_traffic();

  ready_caches();
  final_checks("mesh_epochs");
endtask
