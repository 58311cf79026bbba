module bn_reconf_chk (
    clk,
    rst_n,
    run,
    psel,
    penable,
    pwrite,
    paddr,
    pwdata,
    pready,
    pslverr,
    ct_stop,
    ct_load,
    ct_switch,
    ct_sweep,
    dr_flag,
    dr_rq_sum,
    rg_go,
    fs_done,
    fs_state,
    rg_mode_shadow,
    rg_part_shadow,
    rg_elev_shadow,
    er_w1c,
    lc_clear
);

  parameter MESH_X = 4;
  parameter MESH_Y = 4;
  parameter MESH_Z = 4;

  `include "bn_defs.vh"
  `include "bn_mesh.vh"
  `include "bn_regs.vh"
  `include "bn_sideband.vh"

  localparam RQ_SUM_W = 9;
  localparam SAMPLE_DELAY = BC_STAGES + SWEEP_WINDOW + RD_STAGES + 1;
  localparam ACCESS_LIMIT = 4;

  input clk;
  input rst_n;
  input run;
  input psel;
  input penable;
  input pwrite;
  input [APB_ADDR_W-1:0] paddr;
  input [APB_DATA_W-1:0] pwdata;
  input pready;
  input pslverr;
  input ct_stop;
  input ct_load;
  input ct_switch;
  input ct_sweep;
  input dr_flag;
  input [RQ_SUM_W-1:0] dr_rq_sum;
  input rg_go;
  input fs_done;
  input [ST_W-1:0] fs_state;
  input [MODE_W-1:0] rg_mode_shadow;
  input [PART_W-1:0] rg_part_shadow;
  input [ELEV_W-1:0] rg_elev_shadow;
  input er_w1c;
  input lc_clear;

  wire complete = psel && penable && pready;
  wire [MODE_W+PART_W+ELEV_W-1:0] shadow = {rg_mode_shadow, rg_part_shadow, rg_elev_shadow};

  // change bookkeeping of the checker's own
  logic in_change;
  logic [1:0] loads;
  logic sweep_pending;
  int sweep_age;
  logic [1:0] clean_history;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      in_change <= 1'b0;
      loads <= 2'd0;
      sweep_pending <= 1'b0;
      sweep_age <= 0;
      clean_history <= 2'b00;
    end else begin
      if (rg_go) begin
        in_change <= 1'b1;
        loads <= 2'd0;
      end else if (fs_done) begin
        in_change <= 1'b0;
      end
      if (ct_load && loads != 2'd3) loads <= loads + 2'd1;

      // a sweep is sampled SAMPLE_DELAY edges after its command left the controller
      if (ct_load) begin
        clean_history <= 2'b00;
      end
      if (ct_sweep) begin
        sweep_pending <= 1'b1;
        sweep_age <= 1;
      end else if (sweep_pending) begin
        if (sweep_age == SAMPLE_DELAY - 1) begin
          sweep_pending <= 1'b0;
          clean_history <= {clean_history[0], !dr_flag && dr_rq_sum == '0};
        end else begin
          sweep_age <= sweep_age + 1;
        end
      end
    end
  end

  // APB timing
  a_ready_bound :
  assert property (@(posedge clk) disable iff (!rst_n || !run) $rose(
      psel && penable
  ) |-> ##[0:ACCESS_LIMIT-1] pready)
  else $error("bn_reconf_chk: access not complete within %0d cycles", ACCESS_LIMIT);

  a_ready_off_without_run :
  assert property (@(posedge clk) disable iff (!rst_n) !run |-> !pready)
  else $error("bn_reconf_chk: PREADY while run is low");

  a_error_with_ready :
  assert property (@(posedge clk) disable iff (!rst_n) pslverr |-> pready)
  else $error("bn_reconf_chk: PSLVERR without PREADY");

  a_master_holds_access :
  assert property (@(posedge clk) disable iff (!rst_n)
    psel && penable && !pready |=> psel && penable && $stable(
      paddr
  ) && $stable(
      pwrite
  ) && $stable(
      pwdata
  ))
  else $error("bn_reconf_chk: access phase changed before PREADY");

  // the GO check result lags the shadow by a cycle, which the setup phase covers
  a_setup_first :
  assert property (@(posedge clk) disable iff (!rst_n) $rose(penable) |-> $past(psel) && psel)
  else $error("bn_reconf_chk: access phase without a setup phase");

  // effects only at a completing access
  a_shadow_by_access :
  assert property (@(posedge clk) disable iff (!rst_n) $changed(
      shadow
  ) |-> $past(
      complete && pwrite
  ))
  else $error("bn_reconf_chk: shadow changed without a completed write");

  a_go_by_access :
  assert property (@(posedge clk) disable iff (!rst_n) rg_go |-> complete && pwrite && !pslverr)
  else $error("bn_reconf_chk: GO taken outside a completing write");

  a_clear_by_access :
  assert property (@(posedge clk) disable iff (!rst_n) (lc_clear || er_w1c) |-> complete && pwrite && !pslverr)
  else $error("bn_reconf_chk: clear outside a completing write");

  // change rules
  a_shadow_locked :
  assert property (@(posedge clk) disable iff (!rst_n) (in_change || rg_go) |=> $stable(shadow))
  else $error("bn_reconf_chk: shadow changed between GO and DONE");

  a_go_when_idle :
  assert property (@(posedge clk) disable iff (!rst_n) rg_go |-> !in_change && fs_state == ST_IDLE)
  else $error("bn_reconf_chk: GO accepted during a change");

  a_stop_through_change :
  assert property (@(posedge clk) disable iff (!rst_n) ct_stop == in_change)
  else
    $error(
        "bn_reconf_chk: ct_stop %0b while in_change %0b", $sampled(ct_stop), $sampled(in_change)
    );

  a_commands_in_change :
  assert property (@(posedge clk) disable iff (!rst_n) (ct_load || ct_sweep || ct_switch) |-> in_change)
  else $error("bn_reconf_chk: command outside a change");

  a_one_load :
  assert property (@(posedge clk) disable iff (!rst_n) ct_load |-> loads == 2'd0)
  else $error("bn_reconf_chk: second LOAD in one change");

  a_switch_after_load :
  assert property (@(posedge clk) disable iff (!rst_n) ct_switch |-> loads == 2'd1 && !ct_load)
  else $error("bn_reconf_chk: SWITCH without exactly one LOAD");

  a_switch_after_clean_sweeps :
  assert property (@(posedge clk) disable iff (!rst_n) ct_switch |-> clean_history == 2'b11 && !sweep_pending)
  else $error("bn_reconf_chk: SWITCH after sweeps %b", $sampled(clean_history));

  a_switch_pulse :
  assert property (@(posedge clk) disable iff (!rst_n) ct_switch |=> !ct_switch && !ct_stop)
  else $error("bn_reconf_chk: SWITCH longer than one cycle or STOP held after it");

  c_go :
  cover property (@(posedge clk) disable iff (!rst_n) rg_go);
  c_dirty_sweep :
  cover property (@(posedge clk) disable iff (!rst_n)
    sweep_pending && sweep_age == SAMPLE_DELAY - 1 && dr_flag);
  c_switch :
  cover property (@(posedge clk) disable iff (!rst_n) ct_switch);

endmodule

bind bn_reconf bn_reconf_chk #(
    .MESH_X(MESH_X),
    .MESH_Y(MESH_Y),
    .MESH_Z(MESH_Z)
) u_reconf_chk (
    .clk           (clk),
    .rst_n         (rst_n),
    .run           (run),
    .psel          (psel),
    .penable       (penable),
    .pwrite        (pwrite),
    .paddr         (paddr),
    .pwdata        (pwdata),
    .pready        (pready),
    .pslverr       (pslverr),
    .ct_stop       (ct_stop),
    .ct_load       (ct_load),
    .ct_switch     (ct_switch),
    .ct_sweep      (ct_sweep),
    .dr_flag       (dr_flag),
    .dr_rq_sum     (dr_rq_sum),
    .rg_go         (rg_go),
    .fs_done       (fs_done),
    .fs_state      (fs_state),
    .rg_mode_shadow(rg_mode_shadow),
    .rg_part_shadow(rg_part_shadow),
    .rg_elev_shadow(rg_elev_shadow),
    .er_w1c        (er_w1c),
    .lc_clear      (lc_clear)
);
