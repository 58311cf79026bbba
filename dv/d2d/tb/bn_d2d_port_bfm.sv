module bn_d2d_port_bfm #(
    parameter int FLIT_W = 128
) (
    input int   side,
    input logic clk,
    input logic rst_n,
    input logic running,

    // router output link into the adapter, and its credits
    output logic fi_valid,
    output logic [2:0] fi_vc,
    output logic fi_head,
    output logic fi_tail,
    output logic fi_epoch,
    output logic [6:0] fi_la,
    output logic [FLIT_W-1:0] fi_flit,
    input logic [7:0] co_credit,

    // router input link from the adapter, and its credits
    input logic fo_valid,
    input logic [2:0] fo_vc,
    input logic fo_head,
    input logic fo_tail,
    input logic fo_epoch,
    input logic [6:0] fo_la,
    input logic [FLIT_W-1:0] fo_flit,
    output logic [7:0] ci_credit
);
  import bn_d2d_ref_pkg::*;

  // side is a port rather than a parameter, so the C++ model holds one copy of this module
  /* verilator no_inline_module */

  // the adapter runs from the cycle after E2, the second edge after rst_n rises
  localparam int QUIET_EDGES = 2;

  int release_edges;
  longint flits_out;
  longint credits_out;

  // the router's own reset, once as it is asserted
  always @(negedge rst_n) begin
    if (ports[side] != null) ports[side].reset();
  end

  // Nothing comes out of an adapter in reset, from the cycle after A2 until E2. Up to A2 it runs
  // while the router is in reset, and a flit that it delivers then is lost.
  always @(posedge clk) begin
    if (!rst_n && running && fo_valid === 1'b1 && ports[side] != null) ports[side].lost_in_reset++;
    if (bn_tb_pkg::reset_checks && !running && (fo_valid !== 1'b0 || co_credit !== '0)) begin
      fail($sformatf(
           "end %s: fo_valid %b co_credit %b while the adapter is in reset",
           side_name(
               side
           ),
           fo_valid,
           co_credit
           ));
    end
  end

  always @(posedge clk or negedge rst_n) begin
    flit_t f;
    int vc;
    bit [NUM_VC-1:0] due;
    bn_d2d_port port;

    if (!rst_n) begin
      release_edges <= 0;
      fi_valid <= 1'b0;
      fi_vc <= '0;
      fi_head <= 1'b0;
      fi_tail <= 1'b0;
      fi_epoch <= 1'b0;
      fi_la <= '0;
      fi_flit <= '0;
      ci_credit <= '0;
    end else begin
      port = ports[side];
      if (release_edges < QUIET_EDGES) release_edges <= release_edges + 1;

      // the router takes flits and credits once the adapter runs
      if (release_edges >= QUIET_EDGES && port != null) begin
        if ($isunknown({fo_valid, co_credit})) begin
          fail($sformatf("end %s: fo_valid or co_credit unknown", side_name(side)));
        end
        for (vc = 0; vc < NUM_VC; vc++) begin
          if (co_credit[vc]) begin
            port.on_credit(vc);
            credits_out++;
          end
        end
        port.record_owed();
        if (fo_valid) begin
          f.vc = fo_vc;
          f.head = fo_head;
          f.tail = fo_tail;
          f.epoch = fo_epoch;
          f.la = fo_la;
          f.data = '0;
          f.data[FLIT_W-1:0] = fo_flit;
          f.id = -1;
          f.stamp = cycle;
          flits_out++;
          if ($isunknown({fo_vc, fo_head, fo_tail, fo_epoch, fo_la, fo_flit})) begin
            fail($sformatf("end %s: unknown flit fields at fo", side_name(side)));
          end else begin
            port.on_flit(f);
          end
        end
      end

      // drives from E2 on, so the first flit is offered in the first cycle after the reset
      if (release_edges >= 1 && port != null) begin
        due = port.credits_due();
        ci_credit <= due;
        vc = port.pick();
        if (vc >= 0) begin
          f = port.take(vc);
          fi_valid <= 1'b1;
          fi_vc <= f.vc;
          fi_head <= f.head;
          fi_tail <= f.tail;
          fi_epoch <= f.epoch;
          fi_la <= f.la;
          fi_flit <= f.data[FLIT_W-1:0];
        end else begin
          fi_valid <= 1'b0;
          fi_flit  <= '0;
        end
      end
    end
  end

  initial begin
    flits_out   = 0;
    credits_out = 0;
  end

endmodule
