module tb_d2d_lanes_bench #(
    parameter int FLIT_W = 128,
    parameter int SEQ_W = 6,
    parameter int LANES = 184,
    parameter int LANE_GROUPS = 4,
    parameter int GROUP_SPARES = 2,
    parameter string NAME = "184 lanes",
    parameter int RANDOM_MAPS = 3000
) (
    input  logic clk,
    output int   passed,
    output int   failed,
    output logic done
);

  localparam int GROUP_LANES = LANES / LANE_GROUPS;
  localparam int GROUP_LOGICAL = GROUP_LANES - GROUP_SPARES;
  localparam int FRAME_W = LANE_GROUPS * GROUP_LOGICAL;
  localparam int SEL_W = 2;
  localparam int FRAMES = 6;
  localparam int REPORT_MAX = 20;

  // bond faults of a failed lane
  localparam int FAULT_STUCK0 = 0;
  localparam int FAULT_STUCK1 = 1;
  localparam int FAULT_INVERT = 2;
  localparam int FAULT_NOISE = 3;

  logic rst_n;

  // end A sends to end B over the bond with map_ab, end B to end A with map_ba
  logic [FRAME_W-1:0] frame_a;
  logic [FRAME_W-1:0] frame_b;
  logic frame_mode;
  logic [LANES-1:0] pat_a;
  logic [LANES-1:0] pat_b;
  logic map_load;
  logic [LANES-1:0] rx_map_a;
  logic [LANES-1:0] tx_map_a;
  logic [LANES-1:0] rx_map_b;
  logic [LANES-1:0] tx_map_b;
  logic [LANES-1:0] rx_lane_a;
  logic [LANES-1:0] rx_lane_b;

  wire [LANES-1:0] tx_lane_a;
  wire [LANES-1:0] tx_lane_b;
  wire [LANES-1:0] raw_a;
  wire [LANES-1:0] raw_b;
  wire [FRAME_W-1:0] rx_frame_a;
  wire [FRAME_W-1:0] rx_frame_b;
  wire [FRAME_W*SEL_W-1:0] rx_sel_a;
  wire [FRAME_W*SEL_W-1:0] rx_sel_b;

  bn_d2d_lanes #(
      .FLIT_W      (FLIT_W),
      .SEQ_W       (SEQ_W),
      .LANES       (LANES),
      .LANE_GROUPS (LANE_GROUPS),
      .GROUP_SPARES(GROUP_SPARES)
  ) u_end_a (
      .clk        (clk),
      .rst_n      (rst_n),
      .run        (rst_n),
      .tx_frame_f1(frame_a),
      .lc_tx_frame(frame_mode),
      .lc_tx_pat  (pat_a),
      .lc_map_load(map_load),
      .lc_rx_map  (rx_map_a),
      .lc_tx_map  (tx_map_a),
      .tx_lane    (tx_lane_a),
      .rx_lane    (rx_lane_a),
      .ln_rx_raw  (raw_a),
      .ln_rx_frame(rx_frame_a),
      .ln_rx_sel  (rx_sel_a)
  );

  bn_d2d_lanes #(
      .FLIT_W      (FLIT_W),
      .SEQ_W       (SEQ_W),
      .LANES       (LANES),
      .LANE_GROUPS (LANE_GROUPS),
      .GROUP_SPARES(GROUP_SPARES)
  ) u_end_b (
      .clk        (clk),
      .rst_n      (rst_n),
      .run        (rst_n),
      .tx_frame_f1(frame_b),
      .lc_tx_frame(frame_mode),
      .lc_tx_pat  (pat_b),
      .lc_map_load(map_load),
      .lc_rx_map  (rx_map_b),
      .lc_tx_map  (tx_map_b),
      .tx_lane    (tx_lane_b),
      .rx_lane    (rx_lane_b),
      .ln_rx_raw  (raw_b),
      .ln_rx_frame(rx_frame_b),
      .ln_rx_sel  (rx_sel_b)
  );

  // reference mapping of each direction: the physical lane of every logical lane and the
  // logical lane of every physical lane, -1 for none
  int phys_ab[FRAME_W];
  int logical_ab[LANES];
  int phys_ba[FRAME_W];
  int logical_ba[LANES];
  logic [LANES-1:0] map_ab;
  logic [LANES-1:0] map_ba;
  int fault_ab[LANES];
  int fault_ba[LANES];

  // what was sent one and two cycles ago, and what the bond carried a cycle ago
  logic sent_mode[2];
  logic sent_checked[2];
  logic [FRAME_W-1:0] sent_a[2];
  logic [FRAME_W-1:0] sent_b[2];
  logic [LANES-1:0] sent_pat_a;
  logic [LANES-1:0] sent_pat_b;
  logic [LANES-1:0] bond_a;
  logic [LANES-1:0] bond_b;

  // all maps of one group with at most GROUP_SPARES failed lanes
  logic [GROUP_LANES-1:0] group_maps[$];

  int reports;
  int cov_edge;
  int cov_frames;
  longint now;

  task automatic check(bit ok, string what);
    if (ok) begin
      passed++;
    end else begin
      failed++;
      if (reports < REPORT_MAX) $error("%s cycle %0d: %s", NAME, now, what);
      reports++;
    end
  endtask

  // logical lanes take the healthy physical lanes of their group in ascending order
  task automatic build_mapping(input logic [LANES-1:0] map, output int phys[FRAME_W],
                               output int logical[LANES]);
    for (int lane = 0; lane < LANES; lane++) logical[lane] = -1;
    for (int group = 0; group < LANE_GROUPS; group++) begin
      int next = 0;
      for (int local_lane = 0; local_lane < GROUP_LANES; local_lane++) begin
        int lane = group * GROUP_LANES + local_lane;
        if (!map[lane] && next < GROUP_LOGICAL) begin
          phys[group*GROUP_LOGICAL+next] = lane;
          logical[lane] = group * GROUP_LOGICAL + next;
          next++;
        end
      end
    end
  endtask

  function automatic logic [GROUP_LANES-1:0] random_group_map();
    logic [GROUP_LANES-1:0] map = '0;
    int failures = $urandom_range(GROUP_SPARES);
    for (int count = 0; count < failures; count++) map[$urandom_range(GROUP_LANES-1)] = 1'b1;
    return map;
  endfunction

  function automatic logic [LANES-1:0] random_map();
    logic [LANES-1:0] map = '0;
    for (int group = 0; group < LANE_GROUPS; group++)
    map[group*GROUP_LANES+:GROUP_LANES] = random_group_map();
    return map;
  endfunction

  // filled a word at a time into whole words, so that no write passes the end of the vector
  function automatic logic [LANES-1:0] random_bits();
    logic [(LANES+31)/32*32-1:0] bits;
    for (int word = 0; word < (LANES + 31) / 32; word++) bits[word*32+:32] = $urandom;
    return bits[LANES-1:0];
  endfunction

  function automatic logic [FRAME_W-1:0] random_frame();
    logic [(FRAME_W+31)/32*32-1:0] frame;
    for (int word = 0; word < (FRAME_W + 31) / 32; word++) frame[word*32+:32] = $urandom;
    return frame[FRAME_W-1:0];
  endfunction

  // the bond corrupts exactly the failed lanes of each direction
  function automatic logic [LANES-1:0] bond(input logic [LANES-1:0] lanes,
                                            input logic [LANES-1:0] map, input int fault[LANES]);
    logic [LANES-1:0] out = lanes;
    for (int lane = 0; lane < LANES; lane++) begin
      if (map[lane]) begin
        case (fault[lane])
          FAULT_STUCK0: out[lane] = 1'b0;
          FAULT_STUCK1: out[lane] = 1'b1;
          FAULT_INVERT: out[lane] = ~lanes[lane];
          default: out[lane] = $urandom_range(1);
        endcase
      end
    end
    return out;
  endfunction

  function automatic logic [LANES-1:0] expected_lanes(
      input logic mode, input logic [FRAME_W-1:0] frame, input logic [LANES-1:0] pat,
      input int logical[LANES]);
    logic [LANES-1:0] lanes;
    for (int lane = 0; lane < LANES; lane++)
    lanes[lane] = !mode ? pat[lane] : (logical[lane] >= 0 ? frame[logical[lane]] : 1'b0);
    return lanes;
  endfunction

  task automatic check_end(string name, input logic [LANES-1:0] tx_lane,
                           input logic [LANES-1:0] expected, input logic [FRAME_W-1:0] rx_frame,
                           input logic [FRAME_W-1:0] sent, input bit frame_due,
                           input logic [FRAME_W*SEL_W-1:0] rx_sel, input int phys[FRAME_W],
                           input logic [LANES-1:0] raw, input logic [LANES-1:0] bond_prev);
    check(tx_lane === expected, $sformatf("end %s lanes %h, expected %h", name, tx_lane, expected));
    check(raw === bond_prev, $sformatf("end %s raw lanes are not the bond's last cycle", name));
    if (frame_due)
      check(rx_frame === sent, $sformatf("end %s received %h, sent %h", name, rx_frame, sent));
    for (int lane = 0; lane < FRAME_W; lane++) begin
      int group = lane / GROUP_LOGICAL;
      int offset = phys[lane] - group * GROUP_LANES - lane % GROUP_LOGICAL;
      check(int'(rx_sel[lane*SEL_W+:SEL_W]) == offset, $sformatf(
            "end %s logical lane %0d select %0d, expected %0d",
            name,
            lane,
            rx_sel[lane*SEL_W+:SEL_W],
            offset
            ));
    end
  endtask

  // One cycle from a falling edge. Outside a load the map inputs carry random values, which the
  // selects must ignore.
  task automatic cycle(bit load, bit mode);
    logic [LANES-1:0] expected_a;
    logic [LANES-1:0] expected_b;
    map_load = load;
    rx_map_b = load ? map_ab : random_bits();
    tx_map_a = load ? map_ab : random_bits();
    rx_map_a = load ? map_ba : random_bits();
    tx_map_b = load ? map_ba : random_bits();
    frame_mode = mode;
    frame_a = random_frame();
    frame_b = random_frame();
    pat_a = random_bits();
    pat_b = random_bits();
    rx_lane_b = bond(tx_lane_a, map_ab, fault_ab);
    rx_lane_a = bond(tx_lane_b, map_ba, fault_ba);
    #1;

    expected_a = expected_lanes(sent_mode[0], sent_a[0], sent_pat_a, logical_ab);
    expected_b = expected_lanes(sent_mode[0], sent_b[0], sent_pat_b, logical_ba);
    check_end("A", tx_lane_a, expected_a, rx_frame_b, sent_a[1], sent_mode[1] && sent_checked[1],
              rx_sel_b, phys_ab, raw_b, bond_b);
    check_end("B", tx_lane_b, expected_b, rx_frame_a, sent_b[1], sent_mode[1] && sent_checked[1],
              rx_sel_a, phys_ba, raw_a, bond_a);
    if (sent_mode[1] && sent_checked[1]) cov_frames++;

    sent_mode[1] = sent_mode[0];
    sent_checked[1] = sent_checked[0];
    sent_a[1] = sent_a[0];
    sent_b[1] = sent_b[0];
    sent_mode[0] = mode;
    sent_checked[0] = !load;
    sent_a[0] = frame_a;
    sent_b[0] = frame_b;
    sent_pat_a = pat_a;
    sent_pat_b = pat_b;
    bond_a = rx_lane_a;
    bond_b = rx_lane_b;
    now++;
    @(negedge clk);
  endtask

  task automatic set_maps(input logic [LANES-1:0] ab, input logic [LANES-1:0] ba);
    map_ab = ab;
    map_ba = ba;
    for (int lane = 0; lane < LANES; lane++) begin
      fault_ab[lane] = $urandom_range(FAULT_NOISE);
      fault_ba[lane] = $urandom_range(FAULT_NOISE);
    end
  endtask

  // Load the maps, then frames with a few training cycles among them. Two training cycles at
  // the end let the last frame arrive before the next load.
  task automatic episode(input logic [LANES-1:0] ab, input logic [LANES-1:0] ba);
    set_maps(ab, ba);
    cycle(1'b1, 1'b0);
    build_mapping(map_ab, phys_ab, logical_ab);
    build_mapping(map_ba, phys_ba, logical_ba);
    for (int count = 0; count < FRAMES; count++) cycle(1'b0, $urandom_range(9) != 0);
    cycle(1'b0, 1'b0);
    cycle(1'b0, 1'b0);
  endtask

  task automatic history_clear();
    for (int stage = 0; stage < 2; stage++) begin
      sent_mode[stage] = 1'b0;
      sent_checked[stage] = 1'b0;
      sent_a[stage] = '0;
      sent_b[stage] = '0;
    end
    sent_pat_a = '0;
    sent_pat_b = '0;
  endtask

  // The TX lanes keep their value until the first edge in reset and are zero from it. Afterwards
  // the selects are those of an empty map, and the map inputs stay random, so the frames must pass
  // with no lane shifted.
  task automatic apply_reset();
    logic [LANES-1:0] held_a;
    logic [LANES-1:0] held_b;
    held_a = tx_lane_a;
    held_b = tx_lane_b;
    rst_n = 1'b0;
    set_maps('0, '0);
    map_load = 1'b0;
    frame_mode = 1'b1;
    frame_a = random_frame();
    frame_b = random_frame();
    pat_a = random_bits();
    pat_b = random_bits();
    rx_lane_a = random_bits();
    rx_lane_b = random_bits();
    #1;
    check(tx_lane_a === held_a && tx_lane_b === held_b, "lanes changed between clock edges");
    check(raw_a === '0 && raw_b === '0, "raw lanes not zero in reset");
    @(posedge clk);
    #1;
    check(tx_lane_a === '0 && tx_lane_b === '0, "lanes not zero at the first edge in reset");
    @(negedge clk);
    check(tx_lane_a === '0 && tx_lane_b === '0, "lanes not zero in reset");
    history_clear();
    bond_a = '0;
    bond_b = '0;
    rst_n  = 1'b1;
    build_mapping('0, phys_ab, logical_ab);
    build_mapping('0, phys_ba, logical_ba);
    for (int count = 0; count < FRAMES; count++) cycle(1'b0, count != 0);
    cycle(1'b0, 1'b0);
    cycle(1'b0, 1'b0);
  endtask

  task automatic edge_maps();
    int edges[6][2] = '{
        '{0, 1},
        '{GROUP_LANES - 2, GROUP_LANES - 1},
        '{0, GROUP_LANES - 1},
        '{1, GROUP_LANES - 2},
        '{0, 0},
        '{GROUP_LANES - 1, GROUP_LANES - 1}
    };
    for (int pick = 0; pick < 6; pick++) begin
      logic [LANES-1:0] map;
      map = '0;
      for (int group = 0; group < LANE_GROUPS; group++) begin
        map[group*GROUP_LANES+edges[pick][0]] = 1'b1;
        if (GROUP_SPARES > 1) map[group*GROUP_LANES+edges[pick][1]] = 1'b1;
      end
      episode(map, map);
      episode(map, '0);
      episode('0, map);
      cov_edge++;
    end
  endtask

  initial begin
    rst_n = 1'b0;
    passed = 0;
    failed = 0;
    done = 1'b0;
    reports = 0;
    cov_edge = 0;
    cov_frames = 0;
    now = 0;

    group_maps.push_back('0);
    for (int first = 0; first < GROUP_LANES; first++) begin
      group_maps.push_back(GROUP_LANES'(1) << first);
      if (GROUP_SPARES > 1) begin
        for (int second = first + 1; second < GROUP_LANES; second++)
        group_maps.push_back((GROUP_LANES'(1) << first) | (GROUP_LANES'(1) << second));
      end
    end

    @(negedge clk);
    apply_reset();

    // every allowed map of each group, the other groups and the far direction random
    for (int group = 0; group < LANE_GROUPS; group++) begin
      foreach (group_maps[index]) begin
        logic [LANES-1:0] map;
        map = random_map();
        map[group*GROUP_LANES+:GROUP_LANES] = group_maps[index];
        episode(map, random_map());
      end
    end

    edge_maps();
    for (int count = 0; count < RANDOM_MAPS; count++) episode(random_map(), random_map());

    // a reset after repair returns to the empty map
    apply_reset();
    for (int count = 0; count < RANDOM_MAPS / 10; count++) episode(random_map(), random_map());

    check(cov_edge == 6, "edge maps not all run");
    check(
        group_maps.size() == 1 + GROUP_LANES + (GROUP_SPARES > 1 ? GROUP_LANES * (GROUP_LANES - 1) / 2 : 0),
        "wrong number of group maps");
    check(cov_frames > FRAMES * group_maps.size(), "too few frames received and compared");
    $display("%s: %0d group maps, %0d frames compared", NAME, group_maps.size(), cov_frames);
    done = 1'b1;
  end

endmodule
