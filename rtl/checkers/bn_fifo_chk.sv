module bn_fifo_chk #(
    parameter int WIDTH = 8,
    parameter int DEPTH = 4,
    parameter int CNT_W = 3
) (
    input logic clk,
    input logic rst_n,
    input logic ff_push,
    input logic [WIDTH-1:0] ff_din,
    input logic ff_pop,
    input logic [WIDTH-1:0] ff_dout,
    input logic [WIDTH-1:0] ff_oldest,
    input logic ff_valid,
    input logic ff_full,
    input logic [CNT_W-1:0] ff_count
);

  initial begin
    if (DEPTH < 2 || DEPTH >= (1 << CNT_W) || WIDTH < 1) begin
      $error("bn_fifo_chk: bad parameters WIDTH %0d DEPTH %0d CNT_W %0d", WIDTH, DEPTH, CNT_W);
    end
  end

  // overflow and underflow
  a_no_overflow :
  assert property (@(posedge clk) disable iff (!rst_n) ff_push && ff_full |-> ff_pop)
  else $error("bn_fifo_chk: push into a full FIFO without a pop");

  a_no_underflow :
  assert property (@(posedge clk) disable iff (!rst_n) ff_pop |-> ff_valid)
  else $error("bn_fifo_chk: pop from an empty FIFO");

  // flags follow the count
  a_count_range :
  assert property (@(posedge clk) disable iff (!rst_n) int'(ff_count) <= DEPTH)
  else $error("bn_fifo_chk: count %0d above depth %0d", $sampled(ff_count), DEPTH);

  a_valid_flag :
  assert property (@(posedge clk) disable iff (!rst_n) ff_valid == (ff_count != 0))
  else $error("bn_fifo_chk: valid does not match count %0d", $sampled(ff_count));

  a_full_flag :
  assert property (@(posedge clk) disable iff (!rst_n) ff_full == (int'(ff_count) == DEPTH))
  else $error("bn_fifo_chk: full does not match count %0d", $sampled(ff_count));

  // count steps by the accepted pushes and pops
  logic push_taken;
  logic pop_taken;
  logic [CNT_W:0] count_next;

  assign push_taken = ff_push && (!ff_full || ff_pop);
  assign pop_taken  = ff_pop && ff_valid;
  assign count_next = ff_count + push_taken - pop_taken;

  a_count_step :
  assert property (@(posedge clk) disable iff (!rst_n) 1'b1 |=> {1'b0, ff_count} == $past(
      count_next
  ))
  else $error("bn_fifo_chk: count did not follow push and pop");

  // reference copy of the stored entries, oldest at ref_rd
  logic [WIDTH-1:0] ref_mem[DEPTH];
  int ref_wr;
  int ref_rd;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ref_wr <= 0;
      ref_rd <= 0;
    end else begin
      if (push_taken) begin
        ref_mem[ref_wr] <= ff_din;
        ref_wr <= (ref_wr + 1) % DEPTH;
      end
      if (pop_taken) ref_rd <= (ref_rd + 1) % DEPTH;
    end
  end

  // order
  a_front_order :
  assert property (@(posedge clk) disable iff (!rst_n) ff_valid |-> ff_dout === ref_mem[ref_rd])
  else
    $error(
        "bn_fifo_chk: front %h is not the oldest entry %h",
        $sampled(
            ff_dout
        ),
        $sampled(
            ref_mem[ref_rd]
        )
    );

  // the registered front bits against the array entry under the read pointer
  a_front_register :
  assert property (@(posedge clk) disable iff (!rst_n) ff_valid |-> ff_dout === ff_oldest)
  else
    $error(
        "bn_fifo_chk: registered front %h differs from the stored entry %h",
        $sampled(
            ff_dout
        ),
        $sampled(
            ff_oldest
        )
    );

endmodule

bind bn_fifo bn_fifo_chk #(
    .WIDTH(WIDTH),
    .DEPTH(DEPTH),
    .CNT_W(CNT_W)
) u_bn_fifo_chk (
    .clk(clk),
    .rst_n(rst_n),
    .ff_push(ff_push),
    .ff_din(ff_din),
    .ff_pop(ff_pop),
    .ff_dout(ff_dout),
    .ff_oldest(ff_dout_sel),
    .ff_valid(ff_valid),
    .ff_full(ff_full),
    .ff_count(ff_count)
);
