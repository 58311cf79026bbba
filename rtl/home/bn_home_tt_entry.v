module bn_home_tt_entry (
    clk,
    rst_n,
    tt_alloc_req,
    tt_alloc_bad,
    tt_alloc_binv,
    tt_alloc_op,
    tt_alloc_src,
    tt_alloc_addr,
    dr_binv_data,
    tt_go,
    tt_line_wait,
    tt_line_rec,
    tt_line_release,
    tt_d4,
    dr_d4_wait,
    dr_d4_wait_kind,
    dr_d4_wait_rec,
    tt_way_release,
    tt_set_release,
    dr_d4_err,
    dr_d4_way,
    dr_d4_hold_way,
    dr_d4_snp,
    dr_d4_snp_data,
    dr_d4_rd,
    dr_d4_rd_clean,
    dr_d4_rsp,
    dr_d4_rsp_op,
    dr_d4_wb,
    dr_d4_wb_keep,
    tt_release_all,
    tt_any_release,
    tt_any_free,
    tt_cnt_load,
    sn_cnt_acks,
    tt_ev_ack,
    tt_ev_cack,
    tt_ev_wbd,
    ri_ev_data,
    tt_rd_take,
    tt_rd_done,
    tt_wr_take,
    tt_wr_done,
    tt_rsp_take,
    tt_rsp_sent,
    tt_free,
    tt_new,
    tt_wait,
    tt_ready,
    tt_pipe,
    tt_active,
    tt_error,
    tt_binv,
    tt_op,
    tt_src,
    tt_addr,
    tt_wait_kind,
    tt_wait_rec,
    tt_acks,
    tt_done,
    tt_hold,
    tt_hold_release,
    tt_way,
    tt_need_rd,
    tt_need_wr,
    tt_rsp_ready,
    tt_rsp_op,
    tt_exp_ack,
    tt_exp_data,
    tt_exp_cack,
    tt_exp_wbd,
    tt_wbd_keep
);

  parameter WAY_W = 3;
  parameter TT_ENTRIES = 32;

  `include "bn_defs.vh"
  `include "bn_home_defs.vh"

  localparam ST_W = 3;
  localparam [ST_W-1:0] ST_FREE = 3'd0;
  localparam [ST_W-1:0] ST_NEW = 3'd1;
  localparam [ST_W-1:0] ST_WAIT = 3'd2;
  localparam [ST_W-1:0] ST_READY = 3'd3;
  localparam [ST_W-1:0] ST_PIPE = 3'd4;
  localparam [ST_W-1:0] ST_ACTIVE = 3'd5;
  localparam [ST_W-1:0] ST_ERROR = 3'd6;

  input clk;
  input rst_n;

  // allocation
  input tt_alloc_req;
  input tt_alloc_bad;
  input tt_alloc_binv;
  input [OP_W-1:0] tt_alloc_op;
  input [NODE_W-1:0] tt_alloc_src;
  input [ADDR_W-1:0] tt_alloc_addr;
  input dr_binv_data;

  // D0
  input tt_go;
  input tt_line_wait;
  input [TT_IDX_W-1:0] tt_line_rec;
  input tt_line_release;

  // D4
  input tt_d4;
  input dr_d4_wait;
  input [WAIT_W-1:0] dr_d4_wait_kind;
  input [TT_IDX_W-1:0] dr_d4_wait_rec;
  input tt_way_release;
  input tt_set_release;
  input dr_d4_err;
  input [WAY_W-1:0] dr_d4_way;
  input dr_d4_hold_way;
  input dr_d4_snp;
  input dr_d4_snp_data;
  input dr_d4_rd;
  input dr_d4_rd_clean;
  input dr_d4_rsp;
  input [OP_W-1:0] dr_d4_rsp_op;
  input dr_d4_wb;
  input dr_d4_wb_keep;

  // releases of the table
  input [TT_ENTRIES-1:0] tt_release_all;
  input tt_any_release;
  input tt_any_free;

  // job events
  input tt_cnt_load;
  input [ACK_W-1:0] sn_cnt_acks;
  input tt_ev_ack;
  input tt_ev_cack;
  input tt_ev_wbd;
  input ri_ev_data;
  input tt_rd_take;
  input tt_rd_done;
  input tt_wr_take;
  input tt_wr_done;
  input tt_rsp_take;
  input tt_rsp_sent;

  output tt_free;
  output tt_new;
  output tt_wait;
  output tt_ready;
  output tt_pipe;
  output tt_active;
  output tt_error;
  output tt_binv;
  output [OP_W-1:0] tt_op;
  output [NODE_W-1:0] tt_src;
  output [ADDR_W-1:0] tt_addr;
  output [WAIT_W-1:0] tt_wait_kind;
  output [TT_IDX_W-1:0] tt_wait_rec;
  output [ACK_W-1:0] tt_acks;
  output tt_done;
  output tt_hold;
  output tt_hold_release;
  output [WAY_W-1:0] tt_way;
  output tt_need_rd;
  output tt_need_wr;
  output tt_rsp_ready;
  output [OP_W-1:0] tt_rsp_op;
  output tt_exp_ack;
  output tt_exp_data;
  output tt_exp_cack;
  output tt_exp_wbd;
  output tt_wbd_keep;

  reg [ST_W-1:0] tt_state_q;
  reg tt_binv_q;
  reg [OP_W-1:0] tt_op_q;
  reg [NODE_W-1:0] tt_src_q;
  reg [ADDR_W-1:0] tt_addr_q;
  reg [WAIT_W-1:0] tt_wait_kind_q;
  reg [TT_IDX_W-1:0] tt_wait_rec_q;
  reg tt_hold_q;
  reg [WAY_W-1:0] tt_way_q;

  reg tt_snp_q;
  reg [ACK_W-1:0] tt_acks_q;
  reg tt_owner_q;
  reg tt_rd_clean_q;
  reg tt_rd_need_q;
  reg tt_rd_out_q;
  reg tt_held_q;
  reg tt_wr_need_q;
  reg tt_wr_out_q;
  reg tt_rsp_pend_q;
  reg [OP_W-1:0] tt_rsp_op_q;
  reg tt_rsp_taken_q;
  reg tt_wb_q;
  reg tt_wb_keep_q;
  reg tt_exp_cack_q;
  reg tt_exp_wbd_q;

  reg [ST_W-1:0] tt_state_next;

  wire tt_alloc = tt_alloc_req | tt_alloc_binv;
  wire tt_st_active = tt_state_q == ST_ACTIVE;
  wire tt_st_error = tt_state_q == ST_ERROR;

  // D4 outcome
  wire tt_d4_wait = tt_d4 & dr_d4_wait;
  wire tt_d4_act = tt_d4 & ~dr_d4_wait;
  wire tt_d4_entry = dr_d4_wait_kind == WAIT_ENTRY;
  wire tt_d4_woken = tt_d4_entry ? (tt_any_release | tt_any_free) :
      (tt_way_release | tt_set_release);

  // wake-up of a waiting entry
  wire tt_rec_released = |(tt_release_all & ({{(TT_ENTRIES - 1) {1'b0}}, 1'b1} << tt_wait_rec_q));
  // a way wait ends when any entry holding a way of the set is released, not only its record
  wire tt_woken = (tt_wait_kind_q == WAIT_ENTRY) ? tt_any_release :
      (tt_wait_kind_q == WAIT_WAY) ? (tt_rec_released | tt_set_release) : tt_rec_released;

  // jobs
  wire tt_data_op = (tt_rsp_op_q == RSP_DATA_S) | (tt_rsp_op_q == RSP_DATA_E);
  wire tt_grant_op = tt_data_op | (tt_rsp_op_q == RSP_GRANT_E);
  wire tt_acks_zero = tt_acks_q == {ACK_W{1'b0}};
  wire tt_jobs = tt_snp_q | ~tt_acks_zero | tt_rd_clean_q | tt_rd_need_q | tt_rd_out_q |
      tt_wr_need_q | tt_wr_out_q | tt_rsp_pend_q | tt_rsp_taken_q | tt_exp_cack_q | tt_exp_wbd_q;

  assign tt_done = (tt_st_active | tt_st_error) & ~tt_jobs;

  // state
  always @(*) begin
    tt_state_next = tt_state_q;
    case (tt_state_q)
      ST_FREE: begin
        if (tt_alloc_binv) begin
          tt_state_next = ST_ACTIVE;
        end else if (tt_alloc_req) begin
          tt_state_next = tt_alloc_bad ? ST_ERROR : ST_NEW;
        end
      end
      ST_NEW, ST_READY: begin
        if (tt_go) begin
          tt_state_next = ST_PIPE;
        end else if (tt_line_wait) begin
          tt_state_next = tt_line_release ? ST_READY : ST_WAIT;
        end
      end
      ST_WAIT: begin
        if (tt_woken) begin
          tt_state_next = ST_READY;
        end
      end
      // A request refused at D4 becomes ACTIVE with its ERR, so that its line stays busy, and
      // later requests for it wait, until the ERR is sent.
      ST_PIPE: begin
        if (tt_d4_wait) begin
          tt_state_next = tt_d4_woken ? ST_READY : ST_WAIT;
        end else if (tt_d4_act) begin
          tt_state_next = ST_ACTIVE;
        end
      end
      default: begin
        if (tt_done) begin
          tt_state_next = ST_FREE;
        end
      end
    endcase
  end

  // request fields and wait record
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      tt_state_q <= ST_FREE;
      tt_binv_q <= 1'b0;
      tt_op_q <= {OP_W{1'b0}};
      tt_src_q <= {NODE_W{1'b0}};
      tt_addr_q <= {ADDR_W{1'b0}};
      tt_wait_kind_q <= WAIT_LINE;
      tt_wait_rec_q <= {TT_IDX_W{1'b0}};
      tt_hold_q <= 1'b0;
      tt_way_q <= {WAY_W{1'b0}};
    end else begin
      tt_state_q <= tt_state_next;
      if (tt_alloc) begin
        tt_binv_q <= tt_alloc_binv;
        tt_op_q   <= tt_alloc_op;
        tt_src_q  <= tt_alloc_src;
        tt_addr_q <= tt_alloc_addr;
      end

      if (tt_line_wait) begin
        tt_wait_kind_q <= WAIT_LINE;
        tt_wait_rec_q  <= tt_line_rec;
      end else if (tt_d4_wait) begin
        tt_wait_kind_q <= dr_d4_wait_kind;
        tt_wait_rec_q  <= dr_d4_wait_rec;
      end

      if (tt_alloc) begin
        tt_hold_q <= 1'b0;
      end else if (tt_d4_act) begin
        tt_hold_q <= dr_d4_hold_way;
        tt_way_q  <= dr_d4_way;
      end
    end
  end

  // job flags, cleared at allocation, set by D4 and the job events
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      tt_snp_q <= 1'b0;
      tt_acks_q <= {ACK_W{1'b0}};
      tt_owner_q <= 1'b0;
      tt_rd_clean_q <= 1'b0;
      tt_rd_need_q <= 1'b0;
      tt_rd_out_q <= 1'b0;
      tt_held_q <= 1'b0;
      tt_wr_need_q <= 1'b0;
      tt_wr_out_q <= 1'b0;
      tt_rsp_pend_q <= 1'b0;
      tt_rsp_op_q <= RSP_ERR;
      tt_rsp_taken_q <= 1'b0;
      tt_wb_q <= 1'b0;
      tt_wb_keep_q <= 1'b0;
      tt_exp_cack_q <= 1'b0;
      tt_exp_wbd_q <= 1'b0;
    end else if (tt_alloc) begin
      tt_snp_q <= tt_alloc_binv;
      tt_acks_q <= {ACK_W{1'b0}};
      tt_owner_q <= tt_alloc_binv & dr_binv_data;
      tt_rd_clean_q <= 1'b0;
      tt_rd_need_q <= 1'b0;
      tt_rd_out_q <= 1'b0;
      tt_held_q <= 1'b0;
      tt_wr_need_q <= 1'b0;
      tt_wr_out_q <= 1'b0;
      tt_rsp_pend_q <= tt_alloc_req & tt_alloc_bad;
      tt_rsp_op_q <= RSP_ERR;
      tt_rsp_taken_q <= 1'b0;
      tt_wb_q <= 1'b0;
      tt_wb_keep_q <= 1'b0;
      tt_exp_cack_q <= 1'b0;
      tt_exp_wbd_q <= 1'b0;
    end else begin
      // snoop and acks
      tt_snp_q <= (tt_snp_q & ~tt_cnt_load) | (tt_d4_act & dr_d4_snp);
      if (tt_cnt_load) begin
        tt_acks_q <= sn_cnt_acks;
      end else if (tt_ev_ack) begin
        tt_acks_q <= tt_acks_q - {{(ACK_W - 1) {1'b0}}, 1'b1};
      end
      tt_owner_q <= tt_owner_q | (tt_d4_act & dr_d4_snp_data);

      // The owner's ack decides between its data and a memory read, so a clean one turns
      // the pending read into a read job.
      tt_rd_clean_q <= (tt_rd_clean_q & ~tt_ev_ack) | (tt_d4_act & dr_d4_rd_clean);
      tt_rd_need_q <= (tt_rd_need_q & ~tt_rd_take) | (tt_d4_act & dr_d4_rd) |
          (tt_rd_clean_q & tt_ev_ack & ~ri_ev_data);
      tt_rd_out_q <= (tt_rd_out_q & ~tt_rd_done) | tt_rd_take;
      tt_held_q <= tt_held_q | tt_rd_done | (tt_ev_ack & ri_ev_data);

      // memory write
      tt_wr_need_q <= (tt_wr_need_q & ~tt_wr_take) | ((tt_ev_ack | tt_ev_wbd) & ri_ev_data);
      tt_wr_out_q <= (tt_wr_out_q & ~tt_wr_done) | tt_wr_take;

      // response
      tt_rsp_pend_q <= (tt_rsp_pend_q & ~tt_rsp_take) | (tt_d4_act & (dr_d4_rsp | dr_d4_err));
      if (tt_d4_act) begin
        tt_rsp_op_q <= dr_d4_err ? RSP_ERR : dr_d4_rsp_op;
      end
      tt_rsp_taken_q <= (tt_rsp_taken_q & ~tt_rsp_sent) | tt_rsp_take;
      tt_wb_q <= tt_wb_q | (tt_d4_act & dr_d4_wb);
      tt_wb_keep_q <= tt_wb_keep_q | (tt_d4_act & dr_d4_wb_keep);

      // answers from the cache
      tt_exp_cack_q <= (tt_exp_cack_q & ~tt_ev_cack) | (tt_rsp_sent & tt_grant_op);
      tt_exp_wbd_q <= (tt_exp_wbd_q & ~tt_ev_wbd) | (tt_rsp_sent & tt_wb_q);
    end
  end

  // outputs
  assign tt_free = tt_state_q == ST_FREE;
  assign tt_new = tt_state_q == ST_NEW;
  assign tt_wait = tt_state_q == ST_WAIT;
  assign tt_ready = tt_state_q == ST_READY;
  assign tt_pipe = tt_state_q == ST_PIPE;
  assign tt_active = tt_st_active;
  assign tt_error = tt_st_error;
  assign tt_binv = tt_binv_q;
  assign tt_op = tt_op_q;
  assign tt_src = tt_src_q;
  assign tt_addr = tt_addr_q;
  assign tt_wait_kind = tt_wait_kind_q;
  assign tt_wait_rec = tt_wait_rec_q;
  assign tt_acks = tt_acks_q;
  assign tt_hold = tt_st_active & tt_hold_q & ~tt_done;
  assign tt_hold_release = tt_st_active & tt_hold_q & tt_done;
  assign tt_way = tt_way_q;
  assign tt_need_rd = tt_rd_need_q;
  assign tt_need_wr = tt_wr_need_q;
  assign tt_rsp_ready = tt_rsp_pend_q & ~tt_snp_q & tt_acks_zero & (tt_held_q | ~tt_data_op);
  assign tt_rsp_op = tt_rsp_op_q;
  assign tt_exp_ack = ~tt_acks_zero;
  assign tt_exp_data = tt_owner_q;
  assign tt_exp_cack = tt_exp_cack_q;
  assign tt_exp_wbd = tt_exp_wbd_q;
  assign tt_wbd_keep = tt_wb_keep_q;

endmodule
