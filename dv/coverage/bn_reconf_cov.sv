module bn_reconf_cov (
    input logic clk,
    input logic rst_n,

    input logic [2:0] fs_state,
    input logic dr_flag,
    input logic [1:0] mode_active,
    input logic [1:0] mode_shadow,
    input logic [1:0] part_active,
    input logic [1:0] part_shadow,

    // decided in the first cycle of an APB access
    input logic go_access,
    input logic shadow_write,
    input logic locked,
    input logic check_ok
);

  localparam logic [2:0] STOP = 3'd1;
  localparam logic [2:0] LOAD = 3'd2;
  localparam logic [2:0] DRAIN = 3'd3;
  localparam logic [2:0] SWITCH = 3'd4;
  localparam logic [1:0] TREE = 2'd0;
  localparam logic [1:0] CP = 2'd1;
  localparam logic [1:0] SERIAL = 2'd2;
  localparam logic [1:0] ONE = 2'd0;
  localparam logic [1:0] HALF = 2'd1;
  localparam logic [1:0] QUAD = 2'd2;

  logic busy_drain;

  assign busy_drain = fs_state == DRAIN && dr_flag;

  // traffic in flight while leaving or entering each mode and geometry
  c_drain_busy_from_tree :
  cover property (@(posedge clk) disable iff (!rst_n) busy_drain && mode_active == TREE);
  c_drain_busy_from_cp :
  cover property (@(posedge clk) disable iff (!rst_n) busy_drain && mode_active == CP);
  c_drain_busy_from_serial :
  cover property (@(posedge clk) disable iff (!rst_n) busy_drain && mode_active == SERIAL);
  c_drain_busy_to_tree :
  cover property (@(posedge clk) disable iff (!rst_n) busy_drain && mode_shadow == TREE);
  c_drain_busy_to_cp :
  cover property (@(posedge clk) disable iff (!rst_n) busy_drain && mode_shadow == CP);
  c_drain_busy_to_serial :
  cover property (@(posedge clk) disable iff (!rst_n) busy_drain && mode_shadow == SERIAL);
  c_drain_busy_from_one :
  cover property (@(posedge clk) disable iff (!rst_n) busy_drain && part_active == ONE);
  c_drain_busy_from_half :
  cover property (@(posedge clk) disable iff (!rst_n) busy_drain && part_active == HALF);
  c_drain_busy_from_quad :
  cover property (@(posedge clk) disable iff (!rst_n) busy_drain && part_active == QUAD);
  c_drain_busy_to_one :
  cover property (@(posedge clk) disable iff (!rst_n) busy_drain && part_shadow == ONE);
  c_drain_busy_to_half :
  cover property (@(posedge clk) disable iff (!rst_n) busy_drain && part_shadow == HALF);
  c_drain_busy_to_quad :
  cover property (@(posedge clk) disable iff (!rst_n) busy_drain && part_shadow == QUAD);

  // GO refused in each change state
  c_go_in_stop :
  cover property (@(posedge clk) disable iff (!rst_n) go_access && locked && fs_state == STOP);
  c_go_in_load :
  cover property (@(posedge clk) disable iff (!rst_n) go_access && locked && fs_state == LOAD);
  c_go_in_drain :
  cover property (@(posedge clk) disable iff (!rst_n) go_access && locked && fs_state == DRAIN);
  c_go_in_switch :
  cover property (@(posedge clk) disable iff (!rst_n) go_access && locked && fs_state == SWITCH);

  c_shadow_write_in_change :
  cover property (@(posedge clk) disable iff (!rst_n) shadow_write && locked);
  c_go_check_refused :
  cover property (@(posedge clk) disable iff (!rst_n) go_access && !locked && !check_ok);

endmodule

bind bn_reconf bn_reconf_cov u_bn_reconf_cov (
    .clk(clk),
    .rst_n(rst_n),
    .fs_state(fs_state),
    .dr_flag(dr_flag),
    .mode_active(u_regs.rg_mode_active_q),
    .mode_shadow(rg_mode_shadow),
    .part_active(u_regs.rg_part_active_q),
    .part_shadow(rg_part_shadow),
    .go_access(u_regs.ap_first && pwrite && paddr == REG_EPOCH_CMD && pwdata == EPOCH_CMD_GO),
    .shadow_write(u_regs.ap_first && pwrite &&
        (paddr == REG_MC_MODE_SHADOW || paddr == REG_PART_SHADOW || u_regs.ap_sel_elev_shadow)),
    .locked(!u_regs.rg_done_q),
    .check_ok(u_regs.rg_gc_ok_q)
);
