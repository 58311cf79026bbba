module bn_alloc (
    clk,
    rst_n,
    iu_front_valid_s2,
    iu_front_res_s2,
    iu_front_head_s2,
    iu_front_tail_s2,
    ou_credit_ok_s2,
    al_in_gnt_s2,
    al_in_vc_s2,
    al_in_ports_s2,
    al_out_gnt_s2,
    al_out_in_s2,
    al_out_vc_s2,
    al_busy
);

  // bit p set where port p exists
  parameter [6:0] PORT_EN = 7'h7f;

  // the shared definitions are wider than this unit needs
  /* verilator lint_off UNUSEDPARAM */
  `include "bn_defs.vh"
  /* verilator lint_on UNUSEDPARAM */

  input clk;
  input rst_n;

  // fronts of all input VCs, input i VC v at index i * NUM_VC + v
  input [NUM_PORTS*NUM_VC-1:0] iu_front_valid_s2;
  input [NUM_PORTS*NUM_VC*NUM_PORTS-1:0] iu_front_res_s2;
  input [NUM_PORTS*NUM_VC-1:0] iu_front_head_s2;
  input [NUM_PORTS*NUM_VC-1:0] iu_front_tail_s2;

  // output p VC o has a credit, at index p * NUM_VC + o
  input [NUM_PORTS*NUM_VC-1:0] ou_credit_ok_s2;

  // per input: granted, its VC and the output ports it won
  output [NUM_PORTS-1:0] al_in_gnt_s2;
  output [NUM_PORTS*VC_W-1:0] al_in_vc_s2;
  output [NUM_PORTS*NUM_PORTS-1:0] al_in_ports_s2;

  // per output: granted, the input it serves and the output VC
  output [NUM_PORTS-1:0] al_out_gnt_s2;
  output [NUM_PORTS*PORT_W-1:0] al_out_in_s2;
  output [NUM_PORTS*VC_W-1:0] al_out_vc_s2;

  // an output VC is held by an unfinished packet
  output al_busy;

  // only the RSP VC of each set can be held, so two per output
  localparam NUM_SETS = NUM_VC / NUM_VCC;
  localparam NUM_HOLD = NUM_PORTS * NUM_SETS;

  // output VC taken by input VC vc through port
  function [VC_W-1:0] out_vc;
    input [VC_W-1:0] vc;
    input [PORT_W-1:0] port;
    begin
      if (port == PORT_L) begin
        out_vc = {1'b0, vc[VCC_W-1:0]};
      end else if ((port == PORT_U) || (port == PORT_D)) begin
        out_vc = {1'b1, vc[VCC_W-1:0]};
      end else begin
        out_vc = vc;
      end
    end
  endfunction

  // output VC ownership, indexed p * NUM_SETS + set
  wire [NUM_HOLD-1:0] al_held;
  // the Local port never carries the post-vertical set, nor Up and Down the
  // pre-vertical one, so those owner fields are tied off and never read
  /* verilator lint_off UNUSEDSIGNAL */
  wire [NUM_HOLD*PORT_W-1:0] al_owner_in;
  wire [NUM_HOLD*VC_W-1:0] al_owner_vc;
  /* verilator lint_on UNUSEDSIGNAL */

  // requests, indexed (i * NUM_VC + v) * NUM_PORTS + p and by port
  wire [NUM_PORTS*NUM_VC*NUM_PORTS-1:0] al_req_s2;
  wire [NUM_PORTS*NUM_PORTS*NUM_VC-1:0] al_port_req_s2;
  wire [NUM_PORTS*NUM_VC-1:0] al_vc_req_s2;

  // input stage: chosen VC and its requests, indexed i * NUM_PORTS + p
  wire [NUM_PORTS*NUM_VC-1:0] al_pick_s2;
  wire [NUM_PORTS*VC_W-1:0] al_pick_vc_s2;
  wire [NUM_PORTS*NUM_PORTS-1:0] al_pick_req_s2;
  wire [NUM_PORTS-1:0] al_pick_head_s2;
  wire [NUM_PORTS-1:0] al_pick_tail_s2;

  // output stage, indexed p * NUM_PORTS + i
  wire [NUM_PORTS*NUM_PORTS-1:0] al_out_req_s2;
  wire [NUM_PORTS*NUM_PORTS-1:0] al_out_sel_s2;

  genvar i;
  genvar v;
  genvar p;
  genvar b;

  // request vector
  generate
    for (i = 0; i < NUM_PORTS; i = i + 1) begin : g_req_in
      for (v = 0; v < NUM_VC; v = v + 1) begin : g_req_vc
        for (p = 0; p < NUM_PORTS; p = p + 1) begin : g_req_port
          localparam [VC_W-1:0] OVC = out_vc(v, p);
          localparam [VC_W-1:0] IN_VC = v;
          localparam [PORT_W-1:0] IN_PORT = i;
          localparam HOLD = p * NUM_SETS + OVC[VC_SET_BIT];
          localparam REQ = (i * NUM_VC + v) * NUM_PORTS + p;

          if (PORT_EN[i] && PORT_EN[p]) begin : g_on
            wire al_vc_ok;

            if (IN_VC[VCC_W-1:0] == VCC_RSP) begin : g_rsp
              assign al_vc_ok = ~al_held[HOLD] |
                  ((al_owner_in[HOLD*PORT_W+:PORT_W] == IN_PORT) &
                   (al_owner_vc[HOLD*VC_W+:VC_W] == IN_VC));
            end else begin : g_other
              assign al_vc_ok = 1'b1;
            end

            assign al_req_s2[REQ] = iu_front_valid_s2[i*NUM_VC+v] &
                iu_front_res_s2[REQ] & ou_credit_ok_s2[p*NUM_VC+OVC] & al_vc_ok;
          end else begin : g_off
            assign al_req_s2[REQ] = 1'b0;
          end

          assign al_port_req_s2[(i*NUM_PORTS+p)*NUM_VC+v] = al_req_s2[REQ];
        end

        assign al_vc_req_s2[i*NUM_VC+v] = |al_req_s2[(i*NUM_VC+v)*NUM_PORTS+:NUM_PORTS];
      end
    end
  endgenerate

  // vc pick per input
  generate
    for (i = 0; i < NUM_PORTS; i = i + 1) begin : g_in
      bn_rr_arb #(
          .N(NUM_VC)
      ) u_vc_arb (
          .clk(clk),
          .rst_n(rst_n),
          .arb_req(al_vc_req_s2[i*NUM_VC+:NUM_VC]),
          .arb_adv(al_in_gnt_s2[i]),
          .arb_gnt(al_pick_s2[i*NUM_VC+:NUM_VC])
      );

      for (p = 0; p < NUM_PORTS; p = p + 1) begin : g_pick_port
        assign al_pick_req_s2[i*NUM_PORTS+p] =
            |(al_port_req_s2[(i*NUM_PORTS+p)*NUM_VC+:NUM_VC] & al_pick_s2[i*NUM_VC+:NUM_VC]);
        assign al_out_req_s2[p*NUM_PORTS+i] = al_pick_req_s2[i*NUM_PORTS+p];
        assign al_in_ports_s2[i*NUM_PORTS+p] = al_out_sel_s2[p*NUM_PORTS+i];
      end

      assign al_pick_head_s2[i] = |(al_pick_s2[i*NUM_VC+:NUM_VC] &
                                    iu_front_head_s2[i*NUM_VC+:NUM_VC]);
      assign al_pick_tail_s2[i] = |(al_pick_s2[i*NUM_VC+:NUM_VC] &
                                    iu_front_tail_s2[i*NUM_VC+:NUM_VC]);

      for (b = 0; b < VC_W; b = b + 1) begin : g_vc_bit
        wire [NUM_VC-1:0] al_vc_bit;

        for (v = 0; v < NUM_VC; v = v + 1) begin : g_vc_sel
          localparam [VC_W-1:0] IN_VC = v;
          assign al_vc_bit[v] = IN_VC[b];
        end

        assign al_pick_vc_s2[i*VC_W+b] = |(al_pick_s2[i*NUM_VC+:NUM_VC] & al_vc_bit);
      end

      assign al_in_gnt_s2[i] = |al_in_ports_s2[i*NUM_PORTS+:NUM_PORTS];
      assign al_in_vc_s2[i*VC_W+:VC_W] = al_pick_vc_s2[i*VC_W+:VC_W];
    end
  endgenerate

  // input pick per output
  generate
    for (p = 0; p < NUM_PORTS; p = p + 1) begin : g_out
      wire [VC_W-1:0] al_win_vc;
      wire al_win_head;
      wire al_win_tail;

      bn_rr_arb #(
          .N(NUM_PORTS)
      ) u_in_arb (
          .clk(clk),
          .rst_n(rst_n),
          .arb_req(al_out_req_s2[p*NUM_PORTS+:NUM_PORTS]),
          .arb_adv(al_out_gnt_s2[p]),
          .arb_gnt(al_out_sel_s2[p*NUM_PORTS+:NUM_PORTS])
      );

      assign al_out_gnt_s2[p] = |al_out_sel_s2[p*NUM_PORTS+:NUM_PORTS];

      for (b = 0; b < PORT_W; b = b + 1) begin : g_in_bit
        wire [NUM_PORTS-1:0] al_in_bit;

        for (i = 0; i < NUM_PORTS; i = i + 1) begin : g_in_sel
          localparam [PORT_W-1:0] IN_PORT = i;
          assign al_in_bit[i] = IN_PORT[b];
        end

        assign al_out_in_s2[p*PORT_W+b] = |(al_out_sel_s2[p*NUM_PORTS+:NUM_PORTS] & al_in_bit);
      end

      for (b = 0; b < VC_W; b = b + 1) begin : g_win_vc_bit
        wire [NUM_PORTS-1:0] al_vc_bit;

        for (i = 0; i < NUM_PORTS; i = i + 1) begin : g_win_sel
          assign al_vc_bit[i] = al_pick_vc_s2[i*VC_W+b];
        end

        assign al_win_vc[b] = |(al_out_sel_s2[p*NUM_PORTS+:NUM_PORTS] & al_vc_bit);
      end

      assign al_win_head = |(al_out_sel_s2[p*NUM_PORTS+:NUM_PORTS] & al_pick_head_s2);
      assign al_win_tail = |(al_out_sel_s2[p*NUM_PORTS+:NUM_PORTS] & al_pick_tail_s2);
      assign al_out_vc_s2[p*VC_W+:VC_W] = out_vc(al_win_vc, p);

      // ownership from a head that is not a tail up to the tail
      for (b = 0; b < NUM_SETS; b = b + 1) begin : g_hold
        localparam HOLD = p * NUM_SETS + b;
        localparam [VC_W-1:0] HOLD_VC = b * NUM_VCC + VCC_RSP;

        if (out_vc(HOLD_VC, p) == HOLD_VC) begin : g_used
          reg al_held_q;
          reg [PORT_W-1:0] al_owner_in_q;
          reg [VC_W-1:0] al_owner_vc_q;

          wire al_hit;

          assign al_hit = al_out_gnt_s2[p] & (al_out_vc_s2[p*VC_W+:VC_W] == HOLD_VC);

          always @(posedge clk or negedge rst_n) begin
            if (!rst_n) begin
              al_held_q <= 1'b0;
              al_owner_in_q <= {PORT_W{1'b0}};
              al_owner_vc_q <= {VC_W{1'b0}};
            end else if (al_hit & al_win_head & ~al_win_tail) begin
              al_held_q <= 1'b1;
              al_owner_in_q <= al_out_in_s2[p*PORT_W+:PORT_W];
              al_owner_vc_q <= al_win_vc;
            end else if (al_hit & al_win_tail) begin
              al_held_q <= 1'b0;
            end
          end

          assign al_held[HOLD] = al_held_q;
          assign al_owner_in[HOLD*PORT_W+:PORT_W] = al_owner_in_q;
          assign al_owner_vc[HOLD*VC_W+:VC_W] = al_owner_vc_q;
        end else begin : g_unused
          assign al_held[HOLD] = 1'b0;
          assign al_owner_in[HOLD*PORT_W+:PORT_W] = {PORT_W{1'b0}};
          assign al_owner_vc[HOLD*VC_W+:VC_W] = {VC_W{1'b0}};
        end
      end
    end
  endgenerate

  assign al_busy = |al_held;

endmodule
