module bn_d2d_regs_chk #(
    parameter int LANES = 184
) (
    input logic clk,
    input logic rst_n,
    input logic run,
    input logic psel,
    input logic penable,
    input logic pwrite,
    input logic [11:0] paddr,
    input logic [31:0] pwdata,
    input logic [31:0] prdata,
    input logic pready,
    input logic pslverr,
    input logic rg_auto_repair,
    input logic rg_retrain,
    input logic [LANES-1:0] rg_lane_exclude,
    input logic [103:0] rg_timers,
    input logic [7:0] lc_err,
    input logic [7:0] er_status,
    input logic [2:0] er_kind,
    input logic [2:0] er_state,
    input logic [3:0] er_group,
    input logic cn_clear,
    input logic [10:0] cn_event,
    input logic [12*32-1:0] cn_count_all
);

  // the shared definitions are wider than this checker needs
  /* verilator lint_off UNUSEDPARAM */
  `include "bn_d2d_regs.vh"
  /* verilator lint_on UNUSEDPARAM */

  localparam int NUM_CNT = 12;
  localparam int CNT_W = 32;

  logic reset_seen;

  bn_d2d_chk_start u_start (
      .clk    (clk),
      .rst_n  (rst_n),
      .started(reset_seen)
  );

  logic access;
  logic write_done;
  logic write_ctrl;
  logic write_timer;
  logic write_exclude;
  logic write_w1c;

  assign access = psel && penable;
  assign write_done = pready && pwrite && !pslverr;
  assign write_ctrl = write_done && paddr == DREG_CTRL;
  assign write_timer = write_done && paddr >= DREG_REPLAY_TIMEOUT && paddr <= DREG_REPAIR_WINDOW;
  assign write_exclude = write_done && paddr[11:5] == DREG_LANE_EXCLUDE[11:5];
  assign write_w1c = write_done && paddr == DREG_ERR_STATUS;

  // APB timing
  a_ready_in_reset :
  assert property (@(posedge clk) !run |-> !pready)
  else $error("bn_d2d_regs_chk: PREADY in reset");

  a_no_wait :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen) run && access |-> pready)
  else $error("bn_d2d_regs_chk: access phase without PREADY");

  a_ready_in_access :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen) pready |-> access)
  else $error("bn_d2d_regs_chk: PREADY outside an access phase");

  a_error_at_completion :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen) pslverr |-> pready)
  else $error("bn_d2d_regs_chk: PSLVERR outside a completing access");

  a_rdata_quiet :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen) !pready || pwrite || pslverr |-> prdata == '0)
  else $error("bn_d2d_regs_chk: PRDATA not zero outside a good read");

  a_setup_first :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen) access |-> $past(
      psel
  ) && $stable(
      paddr
  ) && $stable(
      pwrite
  ))
  else $error("bn_d2d_regs_chk: access phase without a setup phase of the same transfer");

  // effects only by completed writes
  a_retrain_by_write :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen) rg_retrain |-> $past(
      write_ctrl && pwdata[DCTRL_RETRAIN]
  ))
  else $error("bn_d2d_regs_chk: RETRAIN pulse without a write");

  a_retrain_pulse :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen) rg_retrain |=> !rg_retrain)
  else $error("bn_d2d_regs_chk: RETRAIN longer than one cycle");

  a_ctrl_by_write :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen) $changed(
      rg_auto_repair
  ) |-> $past(
      write_ctrl
  ))
  else $error("bn_d2d_regs_chk: AUTO_REPAIR changed without a write");

  a_timers_by_write :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen) $changed(
      rg_timers
  ) |-> $past(
      write_timer
  ))
  else $error("bn_d2d_regs_chk: a timer register changed without a write");

  a_exclude_by_write :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen) $changed(
      rg_lane_exclude
  ) |-> $past(
      write_exclude
  ))
  else $error("bn_d2d_regs_chk: LANE_EXCLUDE changed without a write");

  a_clear_by_write :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen)
    cn_clear |-> write_done && paddr == DREG_CNT_CTRL && pwdata[DCNT_CTRL_CLEAR])
  else $error("bn_d2d_regs_chk: counter clear without a CNT_CTRL write");

  // error log
  a_info_zero_when_clean :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen)
    er_status == '0 |-> er_kind == '0 && er_state == '0 && er_group == '0)
  else $error("bn_d2d_regs_chk: ERR_INFO not zero while ERR_STATUS is zero");

  genvar kind;
  generate
    for (kind = 0; kind < 8; kind++) begin : g_kind
      a_error_sets :
      assert property (@(posedge clk) disable iff (!rst_n || !reset_seen) lc_err[kind] |=> er_status[kind])
      else $error("bn_d2d_regs_chk: error %0d not logged", kind);

      a_sticky :
      assert property (@(posedge clk) disable iff (!rst_n || !reset_seen) $past(
          er_status[kind]
      ) && !er_status[kind] |-> $past(
          write_w1c && pwdata[kind]
      ))
      else $error("bn_d2d_regs_chk: ERR_STATUS bit %0d cleared without a write of 1", kind);
    end
  endgenerate

  // counters
  genvar counter;
  generate
    for (counter = 0; counter < NUM_CNT; counter++) begin : g_counter
      logic [CNT_W-1:0] count;
      logic [CNT_W-1:0] count_q;
      logic clear_q;
      logic seen_q;
      assign count = cn_count_all[counter*CNT_W+:CNT_W];

      // the previous value is kept here, because $past of a part-select in a generate block is
      // sampled at the wrong time by Verilator
      always_ff @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          count_q <= '0;
          clear_q <= 1'b0;
          seen_q  <= 1'b0;
        end else begin
          count_q <= count;
          clear_q <= cn_clear;
          seen_q  <= 1'b1;
        end
      end

      a_no_decrease :
      assert property (@(posedge clk) disable iff (!rst_n || !reset_seen) seen_q && !clear_q |-> count >= count_q)
      else $error("bn_d2d_regs_chk: counter %0d fell without a clear", counter);

      a_clear_wins :
      assert property (@(posedge clk) disable iff (!rst_n || !reset_seen)
        cn_clear |=> count == '0 ##1 count == '0 || cn_clear)
      else $error("bn_d2d_regs_chk: counter %0d counted an event of its clear cycle", counter);

      a_saturate :
      assert property (@(posedge clk) disable iff (!rst_n || !reset_seen)
        seen_q && !clear_q && count_q == '1 |-> count == '1)
      else $error("bn_d2d_regs_chk: counter %0d wrapped", counter);
    end
  endgenerate

  c_slverr :
  cover property (@(posedge clk) disable iff (!rst_n || !reset_seen) pslverr);
  c_w1c_meets_error :
  cover property (@(posedge clk) disable iff (!rst_n || !reset_seen) write_w1c && (lc_err & pwdata[7:0]) != '0);
  c_clear_meets_event :
  cover property (@(posedge clk) disable iff (!rst_n || !reset_seen) cn_clear && cn_event != '0);

endmodule

bind bn_d2d_regs bn_d2d_regs_chk #(
    .LANES(LANES)
) u_regs_chk (
    .clk(clk),
    .rst_n(rst_n),
    .run(run),
    .psel(psel),
    .penable(penable),
    .pwrite(pwrite),
    .paddr(paddr),
    .pwdata(pwdata),
    .prdata(prdata),
    .pready(pready),
    .pslverr(pslverr),
    .rg_auto_repair(rg_auto_repair),
    .rg_retrain(rg_retrain),
    .rg_lane_exclude(rg_lane_exclude),
    .rg_timers({
      rg_replay_timeout,
      rg_nak_holdoff,
      rg_retrain_rewinds,
      rg_train_timeout,
      rg_train_attempts,
      rg_backoff_cycles,
      rg_train_arm,
      rg_repair_threshold,
      rg_repair_window
    }),
    .lc_err(lc_err),
    .er_status(er_status_q),
    .er_kind(er_kind_q),
    .er_state(er_state_q),
    .er_group({{(4 - LGROUP_W) {1'b0}}, er_group_q}),
    .cn_clear(cn_clear),
    .cn_event(cn_event_q),
    .cn_count_all(cn_count_all)
);
