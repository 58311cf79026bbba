module bn_home_regs (
    clk,
    rst_n,
    run,
    psel,
    penable,
    pwrite,
    paddr,
    pwdata,
    prdata,
    pready,
    pslverr,
    rg_slice_mask,
    rg_slice_id,
    dr_init_done,
    tt_used,
    tt_binv_used,
    iq_count,
    iq_acc_valid,
    iq_acc_op,
    iq_err_valid,
    iq_err_kind,
    iq_err_src,
    iq_err_op,
    iq_err_addr,
    dr_err_valid,
    dr_err_src,
    dr_err_op,
    dr_err_addr,
    ri_err_valid,
    ri_err_kind,
    ri_err_src,
    ri_err_op,
    ri_err_addr,
    sn_sent,
    sn_targets,
    dr_binv_valid,
    dr_retry_line,
    dr_retry_res,
    mi_rd_issued,
    mi_wr_issued
);

  parameter SETS = 256;
  parameter WAYS = 8;
  parameter MAX_OUT = 2;
  parameter TT_ENTRIES = 32;

  `include "bn_defs.vh"
  `include "bn_home_defs.vh"
  `include "bn_home_regs.vh"

  localparam IQ_DEPTH = MASK_W * MAX_OUT;
  localparam IQ_CNT_W = $clog2(IQ_DEPTH) + 1;
  localparam TT_CNT_W = $clog2(TT_ENTRIES) + 1;
  localparam INTAKE_W = HST_INTAKE_HI - HST_INTAKE_LO + 1;
  localparam CNT_SEL_W = 4;
  localparam ERR_SOURCES = 3;
  localparam INC_W = ACK_W;

  localparam AP_OP_W = 2;
  localparam [AP_OP_W-1:0] AP_OP_NONE = 2'd0;
  localparam [AP_OP_W-1:0] AP_OP_SLICE = 2'd1;
  localparam [AP_OP_W-1:0] AP_OP_W1C = 2'd2;
  localparam [AP_OP_W-1:0] AP_OP_CLEAR = 2'd3;

  localparam [APB_DATA_W-1:0] HOME_INFO = (SETS << HINFO_SETS_LO) | (WAYS << HINFO_WAYS_LO) |
      (TT_ENTRIES << HINFO_TT_LO);
  localparam SLICE_ONES = (1 << SLICE_W) - 1;
  localparam [APB_DATA_W-1:0] SLICE_FIELDS = (SLICE_ONES << HSLICE_MASK_LO) |
      (SLICE_ONES << HSLICE_ID_LO);

  input clk;
  input rst_n;
  input run;

  // APB slave
  input psel;
  input penable;
  input pwrite;
  input [APB_ADDR_W-1:0] paddr;
  input [APB_DATA_W-1:0] pwdata;
  output [APB_DATA_W-1:0] prdata;
  output pready;
  output pslverr;

  // slice configuration
  output [SLICE_W-1:0] rg_slice_mask;
  output [SLICE_W-1:0] rg_slice_id;

  // status
  input dr_init_done;
  input [TT_CNT_W-1:0] tt_used;
  input [TT_CNT_W-1:0] tt_binv_used;
  input [IQ_CNT_W-1:0] iq_count;

  // error events
  input iq_err_valid;
  input [HERR_W-1:0] iq_err_kind;
  input [NODE_W-1:0] iq_err_src;
  input [OP_W-1:0] iq_err_op;
  input [ADDR_W-1:0] iq_err_addr;
  input dr_err_valid;
  input [NODE_W-1:0] dr_err_src;
  input [OP_W-1:0] dr_err_op;
  input [ADDR_W-1:0] dr_err_addr;
  input ri_err_valid;
  input [HERR_W-1:0] ri_err_kind;
  input [NODE_W-1:0] ri_err_src;
  input [OP_W-1:0] ri_err_op;
  input [ADDR_W-1:0] ri_err_addr;

  // counter events
  input iq_acc_valid;
  input [OP_W-1:0] iq_acc_op;
  input sn_sent;
  input [ACK_W-1:0] sn_targets;
  input dr_binv_valid;
  input dr_retry_line;
  input dr_retry_res;
  input mi_rd_issued;
  input mi_wr_issued;

  // access state: response registered in the first access cycle, effect at completion
  reg ap_ready_q;
  reg ap_err_q;
  reg [AP_OP_W-1:0] ap_op_q;
  reg [APB_DATA_W-1:0] ap_rdata_q;

  wire ap_access = run && psel && penable;
  wire ap_first = ap_access && !ap_ready_q;
  wire ap_complete = ap_access && ap_ready_q;
  wire [AP_OP_W-1:0] ap_op_done = ap_complete ? ap_op_q : AP_OP_NONE;

  // register state
  reg [SLICE_W-1:0] rg_slice_mask_q;
  reg [SLICE_W-1:0] rg_slice_id_q;
  reg st_init_done_q;
  reg [TT_CNT_W-1:0] st_tt_used_q;
  reg [TT_CNT_W-1:0] st_binv_used_q;
  reg [INTAKE_W-1:0] st_intake_q;
  reg [NUM_HERR-1:0] er_status_q;
  reg [HERR_W-1:0] er_kind_q;
  reg [NODE_W-1:0] er_src_q;
  reg [OP_W-1:0] er_op_q;
  reg [ADDR_W-1:0] er_addr_q;
  wire [NUM_HCNT*HCNT_W-1:0] cn_count_all;

  // address decode
  wire ap_aligned = paddr[1:0] == 2'b00;
  wire ap_sel_cnt = paddr[APB_ADDR_W-1:CNT_SEL_W+2] == HREG_CNT[APB_ADDR_W-1:CNT_SEL_W+2];
  wire [CNT_SEL_W-1:0] ap_cnt_sel = paddr[CNT_SEL_W+1:2];
  wire ap_cnt_mapped = {1'b0, ap_cnt_sel} < NUM_HCNT[CNT_SEL_W:0];

  reg [HCNT_W-1:0] ap_cnt_word;

  integer index;

  always @(*) begin
    ap_cnt_word = {HCNT_W{1'b0}};
    for (index = 0; index < NUM_HCNT; index = index + 1) begin
      if (ap_cnt_sel == index[CNT_SEL_W-1:0]) begin
        ap_cnt_word = cn_count_all[index*HCNT_W+:HCNT_W];
      end
    end
  end

  // read words
  reg [APB_DATA_W-1:0] rg_slice_word;
  reg [APB_DATA_W-1:0] rg_status_word;
  reg [APB_DATA_W-1:0] rg_err_info_word;

  always @(*) begin
    rg_slice_word = {APB_DATA_W{1'b0}};
    rg_slice_word[HSLICE_MASK_HI:HSLICE_MASK_LO] = rg_slice_mask_q;
    rg_slice_word[HSLICE_ID_HI:HSLICE_ID_LO] = rg_slice_id_q;

    rg_status_word = {APB_DATA_W{1'b0}};
    rg_status_word[HST_INIT_DONE] = st_init_done_q;
    rg_status_word[HST_TT_LO+:TT_CNT_W] = st_tt_used_q;
    rg_status_word[HST_BINV_LO+:TT_CNT_W] = st_binv_used_q;
    rg_status_word[HST_INTAKE_HI:HST_INTAKE_LO] = st_intake_q;

    rg_err_info_word = {APB_DATA_W{1'b0}};
    rg_err_info_word[HEI_KIND_HI:HEI_KIND_LO] = er_kind_q;
    rg_err_info_word[HEI_SRC_HI:HEI_SRC_LO] = er_src_q;
    rg_err_info_word[HEI_OP_HI:HEI_OP_LO] = er_op_q;
  end

  // response of the first access cycle
  reg ap_err;
  reg [AP_OP_W-1:0] ap_op;
  reg [APB_DATA_W-1:0] ap_rdata;

  always @(*) begin
    ap_err = 1'b0;
    ap_op = AP_OP_NONE;
    ap_rdata = {APB_DATA_W{1'b0}};

    if (!ap_aligned) begin
      ap_err = 1'b1;
    end else if (ap_sel_cnt) begin
      if (pwrite || !ap_cnt_mapped) ap_err = 1'b1;
      else ap_rdata = ap_cnt_word;
    end else begin
      case (paddr)
        HREG_HOME_INFO: begin
          if (pwrite) ap_err = 1'b1;
          else ap_rdata = HOME_INFO;
        end
        HREG_SLICE: begin
          if (!pwrite) ap_rdata = rg_slice_word;
          else if ((pwdata & ~SLICE_FIELDS) != {APB_DATA_W{1'b0}}) ap_err = 1'b1;
          else ap_op = AP_OP_SLICE;
        end
        HREG_STATUS: begin
          if (pwrite) ap_err = 1'b1;
          else ap_rdata = rg_status_word;
        end
        HREG_ERR_STATUS: begin
          if (pwrite) ap_op = AP_OP_W1C;
          else ap_rdata[NUM_HERR-1:0] = er_status_q;
        end
        HREG_ERR_INFO: begin
          if (pwrite) ap_err = 1'b1;
          else ap_rdata = rg_err_info_word;
        end
        HREG_ERR_ADDR_LO: begin
          if (pwrite) ap_err = 1'b1;
          else ap_rdata = er_addr_q[APB_DATA_W-1:0];
        end
        HREG_ERR_ADDR_HI: begin
          if (pwrite) ap_err = 1'b1;
          else ap_rdata[ADDR_W-APB_DATA_W-1:0] = er_addr_q[ADDR_W-1:APB_DATA_W];
        end
        HREG_CNT_CTRL: begin
          if (!pwrite || pwdata != HCNT_CTRL_CLEAR) ap_err = 1'b1;
          else ap_op = AP_OP_CLEAR;
        end
        default: ap_err = 1'b1;
      endcase
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ap_ready_q <= 1'b0;
      ap_err_q <= 1'b0;
      ap_op_q <= AP_OP_NONE;
      ap_rdata_q <= {APB_DATA_W{1'b0}};
    end else if (run) begin
      if (!psel) begin
        ap_ready_q <= 1'b0;
      end else if (ap_first) begin
        ap_err_q <= ap_err;
        ap_op_q <= ap_op;
        ap_rdata_q <= ap_rdata;
        ap_ready_q <= 1'b1;
      end else if (ap_complete) begin
        ap_ready_q <= 1'b0;
        ap_op_q <= AP_OP_NONE;
      end
    end
  end

  assign pready  = run && ap_ready_q;
  assign pslverr = pready && ap_err_q;
  assign prdata  = pready ? ap_rdata_q : {APB_DATA_W{1'b0}};

  // slice configuration
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rg_slice_mask_q <= {SLICE_W{1'b0}};
      rg_slice_id_q   <= {SLICE_W{1'b0}};
    end else if (ap_op_done == AP_OP_SLICE) begin
      rg_slice_mask_q <= pwdata[HSLICE_MASK_HI:HSLICE_MASK_LO];
      rg_slice_id_q   <= pwdata[HSLICE_ID_HI:HSLICE_ID_LO];
    end
  end

  assign rg_slice_mask = rg_slice_mask_q;
  assign rg_slice_id   = rg_slice_id_q;

  // status sampling
  wire [INTAKE_W-1:0] st_intake;

  // an occupancy above 255 (MAX_OUT of 4 or more) reads 255
  generate
    if (IQ_CNT_W > INTAKE_W) begin : g_intake_clamp
      assign st_intake = |iq_count[IQ_CNT_W-1:INTAKE_W] ? {INTAKE_W{1'b1}} : iq_count[INTAKE_W-1:0];
    end else begin : g_intake_pad
      assign st_intake = {{(INTAKE_W - IQ_CNT_W) {1'b0}}, iq_count};
    end
  endgenerate

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      st_init_done_q <= 1'b0;
      st_tt_used_q <= {TT_CNT_W{1'b0}};
      st_binv_used_q <= {TT_CNT_W{1'b0}};
      st_intake_q <= {INTAKE_W{1'b0}};
    end else begin
      st_init_done_q <= dr_init_done;
      st_tt_used_q <= tt_used;
      st_binv_used_q <= tt_binv_used;
      st_intake_q <= st_intake;
    end
  end

  // error event registers, sources in the order intake, directory, response intake
  reg [ERR_SOURCES-1:0] er_valid_q;
  reg [ERR_SOURCES*HERR_W-1:0] er_ev_kind_q;
  reg [ERR_SOURCES*NODE_W-1:0] er_ev_src_q;
  reg [ERR_SOURCES*OP_W-1:0] er_ev_op_q;
  reg [ERR_SOURCES*ADDR_W-1:0] er_ev_addr_q;

  // the write-1-to-clear is delayed with the events, so that a clear and an error that meet
  // at the ports also meet here
  reg [NUM_HERR-1:0] er_clear_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      er_valid_q   <= {ERR_SOURCES{1'b0}};
      er_ev_kind_q <= {(ERR_SOURCES * HERR_W) {1'b0}};
      er_ev_src_q  <= {(ERR_SOURCES * NODE_W) {1'b0}};
      er_ev_op_q   <= {(ERR_SOURCES * OP_W) {1'b0}};
      er_ev_addr_q <= {(ERR_SOURCES * ADDR_W) {1'b0}};
      er_clear_q   <= {NUM_HERR{1'b0}};
    end else begin
      er_valid_q   <= {ri_err_valid, dr_err_valid, iq_err_valid};
      er_ev_kind_q <= {ri_err_kind, HERR_REQ_OWNER, iq_err_kind};
      er_ev_src_q  <= {ri_err_src, dr_err_src, iq_err_src};
      er_ev_op_q   <= {ri_err_op, dr_err_op, iq_err_op};
      er_ev_addr_q <= {ri_err_addr, dr_err_addr, iq_err_addr};
      er_clear_q   <= ap_op_done == AP_OP_W1C ? pwdata[NUM_HERR-1:0] : {NUM_HERR{1'b0}};
    end
  end

  // new bits and the lowest kind among this cycle's errors, zero without one
  reg [NUM_HERR-1:0] er_new_bits;
  reg er_found;
  reg [HERR_W-1:0] er_first_kind;
  reg [NODE_W-1:0] er_first_src;
  reg [OP_W-1:0] er_first_op;
  reg [ADDR_W-1:0] er_first_addr;

  integer source;

  always @(*) begin
    er_new_bits = {NUM_HERR{1'b0}};
    er_found = 1'b0;
    er_first_kind = {HERR_W{1'b0}};
    er_first_src = {NODE_W{1'b0}};
    er_first_op = {OP_W{1'b0}};
    er_first_addr = {ADDR_W{1'b0}};
    for (source = 0; source < ERR_SOURCES; source = source + 1) begin
      if (er_valid_q[source]) begin
        er_new_bits[er_ev_kind_q[source*HERR_W+:HERR_W]] = 1'b1;
        if (!er_found || er_ev_kind_q[source*HERR_W+:HERR_W] < er_first_kind) begin
          er_found = 1'b1;
          er_first_kind = er_ev_kind_q[source*HERR_W+:HERR_W];
          er_first_src = er_ev_src_q[source*NODE_W+:NODE_W];
          er_first_op = er_ev_op_q[source*OP_W+:OP_W];
          er_first_addr = er_ev_addr_q[source*ADDR_W+:ADDR_W];
        end
      end
    end
  end

  // A new error wins over a clear of its bit. The record is reloaded whenever the clear leaves
  // no bit set, so it also returns to zero when no error arrives.
  wire [NUM_HERR-1:0] er_kept_bits = er_status_q & ~er_clear_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      er_status_q <= {NUM_HERR{1'b0}};
      er_kind_q <= {HERR_W{1'b0}};
      er_src_q <= {NODE_W{1'b0}};
      er_op_q <= {OP_W{1'b0}};
      er_addr_q <= {ADDR_W{1'b0}};
    end else begin
      er_status_q <= er_kept_bits | er_new_bits;
      if (er_kept_bits == {NUM_HERR{1'b0}}) begin
        er_kind_q <= er_first_kind;
        er_src_q  <= er_first_src;
        er_op_q   <= er_first_op;
        er_addr_q <= er_first_addr;
      end
    end
  end

  // counter event registers
  reg cn_acc_valid_q;
  reg [OP_W-1:0] cn_acc_op_q;
  reg cn_sent_q;
  reg [ACK_W-1:0] cn_targets_q;
  reg cn_binv_q;
  reg cn_retry_line_q;
  reg cn_retry_res_q;
  reg cn_rd_issued_q;
  reg cn_wr_issued_q;
  reg cn_clear_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      cn_acc_valid_q <= 1'b0;
      cn_acc_op_q <= {OP_W{1'b0}};
      cn_sent_q <= 1'b0;
      cn_targets_q <= {ACK_W{1'b0}};
      cn_binv_q <= 1'b0;
      cn_retry_line_q <= 1'b0;
      cn_retry_res_q <= 1'b0;
      cn_rd_issued_q <= 1'b0;
      cn_wr_issued_q <= 1'b0;
      cn_clear_q <= 1'b0;
    end else begin
      cn_acc_valid_q <= iq_acc_valid;
      cn_acc_op_q <= iq_acc_op;
      cn_sent_q <= sn_sent;
      cn_targets_q <= sn_targets;
      cn_binv_q <= dr_binv_valid;
      cn_retry_line_q <= dr_retry_line;
      cn_retry_res_q <= dr_retry_res;
      cn_rd_issued_q <= mi_rd_issued;
      cn_wr_issued_q <= mi_wr_issued;
      cn_clear_q <= ap_op_done == AP_OP_CLEAR;
    end
  end

  // increments, counter k at [k * INC_W +: INC_W]
  reg [NUM_HCNT*INC_W-1:0] cn_inc;

  always @(*) begin
    cn_inc = {(NUM_HCNT * INC_W) {1'b0}};
    for (index = 0; index < NUM_REQ_OPS; index = index + 1) begin
      cn_inc[index*INC_W] = cn_acc_valid_q && cn_acc_op_q == index[OP_W-1:0];
    end
    cn_inc[HCNT_SNOOPS*INC_W] = cn_sent_q;
    cn_inc[HCNT_SNOOP_TARGETS*INC_W+:INC_W] = cn_sent_q ? cn_targets_q : {INC_W{1'b0}};
    cn_inc[HCNT_BACK_INVALS*INC_W] = cn_binv_q;
    cn_inc[HCNT_RETRIES*INC_W+:INC_W] = {{(INC_W - 1) {1'b0}}, cn_retry_line_q} +
        {{(INC_W - 1) {1'b0}}, cn_retry_res_q};
    cn_inc[HCNT_MEM_READS*INC_W] = cn_rd_issued_q;
    cn_inc[HCNT_MEM_WRITES*INC_W] = cn_wr_issued_q;
  end

  // saturating counters, and a clear beats an increment in the same cycle
  genvar counter;
  generate
    for (counter = 0; counter < NUM_HCNT; counter = counter + 1) begin : g_counter
      reg [HCNT_W-1:0] cn_count_q;
      wire [HCNT_W:0] cn_sum = {1'b0, cn_count_q} +
          {{(HCNT_W + 1 - INC_W) {1'b0}}, cn_inc[counter*INC_W+:INC_W]};

      always @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          cn_count_q <= {HCNT_W{1'b0}};
        end else if (cn_clear_q) begin
          cn_count_q <= {HCNT_W{1'b0}};
        end else if (cn_sum[HCNT_W]) begin
          cn_count_q <= {HCNT_W{1'b1}};
        end else begin
          cn_count_q <= cn_sum[HCNT_W-1:0];
        end
      end

      assign cn_count_all[counter*HCNT_W+:HCNT_W] = cn_count_q;
    end
  endgenerate

endmodule
