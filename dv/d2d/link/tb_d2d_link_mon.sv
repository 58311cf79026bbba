`timescale 1ns / 1ps

module tb_d2d_link_mon (
    input logic clk,
    input logic judging,
    input logic in_valid,
    input tb_d2d_link_pkg::link_t in_link,
    input logic [7:0] in_credit,
    input logic out_valid,
    input tb_d2d_link_pkg::link_t out_link,
    input logic [7:0] out_credit,
    input logic [1:0] epoch_held
);
  import tb_d2d_link_pkg::*;

  parameter string NAME = "link";

  // post-vertical VC depths of the receiving router's input port
  localparam int VC_DEPTH_OF[NUM_VC] = '{0, 0, 0, 0, VC_DEPTH, VC_DEPTH, VC_DEPTH, VC_DEPTH_RSP};

  // the epoch flag rises in the cycle after the edge that accepts a flit
  localparam int HELD_SLACK = 1;

  typedef struct {
    link_t  link;
    longint stamp;
  } entry_t;

  entry_t in_flight[$];
  longint credit_stamp[NUM_VC][$];
  int open_credits[NUM_VC];
  int flits_in;
  int flits_out;
  int max_flit_latency;
  int max_credit_latency;

  function automatic void clear();
    in_flight.delete();
    for (int vc = 0; vc < NUM_VC; vc++) begin
      credit_stamp[vc].delete();
      open_credits[vc] = 0;
    end
    clear_counts();
  endfunction

  function automatic void clear_counts();
    flits_in = 0;
    flits_out = 0;
    max_flit_latency = 0;
    max_credit_latency = 0;
  endfunction

  initial clear();

  // Flits leave the far adapter in the order they entered this one, whatever their VC. Every
  // credit pulse to the sending router was given by the far router on its VC, and the sending
  // router never has more flits out than the far buffer holds.
  always @(posedge clk) begin
    if (!judging) begin
      clear();
    end else begin
      if (in_valid) begin
        entry_t entry;
        int vc;
        vc = int'(in_link.vc);
        entry.link = in_link;
        entry.stamp = cycle;
        in_flight.push_back(entry);
        flits_in++;
        if (vc < NUM_VCC) begin
          fail($sformatf("%s: flit %s on a pre-vertical VC", NAME, describe(in_link)));
        end else if (open_credits[vc] >= VC_DEPTH_OF[vc]) begin
          fail($sformatf(
               "%s: flit %s beyond the far buffer's %0d credits",
               NAME,
               describe(
                   in_link
               ),
               VC_DEPTH_OF[vc]
               ));
        end
        open_credits[vc]++;
      end

      if (out_valid) begin
        if (in_flight.size() == 0) begin
          fail($sformatf(
               "%s: flit %s out of the link was never sent into it", NAME, describe(out_link)));
        end else begin
          entry_t want;
          want = in_flight.pop_front();
          if (out_link !== want.link) begin
            fail($sformatf(
                 "%s: flit %s out of the link, %s due, got %h expected %h",
                 NAME,
                 describe(
                     out_link
                 ),
                 describe(
                     want.link
                 ),
                 out_link,
                 want.link
                 ));
          end else begin
            pass();
          end
          if (int'(cycle - want.stamp) > max_flit_latency)
            max_flit_latency = int'(cycle - want.stamp);
          flits_out++;
        end
      end

      for (int vc = 0; vc < NUM_VC; vc++) begin
        if (out_credit[vc]) credit_stamp[vc].push_back(cycle);
        if (in_credit[vc]) begin
          if (credit_stamp[vc].size() == 0) begin
            fail($sformatf("%s: credit for VC %0d that the far router never returned", NAME, vc));
          end else begin
            longint given;
            given = credit_stamp[vc].pop_front();
            if (int'(cycle - given) > max_credit_latency) max_credit_latency = int'(cycle - given);
          end
          if (open_credits[vc] == 0) begin
            fail($sformatf("%s: credit for VC %0d with no flit outstanding", NAME, vc));
          end else begin
            open_credits[vc]--;
          end
        end
      end

      for (int epoch = 0; epoch < 2; epoch++) begin
        if (!epoch_held[epoch] && held_since(epoch, cycle - HELD_SLACK)) begin
          fail($sformatf("%s: epoch %0d flag low with a flit of that epoch in the link", NAME, epoch
               ));
        end
      end
    end
  end

  function automatic bit held_since(int epoch, longint limit);
    foreach (in_flight[i]) begin
      if (int'(in_flight[i].link.epoch) == epoch && in_flight[i].stamp <= limit) return 1'b1;
    end
    return 1'b0;
  endfunction

  function automatic bit idle();
    if (in_flight.size() != 0) return 1'b0;
    for (int vc = 0; vc < NUM_VC; vc++) begin
      if (open_credits[vc] != 0 || credit_stamp[vc].size() != 0) return 1'b0;
    end
    return 1'b1;
  endfunction

  function automatic void report_idle(string what);
    if (idle()) begin
      pass();
      return;
    end
    fail($sformatf("%s: %s holds %0d flits", what, NAME, in_flight.size()));
    for (int vc = 0; vc < NUM_VC; vc++) begin
      if (open_credits[vc] != 0 || credit_stamp[vc].size() != 0) begin
        fail($sformatf(
             "%s: %s VC %0d has %0d credits out and %0d in transit",
             what,
             NAME,
             vc,
             open_credits[vc],
             credit_stamp[vc].size()
             ));
      end
    end
  endfunction

endmodule
