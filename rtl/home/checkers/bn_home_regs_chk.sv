module bn_home_regs_chk (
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
    rg_slice_mask,
    rg_slice_id,
    er_status,
    er_clear,
    er_kind,
    er_src,
    er_op,
    er_addr,
    cn_clear,
    cn_count_all
);

  `include "bn_defs.vh"
  `include "bn_home_defs.vh"
  `include "bn_home_regs.vh"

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
  input [SLICE_W-1:0] rg_slice_mask;
  input [SLICE_W-1:0] rg_slice_id;
  input [NUM_HERR-1:0] er_status;
  input [NUM_HERR-1:0] er_clear;
  input [HERR_W-1:0] er_kind;
  input [NODE_W-1:0] er_src;
  input [OP_W-1:0] er_op;
  input [ADDR_W-1:0] er_addr;
  input cn_clear;
  input [NUM_HCNT*HCNT_W-1:0] cn_count_all;

  wire complete = psel && penable && pready;
  wire write_done = complete && pwrite && !pslverr;
  wire [NUM_HERR-1:0] written_ones = pwdata[NUM_HERR-1:0];

  // access-phase cycles that have gone by without pready
  int waited;
  wire overdue = waited >= ACCESS_LIMIT - 1;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      waited <= 0;
    end else if (!run || !psel || !penable || pready) begin
      waited <= 0;
    end else begin
      waited <= waited + 1;
    end
  end

  // APB timing
  a_ready_bound :
  assert property (@(posedge clk) disable iff (!rst_n || !run) psel && penable && overdue |-> pready)
  else $error("bn_home_regs_chk: access not complete within %0d cycles", ACCESS_LIMIT);

  a_ready_off_without_run :
  assert property (@(posedge clk) disable iff (!rst_n) !run |-> !pready)
  else $error("bn_home_regs_chk: PREADY while run is low");

  a_error_at_completion :
  assert property (@(posedge clk) disable iff (!rst_n) pslverr |-> complete)
  else $error("bn_home_regs_chk: PSLVERR outside a completing access");

  a_master_holds_access :
  assert property (@(posedge clk) disable iff (!rst_n)
    psel && penable && !pready |=> psel && penable && $stable(
      paddr
  ) && $stable(
      pwrite
  ) && $stable(
      pwdata
  ))
  else $error("bn_home_regs_chk: access phase changed before PREADY");

  // effects only by a completed write
  a_slice_by_write :
  assert property (@(posedge clk) disable iff (!rst_n) $changed(
      {rg_slice_mask, rg_slice_id}
  ) |-> $past(
      write_done && paddr == HREG_SLICE
  ))
  else $error("bn_home_regs_chk: SLICE changed without a completed write");

  a_clear_by_write :
  assert property (@(posedge clk) disable iff (!rst_n) cn_clear |-> $past(
      write_done && paddr == HREG_CNT_CTRL && pwdata == HCNT_CTRL_CLEAR
  ))
  else $error("bn_home_regs_chk: counter clear without a completed CNT_CTRL write");

  a_w1c_by_write :
  assert property (@(posedge clk) disable iff (!rst_n) er_clear != '0 |-> $past(
      write_done && paddr == HREG_ERR_STATUS
  ) && (er_clear & ~$past(
      written_ones
  )) == '0)
  else $error("bn_home_regs_chk: ERR_STATUS clear without a completed write");

  // error log
  a_info_zero_when_clean :
  assert property (@(posedge clk) disable iff (!rst_n)
    er_status == '0 |-> er_kind == '0 && er_src == '0 && er_op == '0 && er_addr == '0)
  else $error("bn_home_regs_chk: ERR_INFO or ERR_ADDR not zero while ERR_STATUS is zero");

  genvar bit_index;
  generate
    for (bit_index = 0; bit_index < NUM_HERR; bit_index = bit_index + 1) begin : g_err_bit
      a_sticky :
      assert property (@(posedge clk) disable iff (!rst_n) $fell(
          er_status[bit_index]
      ) |-> $past(
          er_clear[bit_index]
      ))
      else $error("bn_home_regs_chk: ERR_STATUS bit %0d cleared without a write of 1", bit_index);
    end
  endgenerate

  // counters
  genvar counter;
  generate
    for (counter = 0; counter < NUM_HCNT; counter = counter + 1) begin : g_counter
      wire [HCNT_W-1:0] count = cn_count_all[counter*HCNT_W+:HCNT_W];

      // the previous value is kept in a register of its own, because Verilator samples $past of
      // a part-select in a generate block at the wrong time
      logic [HCNT_W-1:0] count_q;
      logic clear_q;
      logic seen_q;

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
      assert property (@(posedge clk) disable iff (!rst_n) seen_q && !clear_q |-> count >= count_q)
      else
        $error(
            "bn_home_regs_chk: counter %0d fell from %h to %h without a clear",
            counter,
            count_q,
            count
        );

      a_clear_wins :
      assert property (@(posedge clk) disable iff (!rst_n) cn_clear |=> count == '0)
      else $error("bn_home_regs_chk: counter %0d not zero after a clear", counter);
    end
  endgenerate

  c_slverr :
  cover property (@(posedge clk) disable iff (!rst_n) pslverr);
  c_w1c_meets_error :
  cover property (@(posedge clk) disable iff (!rst_n) er_clear != '0 ##1 (er_status & $past(
      er_clear
  )) != '0);
  c_counter_clear :
  cover property (@(posedge clk) disable iff (!rst_n) cn_clear);

endmodule

bind bn_home_regs bn_home_regs_chk u_regs_chk (
    .clk          (clk),
    .rst_n        (rst_n),
    .run          (run),
    .psel         (psel),
    .penable      (penable),
    .pwrite       (pwrite),
    .paddr        (paddr),
    .pwdata       (pwdata),
    .pready       (pready),
    .pslverr      (pslverr),
    .rg_slice_mask(rg_slice_mask),
    .rg_slice_id  (rg_slice_id),
    .er_status    (er_status_q),
    .er_clear     (er_clear_q),
    .er_kind      (er_kind_q),
    .er_src       (er_src_q),
    .er_op        (er_op_q),
    .er_addr      (er_addr_q),
    .cn_clear     (cn_clear_q),
    .cn_count_all (cn_count_all)
);
