// the home at node 45 invalidates ten sharers with one snoop, in every multicast mode
localparam int EXAMPLE_HOME = 45;
localparam int EXAMPLE_HOLDERS[10] = '{2, 3, 5, 9, 12, 22, 23, 32, 51, 63};
localparam int EXAMPLE_WRITERS[5] = '{0, 7, 40, 61, 18};

function automatic bit [63:0] example_mask();
  bit [63:0] mask = '0;
  foreach (EXAMPLE_HOLDERS[i]) mask[EXAMPLE_HOLDERS[i]] = 1'b1;
  return mask;
endfunction

task automatic test_mesh_worked_example();
  bn_ref_pkg::cfg_t steps[$];
  int holders[$];

  epoch_reset();
  foreach (EXAMPLE_HOLDERS[i]) begin
    if (HOME_MASK[EXAMPLE_HOLDERS[i]]) fail($sformatf("holder %0d is a home", EXAMPLE_HOLDERS[i]));
  end
  foreach (EXAMPLE_WRITERS[i]) begin
    if (HOME_MASK[EXAMPLE_WRITERS[i]] || example_mask() [EXAMPLE_WRITERS[i]]) begin
      fail($sformatf("writer %0d is a home or a holder", EXAMPLE_WRITERS[i]));
    end
  end
  check(slot_of(EXAMPLE_HOME) >= 0, "node 45 carries a home");

  steps.push_back(make_cfg(bn_ref_pkg::MODE_TREE, bn_ref_pkg::PART_QUAD));
  steps.push_back(make_cfg(bn_ref_pkg::MODE_CP, bn_ref_pkg::PART_QUAD));
  steps.push_back(make_cfg(bn_ref_pkg::MODE_CP, bn_ref_pkg::PART_HALF));
  steps.push_back(make_cfg(bn_ref_pkg::MODE_CP, bn_ref_pkg::PART_ONE));
  steps.push_back(make_cfg(bn_ref_pkg::MODE_SERIAL, bn_ref_pkg::PART_QUAD));

  foreach (EXAMPLE_HOLDERS[i]) holders.push_back(EXAMPLE_HOLDERS[i]);
  foreach (steps[i]) begin
    string name = {"worked example under ", cfg_name(steps[i])};
    if (i > 0) change_config(steps[i], name);
    invalidate_sharers(slot_of(EXAMPLE_HOME), holders, EXAMPLE_WRITERS[i], name);
  end

  final_checks("mesh_worked_example");
endtask
