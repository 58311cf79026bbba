module bn_reconf_fsm (
    clk,
    rst_n,
    fs_go,
    dr_flag,
    dr_rq_sum,
    fs_state,
    fs_done,
    ct_stop,
    ct_load,
    ct_switch,
    ct_sweep
);

  `include "bn_regs.vh"
  `include "bn_sideband.vh"

  localparam RQ_SUM_W = 9;
  localparam SWEEPS_NEEDED = 2;

  // the sample covers SWEEP_WINDOW cycles of flags after the clear reached every tile
  localparam SAMPLE_DELAY = BC_STAGES + SWEEP_WINDOW + RD_STAGES + 1;
  localparam TIMER_W = 5;
  localparam [TIMER_W-1:0] BC_WAIT = BC_STAGES;
  localparam [TIMER_W-1:0] SAMPLE_WAIT = SAMPLE_DELAY - 1;
  localparam CLEAN_W = 2;
  localparam [CLEAN_W-1:0] LAST_CLEAN = SWEEPS_NEEDED - 1;

  input clk;
  input rst_n;

  // accepted GO, at the edge that completes its access
  input fs_go;

  input dr_flag;
  input [RQ_SUM_W-1:0] dr_rq_sum;

  output [ST_W-1:0] fs_state;

  // one-cycle pulse at the edge that ends the switch cycle
  output fs_done;

  output ct_stop;
  output ct_load;
  output ct_switch;
  output ct_sweep;

  reg [ST_W-1:0] fs_state_q;
  reg [TIMER_W-1:0] fs_timer_q;
  reg [CLEAN_W-1:0] fs_clean_q;
  reg ct_stop_q;
  reg ct_load_q;
  reg ct_switch_q;
  reg ct_sweep_q;

  wire fs_timer_out = fs_timer_q == {TIMER_W{1'b0}};
  wire fs_sample_clean = !dr_flag && dr_rq_sum == {RQ_SUM_W{1'b0}};

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      fs_state_q  <= ST_IDLE;
      fs_timer_q  <= {TIMER_W{1'b0}};
      fs_clean_q  <= {CLEAN_W{1'b0}};
      ct_stop_q   <= 1'b0;
      ct_load_q   <= 1'b0;
      ct_switch_q <= 1'b0;
      ct_sweep_q  <= 1'b0;
    end else begin
      ct_load_q   <= 1'b0;
      ct_sweep_q  <= 1'b0;
      ct_switch_q <= 1'b0;

      case (fs_state_q)
        ST_IDLE: begin
          if (fs_go) begin
            ct_stop_q  <= 1'b1;
            fs_timer_q <= BC_WAIT;
            fs_state_q <= ST_STOP;
          end
        end

        // let STOP reach every tile before the load
        ST_STOP: begin
          if (fs_timer_out) begin
            ct_load_q  <= 1'b1;
            fs_timer_q <= BC_WAIT;
            fs_state_q <= ST_LOAD;
          end else begin
            fs_timer_q <= fs_timer_q - 1'b1;
          end
        end

        ST_LOAD: begin
          if (fs_timer_out) begin
            ct_sweep_q <= 1'b1;
            fs_timer_q <= SAMPLE_WAIT;
            fs_clean_q <= {CLEAN_W{1'b0}};
            fs_state_q <= ST_DRAIN;
          end else begin
            fs_timer_q <= fs_timer_q - 1'b1;
          end
        end

        // sample, then either switch or start the next sweep at once
        ST_DRAIN: begin
          if (!fs_timer_out) begin
            fs_timer_q <= fs_timer_q - 1'b1;
          end else if (fs_sample_clean && fs_clean_q == LAST_CLEAN) begin
            ct_switch_q <= 1'b1;
            fs_state_q  <= ST_SWITCH;
          end else begin
            ct_sweep_q <= 1'b1;
            fs_timer_q <= SAMPLE_WAIT;
            fs_clean_q <= fs_sample_clean ? fs_clean_q + 1'b1 : {CLEAN_W{1'b0}};
          end
        end

        // stop stays high through the switch cycle so that no tile accepts a send
        // before its epoch has flipped
        ST_SWITCH: begin
          ct_stop_q  <= 1'b0;
          fs_state_q <= ST_IDLE;
        end

        // no coverage: the state register holds only the five defined states, and this
        // recovery arm cannot be reached
        /* verilator coverage_off */
        default: begin
          ct_stop_q  <= 1'b0;
          fs_state_q <= ST_IDLE;
        end
        /* verilator coverage_on */
      endcase
    end
  end

  assign fs_state  = fs_state_q;
  assign fs_done   = fs_state_q == ST_SWITCH;
  assign ct_stop   = ct_stop_q;
  assign ct_load   = ct_load_q;
  assign ct_switch = ct_switch_q;
  assign ct_sweep  = ct_sweep_q;

endmodule
