module bn_home_formal (
    clk,
    req_valid,
    req_src,
    req_op,
    req_line,
    snp_ready,
    rsp_out_ready,
    rsp_valid,
    rsp_src,
    rsp_op,
    rsp_entry,
    rsp_line_addr,
    rsp_line,
    mem_rd_ready,
    mem_rd_rsp_valid,
    mem_rd_rsp_entry,
    mem_wr_ready,
    mem_wr_rsp_valid,
    mem_wr_rsp_entry
);

  parameter SETS = 2;
  parameter WAYS = 2;
  parameter MAX_OUT = 1;
  parameter TT_ENTRIES = 4;
  parameter TT_BINV_KEEP = 1;

  // free source bits and line address bits
  parameter SRC_W = 2;
  parameter FREE_W = 3;

  // property groups, CHECK_PORTS bit 0 for memory IDs and bit 1 for responses owed
  parameter CHECK_LINES = 0;
  parameter CHECK_PIPE = 0;
  parameter CHECK_ACKS = 0;
  parameter CHECK_COUNT = 0;
  parameter CHECK_PORTS = 0;
  parameter CHECK_ROOM = 0;
  parameter CHECK_WAKE = 0;
  parameter WAKE_BOUND = 24;
  parameter REACH = 0;
  parameter COVER = 0;

  // caches that keep the cache rules never request a line that they own, so D4 refuses nothing
  parameter LEGAL_CACHES = 0;

  `include "bn_defs.vh"
  `include "bn_home_defs.vh"
  `include "bn_home_regs.vh"

  localparam SET_W = $clog2(SETS);
  localparam WAY_W = $clog2(WAYS);
  localparam ENTRY_W = $clog2(TT_ENTRIES);
  localparam SOURCES = 1 << SRC_W;
  localparam OUT_W = $clog2(MASK_W * MAX_OUT) + 1;
  localparam WAKE_W = $clog2(WAKE_BOUND + 2) + 1;

  // every cache but the one on the home's own node, each at its limit
  localparam [OUT_W-1:0] ROOM_LIMIT = (MASK_W - 1) * MAX_OUT;

  input clk;
  input req_valid;
  input [SRC_W-1:0] req_src;
  input [OP_W-1:0] req_op;
  input [FREE_W-1:0] req_line;
  input snp_ready;
  input rsp_out_ready;
  input rsp_valid;
  input [SRC_W-1:0] rsp_src;
  input [OP_W-1:0] rsp_op;
  input [ENTRY_W:0] rsp_entry;
  input [FREE_W-1:0] rsp_line_addr;
  input rsp_line;
  input mem_rd_ready;
  input mem_rd_rsp_valid;
  input [ENTRY_W-1:0] mem_rd_rsp_entry;
  input mem_wr_ready;
  input mem_wr_rsp_valid;
  input [ENTRY_W-1:0] mem_wr_rsp_entry;

  // reset in the first cycle only
  reg first_cycle = 1'b1;

  always @(posedge clk) begin
    first_cycle <= 1'b0;
  end

  wire rst_n = !first_cycle;

  // port fields built from the free bits
  wire [NODE_W-1:0] req_rx_src = NODE_W'(req_src);
  wire [TAG_W-1:0] req_rx_tag = {req_op, {TT_IDX_W{1'b0}}};
  wire [ADDR_W-1:0] req_rx_addr = ADDR_W'(req_line);
  wire [NODE_W-1:0] rsp_rx_src = NODE_W'(rsp_src);
  wire [TAG_W-1:0] rsp_rx_tag = {rsp_op, TT_IDX_W'(rsp_entry)};
  wire [ADDR_W-1:0] rsp_rx_addr = ADDR_W'(rsp_line_addr);
  wire [TT_IDX_W-1:0] mem_rd_rsp_id = TT_IDX_W'(mem_rd_rsp_entry);
  wire [TT_IDX_W-1:0] mem_wr_rsp_id = TT_IDX_W'(mem_wr_rsp_entry);

  wire [APB_DATA_W-1:0] prdata;
  wire pready;
  wire pslverr;
  wire req_rx_ready;
  wire snp_tx_valid;
  wire [MASK_W-1:0] snp_tx_mask;
  wire [TAG_W-1:0] snp_tx_tag;
  wire [ADDR_W-1:0] snp_tx_addr;
  wire rsp_tx_valid;
  wire [NODE_W-1:0] rsp_tx_dst;
  wire [TAG_W-1:0] rsp_tx_tag;
  wire [ADDR_W-1:0] rsp_tx_addr;
  wire rsp_tx_line;
  wire [LINE_W-1:0] rsp_tx_data;
  wire rsp_rx_ready;
  wire mem_rd_req_valid;
  wire [ADDR_W-1:0] mem_rd_req_addr;
  wire [TT_IDX_W-1:0] mem_rd_req_id;
  wire mem_rd_rsp_ready;
  wire mem_wr_req_valid;
  wire [ADDR_W-1:0] mem_wr_req_addr;
  wire [TT_IDX_W-1:0] mem_wr_req_id;
  wire [LINE_W-1:0] mem_wr_req_data;
  wire mem_wr_rsp_ready;

  bn_home #(
      .SETS        (SETS),
      .WAYS        (WAYS),
      .MAX_OUT     (MAX_OUT),
      .TT_ENTRIES  (TT_ENTRIES),
      .TT_BINV_KEEP(TT_BINV_KEEP)
  ) u_home (
      .clk             (clk),
      .rst_n           (rst_n),
      .psel            (1'b0),
      .penable         (1'b0),
      .pwrite          (1'b0),
      .paddr           ({APB_ADDR_W{1'b0}}),
      .pwdata          ({APB_DATA_W{1'b0}}),
      .prdata          (prdata),
      .pready          (pready),
      .pslverr         (pslverr),
      .req_rx_valid    (req_valid),
      .req_rx_ready    (req_rx_ready),
      .req_rx_src      (req_rx_src),
      .req_rx_tag      (req_rx_tag),
      .req_rx_addr     (req_rx_addr),
      .snp_tx_valid    (snp_tx_valid),
      .snp_tx_ready    (snp_ready),
      .snp_tx_mask     (snp_tx_mask),
      .snp_tx_tag      (snp_tx_tag),
      .snp_tx_addr     (snp_tx_addr),
      .rsp_tx_valid    (rsp_tx_valid),
      .rsp_tx_ready    (rsp_out_ready),
      .rsp_tx_dst      (rsp_tx_dst),
      .rsp_tx_tag      (rsp_tx_tag),
      .rsp_tx_addr     (rsp_tx_addr),
      .rsp_tx_line     (rsp_tx_line),
      .rsp_tx_data     (rsp_tx_data),
      .rsp_rx_valid    (rsp_valid),
      .rsp_rx_ready    (rsp_rx_ready),
      .rsp_rx_src      (rsp_rx_src),
      .rsp_rx_tag      (rsp_rx_tag),
      .rsp_rx_addr     (rsp_rx_addr),
      .rsp_rx_line     (rsp_line),
      .rsp_rx_data     ({LINE_W{1'b0}}),
      .mem_rd_req_valid(mem_rd_req_valid),
      .mem_rd_req_ready(mem_rd_ready),
      .mem_rd_req_addr (mem_rd_req_addr),
      .mem_rd_req_id   (mem_rd_req_id),
      .mem_rd_rsp_valid(mem_rd_rsp_valid),
      .mem_rd_rsp_ready(mem_rd_rsp_ready),
      .mem_rd_rsp_id   (mem_rd_rsp_id),
      .mem_rd_rsp_data ({LINE_W{1'b0}}),
      .mem_wr_req_valid(mem_wr_req_valid),
      .mem_wr_req_ready(mem_wr_ready),
      .mem_wr_req_addr (mem_wr_req_addr),
      .mem_wr_req_id   (mem_wr_req_id),
      .mem_wr_req_data (mem_wr_req_data),
      .mem_wr_rsp_valid(mem_wr_rsp_valid),
      .mem_wr_rsp_ready(mem_wr_rsp_ready),
      .mem_wr_rsp_id   (mem_wr_rsp_id)
  );

  wire run = u_home.rs_run;

  // table state
  wire [TT_ENTRIES-1:0] st_free = u_home.u_tt.tt_free_vec;
  wire [TT_ENTRIES-1:0] st_wait = u_home.u_tt.tt_wait_vec;
  wire [TT_ENTRIES-1:0] st_ready = u_home.u_tt.tt_ready_vec;
  wire [TT_ENTRIES-1:0] st_active = u_home.u_tt.tt_active_vec;
  wire [TT_ENTRIES-1:0] st_done = u_home.u_tt.tt_done_vec;
  wire [TT_ENTRIES-1:0] st_hold_release = u_home.u_tt.tt_hold_release_vec;
  wire [TT_ENTRIES-1:0] st_pick = u_home.u_tt.tt_cand_pick;
  wire [TT_ENTRIES*ADDR_W-1:0] st_addr = u_home.u_tt.tt_addr_all;
  wire [TT_ENTRIES*ACK_W-1:0] st_acks = u_home.u_tt.tt_acks_all;
  wire [TT_ENTRIES*WAIT_W-1:0] st_wait_kind = u_home.u_tt.tt_wait_kind_all;
  wire [TT_ENTRIES*TT_IDX_W-1:0] st_wait_rec = u_home.u_tt.tt_wait_rec_all;

  // REQ receive holds valid and fields until the transfer
  reg req_wait_q;
  reg [SRC_W-1:0] req_src_q;
  reg [OP_W-1:0] req_op_q;
  reg [FREE_W-1:0] req_line_q;

  always @(posedge clk) begin
    req_wait_q <= rst_n && req_valid && !req_rx_ready;
    req_src_q  <= req_src;
    req_op_q   <= req_op;
    req_line_q <= req_line;
  end

  always_comb begin
    if (req_wait_q)
      assume (req_valid && req_src == req_src_q && req_op == req_op_q && req_line == req_line_q);
  end

  // Requests outstanding at the home, from the REQ transfer to the RSP send to the requester.
  // The room job bounds their sum by what 63 caches at their limit can have, which every
  // per-cache trace keeps. The other jobs keep the per-cache limit itself.
  wire req_fire = req_valid && req_rx_ready;
  wire rsp_sent = rsp_tx_valid && rsp_out_ready;
  wire [SRC_W-1:0] rsp_dst = rsp_tx_dst[SRC_W-1:0];

  reg [OUT_W-1:0] outstanding;
  reg [SOURCES-1:0][OUT_W-1:0] owed;

  always @(posedge clk) begin
    if (!rst_n) begin
      outstanding <= '0;
      owed <= '0;
    end else begin
      outstanding <= outstanding + OUT_W'(req_fire) - OUT_W'(rsp_sent);
      for (int source = 0; source < SOURCES; source++) begin
        owed[source] <= owed[source] + OUT_W'(req_fire && req_src == source) -
            OUT_W'(rsp_sent && rsp_dst == source);
      end
    end
  end

  always_comb begin
    if (req_valid) begin
      assume (CHECK_ROOM ? outstanding < ROOM_LIMIT : owed[req_src] < OUT_W'(MAX_OUT));
    end
  end

  always_comb begin
    if (LEGAL_CACHES) assume (!u_home.dr_d4_err);
  end

  // RSP receive: caches answer anything, from the cycle the block runs
  always_comb begin
    if (rsp_valid) assume (run);
  end

  // memory: one response per request, with its ID, after any delay
  wire rd_req_fire = mem_rd_req_valid && mem_rd_ready;
  wire wr_req_fire = mem_wr_req_valid && mem_wr_ready;
  wire rd_rsp_fire = mem_rd_rsp_valid && mem_rd_rsp_ready;
  wire wr_rsp_fire = mem_wr_rsp_valid && mem_wr_rsp_ready;

  reg [TT_ENTRIES-1:0] rd_open;
  reg [TT_ENTRIES-1:0] wr_open;
  reg rd_rsp_wait_q;
  reg [ENTRY_W-1:0] rd_rsp_entry_q;

  always @(posedge clk) begin
    if (!rst_n) begin
      rd_open <= '0;
      wr_open <= '0;
      rd_rsp_wait_q <= 1'b0;
    end else begin
      rd_open <= (rd_open | (TT_ENTRIES'(rd_req_fire) << mem_rd_req_id)) &
          ~(TT_ENTRIES'(rd_rsp_fire) << mem_rd_rsp_entry);
      wr_open <= (wr_open | (TT_ENTRIES'(wr_req_fire) << mem_wr_req_id)) &
          ~(TT_ENTRIES'(wr_rsp_fire) << mem_wr_rsp_entry);
      rd_rsp_wait_q <= mem_rd_rsp_valid && !mem_rd_rsp_ready;
    end
    rd_rsp_entry_q <= mem_rd_rsp_entry;
  end

  always_comb begin
    if (mem_rd_rsp_valid) assume (rd_open[mem_rd_rsp_entry]);
    if (mem_wr_rsp_valid) assume (wr_open[mem_wr_rsp_entry]);
    if (rd_rsp_wait_q) assume (mem_rd_rsp_valid && mem_rd_rsp_entry == rd_rsp_entry_q);
  end

  genvar first;
  genvar second;
  genvar entry;
  generate

    // port rules of the memory and the caches
    // must fail: a memory write is issued
    if ((CHECK_PORTS & 1) && REACH) begin : g_ports_reach
      fv_ports_reach :
      assert property (@(posedge clk) !rst_n || !wr_req_fire);
    end

    if ((CHECK_PORTS & 1) && !REACH) begin : g_ports_mem
      // the home never has two requests with one ID outstanding
      fv_mem_id_free :
      assert property (@(posedge clk) !rst_n ||
        ((!rd_req_fire || (mem_rd_req_id < TT_ENTRIES && !rd_open[mem_rd_req_id[ENTRY_W-1:0]] &&
                           !wr_open[mem_rd_req_id[ENTRY_W-1:0]])) &&
         (!wr_req_fire || (mem_wr_req_id < TT_ENTRIES && !wr_open[mem_wr_req_id[ENTRY_W-1:0]] &&
                           !rd_open[mem_wr_req_id[ENTRY_W-1:0]])) &&
         !(rd_req_fire && wr_req_fire && mem_rd_req_id == mem_wr_req_id)));
    end

    if (CHECK_PORTS & 2) begin : g_ports_rsp
      // a response only to a cache with a request outstanding
      fv_rsp_owed :
      assert property (@(posedge clk) !rst_n || !rsp_sent ||
        (CHECK_ROOM ? outstanding != '0 : (rsp_tx_dst < SOURCES && owed[rsp_dst] != '0)));
    end

    // no line has two active transactions
    if (CHECK_LINES && REACH) begin : g_lines_reach
      // must fail: a request waits on the line of an active entry and is then looked up
      reg line_waited;

      always @(posedge clk) begin
        if (!rst_n) line_waited <= 1'b0;
        else if (u_home.dr_d0_wait) line_waited <= 1'b1;
      end

      fv_lines_reach :
      assert property (@(posedge clk) !rst_n ||
        !(line_waited && u_home.dr_d0_go && |(st_ready & st_pick)));
    end

    if (CHECK_LINES && !REACH) begin : g_lines
      for (first = 0; first < TT_ENTRIES; first++) begin : g_first
        for (second = first + 1; second < TT_ENTRIES; second++) begin : g_second
          fv_one_line :
          assert property (@(posedge clk) !rst_n || !(st_active[first] && st_active[second] &&
            st_addr[first*ADDR_W+:ADDR_W] == st_addr[second*ADDR_W+:ADDR_W]));
        end
      end
    end

    // one lookup per set in D1 to D4, and the RAM port never read and written at once
    if (CHECK_PIPE) begin : g_pipe
      wire [3:0] stage_valid = {
        u_home.u_dir.dr_d4_valid_q,
        u_home.u_dir.dr_d3_valid_q,
        u_home.u_dir.dr_d2_valid_q,
        u_home.u_dir.dr_d1_valid_q
      };
      wire [4*SET_W-1:0] stage_set = {
        u_home.u_dir.dr_d4_addr_q[SET_W-1:0],
        u_home.u_dir.dr_d3_addr_q[SET_W-1:0],
        u_home.u_dir.dr_d2_addr_q[SET_W-1:0],
        u_home.u_dir.dr_d1_addr_q[SET_W-1:0]
      };

      for (first = 0; first < 4; first++) begin : g_first
        for (second = first + 1; second < 4; second++) begin : g_second
          fv_one_set :
          assert property (@(posedge clk) !rst_n || !(stage_valid[first] &&
            stage_valid[second] &&
            stage_set[first*SET_W+:SET_W] == stage_set[second*SET_W+:SET_W]));
        end
      end

      fv_read_alone :
      assert property (@(posedge clk) !rst_n || !u_home.u_dir.dr_d1_valid_q ||
        (u_home.u_dir.dr_init_done_q && !u_home.u_dir.dr_d4_write));
    end

    // acks counted against the targets of each snoop sent
    if (CHECK_ACKS) begin : g_acks
      wire snp_sent = snp_tx_valid && snp_ready;
      wire [TT_IDX_W-1:0] snp_idx = snp_tx_tag[TAG_IDX_HI:TAG_IDX_LO];
      wire rsp_fire = rsp_valid && rsp_rx_ready;
      wire [TT_IDX_W-1:0] pushed_idx = u_home.dr_snp_idx;

      for (entry = 0; entry < TT_ENTRIES; entry++) begin : g_entry
        reg pushed;
        reg sent;
        reg loaded;
        reg [ACK_W-1:0] targets;
        reg [ACK_W-1:0] got;
        reg [ADDR_W-1:0] line;
        reg in_flight;

        // Acks count from the cycle after the send, up to the number of targets in the mask sent.
        wire counted = rsp_fire && rsp_op == RSP_SNP_ACK && rsp_entry == entry && sent &&
            got < targets && rsp_rx_addr == line;
        wire ends = !st_free[entry] && st_done[entry];
        wire [ACK_W-1:0] acks = st_acks[entry*ACK_W+:ACK_W];

        always @(posedge clk) begin
          if (!rst_n || ends) begin
            pushed <= 1'b0;
            sent <= 1'b0;
            loaded <= 1'b0;
            got <= '0;
            in_flight <= 1'b0;
          end else begin
            if (u_home.dr_snp_valid && pushed_idx == entry) pushed <= 1'b1;
            if (snp_sent && snp_idx == entry) begin
              sent <= 1'b1;
              line <= snp_tx_addr;
              targets <= ACK_W'($countones(snp_tx_mask));
            end
            loaded <= sent;
            got <= got + ACK_W'(counted);
            in_flight <= counted;
          end
        end

        fv_ack_floor :
        assert property (@(posedge clk) !rst_n ||
          !(u_home.ri_ev_valid && u_home.ri_ev_kind == RI_EV_ACK && u_home.ri_ev_idx == entry) ||
          acks != '0);

        // The count matches the acks still owed, and a transaction ends only with its snoop
        // sent and every ack in.
        if (CHECK_COUNT && !REACH) begin : g_count
          fv_ack_count :
          assert property (@(posedge clk) !rst_n || !loaded ||
            acks == targets - got + ACK_W'(in_flight));

          fv_acks_in :
          assert property (@(posedge clk) !rst_n || !ends ||
            (pushed == sent && (!sent || (loaded && got == targets && !in_flight))));
        end

        // must fail: a transaction ends after a snoop with at least one target
        if (CHECK_COUNT && REACH) begin : g_count_reach
          fv_acks_reach :
          assert property (@(posedge clk) !rst_n || !(ends && loaded && targets != '0));
        end
      end
    end

    // the intake queue never fills while every cache keeps its limit
    if (CHECK_ROOM) begin : g_room
      fv_room :
      assert property (@(posedge clk) !rst_n || !run || req_rx_ready);

      // every request held by the home is owed a response: in the queue, in an entry, or
      // taken by the response sender
      wire [TT_ENTRIES-1:0] owes;

      for (entry = 0; entry < TT_ENTRIES; entry++) begin : g_entry
        assign owes[entry] = !st_free[entry] && !u_home.u_tt.tt_binv_vec[entry] &&
            !(u_home.u_tt.g_entry[entry].u_entry.tt_st_active ||
              u_home.u_tt.g_entry[entry].u_entry.tt_st_error) ||
            u_home.u_tt.g_entry[entry].u_entry.tt_rsp_pend_q ||
            u_home.u_tt.g_entry[entry].u_entry.tt_rsp_taken_q;
      end

      wire [ENTRY_W:0] owes_count = $countones(owes);

      // induction helpers: the intake queue's places, the response sender's words, and the
      // response flags of each entry
      wire [OUT_W-1:0] ram_count = OUT_W'(u_home.u_intake.iq_ram_count_q);
      wire [TT_ENTRIES-1:0] taken;
      wire [TT_ENTRIES-1:0] pending;
      localparam WORD_IDX = LINE_W + ADDR_W + NODE_W;
      wire [TT_IDX_W-1:0] read_idx = u_home.u_rsp_out.ro_rd_idx_q;
      wire [TT_IDX_W-1:0] out_idx = u_home.u_rsp_out.ro_out_q[WORD_IDX+:TT_IDX_W];
      wire [TT_IDX_W-1:0] skid_idx0 = u_home.u_rsp_out.ro_skid_q[0][WORD_IDX+:TT_IDX_W];
      wire [TT_IDX_W-1:0] skid_idx1 = u_home.u_rsp_out.ro_skid_q[1][WORD_IDX+:TT_IDX_W];
      wire skid_rd = u_home.u_rsp_out.ro_skid_rd_q;
      wire [1:0] skid_count = u_home.u_rsp_out.ro_skid_count_q;
      wire skid_first = skid_count != 2'd0;
      wire skid_second = skid_count == 2'd2;
      wire [TT_IDX_W-1:0] skid_head = skid_rd ? skid_idx1 : skid_idx0;
      wire [TT_IDX_W-1:0] skid_tail = skid_rd ? skid_idx0 : skid_idx1;
      wire read_valid = u_home.u_rsp_out.ro_rd_valid_q;
      wire out_valid = u_home.u_rsp_out.ro_out_valid_q;
      wire [TT_ENTRIES-1:0] words =
          (TT_ENTRIES'(read_valid) << read_idx) | (TT_ENTRIES'(out_valid) << out_idx) |
          (TT_ENTRIES'(skid_first) << skid_head) | (TT_ENTRIES'(skid_second) << skid_tail);
      wire [2:0] word_count = 3'(read_valid) + 3'(out_valid) + 3'(skid_count);

      for (entry = 0; entry < TT_ENTRIES; entry++) begin : g_flags
        assign taken[entry]   = u_home.u_tt.g_entry[entry].u_entry.tt_rsp_taken_q;
        assign pending[entry] = u_home.u_tt.g_entry[entry].u_entry.tt_rsp_pend_q;

        fv_room_flags :
        assert property (@(posedge clk) !rst_n || !(taken[entry] || pending[entry]) ||
          (!(taken[entry] && pending[entry]) && !u_home.u_tt.tt_binv_vec[entry] &&
           (u_home.u_tt.g_entry[entry].u_entry.tt_st_active ||
            u_home.u_tt.g_entry[entry].u_entry.tt_st_error)));

        fv_room_op :
        assert property (@(posedge clk) !rst_n || st_free[entry] ||
          u_home.u_tt.tt_binv_vec[entry] || u_home.u_tt.g_entry[entry].u_entry.tt_st_error ||
          u_home.u_tt.g_entry[entry].u_entry.tt_op_q < NUM_REQ_OPS);

        fv_room_binv :
        assert property (@(posedge clk) !rst_n || st_free[entry] ||
          !u_home.u_tt.tt_binv_vec[entry] || u_home.u_tt.g_entry[entry].u_entry.tt_st_active);
      end

      fv_room_words :
      assert property (@(posedge clk) !rst_n || (words == taken && word_count == 3'($countones(
          taken
      )) && skid_count != 2'd3 && (u_home.u_rsp_out.ro_skid_wr_q ^ skid_rd) == (skid_count == 2'd1)
          && (!read_valid || read_idx < TT_ENTRIES) && (!out_valid || out_idx < TT_ENTRIES) &&
          (!skid_first || skid_head < TT_ENTRIES) && (!skid_second || skid_tail < TT_ENTRIES)));

      wire [3:0] stage_on = {
        u_home.u_dir.dr_d4_valid_q,
        u_home.u_dir.dr_d3_valid_q,
        u_home.u_dir.dr_d2_valid_q,
        u_home.u_dir.dr_d1_valid_q
      };
      wire [4*TT_IDX_W-1:0] stage_idx = {
        u_home.u_dir.dr_d4_idx_q,
        u_home.u_dir.dr_d3_idx_q,
        u_home.u_dir.dr_d2_idx_q,
        u_home.u_dir.dr_d1_idx_q
      };
      wire [4*OP_W-1:0] stage_op = {
        u_home.u_dir.dr_d4_op_q,
        u_home.u_dir.dr_d3_op_q,
        u_home.u_dir.dr_d2_op_q,
        u_home.u_dir.dr_d1_op_q
      };
      reg [TT_ENTRIES-1:0] in_pipe;
      reg stages_known;

      always_comb begin
        in_pipe = '0;
        stages_known = 1'b1;
        for (int stage = 0; stage < 4; stage++) begin
          if (stage_on[stage]) begin
            in_pipe = in_pipe | (TT_ENTRIES'(1) << stage_idx[stage*TT_IDX_W+:TT_IDX_W]);
            if (stage_idx[stage*TT_IDX_W+:TT_IDX_W] >= TT_ENTRIES ||
                stage_op[stage*OP_W+:OP_W] >= NUM_REQ_OPS)
              stages_known = 1'b0;
          end
        end
      end

      fv_room_pipe :
      assert property (@(posedge clk) !rst_n || (stages_known &&
        in_pipe == u_home.u_tt.tt_pipe_vec && $countones(
          stage_on
      ) == $countones(
          in_pipe
      )));

      // a request held in the intake queue with a reserved opcode is marked bad
      localparam QUEUE_DEPTH = MASK_W * MAX_OUT;
      localparam QUEUE_PTR_W = $clog2(QUEUE_DEPTH);
      localparam OP_LO = ADDR_W + 1;

      wire [NODE_W+OP_W+ADDR_W:0] head_word = u_home.u_intake.iq_head_q;
      wire [NODE_W+OP_W+ADDR_W:0] next_word = u_home.u_intake.iq_next_ram_q ?
          u_home.u_intake.u_ram.g_flops.ram_rdata_q : u_home.u_intake.iq_next_q;

      fv_room_ends :
      assert property (@(posedge clk) !rst_n ||
        ((!u_home.u_intake.iq_head_valid_q || head_word[0] ||
          head_word[OP_LO+:OP_W] < NUM_REQ_OPS) &&
         (!u_home.u_intake.iq_next_valid_q || next_word[0] ||
          next_word[OP_LO+:OP_W] < NUM_REQ_OPS)));

      for (entry = 0; entry < QUEUE_DEPTH; entry++) begin : g_slot
        wire [QUEUE_PTR_W-1:0] offset = QUEUE_PTR_W'(entry) - u_home.u_intake.iq_rd_ptr_q;
        wire [NODE_W+OP_W+ADDR_W:0] word = u_home.u_intake.u_ram.g_flops.ram_mem_q[entry];

        fv_room_slot :
        assert property (@(posedge clk) !rst_n || OUT_W'(offset) >= ram_count || word[0] ||
          word[OP_LO+:OP_W] < NUM_REQ_OPS);
      end

      // the age relation is an order, so every offer names one entry
      wire [TT_ENTRIES*TT_ENTRIES-1:0] older = u_home.u_tt.tt_older;
      reg age_order;

      always_comb begin
        age_order = 1'b1;
        for (int row = 0; row < TT_ENTRIES; row++) begin
          for (int mid = 0; mid < TT_ENTRIES; mid++) begin
            for (int col = 0; col < TT_ENTRIES; col++) begin
              if (older[row*TT_ENTRIES+mid] && older[mid*TT_ENTRIES+col] &&
                  !older[row*TT_ENTRIES+col])
                age_order = 1'b0;
            end
          end
        end
      end

      fv_room_limit :
      assert property (@(posedge clk) !rst_n || outstanding <= ROOM_LIMIT);

      fv_room_age :
      assert property (@(posedge clk) !rst_n || age_order);

      fv_room_queue :
      assert property (@(posedge clk) !rst_n ||
        (OUT_W'(u_home.iq_count) == OUT_W'(u_home.u_intake.iq_head_valid_q) +
         OUT_W'(u_home.u_intake.iq_next_valid_q) + ram_count &&
         ram_count <= OUT_W'(MASK_W * MAX_OUT) &&
         QUEUE_PTR_W'(u_home.u_intake.iq_wr_ptr_q - u_home.u_intake.iq_rd_ptr_q) ==
         ram_count[QUEUE_PTR_W-1:0] &&
         (!u_home.u_intake.iq_next_valid_q || u_home.u_intake.iq_head_valid_q) &&
         (ram_count == '0 || u_home.u_intake.iq_next_valid_q) &&
         u_home.u_intake.iq_full_q == (OUT_W'(u_home.iq_count) == OUT_W'(MASK_W * MAX_OUT))));

      fv_room_owed :
      assert property (@(posedge clk) !rst_n ||
        outstanding == OUT_W'(u_home.iq_count) + OUT_W'(owes_count));
    end

    // a waiting entry is released into READY at once and looked up within the bound
    if (CHECK_WAKE) begin : g_wake
      wire lookup = u_home.dr_d0_go || u_home.dr_d0_wait;

      for (entry = 0; entry < TT_ENTRIES; entry++) begin : g_entry
        wire [WAIT_W-1:0] kind = st_wait_kind[entry*WAIT_W+:WAIT_W];
        wire [TT_IDX_W-1:0] record = st_wait_rec[entry*TT_IDX_W+:TT_IDX_W];
        wire [SET_W-1:0] set = st_addr[entry*ADDR_W+:SET_W];
        reg [TT_ENTRIES-1:0] set_release;
        reg released;
        reg released_q;
        reg [WAKE_W-1:0] waited;

        always_comb begin
          for (int other = 0; other < TT_ENTRIES; other++) begin
            set_release[other] = st_hold_release[other] && st_addr[other*ADDR_W+:SET_W] == set;
          end
        end

        always_comb begin
          case (kind)
            WAIT_ENTRY: released = |st_done;
            WAIT_WAY: released = st_done[record] || |set_release;
            default: released = st_done[record];
          endcase
        end

        always @(posedge clk) begin
          released_q <= rst_n && st_wait[entry] && released;
          if (!rst_n || !st_ready[entry] || (lookup && st_pick[entry])) waited <= '0;
          else if (waited <= WAKE_BOUND) waited <= waited + 1'b1;
        end

        fv_wake :
        assert property (@(posedge clk) !rst_n || !released_q || !st_wait[entry]);

        // no wake-up is lost: an entry never waits on an entry already free, or for an entry
        // while one is free
        fv_wait_live :
        assert property (@(posedge clk) !rst_n || !st_wait[entry] || kind == WAIT_ENTRY ||
          !st_free[record]);

        fv_wait_full :
        assert property (@(posedge clk) !rst_n || !st_wait[entry] || kind != WAIT_ENTRY ||
          !u_home.tt_free_valid);

        // induction helper: the same-set flags of the line check match the stored addresses
        for (second = entry + 1; second < TT_ENTRIES; second++) begin : g_pair
          fv_same_set :
          assert property (@(posedge clk) !rst_n || st_free[entry] || st_free[second] ||
            u_home.u_tt.u_line.tt_same_set[entry*TT_ENTRIES+second] ==
            (st_addr[entry*ADDR_W+:SET_W] == st_addr[second*ADDR_W+:SET_W]));
        end

        // the bound is a group of its own, because it needs far longer than the wake-up
        if (CHECK_WAKE > 1 && !REACH) begin : g_bound
          fv_lookup_bound :
          assert property (@(posedge clk) !rst_n || waited < WAKE_BOUND);
        end
      end
    end

    // states that the proofs must reach to be of use
    if (COVER) begin : g_cover
      wire ack_event = u_home.ri_ev_valid && u_home.ri_ev_kind == RI_EV_ACK;
      wire [ACK_W-1:0] ack_count = st_acks[u_home.ri_ev_idx[ENTRY_W-1:0]*ACK_W+:ACK_W];
      wire d4_wait = u_home.dr_d4_valid && u_home.dr_d4_wait;
      wire [WAIT_W-1:0] d4_kind = u_home.dr_d4_wait_kind;
      reg [TT_ENTRIES-1:0] wait_way;
      reg [TT_ENTRIES-1:0] wait_line;

      always @(posedge clk) begin
        for (int index = 0; index < TT_ENTRIES; index++) begin
          wait_way[index] <= st_wait[index] &&
              st_wait_kind[index*WAIT_W+:WAIT_W] == WAIT_WAY;
          wait_line[index] <= st_wait[index] &&
              st_wait_kind[index*WAIT_W+:WAIT_W] == WAIT_LINE;
        end
      end

      c_two_sets :
      cover property (@(posedge clk) rst_n && u_home.u_dir.dr_d1_valid_q &&
        u_home.u_dir.dr_d3_valid_q &&
        u_home.u_dir.dr_d1_addr_q[SET_W-1:0] != u_home.u_dir.dr_d3_addr_q[SET_W-1:0]);

      c_set_held :
      cover property (@(posedge clk) rst_n && u_home.dr_init_done && u_home.tt_cand_valid &&
        u_home.tt_cand_set_busy);

      c_last_ack :
      cover property (@(posedge clk) rst_n && ack_event && ack_count == ACK_W'(1));

      c_line_woken :
      cover property (@(posedge clk) rst_n && |(wait_line & st_ready));

      c_way_woken :
      cover property (@(posedge clk) rst_n && |(wait_way & st_ready));

      c_response :
      cover property (@(posedge clk) rst_n && rsp_sent);

      c_grant :
      cover property (@(posedge clk) rst_n && rsp_sent &&
        (rsp_tx_tag[TAG_OP_HI:TAG_OP_LO] == RSP_DATA_E ||
         rsp_tx_tag[TAG_OP_HI:TAG_OP_LO] == RSP_DATA_S));

      c_entry_wait :
      cover property (@(posedge clk) rst_n && d4_wait && d4_kind == WAIT_ENTRY);

      c_binv :
      cover property (@(posedge clk) rst_n && u_home.dr_binv_valid);

      c_queue_held :
      cover property (@(posedge clk) rst_n && run && !u_home.tt_alloc_ready &&
        u_home.iq_count >= 2);
    end
  endgenerate

endmodule
