module bn_fifo (
    clk,
    rst_n,
    ff_push,
    ff_din,
    ff_pop,
    ff_dout,
    ff_valid,
    ff_full,
    ff_count
);

  parameter WIDTH = 8;
  parameter DEPTH = 4;
  parameter CNT_W = 3;
  // low bits of the oldest entry kept in flops beside the array, below WIDTH
  parameter FRONT_W = 0;

  localparam PTR_W = (DEPTH > 1) ? $clog2(DEPTH) : 1;
  localparam integer LAST_INDEX = DEPTH - 1;
  localparam integer FULL_COUNT = DEPTH;
  localparam [PTR_W-1:0] PTR_LAST = LAST_INDEX[PTR_W-1:0];
  localparam [PTR_W-1:0] PTR_FIRST = 0;
  localparam [CNT_W-1:0] CNT_FULL = FULL_COUNT[CNT_W-1:0];
  localparam [CNT_W-1:0] CNT_ONE = 1;
  localparam [CNT_W-1:0] CNT_ZERO = 0;

  input clk;
  input rst_n;
  input ff_push;
  input [WIDTH-1:0] ff_din;
  input ff_pop;
  output [WIDTH-1:0] ff_dout;
  output ff_valid;
  output ff_full;
  output [CNT_W-1:0] ff_count;

  reg [WIDTH-1:0] ff_mem_q[0:DEPTH-1];
  reg [PTR_W-1:0] ff_wr_ptr_q;
  reg [PTR_W-1:0] ff_rd_ptr_q;
  reg [CNT_W-1:0] ff_count_q;

  /* verilator lint_off UNUSEDSIGNAL */
  // with a registered front the low bits of the select are read by the checker only
  reg [WIDTH-1:0] ff_dout_sel;
  /* verilator lint_on UNUSEDSIGNAL */
  integer entry;

  wire ff_wr_en;
  wire ff_rd_en;
  wire [PTR_W-1:0] ff_rd_next;

  assign ff_full  = (ff_count_q == CNT_FULL);
  assign ff_count = ff_count_q;

  // read select over the built entries only, so a depth that is not a power of two never reads
  // past the end of the array
  always @(*) begin
    ff_dout_sel = {WIDTH{1'b0}};
    for (entry = 0; entry < DEPTH; entry = entry + 1) begin
      ff_dout_sel = ff_dout_sel | ({WIDTH{ff_rd_ptr_q == entry[PTR_W-1:0]}} & ff_mem_q[entry]);
    end
  end

  // an illegal push or pop is dropped so that the stored entries stay intact
  // Credits keep every push off a full FIFO unless an entry leaves in the same cycle (bn_fifo_chk
  // asserts it), so the write takes no term from the pop, which comes late from allocation.
  assign ff_wr_en   = ff_push;
  assign ff_rd_en   = ff_pop & ff_valid;
  assign ff_rd_next = (ff_rd_ptr_q == PTR_LAST) ? PTR_FIRST : ff_rd_ptr_q + 1'b1;

  // pointers and count
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ff_wr_ptr_q <= PTR_FIRST;
      ff_rd_ptr_q <= PTR_FIRST;
      ff_count_q  <= CNT_ZERO;
    end else begin
      if (ff_wr_en) begin
        ff_wr_ptr_q <= (ff_wr_ptr_q == PTR_LAST) ? PTR_FIRST : ff_wr_ptr_q + 1'b1;
      end

      if (ff_rd_en) begin
        ff_rd_ptr_q <= ff_rd_next;
      end

      if (ff_wr_en & ~ff_rd_en) begin
        ff_count_q <= ff_count_q + CNT_ONE;
      end else if (ff_rd_en & ~ff_wr_en) begin
        ff_count_q <= ff_count_q - CNT_ONE;
      end
    end
  end

  // storage
  always @(posedge clk) begin
    if (ff_wr_en) begin
      ff_mem_q[ff_wr_ptr_q] <= ff_din;
    end
  end

  // registered front
  generate
    if (FRONT_W > 0) begin : g_front
      reg ff_valid_q;
      reg [FRONT_W-1:0] ff_front_q;
      reg [FRONT_W-1:0] ff_second_sel;
      integer slot;
      wire ff_more;
      wire ff_front_load;

      // the entry behind the front is selected from the pointer flops, so a pop only steers the
      // load and the array read stays off the paths that start at the front
      always @(*) begin
        ff_second_sel = {FRONT_W{1'b0}};
        for (slot = 0; slot < DEPTH; slot = slot + 1) begin
          ff_second_sel = ff_second_sel |
              ({FRONT_W{ff_rd_next == slot[PTR_W-1:0]}} & ff_mem_q[slot][FRONT_W-1:0]);
        end
      end

      assign ff_more = (ff_count_q != CNT_ZERO) & (ff_count_q != CNT_ONE);
      assign ff_front_load = ff_rd_en | (ff_push & ~ff_valid_q);

      always @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          ff_valid_q <= 1'b0;
        end else begin
          ff_valid_q <= ff_wr_en | ff_more | (ff_valid_q & ~ff_rd_en);
        end
      end

      always @(posedge clk) begin
        if (ff_front_load) begin
          ff_front_q <= ff_more ? ff_second_sel : ff_din[FRONT_W-1:0];
        end
      end

      assign ff_valid = ff_valid_q;
      assign ff_dout  = {ff_dout_sel[WIDTH-1:FRONT_W], ff_front_q};
    end else begin : g_plain
      assign ff_valid = (ff_count_q != CNT_ZERO);
      assign ff_dout  = ff_dout_sel;
    end
  endgenerate

endmodule
