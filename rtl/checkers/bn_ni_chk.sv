module bn_ni_chk #(
    parameter int MESH_X  = 4,
    parameter int MESH_Y  = 4,
    parameter int MESH_Z  = 4,
    parameter int NODE_ID = 0
) (
    input logic clk,
    input logic rst_n,
    input logic run,
    input logic bc_stop,
    input logic rc_epoch,
    input logic [3:0] rc_mode,
    input logic [3:0] rc_part,

    // agent ports
    input logic req_tx_ready,
    input logic snp_tx_ready,
    input logic rsp_tx_ready,
    input logic req_rx_valid,
    input logic req_rx_ready,
    input logic [5:0] req_rx_src,
    input logic [7:0] req_rx_tag,
    input logic [39:0] req_rx_addr,
    input logic snp_rx_valid,
    input logic snp_rx_ready,
    input logic [5:0] snp_rx_src,
    input logic [7:0] snp_rx_tag,
    input logic [39:0] snp_rx_addr,
    input logic rsp_rx_valid,
    input logic rsp_rx_ready,
    input logic [5:0] rsp_rx_src,
    input logic [7:0] rsp_rx_tag,
    input logic [39:0] rsp_rx_addr,
    input logic rsp_rx_line,
    input logic [511:0] rsp_rx_data,

    // injection and ejection
    input logic ni_valid_lk,
    input logic [2:0] ni_vc_lk,
    input logic ni_head_lk,
    input logic ni_tail_lk,
    input logic ni_epoch_lk,
    input logic [6:0] ni_la_lk,
    input logic [127:0] ni_flit_lk,
    input logic [7:0] rt_credit,
    input logic ej_valid_lk,
    input logic [2:0] ej_vc_lk,
    input logic ej_head_lk,
    input logic ej_tail_lk,
    input logic [7:0] ni_credit,

    // internal queues
    input logic ni_serial_valid,
    input logic [63:0] ni_serial_mask,
    input logic ni_rq_push,
    input logic ni_rq_full,
    input logic ni_recycle_grant,
    input logic [2:0] ni_req_count,
    input logic [2:0] ni_snp1_count,
    input logic [2:0] ni_snp2_count,
    input logic [2:0] ni_rsp_count,
    input logic ni_snp1_take,
    input logic ni_snp2_take
);

  localparam int NODES = MESH_X * MESH_Y * MESH_Z;
  localparam int MODE_CP = 1;
  localparam int VCC_SNP1 = 1;
  localparam int VCC_SNP2 = 2;
  localparam int VCC_RSP = 3;
  localparam int EJ_DEPTH = 4;
  localparam int EJ_DEPTH_RSP = 6;

  function automatic int part_of(int node, int geometry);
    int x;
    int y;
    x = node % MESH_X;
    y = (node / MESH_X) % MESH_Y;
    case (geometry)
      1: return (x >= MESH_X / 2) ? 1 : 0;
      2: return ((y >= MESH_Y / 2) ? 2 : 0) + ((x >= MESH_X / 2) ? 1 : 0);
      default: return 0;
    endcase
  endfunction

  // every destination of the mask sits in the contact's partition
  function automatic bit inside_partition(logic [63:0] mask, int contact, int geometry);
    for (int n = 0; n < 64; n++) begin
      if (mask[n] && (n >= NODES || part_of(n, geometry) != part_of(contact, geometry))) return 0;
    end
    return 1;
  endfunction

  wire [63:0] flit_mask = ni_flit_lk[127:64];
  wire [ 5:0] flit_contact = ni_flit_lk[57:52];
  wire [ 1:0] flit_part = ni_epoch_lk ? rc_part[3:2] : rc_part[1:0];
  wire [ 1:0] flit_mode = ni_epoch_lk ? rc_mode[3:2] : rc_mode[1:0];
  wire [ 1:0] ej_class = ej_vc_lk[1:0];

  // receive ports hold a message until it is taken
  a_req_rx_hold :
  assert property (@(posedge clk) disable iff (!rst_n)
      req_rx_valid && !req_rx_ready |=> req_rx_valid && $stable(
      req_rx_src
  ) && $stable(
      req_rx_tag
  ) && $stable(
      req_rx_addr
  ))
  else $error("bn_ni_chk: node %0d REQ receive changed while stalled", NODE_ID);

  a_snp_rx_hold :
  assert property (@(posedge clk) disable iff (!rst_n)
      snp_rx_valid && !snp_rx_ready |=> snp_rx_valid && $stable(
      snp_rx_src
  ) && $stable(
      snp_rx_tag
  ) && $stable(
      snp_rx_addr
  ))
  else $error("bn_ni_chk: node %0d SNP receive changed while stalled", NODE_ID);

  a_rsp_rx_hold :
  assert property (@(posedge clk) disable iff (!rst_n)
      rsp_rx_valid && !rsp_rx_ready |=> rsp_rx_valid && $stable(
      rsp_rx_src
  ) && $stable(
      rsp_rx_tag
  ) && $stable(
      rsp_rx_addr
  ) && $stable(
      rsp_rx_line
  ) && $stable(
      rsp_rx_data
  ))
  else $error("bn_ni_chk: node %0d RSP receive changed while stalled", NODE_ID);

  // no send is taken while the logic is stopped or held in reset
  a_ready_run :
  assert property (@(posedge clk) !rst_n || !run || bc_stop |-> !req_tx_ready && !snp_tx_ready &&
      !rsp_tx_ready)
  else $error("bn_ni_chk: node %0d ready while stopped", NODE_ID);

  // every injected snoop has a destination: one without any is taken and not sent
  a_snoop_has_dst :
  assert property (@(posedge clk) disable iff (!rst_n)
      ni_valid_lk && ni_vc_lk == VCC_SNP1 |-> flit_mask != 64'd0)
  else $error("bn_ni_chk: node %0d injected a snoop with an empty mask", NODE_ID);

  // serial copies carry one destination
  a_serial_onehot :
  assert property (@(posedge clk) disable iff (!rst_n) ni_serial_valid |-> $onehot(ni_serial_mask))
  else $error("bn_ni_chk: node %0d serial copy mask %h", NODE_ID, $sampled(ni_serial_mask));

  // the serializer's flags follow the mask they stand for
  a_serial_flags :
  assert property (@(posedge clk) disable iff (!rst_n)
      u_serial.ni_valid_q == (u_serial.ni_left_q != '0) &&
      (!u_serial.ni_valid_q || u_serial.ni_last_q == ($countones(
      u_serial.ni_left_q
  ) == 1)))
  else
    $error(
        "bn_ni_chk: node %0d serializer flags disagree with mask %h",
        NODE_ID,
        $sampled(
            u_serial.ni_left_q
        )
    );

  // column-partition copies stay inside their partition
  a_phase1_share :
  assert property (@(posedge clk) disable iff (!rst_n)
      ni_valid_lk && ni_vc_lk == VCC_SNP1 && flit_mode == MODE_CP |->
      inside_partition(
      flit_mask, int'(flit_contact), int'(flit_part)
  ))
  else
    $error(
        "bn_ni_chk: node %0d phase-1 share %h leaves the partition of contact %0d",
        NODE_ID,
        $sampled(
            flit_mask
        ),
        $sampled(
            flit_contact
        )
    );

  a_phase2_mask :
  assert property (@(posedge clk) disable iff (!rst_n)
      ni_valid_lk && ni_vc_lk == VCC_SNP2 |-> ni_flit_lk[49] && flit_contact == NODE_ID &&
      inside_partition(
      flit_mask, NODE_ID, int'(flit_part)
  ))
  else
    $error(
        "bn_ni_chk: node %0d phase-2 mask %h leaves its partition", NODE_ID, $sampled(flit_mask)
    );

  a_recycle_room :
  assert property (@(posedge clk) disable iff (!rst_n) ni_rq_push && ni_rq_full |-> ni_recycle_grant)
  else $error("bn_ni_chk: node %0d recycle queue overflow", NODE_ID);

  // injection spends credits of the Local input VCs, kept here by its own count
  int credit[4];

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (int v = 0; v < 4; v++) credit[v] <= (v == VCC_RSP) ? 6 : 4;
    end else begin
      for (int v = 0; v < 4; v++) begin
        credit[v] <= credit[v] - int'(ni_valid_lk && ni_vc_lk == v) + int'(rt_credit[v]);
      end
    end
  end

  a_inject_credit :
  assert property (@(posedge clk) disable iff (!rst_n)
      ni_valid_lk |-> ni_vc_lk < 4 && credit[ni_vc_lk[1:0]] > 0)
  else
    $error("bn_ni_chk: node %0d injected on VC %0d without a credit", NODE_ID, $sampled(ni_vc_lk));

  a_credit_range :
  assert property (@(posedge clk) disable iff (!rst_n)
      credit[0] <= 4 && credit[1] <= 4 && credit[2] <= 4 && credit[3] <= 6)
  else $error("bn_ni_chk: node %0d credit returned twice", NODE_ID);

  a_inject_la :
  assert property (@(posedge clk) disable iff (!rst_n) ni_valid_lk && ni_head_lk |-> ni_la_lk != '0)
  else $error("bn_ni_chk: node %0d head flit with an empty lookahead set", NODE_ID);

  // ejection buffers take only what their credits allow
  a_ej_vc :
  assert property (@(posedge clk) disable iff (!rst_n) ej_valid_lk |-> ej_vc_lk < 4)
  else $error("bn_ni_chk: node %0d ejected on post-vertical VC %0d", NODE_ID, $sampled(ej_vc_lk));

  a_ej_single :
  assert property (@(posedge clk) disable iff (!rst_n)
      ej_valid_lk && ej_class != VCC_RSP |-> ej_head_lk && ej_tail_lk)
  else $error("bn_ni_chk: node %0d multi-flit packet outside RSP", NODE_ID);

  a_req_room :
  assert property (@(posedge clk) disable iff (!rst_n)
      ej_valid_lk && ej_class == 0 && ni_req_count == EJ_DEPTH |-> req_rx_ready)
  else $error("bn_ni_chk: node %0d REQ ejection overflow", NODE_ID);

  a_snp1_room :
  assert property (@(posedge clk) disable iff (!rst_n)
      ej_valid_lk && ej_class == VCC_SNP1 && ni_snp1_count == EJ_DEPTH |-> ni_snp1_take)
  else $error("bn_ni_chk: node %0d SNP phase-1 ejection overflow", NODE_ID);

  a_snp2_room :
  assert property (@(posedge clk) disable iff (!rst_n)
      ej_valid_lk && ej_class == VCC_SNP2 && ni_snp2_count == EJ_DEPTH |-> ni_snp2_take)
  else $error("bn_ni_chk: node %0d SNP phase-2 ejection overflow", NODE_ID);

  a_rsp_room :
  assert property (@(posedge clk) disable iff (!rst_n)
      ej_valid_lk && ej_class == VCC_RSP && ni_rsp_count == EJ_DEPTH_RSP |->
      rsp_rx_valid && rsp_rx_ready)
  else $error("bn_ni_chk: node %0d RSP ejection overflow", NODE_ID);

  a_credit_lanes :
  assert property (@(posedge clk) disable iff (!rst_n) ni_credit[7:4] == '0)
  else $error("bn_ni_chk: node %0d credit on a post-vertical VC", NODE_ID);

endmodule

bind bn_ni bn_ni_chk #(
    .MESH_X (MESH_X),
    .MESH_Y (MESH_Y),
    .MESH_Z (MESH_Z),
    .NODE_ID(NODE_ID)
) u_bn_ni_chk (
    .clk             (clk),
    .rst_n           (rst_n),
    .run             (run),
    .bc_stop         (bc_stop),
    .rc_epoch        (rc_epoch),
    .rc_mode         (rc_mode),
    .rc_part         (rc_part),
    .req_tx_ready    (req_tx_ready),
    .snp_tx_ready    (snp_tx_ready),
    .rsp_tx_ready    (rsp_tx_ready),
    .req_rx_valid    (req_rx_valid),
    .req_rx_ready    (req_rx_ready),
    .req_rx_src      (req_rx_src),
    .req_rx_tag      (req_rx_tag),
    .req_rx_addr     (req_rx_addr),
    .snp_rx_valid    (snp_rx_valid),
    .snp_rx_ready    (snp_rx_ready),
    .snp_rx_src      (snp_rx_src),
    .snp_rx_tag      (snp_rx_tag),
    .snp_rx_addr     (snp_rx_addr),
    .rsp_rx_valid    (rsp_rx_valid),
    .rsp_rx_ready    (rsp_rx_ready),
    .rsp_rx_src      (rsp_rx_src),
    .rsp_rx_tag      (rsp_rx_tag),
    .rsp_rx_addr     (rsp_rx_addr),
    .rsp_rx_line     (rsp_rx_line),
    .rsp_rx_data     (rsp_rx_data),
    .ni_valid_lk     (ni_valid_lk),
    .ni_vc_lk        (ni_vc_lk),
    .ni_head_lk      (ni_head_lk),
    .ni_tail_lk      (ni_tail_lk),
    .ni_epoch_lk     (ni_epoch_lk),
    .ni_la_lk        (ni_la_lk),
    .ni_flit_lk      (ni_flit_lk),
    .rt_credit       (rt_credit),
    .ej_valid_lk     (ej_valid_lk),
    .ej_vc_lk        (ej_vc_lk),
    .ej_head_lk      (ej_head_lk),
    .ej_tail_lk      (ej_tail_lk),
    .ni_credit       (ni_credit),
    .ni_serial_valid (ni_serial_valid),
    .ni_serial_mask  (ni_serial_mask),
    .ni_rq_push      (ni_rq_push),
    .ni_rq_full      (ni_rq_full),
    .ni_recycle_grant(ni_recycle_grant),
    .ni_req_count    (ni_req_count),
    .ni_snp1_count   (ni_snp1_count),
    .ni_snp2_count   (ni_snp2_count),
    .ni_rsp_count    (ni_rsp_count),
    .ni_snp1_take    (ni_snp1_take),
    .ni_snp2_take    (ni_snp2_take)
);
