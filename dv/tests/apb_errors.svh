task automatic check_rw_unchanged(string when);
  apb.apb_check(REG_MC_MODE_SHADOW, MODE_TREE, {"MC_MODE_SHADOW ", when});
  apb.apb_check(REG_MC_MODE_ACTIVE, MODE_TREE, {"MC_MODE_ACTIVE ", when});
  apb.apb_check(REG_PART_SHADOW, PART_QUAD, {"PART_SHADOW ", when});
  apb.apb_check(REG_PART_ACTIVE, PART_QUAD, {"PART_ACTIVE ", when});
  apb.apb_check(REG_EPOCH_STATUS, 32'h10, {"EPOCH_STATUS ", when});
  apb.apb_check(REG_ERR_STATUS, 0, {"ERR_STATUS ", when});
  for (int c = 0; c < COLUMNS; c++) begin
    apb.apb_check(elev_shadow_addr(c), c, $sformatf("ELEV_SHADOW[%0d] %s", c, when));
    apb.apb_check(elev_active_addr(c), c, $sformatf("ELEV_ACTIVE[%0d] %s", c, when));
  end
endtask

task automatic test_apb_errors();
  bit [31:0] data;
  bit [11:0] unmapped[$];
  bit [11:0] read_only[$];
  cfg_t bad;
  int culprit;
  int waited;

  // reset values
  check_rw_unchanged("at reset");
  apb.apb_check(REG_MESH_INFO, mesh_info(mesh_cfg), "MESH_INFO");
  for (int n = 0; n < NODES; n++) begin
    for (int p = 0; p < NUM_PORTS; p++) begin
      if (port_exists(mesh_cfg, n, p)) begin
        apb.apb_check(link_cnt_addr(n, p), 0, $sformatf("LINK_CNT[%0d][%0d] at reset", n, p));
      end
    end
  end

  // write-only registers
  apb.apb_read(REG_EPOCH_CMD, data, 1'b1);
  apb.apb_read(REG_CNT_CTRL, data, 1'b1);

  // unmapped, misaligned and absent registers
  unmapped = '{
      12'h024,
      12'h028,
      12'h03C,
      12'h0C0,
      12'h100,
      12'h400,
      12'h7FC,
      12'h001,
      12'h002,
      12'h003,
      12'h005,
      12'h011,
      12'h01D,
      12'h016,
      12'h801,
      12'h842
  };
  if (COLUMNS < MAX_COLUMNS) begin
    unmapped.push_back(elev_shadow_addr(COLUMNS));
    unmapped.push_back(elev_active_addr(COLUMNS));
    unmapped.push_back(elev_active_addr(MAX_COLUMNS - 1));
  end
  if (NODES < MAX_NODES) unmapped.push_back(link_cnt_addr(NODES, PORT_LOCAL));
  unmapped.push_back(12'hFFC);
  for (int n = 0; n < NODES; n++) begin
    unmapped.push_back(link_cnt_addr(n, 7));
    for (int p = 1; p < NUM_PORTS; p++) begin
      if (!port_exists(mesh_cfg, n, p) && (n % 5 == 0 || n == NODES - 1)) begin
        unmapped.push_back(link_cnt_addr(n, p));
      end
    end
  end
  foreach (unmapped[i]) begin
    apb.apb_read(unmapped[i], data, 1'b1);
    apb.apb_write(unmapped[i], 32'h1, 1'b1);
  end

  // read-only registers
  read_only = '{
      REG_MC_MODE_ACTIVE,
      REG_PART_ACTIVE,
      REG_EPOCH_STATUS,
      REG_MESH_INFO,
      elev_active_addr(0),
      elev_active_addr(COLUMNS - 1),
      link_cnt_addr(0, PORT_LOCAL),
      link_cnt_addr(NODES - 1, PORT_LOCAL)
  };
  foreach (read_only[i]) apb.apb_write(read_only[i], 32'h1, 1'b1);
  apb.apb_check(REG_MESH_INFO, mesh_info(mesh_cfg), "MESH_INFO after a write");
  apb.apb_check(link_cnt_addr(0, PORT_LOCAL), 0, "LINK_CNT after a write");

  // reserved encodings
  apb.apb_write(REG_MC_MODE_SHADOW, 3, 1'b1);
  apb.apb_write(REG_MC_MODE_SHADOW, 4, 1'b1);
  apb.apb_write(REG_MC_MODE_SHADOW, 32'h8000_0001, 1'b1);
  apb.apb_write(REG_PART_SHADOW, 3, 1'b1);
  apb.apb_write(REG_PART_SHADOW, 6, 1'b1);
  apb.apb_write(elev_shadow_addr(0), COLUMNS, 1'b1);
  apb.apb_write(elev_shadow_addr(COLUMNS - 1), 32'h10 | (COLUMNS - 2), 1'b1);
  apb.apb_write(elev_shadow_addr(1), 32'hFFFF_FFFF, 1'b1);
  apb.apb_write(REG_EPOCH_CMD, 0, 1'b1);
  apb.apb_write(REG_EPOCH_CMD, 2, 1'b1);
  apb.apb_write(REG_EPOCH_CMD, 32'h101, 1'b1);
  apb.apb_write(REG_CNT_CTRL, 0, 1'b1);
  apb.apb_write(REG_CNT_CTRL, 3, 1'b1);
  apb.apb_write(REG_ERR_STATUS, 32'hFFFF_FFFC, 1'b0);
  check_rw_unchanged("after rejected writes");

  // accepted writes read back and leave the running configuration alone
  for (int mode = MODE_SERIAL; mode >= MODE_TREE; mode--) begin
    apb.apb_write(REG_MC_MODE_SHADOW, mode);
    apb.apb_check(REG_MC_MODE_SHADOW, mode, "MC_MODE_SHADOW");
  end
  for (int part = PART_ONE; part <= PART_QUAD; part++) begin
    apb.apb_write(REG_PART_SHADOW, part);
    apb.apb_check(REG_PART_SHADOW, part, "PART_SHADOW");
  end
  for (int c = 0; c < COLUMNS; c++) begin
    apb.apb_write(elev_shadow_addr(c), COLUMNS - 1 - c);
    apb.apb_check(elev_shadow_addr(c), COLUMNS - 1 - c, "ELEV_SHADOW");
    apb.apb_write(elev_shadow_addr(c), c);
  end
  apb.apb_write(REG_CNT_CTRL, 1);
  check_rw_unchanged("after accepted writes");

  // a GO on a shadow map that the check refuses
  bad = mesh_cfg;
  bad.elev[0] = MESH_X / 2;
  if (cfg_valid(bad)) fail("model accepts the map meant to be refused");
  apb.apb_write(elev_shadow_addr(0), MESH_X / 2);
  apb.apb_write(REG_EPOCH_CMD, 1, 1'b1);
  apb.apb_check(REG_EPOCH_STATUS, 32'h30, "EPOCH_STATUS after a refused GO");
  apb.apb_check(elev_active_addr(0), 0, "ELEV_ACTIVE[0] after a refused GO");
  apb.apb_write(elev_shadow_addr(0), 0);
  probe(make_message(CLS_REQ, 0, NODES - 1, '0, 1'b0), "REQ after a refused GO");

  // an empty snoop is logged with its node and cleared by writing one
  culprit = random_node();
  send_snp(culprit, '0, fresh_addr());
  waited = 0;
  do begin
    apb.apb_read(REG_ERR_STATUS, data);
    waited++;
  end while (data == 0 && waited < 40);
  if (data !== {18'd0, 6'(culprit), 8'h01}) begin
    fail($sformatf("ERR_STATUS 0x%08h after an empty snoop from %0d", data, culprit));
  end
  apb.apb_write(REG_ERR_STATUS, 32'h2);
  apb.apb_check(REG_ERR_STATUS, {18'd0, 6'(culprit), 8'h01}, "ERR_STATUS after clearing bit 1");
  apb.apb_write(REG_ERR_STATUS, 32'h1);
  apb.apb_check(REG_ERR_STATUS, 0, "ERR_STATUS after clearing bit 0");

  $display("apb_errors: %0d accesses, longest wait %0d cycles", apb.accesses, apb.max_wait);
endtask
