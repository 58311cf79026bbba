module bn_d2d (
    clk,
    rst_n,
    psel,
    penable,
    pwrite,
    paddr,
    pwdata,
    prdata,
    pready,
    pslverr,
    fi_valid,
    fi_vc,
    fi_head,
    fi_tail,
    fi_epoch,
    fi_la,
    fi_flit,
    co_credit,
    fo_valid,
    fo_vc,
    fo_head,
    fo_tail,
    fo_epoch,
    fo_la,
    fo_flit,
    ci_credit,
    tx_lane,
    rx_lane,
    st_link_up,
    st_link_down,
    st_epoch_held
);

  parameter FLIT_W = 128;
  parameter SEQ_W = 6;
  parameter LANES = 184;
  parameter LANE_GROUPS = 4;
  parameter GROUP_SPARES = 2;
  parameter REPLAY_DEPTH = 32;
  parameter TXQ_DEPTH = 64;
  parameter PATTERN_CYCLES = 128;
  parameter REPLAY_TIMEOUT = 64;
  parameter NAK_HOLDOFF = 12;
  parameter RETRAIN_REWINDS = 8;
  parameter TRAIN_TIMEOUT = 1024;
  parameter TRAIN_ATTEMPTS = 4;
  parameter BACKOFF_CYCLES = 4096;
  parameter TRAIN_ARM = 16;
  parameter REPAIR_THRESHOLD = 32;
  parameter REPAIR_WINDOW = 65536;

  `include "bn_d2d_defs.vh"
  `include "bn_d2d_regs.vh"

  input clk;
  input rst_n;
  input psel;
  input penable;
  input pwrite;
  input [D2D_APB_ADDR_W-1:0] paddr;
  input [D2D_APB_DATA_W-1:0] pwdata;
  output [D2D_APB_DATA_W-1:0] prdata;
  output pready;
  output pslverr;
  input fi_valid;
  input [D2D_VC_W-1:0] fi_vc;
  input fi_head;
  input fi_tail;
  input fi_epoch;
  input [D2D_LA_W-1:0] fi_la;
  input [FLIT_W-1:0] fi_flit;
  output [D2D_NUM_VC-1:0] co_credit;
  output fo_valid;
  output [D2D_VC_W-1:0] fo_vc;
  output fo_head;
  output fo_tail;
  output fo_epoch;
  output [D2D_LA_W-1:0] fo_la;
  output [FLIT_W-1:0] fo_flit;
  input [D2D_NUM_VC-1:0] ci_credit;
  output [LANES-1:0] tx_lane;
  input [LANES-1:0] rx_lane;
  output st_link_up;
  output st_link_down;
  output [NUM_EPOCHS-1:0] st_epoch_held;

  // The netlist, renamed by the gate-level build, is synthesized at the default parameters, which
  // also set the reset values of its registers, so a testbench with other values is refused here.
  if (FLIT_W != 128 || SEQ_W != 6 || LANES != 184 || LANE_GROUPS != 4 || GROUP_SPARES != 2 ||
      REPLAY_DEPTH != 32 || TXQ_DEPTH != 64 || PATTERN_CYCLES != 128 || REPLAY_TIMEOUT != 64 ||
      NAK_HOLDOFF != 12 || RETRAIN_REWINDS != 8 || TRAIN_TIMEOUT != 1024 || TRAIN_ATTEMPTS != 4 ||
      BACKOFF_CYCLES != 4096 || TRAIN_ARM != 16 || REPAIR_THRESHOLD != 32 ||
      REPAIR_WINDOW != 65536)
  begin : g_size
    initial $fatal(1, "bn_d2d: the netlist is built at the default parameters only");
  end

  bn_d2d_netlist u_netlist (.*);

endmodule
