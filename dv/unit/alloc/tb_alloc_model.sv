module tb_alloc_model
  import tb_alloc_pkg::*;
#(
    parameter logic [NUM_PORTS-1:0] PORT_EN = '1
) (
    input logic clk,
    input logic rst_n,
    input logic [NUM_REQ-1:0] front_valid,
    input logic [NUM_REQ*NUM_PORTS-1:0] front_res,
    input logic [NUM_REQ-1:0] front_head,
    input logic [NUM_REQ-1:0] front_tail,
    input logic [NUM_REQ-1:0] credit_ok,
    output logic [NUM_PORTS-1:0] exp_in_gnt,
    output logic [NUM_PORTS*VC_W-1:0] exp_in_vc,
    output logic [NUM_PORTS*NUM_PORTS-1:0] exp_in_ports,
    output logic [NUM_PORTS-1:0] exp_out_gnt,
    output logic [NUM_PORTS*PORT_W-1:0] exp_out_in,
    output logic [NUM_PORTS*VC_W-1:0] exp_out_vc,
    output logic exp_busy
);

  // round-robin pointers: the next index to get priority
  int vc_ptr[NUM_PORTS];
  int in_ptr[NUM_PORTS];

  // output VC owners
  bit held[NUM_PORTS][NUM_VC];
  int owner_in[NUM_PORTS][NUM_VC];
  int owner_vc[NUM_PORTS][NUM_VC];

  bit req[NUM_PORTS][NUM_VC][NUM_PORTS];
  int pick[NUM_PORTS];
  int winner[NUM_PORTS];

  always_comb begin
    // requests
    for (int i = 0; i < NUM_PORTS; i++) begin
      for (int v = 0; v < NUM_VC; v++) begin
        for (int p = 0; p < NUM_PORTS; p++) begin
          int o;
          bit vc_free;
          o = out_vc_of(v, p);
          vc_free = !held[p][o] || (owner_in[p][o] == i && owner_vc[p][o] == v);
          req[i][v][p] = PORT_EN[i] && PORT_EN[p] && front_valid[i*NUM_VC+v] &&
              front_res[(i*NUM_VC+v)*NUM_PORTS+p] && credit_ok[p*NUM_VC+o] && vc_free;
        end
      end
    end

    // one VC per input, first requester from the pointer on
    for (int i = 0; i < NUM_PORTS; i++) begin
      pick[i] = -1;
      for (int k = 0; k < NUM_VC; k++) begin
        int v;
        v = (vc_ptr[i] + k) % NUM_VC;
        if (pick[i] < 0) begin
          for (int p = 0; p < NUM_PORTS; p++) begin
            if (req[i][v][p]) pick[i] = v;
          end
        end
      end
    end

    // one input per output among the picked VCs
    for (int p = 0; p < NUM_PORTS; p++) begin
      winner[p] = -1;
      for (int k = 0; k < NUM_PORTS; k++) begin
        int i;
        i = (in_ptr[p] + k) % NUM_PORTS;
        if (winner[p] < 0 && pick[i] >= 0 && req[i][pick[i]][p]) winner[p] = i;
      end
    end

    // expected outputs
    exp_in_gnt = '0;
    exp_in_vc = '0;
    exp_in_ports = '0;
    exp_out_gnt = '0;
    exp_out_in = '0;
    exp_out_vc = '0;
    for (int p = 0; p < NUM_PORTS; p++) begin
      if (winner[p] >= 0) begin
        exp_out_gnt[p] = 1'b1;
        exp_out_in[p*PORT_W+:PORT_W] = winner[p][PORT_W-1:0];
        exp_out_vc[p*VC_W+:VC_W] = VC_W'(out_vc_of(pick[winner[p]], p));
        exp_in_ports[winner[p]*NUM_PORTS+p] = 1'b1;
        exp_in_gnt[winner[p]] = 1'b1;
        exp_in_vc[winner[p]*VC_W+:VC_W] = pick[winner[p]][VC_W-1:0];
      end
    end
    exp_busy = 1'b0;
    for (int p = 0; p < NUM_PORTS; p++) begin
      for (int o = 0; o < NUM_VC; o++) exp_busy |= held[p][o];
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (int n = 0; n < NUM_PORTS; n++) begin
        vc_ptr[n] <= 0;
        in_ptr[n] <= 0;
        for (int o = 0; o < NUM_VC; o++) begin
          held[n][o] <= 1'b0;
          owner_in[n][o] <= 0;
          owner_vc[n][o] <= 0;
        end
      end
    end else begin
      for (int i = 0; i < NUM_PORTS; i++) begin
        if (exp_in_gnt[i]) vc_ptr[i] <= (pick[i] + 1) % NUM_VC;
      end
      for (int p = 0; p < NUM_PORTS; p++) begin
        if (winner[p] >= 0) begin
          int i;
          int v;
          int o;
          i = winner[p];
          v = pick[i];
          o = out_vc_of(v, p);
          in_ptr[p] <= (i + 1) % NUM_PORTS;
          if (is_rsp(v) && front_head[i*NUM_VC+v] && !front_tail[i*NUM_VC+v]) begin
            held[p][o] <= 1'b1;
            owner_in[p][o] <= i;
            owner_vc[p][o] <= v;
          end else if (is_rsp(v) && front_tail[i*NUM_VC+v]) begin
            held[p][o] <= 1'b0;
          end
        end
      end
    end
  end

endmodule
