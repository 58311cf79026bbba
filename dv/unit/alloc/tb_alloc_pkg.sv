package tb_alloc_pkg;

  `include "bn_defs.vh"

  localparam int NUM_REQ = NUM_PORTS * NUM_VC;

  // a port request that waits this long while its input withdraws nothing is starved
  localparam int STARVE_MAX = NUM_PORTS * NUM_VC * (NUM_VC * (NUM_PORTS - 1) + 1);

  typedef struct {
    bit head;
    bit tail;
    bit [NUM_PORTS-1:0] res;
    longint arrive;
    int packet;
  } flit_t;

  function automatic int out_vc_of(int vc, int port);
    if (port == PORT_L) return vc % NUM_VCC;
    if (port == PORT_U || port == PORT_D) return NUM_VCC + vc % NUM_VCC;
    return vc;
  endfunction

  function automatic bit is_rsp(int vc);
    return vc % NUM_VCC == VCC_RSP;
  endfunction

  function automatic int credit_depth(int port, int vc);
    if (port == PORT_L) return is_rsp(vc) ? EJ_DEPTH_RSP : EJ_DEPTH;
    return is_rsp(vc) ? VC_DEPTH_RSP : VC_DEPTH;
  endfunction

  // output VC that some input VC can take through this port
  function automatic bit reachable(int port, int ovc);
    for (int v = 0; v < NUM_VC; v++) begin
      if (out_vc_of(v, port) == ovc) return 1'b1;
    end
    return 1'b0;
  endfunction

endpackage
