module tb_reconf;

  parameter int MESH_X = 4;
  parameter int MESH_Y = 4;
  parameter int MESH_Z = 4;

  `include "bn_defs.vh"
  `include "bn_regs.vh"
  `include "bn_sideband.vh"

  localparam int NODES = MESH_X * MESH_Y * MESH_Z;
  localparam int COLS = MESH_X * MESH_Y;
  localparam int ELEV_BITS = COLS * ELEV_ENTRY_W;
  localparam int RQ_SUM_W = 9;
  localparam int CLK_HALF = 5;
  localparam int ACCESS_LIMIT = 4;
  localparam int SAMPLE_DELAY = BC_STAGES + SWEEP_WINDOW + RD_STAGES + 1;
  localparam int GO_TO_LOAD = BC_STAGES + 2;
  localparam int GO_TO_SWEEP = 2 * BC_STAGES + 3;
  localparam int GO_TO_SWITCH = GO_TO_SWEEP + 2 * SAMPLE_DELAY;
  localparam int CHANGE_LIMIT = 2000;

  // a sweep's flags cover SWEEP_WINDOW cycles from the clear, the queue sum one cycle after them
  localparam int BUSY_TO_SWITCH_MIN = 2 * SAMPLE_DELAY - BC_STAGES + 1;
  localparam int QUEUE_TO_SWITCH_MIN = BUSY_TO_SWITCH_MIN - SWEEP_WINDOW;
  localparam int SWITCH_MAX = 3 * SAMPLE_DELAY - BC_STAGES;

  logic clk;
  logic rst_n;
  logic run;

  initial begin
    clk = 1'b0;
    forever #CLK_HALF clk = ~clk;
  end

  // APB
  logic psel;
  logic penable;
  logic pwrite;
  logic [APB_ADDR_W-1:0] paddr;
  logic [APB_DATA_W-1:0] pwdata;
  wire [APB_DATA_W-1:0] prdata;
  wire pready;
  wire pslverr;

  // controller outputs and tile-side inputs
  wire ct_stop;
  wire ct_load;
  wire ct_switch;
  wire ct_sweep;
  wire [MODE_W-1:0] ct_mode;
  wire [PART_W-1:0] ct_part;
  wire [ELEV_BITS-1:0] ct_elev;
  logic dr_flag;
  logic [RQ_SUM_W-1:0] dr_rq_sum;
  logic [NODES*NUM_ERR-1:0] tl_err;
  logic [NODES*NUM_PORTS-1:0] tl_trav;

  bn_reconf #(
      .MESH_X(MESH_X),
      .MESH_Y(MESH_Y),
      .MESH_Z(MESH_Z)
  ) dut (
      .clk      (clk),
      .rst_n    (rst_n),
      .run      (run),
      .psel     (psel),
      .penable  (penable),
      .pwrite   (pwrite),
      .paddr    (paddr),
      .pwdata   (pwdata),
      .prdata   (prdata),
      .pready   (pready),
      .pslverr  (pslverr),
      .ct_stop  (ct_stop),
      .ct_load  (ct_load),
      .ct_switch(ct_switch),
      .ct_sweep (ct_sweep),
      .ct_mode  (ct_mode),
      .ct_part  (ct_part),
      .ct_elev  (ct_elev),
      .dr_flag  (dr_flag),
      .dr_rq_sum(dr_rq_sum),
      .tl_err   (tl_err),
      .tl_trav  (tl_trav)
  );

  // results
  int passed;
  int failed;

  task automatic check(input bit condition, input string what);
    if (condition) begin
      passed++;
    end else begin
      failed++;
      $display("FAIL at %0t: %s", $time, what);
    end
  endtask

  // geometry, written from the node numbering n = X*Y*tier + X*y + x
  function automatic int coord_x(input int n);
    return n % MESH_X;
  endfunction

  function automatic int coord_y(input int n);
    return (n / MESH_X) % MESH_Y;
  endfunction

  function automatic int coord_tier(input int n);
    return n / COLS;
  endfunction

  function automatic bit has_port(input int n, input int p);
    case (p)
      0: return 1;
      1: return coord_x(n) < MESH_X - 1;
      2: return coord_x(n) > 0;
      3: return coord_y(n) < MESH_Y - 1;
      4: return coord_y(n) > 0;
      5: return coord_tier(n) < MESH_Z - 1;
      6: return coord_tier(n) > 0;
      default: return 0;
    endcase
  endfunction

  function automatic int column(input int x, input int y);
    return MESH_X * y + x;
  endfunction

  function automatic logic [APB_ADDR_W-1:0] elev_shadow_addr(input int c);
    return REG_ELEV_SHADOW + APB_ADDR_W'(4 * c);
  endfunction

  function automatic logic [APB_ADDR_W-1:0] elev_active_addr(input int c);
    return REG_ELEV_ACTIVE + APB_ADDR_W'(4 * c);
  endfunction

  function automatic logic [APB_ADDR_W-1:0] link_cnt_addr(input int n, input int p);
    return REG_LINK_CNT + APB_ADDR_W'(4 * (LINK_CNT_PORT_SLOTS * n + p));
  endfunction

  function automatic logic [APB_DATA_W-1:0] epoch_status(
      input int state, input bit done, input bit cfg_err, input bit epoch, input int count);
    logic [APB_DATA_W-1:0] value;
    value = '0;
    value[EST_STATE_HI:EST_STATE_LO] = ST_W'(state);
    value[EST_DONE] = done;
    value[EST_CFG_ERR] = cfg_err;
    value[EST_EPOCH] = epoch;
    value[EST_COUNT_HI:EST_COUNT_LO] = 16'(count);
    return value;
  endfunction

  // APB master: setup at a falling edge, completion at the rising edge after PREADY is seen
  int last_cycles;
  bit limit_on;
  int cycle;

  always @(posedge clk) cycle <= cycle + 1;

  task automatic apb_access(input bit write, input logic [APB_ADDR_W-1:0] addr,
                            input logic [APB_DATA_W-1:0] wdata, output logic [APB_DATA_W-1:0] rdata,
                            output bit err);
    int cycles;
    @(negedge clk);
    psel = 1'b1;
    penable = 1'b0;
    pwrite = write;
    paddr = addr;
    pwdata = wdata;
    @(negedge clk);
    penable = 1'b1;
    cycles  = 1;
    while (!pready && cycles < 16) begin
      @(negedge clk);
      cycles++;
    end
    rdata = prdata;
    err = pslverr;
    last_cycles = cycles;
    @(posedge clk);
    @(negedge clk);
    psel = 1'b0;
    penable = 1'b0;
    pwrite = 1'b0;
    check(pready_seen(cycles) && (cycles <= ACCESS_LIMIT || !limit_on), $sformatf(
          "access to 0x%03x took %0d cycles", addr, cycles));
  endtask

  function automatic bit pready_seen(input int cycles);
    return cycles < 16;
  endfunction

  task automatic apb_write(input logic [APB_ADDR_W-1:0] addr, input logic [APB_DATA_W-1:0] data,
                           input bit expect_err, input string what);
    logic [APB_DATA_W-1:0] rdata;
    bit err;
    apb_access(1'b1, addr, data, rdata, err);
    check(err == expect_err, $sformatf(
          "%s: write 0x%08x to 0x%03x gave PSLVERR %0b", what, data, addr, err));
  endtask

  task automatic apb_read(input logic [APB_ADDR_W-1:0] addr, output logic [APB_DATA_W-1:0] data,
                          output bit err);
    apb_access(1'b0, addr, '0, data, err);
  endtask

  task automatic apb_expect(input logic [APB_ADDR_W-1:0] addr, input logic [APB_DATA_W-1:0] value,
                            input bit expect_err, input string what);
    logic [APB_DATA_W-1:0] data;
    bit err;
    apb_read(addr, data, err);
    check(err == expect_err && data == (expect_err ? '0 : value), $sformatf(
          "%s: read 0x%03x gave 0x%08x PSLVERR %0b, expected 0x%08x PSLVERR %0b",
          what,
          addr,
          data,
          err,
          value,
          expect_err
          ));
  endtask

  // behavioural tiles and drain tree
  localparam int SCN_IDLE = 0;
  localparam int SCN_DRAIN = 1;

  int scenario;
  int stop_cycle;
  int drain_len[NODES];
  int rq_len[NODES];
  logic [BC_STAGES-1:0] stop_line;
  logic [BC_STAGES-1:0] sweep_line;
  logic [NODES-1:0] tile_flag;
  logic [RD_STAGES-1:0] flag_line;
  int sum_line[RD_STAGES];
  logic [NODES-1:0] node_busy;
  int node_rq[NODES];
  int last_busy;
  int last_rq;

  wire tile_stop = stop_line[BC_STAGES-1];
  wire tile_sweep = sweep_line[BC_STAGES-1];

  always_comb begin
    for (int n = 0; n < NODES; n++) begin
      node_busy[n] = 1'b0;
      node_rq[n]   = 0;
      if (scenario == SCN_DRAIN) begin
        if (!tile_stop) begin
          node_busy[n] = ((cycle + n) % 3) != 0;
        end else begin
          node_busy[n] = (cycle - stop_cycle) < drain_len[n];
          node_rq[n]   = (cycle - stop_cycle) < rq_len[n] ? 1 + n % RQ_DEPTH : 0;
        end
      end
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      stop_line  <= '0;
      sweep_line <= '0;
      tile_flag  <= '0;
      flag_line  <= '0;
      for (int stage = 0; stage < RD_STAGES; stage++) sum_line[stage] <= 0;
    end else begin
      int sum;
      stop_line  <= {stop_line[BC_STAGES-2:0], ct_stop};
      sweep_line <= {sweep_line[BC_STAGES-2:0], ct_sweep};
      if (ct_stop && !stop_line[0] && scenario == SCN_DRAIN) begin
        stop_cycle <= cycle + BC_STAGES;
      end
      tile_flag <= tile_sweep ? node_busy : tile_flag | node_busy;
      sum = 0;
      for (int n = 0; n < NODES; n++) sum += node_rq[n];
      flag_line   <= {flag_line[RD_STAGES-2:0], |tile_flag};
      sum_line[0] <= sum;
      for (int stage = 1; stage < RD_STAGES; stage++) sum_line[stage] <= sum_line[stage-1];
      if (tile_stop && |node_busy) last_busy <= cycle;
      if (tile_stop && sum != 0) last_rq <= cycle;
    end
  end

  assign dr_flag   = flag_line[RD_STAGES-1];
  assign dr_rq_sum = RQ_SUM_W'(sum_line[RD_STAGES-1]);

  // command monitor
  int load_count;
  int sweep_count;
  int switch_count;
  int load_cycle;
  int first_sweep_cycle;
  int switch_cycle;
  int go_cycle;

  always @(posedge clk) begin
    if (rst_n) begin
      if (ct_load) begin
        load_count++;
        load_cycle = cycle;
      end
      if (ct_sweep) begin
        if (sweep_count == 0) first_sweep_cycle = cycle;
        sweep_count++;
      end
      if (ct_switch) begin
        switch_count++;
        switch_cycle = cycle;
        if (scenario == SCN_DRAIN) begin
          check(cycle - last_busy >= BUSY_TO_SWITCH_MIN, $sformatf(
                "switch %0d cycles after the last busy tile", cycle - last_busy));
          check(cycle - last_rq >= QUEUE_TO_SWITCH_MIN, $sformatf(
                "switch %0d cycles after the last recycle entry", cycle - last_rq));
          check(cycle - last_busy <= SWITCH_MAX || cycle - last_rq <= SWITCH_MAX - SWEEP_WINDOW,
                $sformatf(
                "switch %0d and %0d cycles after the last activity",
                cycle - last_busy,
                cycle - last_rq
                ));
        end
      end
    end
  end

  task automatic clear_monitor();
    load_count = 0;
    sweep_count = 0;
    switch_count = 0;
    load_cycle = 0;
    first_sweep_cycle = 0;
    switch_cycle = 0;
  endtask

  task automatic wait_cycles(input int count);
    repeat (count) @(negedge clk);
  endtask

  // write GO and note the cycle that completed it
  task automatic go(input bit expect_err, input string what);
    apb_write(REG_EPOCH_CMD, EPOCH_CMD_GO, expect_err, what);
    go_cycle = cycle - 1;
  endtask

  task automatic poll_done(output int polls);
    logic [APB_DATA_W-1:0] data;
    bit err;
    polls = 0;
    do begin
      apb_read(REG_EPOCH_STATUS, data, err);
      polls++;
    end while (!data[EST_DONE] && polls < CHANGE_LIMIT);
    check(data[EST_DONE] && !err, "DONE never set");
  endtask

  task automatic reset_dut();
    psel = 1'b0;
    penable = 1'b0;
    pwrite = 1'b0;
    paddr = '0;
    pwdata = '0;
    tl_err = '0;
    tl_trav = '0;
    scenario = SCN_IDLE;
    @(negedge clk);
    rst_n = 1'b0;
    run   = 1'b0;
    wait_cycles(3);
    rst_n = 1'b1;
    run   = 1'b1;
    clear_monitor();
  endtask

  // model of the shadow and active configuration
  int model_mode;
  int model_part;
  int model_elev[COLS];
  int model_mode_active;
  int model_part_active;
  int model_elev_active[COLS];
  int model_count;
  bit model_epoch;
  bit model_cfg_err;

  task automatic model_reset();
    model_mode = MODE_TREE;
    model_part = PART_QUAD;
    model_mode_active = MODE_TREE;
    model_part_active = PART_QUAD;
    for (int c = 0; c < COLS; c++) begin
      model_elev[c] = c;
      model_elev_active[c] = c;
    end
    model_count   = 0;
    model_epoch   = 0;
    model_cfg_err = 0;
  endtask

  function automatic int partition(input int c, input int part);
    int x;
    int y;
    x = c % MESH_X;
    y = c / MESH_X;
    case (part)
      PART_HALF: return x >= MESH_X / 2;
      PART_QUAD: return 2 * (y >= MESH_Y / 2) + (x >= MESH_X / 2);
      default:   return 0;
    endcase
  endfunction

  function automatic bit model_go_ok();
    for (int c = 0; c < COLS; c++) begin
      int e;
      e = model_elev[c];
      if (model_elev[e] != e) return 0;
      if (partition(e, model_part) != partition(c, model_part)) return 0;
    end
    return 1;
  endfunction

  task automatic check_status(input string what);
    apb_expect(REG_EPOCH_STATUS, epoch_status(ST_IDLE, 1, model_cfg_err, model_epoch, model_count),
               0, what);
  endtask

  task automatic check_config(input string what);
    apb_expect(REG_MC_MODE_SHADOW, model_mode, 0, {what, " mode shadow"});
    apb_expect(REG_PART_SHADOW, model_part, 0, {what, " part shadow"});
    apb_expect(REG_MC_MODE_ACTIVE, model_mode_active, 0, {what, " mode active"});
    apb_expect(REG_PART_ACTIVE, model_part_active, 0, {what, " part active"});
    for (int c = 0; c < COLS; c++) begin
      apb_expect(elev_shadow_addr(c), model_elev[c], 0, $sformatf("%s elev shadow %0d", what, c));
      apb_expect(elev_active_addr(c), model_elev_active[c], 0, $sformatf(
                 "%s elev active %0d", what, c));
    end
    check(ct_mode == MODE_W'(model_mode) && ct_part == PART_W'(model_part), {
          what, " broadcast carries the shadow"});
  endtask

  // a full change on an idle network with exact command timing
  task automatic run_change(input string what);
    int polls;
    clear_monitor();
    go(0, what);
    model_cfg_err = 0;
    poll_done(polls);
    model_mode_active = model_mode;
    model_part_active = model_part;
    model_elev_active = model_elev;
    model_count++;
    model_epoch = !model_epoch;
    check(load_count == 1 && switch_count == 1, $sformatf(
          "%s: %0d loads, %0d switches", what, load_count, switch_count));
    if (scenario == SCN_IDLE) begin
      check(load_cycle - go_cycle == GO_TO_LOAD, $sformatf(
            "%s: load %0d cycles after GO", what, load_cycle - go_cycle));
      check(first_sweep_cycle - go_cycle == GO_TO_SWEEP, $sformatf(
            "%s: sweep %0d cycles after GO", what, first_sweep_cycle - go_cycle));
      check(switch_cycle - go_cycle == GO_TO_SWITCH, $sformatf(
            "%s: switch %0d cycles after GO", what, switch_cycle - go_cycle));
      check(sweep_count == 2, $sformatf("%s: %0d sweeps on an idle network", what, sweep_count));
    end
    check_status({what, " status after the change"});
  endtask

  // tests
  task automatic test_reset_values();
    model_reset();
    check_config("reset");
    check_status("reset status");
    apb_expect(REG_ERR_STATUS, 0, 0, "reset ERR_STATUS");
    apb_expect(REG_MESH_INFO, MESH_X | (MESH_Y << MI_Y_LO) | (MESH_Z << MI_Z_LO), 0, "MESH_INFO");
    for (int n = 0; n < NODES; n += NODES - 1) begin
      for (int p = 0; p < NUM_PORTS; p++) begin
        if (has_port(n, p))
          apb_expect(link_cnt_addr(n, p), 0, 0, $sformatf("counter %0d.%0d", n, p));
      end
    end
    check(!ct_stop && !ct_load && !ct_sweep && !ct_switch, "commands idle after reset");
  endtask

  task automatic test_access_errors();
    logic [APB_DATA_W-1:0] data;
    bit err;

    // unaligned and unmapped
    for (int offset = 1; offset < 4; offset++) begin
      apb_write(REG_MC_MODE_SHADOW + APB_ADDR_W'(offset), MODE_CP, 1, "unaligned write");
      apb_expect(REG_MC_MODE_SHADOW + APB_ADDR_W'(offset), 0, 1, "unaligned read");
    end
    apb_expect(12'h024, 0, 1, "unmapped 0x024");
    apb_expect(12'h03c, 0, 1, "unmapped 0x03c");
    apb_expect(12'h0c0, 0, 1, "unmapped 0x0c0");
    apb_expect(12'h7fc, 0, 1, "unmapped 0x7fc");
    apb_write(12'h024, 1, 1, "unmapped write");
    apb_write(12'h400, 1, 1, "unmapped write");
    if (COLS < MAX_COLS) begin
      apb_expect(elev_shadow_addr(COLS), 0, 1, "elev shadow beyond the mesh");
      apb_expect(elev_active_addr(COLS), 0, 1, "elev active beyond the mesh");
      apb_write(elev_shadow_addr(COLS), 0, 1, "elev shadow write beyond the mesh");
    end

    // counters of missing ports and nodes
    apb_expect(link_cnt_addr(0, 2), 0, 1, "counter of a missing west port");
    apb_expect(link_cnt_addr(0, 7), 0, 1, "counter slot 7");
    apb_expect(link_cnt_addr(NODES - 1, 1), 0, 1, "counter of a missing east port");
    if (NODES < 64) apb_expect(link_cnt_addr(NODES, 0), 0, 1, "counter of a node beyond the mesh");
    apb_write(link_cnt_addr(0, 0), 0, 1, "counter write");

    // read-only and write-only
    apb_write(REG_MC_MODE_ACTIVE, MODE_CP, 1, "mode active write");
    apb_write(REG_PART_ACTIVE, PART_ONE, 1, "part active write");
    apb_write(REG_EPOCH_STATUS, 0, 1, "status write");
    apb_write(REG_MESH_INFO, 0, 1, "mesh info write");
    apb_write(elev_active_addr(0), 1, 1, "elev active write");
    apb_expect(REG_EPOCH_CMD, 0, 1, "EPOCH_CMD read");
    apb_expect(REG_CNT_CTRL, 0, 1, "CNT_CTRL read");

    // reserved encodings
    apb_write(REG_MC_MODE_SHADOW, 3, 1, "mode 3");
    apb_write(REG_MC_MODE_SHADOW, 32'h4, 1, "mode bit 2");
    apb_write(REG_MC_MODE_SHADOW, 32'h8000_0001, 1, "mode bit 31");
    apb_write(REG_PART_SHADOW, 3, 1, "part 3");
    apb_write(REG_PART_SHADOW, 32'h100, 1, "part bit 8");
    apb_write(elev_shadow_addr(0), COLS, 1, "elev value beyond the mesh");
    apb_write(elev_shadow_addr(0), 32'h10, 1, "elev bit 4");
    apb_write(elev_shadow_addr(1), 32'h1_0000, 1, "elev bit 16");
    apb_write(REG_EPOCH_CMD, 0, 1, "EPOCH_CMD 0");
    apb_write(REG_EPOCH_CMD, 2, 1, "EPOCH_CMD 2");
    apb_write(REG_EPOCH_CMD, 32'h101, 1, "EPOCH_CMD 0x101");
    apb_write(REG_CNT_CTRL, 0, 1, "CNT_CTRL 0");
    apb_write(REG_CNT_CTRL, 3, 1, "CNT_CTRL 3");

    // none of them had an effect
    wait_cycles(4);
    check(!ct_stop && switch_count == 0, "a rejected command started a change");
    check_config("after rejected accesses");
    check_status("status after rejected accesses");

    // accepted writes of every field value
    for (int mode = 0; mode < 3; mode++) begin
      apb_write(REG_MC_MODE_SHADOW, mode, 0, "mode write");
      apb_expect(REG_MC_MODE_SHADOW, mode, 0, "mode read back");
    end
    model_mode = MODE_SERIAL;
    for (int part = 0; part < 3; part++) begin
      apb_write(REG_PART_SHADOW, part, 0, "part write");
      apb_expect(REG_PART_SHADOW, part, 0, "part read back");
    end
    apb_write(REG_PART_SHADOW, model_part, 0, "part restore");
    apb_write(REG_ERR_STATUS, 32'hffff_fffc, 0, "ERR_STATUS write of ignored bits");
    apb_read(REG_ERR_STATUS, data, err);
    check(data == 0 && !err, "ignored ERR_STATUS bits");
    check_config("after accepted writes");
  endtask

  task automatic test_go_check();
    logic [APB_DATA_W-1:0] data;
    bit err;
    int below;
    int right;

    below = column(0, MESH_Y / 2);
    right = column(MESH_X - 1, 0);

    // elevator that does not serve itself
    apb_write(REG_PART_SHADOW, PART_ONE, 0, "part ONE");
    model_part = PART_ONE;
    apb_write(elev_shadow_addr(0), 1, 0, "column 0 rides column 1");
    apb_write(elev_shadow_addr(1), 2, 0, "column 1 rides column 2");
    model_elev[0] = 1;
    model_elev[1] = 2;
    check(!model_go_ok(), "model rejects a chain of elevators");
    go(1, "GO with an elevator that is not its own");
    model_cfg_err = 1;
    wait_cycles(3);
    check(!ct_stop, "rejected GO raised STOP");
    check_status("CFG_ERR after a rejected GO");

    // the chain is fixed: column 1 serves itself
    apb_write(elev_shadow_addr(1), 1, 0, "column 1 back to itself");
    model_elev[1] = 1;
    check(model_go_ok(), "model accepts column 0 riding column 1");
    run_change("GO clears CFG_ERR");
    check_config("after the first change");

    // the same half but another quadrant
    apb_write(elev_shadow_addr(0), 0, 0, "column 0 back to itself");
    apb_write(elev_shadow_addr(below), below, 0, "lower column back to itself");
    apb_write(elev_shadow_addr(0), below, 0, "column 0 rides a column in the other quadrant");
    model_elev[0] = below;
    model_elev[1] = 1;
    apb_write(REG_PART_SHADOW, PART_QUAD, 0, "part QUAD");
    model_part = PART_QUAD;
    check(!model_go_ok(), "model rejects a quadrant crossing");
    go(1, "GO across quadrants under QUAD");
    model_cfg_err = 1;
    check_status("CFG_ERR after the quadrant crossing");
    check_config("no change after a rejected GO");
    apb_write(REG_PART_SHADOW, PART_HALF, 0, "part HALF");
    model_part = PART_HALF;
    check(model_go_ok(), "model accepts the same map under HALF");
    run_change("same map under HALF");
    check_config("after the HALF change");

    // the same tier but another half
    apb_write(elev_shadow_addr(0), 0, 0, "column 0 back to itself");
    apb_write(elev_shadow_addr(0), right, 0, "column 0 rides the last column of its row");
    model_elev[0] = right;
    check(!model_go_ok(), "model rejects a half crossing");
    go(1, "GO across halves under HALF");
    model_cfg_err = 1;
    check_status("CFG_ERR after the half crossing");
    apb_write(REG_MC_MODE_SHADOW, MODE_CP, 0, "mode CP");
    model_mode = MODE_CP;
    apb_write(REG_PART_SHADOW, PART_ONE, 0, "part ONE");
    model_part = PART_ONE;
    check(model_go_ok(), "model accepts the same map under ONE");
    run_change("same map under ONE");
    check_config("after the ONE change");

    // back to the reset map
    apb_write(elev_shadow_addr(0), 0, 0, "column 0 back to itself");
    apb_write(REG_PART_SHADOW, PART_QUAD, 0, "part QUAD");
    apb_write(REG_MC_MODE_SHADOW, MODE_TREE, 0, "mode TREE");
    model_elev[0] = 0;
    model_part = PART_QUAD;
    model_mode = MODE_TREE;
    run_change("back to the reset configuration");
    apb_read(REG_EPOCH_STATUS, data, err);
    check(data[EST_COUNT_HI:EST_COUNT_LO] == 16'(model_count), "COUNT after four changes");
  endtask

  // GO with busy tiles: shadow writes and a second GO are refused until DONE
  task automatic test_locked_change(input int iteration);
    logic [APB_DATA_W-1:0] data;
    bit err;
    int polls;

    scenario = SCN_DRAIN;
    for (int n = 0; n < NODES; n++) begin
      drain_len[n] = $urandom_range(0, 3) == 0 ? $urandom_range(20, 120) : $urandom_range(0, 10);
      rq_len[n] = $urandom_range(0, 7) == 0 ? $urandom_range(1, 150) : 0;
    end
    clear_monitor();
    go(0, $sformatf("GO under traffic %0d", iteration));
    model_cfg_err = 0;

    apb_read(REG_EPOCH_STATUS, data, err);
    check(!err && !data[EST_DONE] && data[EST_STATE_HI:EST_STATE_LO] != ST_IDLE,
          "DONE cleared and state busy after GO");
    apb_write(REG_MC_MODE_SHADOW, MODE_SERIAL, 1, "mode write during a change");
    apb_write(REG_PART_SHADOW, PART_ONE, 1, "part write during a change");
    apb_write(elev_shadow_addr(COLS - 1), 0, 1, "elev write during a change");
    apb_write(REG_EPOCH_CMD, EPOCH_CMD_GO, 1, "second GO during a change");
    apb_write(REG_EPOCH_CMD, 2, 1, "reserved EPOCH_CMD during a change");
    apb_read(REG_EPOCH_STATUS, data, err);
    check(!data[EST_CFG_ERR] && !data[EST_DONE], "refused GO during a change leaves CFG_ERR clear");
    check(ct_stop, "STOP held during the change");
    poll_done(polls);
    model_mode_active = model_mode;
    model_part_active = model_part;
    model_elev_active = model_elev;
    model_count++;
    model_epoch = !model_epoch;
    check(load_count == 1 && switch_count == 1, "one load and one switch under traffic");
    check_status("status after a change under traffic");
    check_config("shadow kept through the change");
    scenario = SCN_IDLE;
  endtask

  // poll after back-to-back GOs
  task automatic test_back_to_back();
    int polls;
    clear_monitor();
    go(0, "first of two GOs");
    go(1, "second of two GOs");
    poll_done(polls);
    model_count++;
    model_epoch = !model_epoch;
    wait_cycles(GO_TO_SWITCH + 10);
    check(switch_count == 1 && load_count == 1, "two GOs made one change");
    check_status("status after back-to-back GOs");
    check(polls > 1, "DONE was cleared by the GO");
  endtask

  // link counters
  int expected[NODES][NUM_PORTS];

  task automatic clear_counters();
    apb_write(REG_CNT_CTRL, CNT_CTRL_CLEAR, 0, "counter clear");
    for (int n = 0; n < NODES; n++) begin
      for (int p = 0; p < NUM_PORTS; p++) expected[n][p] = 0;
    end
  endtask

  task automatic check_counters(input string what);
    for (int n = 0; n < NODES; n++) begin
      for (int p = 0; p < NUM_PORTS; p++) begin
        if (has_port(n, p)) begin
          apb_expect(link_cnt_addr(n, p), expected[n][p], 0, $sformatf(
                     "%s counter %0d.%0d", what, n, p));
        end
      end
    end
  endtask

  task automatic test_counters();
    clear_counters();
    for (int step = 0; step < 200; step++) begin
      @(negedge clk);
      for (int n = 0; n < NODES; n++) begin
        for (int p = 0; p < NUM_PORTS; p++) begin
          tl_trav[n*NUM_PORTS+p] = $urandom_range(0, 2) == 0;
          if (tl_trav[n*NUM_PORTS+p] && has_port(n, p)) expected[n][p]++;
        end
      end
    end
    @(negedge clk);
    tl_trav = '0;
    wait_cycles(EV_STAGES + 1);
    check_counters("random pulses");
    clear_counters();
    check_counters("after clear");
  endtask

  // an event pulse that reaches its register offset cycles after the completing edge of a write
  task automatic write_with_event(
      input logic [APB_ADDR_W-1:0] addr, input logic [APB_DATA_W-1:0] data,
      input logic [NODES*NUM_ERR-1:0] errors, input logic [NODES*NUM_PORTS-1:0] traversals,
      input int offset, input string what);
    int apb_at;
    int event_at;
    apb_at   = EV_STAGES + 2;
    event_at = apb_at + 2 - EV_STAGES + offset;
    fork
      begin
        repeat (apb_at - 1) @(negedge clk);
        apb_write(addr, data, 0, what);
        check(last_cycles == 2, $sformatf("%s: write took %0d cycles", what, last_cycles));
      end
      begin
        repeat (event_at) @(negedge clk);
        tl_err  = errors;
        tl_trav = traversals;
        @(negedge clk);
        tl_err  = '0;
        tl_trav = '0;
      end
    join
    wait_cycles(EV_STAGES + 1);
  endtask

  task automatic test_same_cycle();
    logic [NODES*NUM_PORTS-1:0] trav;
    logic [NODES*NUM_ERR-1:0] errors;
    int node_a;
    int node_b;

    // clear against a pulse
    trav = '0;
    trav[0] = 1'b1;
    trav[(NODES-1)*NUM_PORTS+6] = 1'b1;
    for (int offset = -1; offset <= 1; offset++) begin
      clear_counters();
      write_with_event(REG_CNT_CTRL, CNT_CTRL_CLEAR, '0, trav, offset, $sformatf(
                       "clear with a pulse at %0d", offset));
      apb_expect(link_cnt_addr(0, 0), offset > 0, 0, $sformatf(
                 "pulse %0d cycles after clear", offset));
      apb_expect(link_cnt_addr(NODES - 1, 6), offset > 0, 0, $sformatf(
                 "down pulse %0d cycles after clear", offset));
    end

    // two nodes log in one cycle: the lower one is recorded
    node_a = NODES / 2 + 1;
    node_b = 4;
    errors = '0;
    errors[node_a*NUM_ERR+ERR_OUT_OF_MESH] = 1'b1;
    errors[node_b*NUM_ERR+ERR_EMPTY_MASK] = 1'b1;
    @(negedge clk);
    tl_err = errors;
    @(negedge clk);
    tl_err = '0;
    wait_cycles(EV_STAGES + 1);
    apb_expect(REG_ERR_STATUS, (node_b << ERS_NODE_LO) | 3, 0, "two nodes in one cycle");

    // a later error keeps the first offender
    errors = '0;
    errors[1*NUM_ERR+ERR_EMPTY_MASK] = 1'b1;
    @(negedge clk);
    tl_err = errors;
    @(negedge clk);
    tl_err = '0;
    wait_cycles(EV_STAGES + 1);
    apb_expect(REG_ERR_STATUS, (node_b << ERS_NODE_LO) | 3, 0, "later error keeps the node");

    // clearing one bit keeps the node, clearing both zeroes it
    apb_write(REG_ERR_STATUS, 1 << ERS_EMPTY_MASK, 0, "W1C of EMPTY_MASK");
    apb_expect(REG_ERR_STATUS, (node_b << ERS_NODE_LO) | (1 << ERS_OUT_OF_MESH), 0,
               "one bit cleared");
    apb_write(REG_ERR_STATUS, 1 << ERS_OUT_OF_MESH, 0, "W1C of OUT_OF_MESH");
    apb_expect(REG_ERR_STATUS, 0, 0, "both bits cleared");

    // W1C against a new error of the same bit in the same cycle
    errors = '0;
    errors[node_a*NUM_ERR+ERR_EMPTY_MASK] = 1'b1;
    @(negedge clk);
    tl_err = errors;
    @(negedge clk);
    tl_err = '0;
    wait_cycles(EV_STAGES + 1);
    apb_expect(REG_ERR_STATUS, (node_a << ERS_NODE_LO) | 1, 0, "error before the W1C");
    errors = '0;
    errors[node_b*NUM_ERR+ERR_EMPTY_MASK] = 1'b1;
    write_with_event(REG_ERR_STATUS, 1 << ERS_EMPTY_MASK, errors, '0, 0, "W1C meets a new error");
    apb_expect(REG_ERR_STATUS, (node_b << ERS_NODE_LO) | 1, 0,
               "new error wins and its node is recorded");

    // the same with the new error one cycle late, and one cycle early
    apb_write(REG_ERR_STATUS, 3, 0, "W1C of both");
    write_with_event(REG_ERR_STATUS, 3, errors, '0, 1, "error one cycle after the W1C");
    apb_expect(REG_ERR_STATUS, (node_b << ERS_NODE_LO) | 1, 0, "late error stays");
    write_with_event(REG_ERR_STATUS, 3, errors, '0, -1, "error one cycle before the W1C");
    apb_expect(REG_ERR_STATUS, 0, 0, "early error cleared");

    // W1C of one bit while the other bit logs a new error
    errors = '0;
    errors[node_a*NUM_ERR+ERR_EMPTY_MASK] = 1'b1;
    @(negedge clk);
    tl_err = errors;
    @(negedge clk);
    tl_err = '0;
    wait_cycles(EV_STAGES + 1);
    errors = '0;
    errors[node_b*NUM_ERR+ERR_OUT_OF_MESH] = 1'b1;
    write_with_event(REG_ERR_STATUS, 1 << ERS_EMPTY_MASK, errors, '0, 0,
                     "W1C of one bit meets an error of the other");
    apb_expect(REG_ERR_STATUS, (node_b << ERS_NODE_LO) | (1 << ERS_OUT_OF_MESH), 0,
               "node of the new error once the old bit is gone");
    apb_write(REG_ERR_STATUS, 3, 0, "W1C of both");
    apb_expect(REG_ERR_STATUS, 0, 0, "ERR_STATUS clear at the end");
  endtask

  // saturation of one counter, preloaded near its limit
  task automatic test_saturation();
    logic [NODES*NUM_PORTS-1:0] trav;
    clear_counters();
    @(negedge clk);
    dut.u_link_counters.g_node[1].g_port[0].g_counter.lc_count_q = 32'hffff_fffd;
    trav = '0;
    trav[1*NUM_PORTS+0] = 1'b1;
    for (int pulse = 0; pulse < 4; pulse++) begin
      @(negedge clk);
      tl_trav = trav;
      @(negedge clk);
      tl_trav = '0;
      wait_cycles(EV_STAGES + 1);
      apb_expect(link_cnt_addr(1, 0), pulse < 2 ? 32'hffff_fffe + pulse : 32'hffff_ffff, 0,
                 $sformatf("counter after %0d pulses near the limit", pulse + 1));
    end
    clear_counters();
    apb_expect(link_cnt_addr(1, 0), 0, 0, "saturated counter cleared");
  endtask

  // PREADY and effects wait for run
  task automatic test_run_low();
    logic [APB_DATA_W-1:0] data;
    bit err;
    @(negedge clk);
    run = 1'b0;
    limit_on = 0;
    fork
      apb_access(1'b1, REG_MC_MODE_SHADOW, MODE_SERIAL, data, err);
      begin
        repeat (8) begin
          @(negedge clk);
          check(!pready, "PREADY while run is low");
        end
        check(dut.rg_mode_shadow == MODE_W'(model_mode), "write took effect while run is low");
        run = 1'b1;
      end
    join
    limit_on = 1;
    check(!err, "write after run rose");
    model_mode = MODE_SERIAL;
    apb_expect(REG_MC_MODE_SHADOW, MODE_SERIAL, 0, "write done after run rose");
    apb_write(REG_MC_MODE_SHADOW, MODE_TREE, 0, "mode back to TREE");
    model_mode = MODE_TREE;
  endtask

  // reset in the middle of a change, then an access in the first cycle after it
  task automatic test_reset_mid_change();
    logic [APB_DATA_W-1:0] data;
    bit err;
    apb_write(REG_PART_SHADOW, PART_HALF, 0, "part HALF before the reset");
    scenario = SCN_DRAIN;
    for (int n = 0; n < NODES; n++) begin
      drain_len[n] = 200;
      rq_len[n] = 0;
    end
    go(0, "GO before the reset");
    wait_cycles(30);
    check(ct_stop, "change under way before the reset");
    @(negedge clk);
    rst_n = 1'b0;
    run = 1'b0;
    scenario = SCN_IDLE;
    wait_cycles(2);
    check(!ct_stop && !pready, "reset drops STOP and PREADY");
    rst_n = 1'b1;
    run   = 1'b1;
    clear_monitor();
    model_reset();
    psel = 1'b1;
    penable = 1'b0;
    pwrite = 1'b0;
    paddr = REG_EPOCH_STATUS;
    @(negedge clk);
    penable = 1'b1;
    @(negedge clk);
    check(pready && !pslverr && prdata == epoch_status(ST_IDLE, 1, 0, 0, 0),
          "first access after reset");
    @(negedge clk);
    psel = 1'b0;
    penable = 1'b0;
    check_config("after a reset in mid-change");
    apb_read(REG_ERR_STATUS, data, err);
    check(data == 0 && !err, "ERR_STATUS after reset");
  endtask

  // a read caught in its access phase by a reset is answered after the reset with reset values
  task automatic test_read_through_reset();
    int cycles;
    @(negedge clk);
    psel = 1'b1;
    penable = 1'b0;
    pwrite = 1'b0;
    paddr = REG_EPOCH_STATUS;
    @(negedge clk);
    penable = 1'b1;
    rst_n = 1'b0;
    run = 1'b0;
    wait_cycles(3);
    check(!pready, "PREADY low in reset with a read waiting");
    rst_n = 1'b1;
    run   = 1'b1;
    clear_monitor();
    model_reset();

    cycles = 0;
    while (!pready && cycles < 16) begin
      @(negedge clk);
      cycles++;
    end
    check(pready && cycles <= ACCESS_LIMIT, $sformatf(
          "waiting read completed %0d cycles after the reset", cycles));
    check(!pslverr && prdata == epoch_status(ST_IDLE, 1, 0, 0, 0), $sformatf(
          "waiting read of EPOCH_STATUS gave 0x%08x PSLVERR %0b after the reset", prdata, pslverr));
    @(negedge clk);
    psel = 1'b0;
    penable = 1'b0;
    check(!ct_stop && !ct_load && !ct_sweep && !ct_switch, "commands idle after the reset");
    check_status("status after a read through reset");
  endtask

  initial begin
    passed = 0;
    failed = 0;
    limit_on = 1;
    cycle = 0;
    last_busy = 0;
    last_rq = 0;
    stop_cycle = 0;
    rst_n = 1'b0;
    run = 1'b0;
    reset_dut();

    test_reset_values();
    test_access_errors();
    test_go_check();
    for (int iteration = 0; iteration < 6; iteration++) test_locked_change(iteration);
    test_back_to_back();
    test_counters();
    test_same_cycle();
    test_saturation();
    test_run_low();
    test_reset_mid_change();
    test_read_through_reset();
    run_change("change after the reset");

    $display("%0d passed, %0d failed", passed, failed);
    if (failed != 0) $fatal(1, "%0d checks failed", failed);
    $finish;
  end

  initial begin
    #(CLK_HALF * 2 * 400000);
    $fatal(1, "testbench timeout");
  end

endmodule
