// a GO on the given shadow map, accepted or refused as the model's check says
task automatic try_go(cfg_t next, string what);
  bit valid = cfg_valid(next);
  write_shadow(next);
  if (valid) begin
    start_go();
    wait_done(GO_BUDGET, what);
    check_active(what);
  end else begin
    apb.apb_write(REG_EPOCH_CMD, 1, 1'b1);
    apb.apb_check(REG_EPOCH_STATUS, idle_status(1'b1), {"EPOCH_STATUS after a refused GO: ", what});
    check_active({"after a refused GO: ", what});
  end
  $display("go_errors: %s %s", what, valid ? "accepted" : "refused");
endtask

// a REQ from node 0 to the tier above in column c climbs at its elevator column
task automatic check_climb(int col, int elevator, string what);
  bn_link_model links = new();
  message_t m = make_message(CLS_REQ, 0, col + COLUMNS, '0, 1'b0);
  drain(4000, what);
  clear_counters();
  start_logs();
  send_quiet(m, what);
  stop_logs();
  links.add(mesh_cfg, CLS_REQ, 0, '0, col + COLUMNS, 1'b0);
  if (links.cnt[elevator][PORT_UP] != 1)
    fail($sformatf("%s: model does not climb at %0d", what, elevator));
  check_counters(links, what);
endtask

task automatic test_go_errors();
  cfg_t next;
  cfg_t saved;
  int holder;
  int low_col;
  int half_col;
  bit [31:0] data;
  message_t waiting;

  epoch_reset();
  low_col  = MESH_X / 2;
  half_col = COLUMNS / 2;

  // reserved encodings change nothing
  apb.apb_write(REG_MC_MODE_SHADOW, 3, 1'b1);
  apb.apb_write(REG_MC_MODE_SHADOW, 32'h0000_0101, 1'b1);
  apb.apb_write(REG_PART_SHADOW, 3, 1'b1);
  apb.apb_write(REG_PART_SHADOW, 32'h8000_0000, 1'b1);
  apb.apb_write(elev_shadow_addr(0), COLUMNS, 1'b1);
  apb.apb_write(elev_shadow_addr(1), 32'h0000_0100 | 1, 1'b1);
  apb.apb_write(REG_EPOCH_CMD, 0, 1'b1);
  apb.apb_write(REG_EPOCH_CMD, 3, 1'b1);
  apb.apb_write(REG_EPOCH_CMD, 32'h8000_0001, 1'b1);
  apb.apb_write(REG_CNT_CTRL, 2, 1'b1);
  if (COLUMNS <= 15) apb.apb_write(elev_shadow_addr(COLUMNS - 1), 15, 1'b1);
  else apb.apb_write(elev_shadow_addr(COLUMNS - 1), COLUMNS - 1, 1'b0);
  check_shadow("after reserved encodings");
  apb.apb_check(REG_EPOCH_STATUS, idle_status(), "EPOCH_STATUS after reserved encodings");

  // elevators beyond the mesh, and ELEV registers of columns that do not exist
  for (int value = COLUMNS; value < 16; value++) begin
    apb.apb_write(elev_shadow_addr(value % COLUMNS), value, 1'b1);
  end
  if (COLUMNS < MAX_COLUMNS) begin
    apb.apb_write(elev_shadow_addr(COLUMNS), 0, 1'b1);
    apb.apb_read(elev_shadow_addr(COLUMNS), data, 1'b1);
    apb.apb_read(elev_active_addr(MAX_COLUMNS - 1), data, 1'b1);
  end
  check_shadow("after elevators beyond the mesh");

  // an elevator that does not serve itself
  next = make_cfg(MODE_TREE, PART_ONE);
  next.elev[0] = 1;
  next.elev[1] = 0;
  try_go(next, "elevators 0 and 1 serving each other");

  // a map valid under HALF but outside the partition under QUAD, and back
  next = make_cfg(MODE_TREE, PART_QUAD);
  next.elev[half_col] = 0;
  try_go(next, $sformatf("ELEV[%0d]=0 under QUAD", half_col));
  next.part = PART_HALF;
  try_go(next, $sformatf("ELEV[%0d]=0 under HALF", half_col));
  check_climb(half_col, 0, "REQ climbing at column 0 under HALF");
  next.part = PART_QUAD;
  try_go(next, $sformatf("ELEV[%0d]=0 under QUAD with HALF running", half_col));
  check_climb(half_col, 0, "REQ climbing at column 0 after a refused GO");

  // a map valid under ONE but outside the partition under HALF and QUAD
  next = make_cfg(MODE_TREE, PART_HALF);
  next.elev[0] = low_col;
  try_go(next, $sformatf("ELEV[0]=%0d under HALF", low_col));
  next.part = PART_QUAD;
  try_go(next, $sformatf("ELEV[0]=%0d under QUAD", low_col));
  next.part = PART_ONE;
  try_go(next, $sformatf("ELEV[0]=%0d under ONE", low_col));
  check_climb(0, low_col, "REQ climbing at the spare column under ONE");

  // shadow writes and GO during a change held in DRAIN
  holder = NODES - 1;
  hold_with_waiting(holder, CLS_REQ, 0, "held REQ port", waiting);
  next = make_cfg(MODE_SERIAL, PART_HALF);
  write_shadow(next);
  start_go();
  saved = shadow_cfg;
  apb.apb_write(REG_MC_MODE_SHADOW, MODE_CP, 1'b1);
  apb.apb_write(REG_PART_SHADOW, PART_QUAD, 1'b1);
  apb.apb_write(elev_shadow_addr(COLUMNS - 1), 0, 1'b1);
  apb.apb_write(REG_EPOCH_CMD, 1, 1'b1);
  apb.apb_write(REG_MC_MODE_SHADOW, 3, 1'b1);
  apb.apb_write(REG_CNT_CTRL, 1, 1'b0);
  apb.apb_write(REG_ERR_STATUS, 3, 1'b0);
  check_shadow("during a change");
  apb.apb_check(REG_EPOCH_STATUS, status_value(STATE_DRAIN, 1'b0, 1'b0, epoch_bit, epoch_count),
                "EPOCH_STATUS after refused writes in DRAIN");
  agents[holder].set_rx(CLS_REQ, RX_READY);
  wait_done(GO_BUDGET, "change after refused writes");
  check_active("after refused writes during a change");
  check_shadow("after the change");
  if (!same_cfg(mesh_cfg, saved)) fail("running configuration differs from the shadow at GO");

  // back to the reset configuration
  try_go(make_cfg(MODE_TREE, PART_QUAD), "reset configuration");
  probe(make_message(CLS_SNP, 0, -1, mesh_mask(), 1'b0), "broadcast after go_errors");
endtask
