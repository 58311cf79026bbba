// coherence traffic on a few lines of every home, in each multicast mode in turn
task automatic test_mesh_modes();
  bn_ref_pkg::cfg_t steps[$];
  bit [39:0] pool[$];
  int per_home = 4;
  int sets_used = 1;
  int traffic = 3000;
  int loaded = 0;
  longint grants;
  longint snoops;
  int holders[$];
  int writer;

  void'($value$plusargs("LINES=%d", per_home));
  void'($value$plusargs("SETS_USED=%d", sets_used));
  void'($value$plusargs("TRAFFIC=%d", traffic));
  void'($value$plusargs("LOADED=%d", loaded));
  epoch_reset();
  steps.push_back(make_cfg(bn_ref_pkg::MODE_TREE, bn_ref_pkg::PART_QUAD));
  steps.push_back(make_cfg(bn_ref_pkg::MODE_CP, bn_ref_pkg::PART_QUAD));
  steps.push_back(make_cfg(bn_ref_pkg::MODE_CP, bn_ref_pkg::PART_HALF));
  steps.push_back(make_cfg(bn_ref_pkg::MODE_SERIAL, bn_ref_pkg::PART_QUAD));

  random_environment();
  make_pool(per_home, sets_used, pool);
  $display("mesh_modes: %0d lines per home in %0d sets, %0d cycles per mode%s", per_home,
           sets_used, traffic, loaded ? ", MAX_OUT outstanding" : "");

  foreach (steps[i]) begin
    string name = cfg_name(steps[i]);

    // the mode is changed with the network empty, so every snoop below travels in it
    if (i > 0) change_config(steps[i], name);
    grants = total_grants();
    snoops = sent[CLS_SNP];
    widest_snoop = 0;
    start_traffic(pool, loaded != 0);
    poll_registers(traffic);
    stop_traffic();
    wait_quiet(30000, {name, " drain"});
    check_network_empty(name);
    foreach (models[h]) models[h].check_idle(name);
    $display("mesh_modes: %s, %0d grants, %0d snoops, widest %0d targets", name,
             total_grants() - grants, sent[CLS_SNP] - snoops, widest_snoop);
    check(widest_snoop > 1, {name, ": traffic made multicast snoops"});

    // every other cache shares a line, one more asks to write it
    writer = -1;
    holders.delete();
    while (writer < 0 || caches[writer] == null) writer = $urandom_range(NODES - 1);
    foreach (caches[n]) if (caches[n] != null && n != writer) holders.push_back(n);
    invalidate_sharers(i % HOMES, holders, writer, {name, ", snoop to 59 sharers"});
  end

  ready_caches();
  final_checks("mesh_modes");
endtask
