module planner_bench #(
    parameter int MESH_X = 4,
    parameter int MESH_Y = 4,
    parameter int MESH_Z = 4
) (
    input  logic clk,
    input  logic rst_n,
    input  logic start,
    output logic done,
    output int   passed,
    output int   failed
);

  localparam int NODES = MESH_X * MESH_Y * MESH_Z;
  localparam int COLS = MESH_X * MESH_Y;
  localparam int PARTS = 4;
  localparam int MASK_BITS = 64;
  localparam int ID_BITS = 6;
  localparam int INFO_BITS = 16;
  localparam int SB_DEPTH = 8;
  localparam int GEOM_ONE = 0;
  localparam int GEOM_HALF = 1;
  localparam int GEOM_QUAD = 2;

  typedef logic [MASK_BITS-1:0] mask_t;

  logic in_valid;
  mask_t in_mask;
  logic [1:0] in_part;
  logic [INFO_BITS-1:0] in_info;
  logic [NODES-1:0] in_ready;
  logic [NODES-1:0] out_valid;
  logic [NODES-1:0] out_ready;
  logic [NODES-1:0] busy;
  logic [PARTS-1:0] out_copy[NODES];
  logic [PARTS*ID_BITS-1:0] out_contact[NODES];
  logic [PARTS*MASK_BITS-1:0] out_share[NODES];
  logic [INFO_BITS-1:0] out_info[NODES];

  for (genvar n = 0; n < NODES; n++) begin : g_node
    bn_mc_planner #(
        .MESH_X (MESH_X),
        .MESH_Y (MESH_Y),
        .MESH_Z (MESH_Z),
        .NODE_ID(n),
        .INFO_W (INFO_BITS)
    ) u_planner (
        .clk           (clk),
        .rst_n         (rst_n),
        .pl_in_valid   (in_valid),
        .pl_in_ready   (in_ready[n]),
        .pl_in_mask    (in_mask),
        .pl_in_part    (in_part),
        .pl_in_info    (in_info),
        .pl_out_valid  (out_valid[n]),
        .pl_out_ready  (out_ready[n]),
        .pl_out_copy   (out_copy[n]),
        .pl_out_contact(out_contact[n]),
        .pl_out_share  (out_share[n]),
        .pl_out_info   (out_info[n]),
        .pl_busy       (busy[n])
    );
  end

  // reference contact selection
  int tie_nearest_tier;
  int tie_lower_tier;
  int tie_lowest_id;

  function automatic int x_of(int n);
    return n % MESH_X;
  endfunction

  function automatic int y_of(int n);
    return (n / MESH_X) % MESH_Y;
  endfunction

  function automatic int tier_of(int n);
    return n / COLS;
  endfunction

  function automatic int abs_of(int v);
    return v < 0 ? -v : v;
  endfunction

  function automatic int part_of(int n, int geometry);
    int px;
    int py;
    px = (x_of(n) >= MESH_X / 2) ? 1 : 0;
    py = (y_of(n) >= MESH_Y / 2) ? 1 : 0;
    if (geometry == GEOM_HALF) return px;
    if (geometry == GEOM_QUAD) return 2 * py + px;
    return 0;
  endfunction

  function automatic void ref_plan(
      input int src, input mask_t mask, input int geometry, output logic [PARTS-1:0] copy,
      output logic [PARTS*ID_BITS-1:0] contact, output logic [PARTS*MASK_BITS-1:0] share);
    int count[4];
    int best;
    int pick;
    int pick_distance;
    int distance;
    int ts;
    copy = '0;
    contact = '0;
    share = '0;
    ts = tier_of(src);
    for (int p = 0; p < PARTS; p++) begin
      for (int t = 0; t < 4; t++) count[t] = 0;
      for (int d = 0; d < NODES; d++) begin
        if (mask[d] && part_of(d, geometry) == p) begin
          share[p*MASK_BITS+d] = 1'b1;
          count[tier_of(d)]++;
        end
      end
      if (share[p*MASK_BITS+:MASK_BITS] == '0) continue;
      copy[p] = 1'b1;
      if (part_of(src, geometry) == p) begin
        contact[p*ID_BITS+:ID_BITS] = ID_BITS'(src);
        continue;
      end

      best = -1;
      for (int t = 0; t < MESH_Z; t++) begin
        if (count[t] == 0) continue;
        if (best < 0 || count[t] > count[best] || (count[t] == count[best] && abs_of(
                t - ts
            ) < abs_of(
                best - ts
            )))
          best = t;
      end
      for (int t = 0; t < MESH_Z; t++) begin
        if (t == best || count[t] != count[best]) continue;
        if (abs_of(t - ts) == abs_of(best - ts)) tie_lower_tier++;
        else tie_nearest_tier++;
      end

      pick = -1;
      pick_distance = 0;
      for (int d = 0; d < NODES; d++) begin
        if (!mask[d] || part_of(d, geometry) != p || tier_of(d) != best) continue;
        distance = abs_of(x_of(d) - x_of(src)) + abs_of(y_of(d) - y_of(src));
        if (pick < 0 || distance < pick_distance) begin
          pick = d;
          pick_distance = distance;
        end
      end
      for (int d = pick + 1; d < NODES; d++) begin
        if (!mask[d] || part_of(d, geometry) != p || tier_of(d) != best) continue;
        if (abs_of(x_of(d) - x_of(src)) + abs_of(y_of(d) - y_of(src)) == pick_distance)
          tie_lowest_id++;
      end
      contact[p*ID_BITS+:ID_BITS] = ID_BITS'(pick);
    end
  endfunction

  // scoreboard per node
  mask_t sb_mask[NODES][SB_DEPTH];
  int sb_geometry[NODES][SB_DEPTH];
  logic [INFO_BITS-1:0] sb_info[NODES][SB_DEPTH];
  int sb_wr[NODES];
  int sb_rd[NODES];
  int sb_level[NODES];
  int busy_checks;

  function automatic void check(bit ok, string what);
    if (ok) begin
      passed++;
    end else begin
      failed++;
      $display("FAIL %0dx%0dx%0d: %s", MESH_X, MESH_Y, MESH_Z, what);
    end
  endfunction

  always @(posedge clk) begin
    logic [PARTS-1:0] exp_copy;
    logic [PARTS*ID_BITS-1:0] exp_contact;
    logic [PARTS*MASK_BITS-1:0] exp_share;
    bit ok;
    if (!rst_n) begin
      for (int n = 0; n < NODES; n++) begin
        sb_wr[n] = 0;
        sb_rd[n] = 0;
        sb_level[n] = 0;
      end
    end else begin
      for (int n = 0; n < NODES; n++) begin
        // busy covers every accepted plan that has not left yet
        if (busy[n] !== (sb_level[n] != 0)) begin
          check(0, $sformatf("node %0d busy %b with %0d plans inside", n, busy[n], sb_level[n]));
        end else begin
          busy_checks++;
        end

        if (out_valid[n] && out_ready[n]) begin
          if (sb_level[n] == 0) begin
            check(0, $sformatf("node %0d delivered a plan nobody sent", n));
          end else begin
            ref_plan(n, sb_mask[n][sb_rd[n]], sb_geometry[n][sb_rd[n]], exp_copy, exp_contact,
                     exp_share);
            ok = out_copy[n] === exp_copy && out_share[n] === exp_share &&
                out_info[n] === sb_info[n][sb_rd[n]];
            for (int p = 0; p < PARTS; p++) begin
              if (exp_copy[p] && out_contact[n][p*ID_BITS+:ID_BITS] !== exp_contact[p*ID_BITS+:ID_BITS])
                ok = 0;
            end
            check(ok, $sformatf(
                  "node %0d mask %h geometry %0d: copy %b/%b contacts %h/%h",
                  n,
                  sb_mask[n][sb_rd[n]],
                  sb_geometry[n][sb_rd[n]],
                  out_copy[n],
                  exp_copy,
                  out_contact[n],
                  exp_contact
                  ));
            sb_rd[n] = (sb_rd[n] + 1) % SB_DEPTH;
            sb_level[n]--;
          end
        end
        if (in_valid && in_ready[n]) begin
          if (sb_level[n] == SB_DEPTH) begin
            check(0, $sformatf("node %0d holds more plans than its pipeline", n));
          end else begin
            sb_mask[n][sb_wr[n]] = in_mask;
            sb_geometry[n][sb_wr[n]] = int'(in_part);
            sb_info[n][sb_wr[n]] = in_info;
            sb_wr[n] = (sb_wr[n] + 1) % SB_DEPTH;
            sb_level[n]++;
          end
        end
      end
    end
  end

  // stimulus
  mask_t mesh_mask;
  int sequence_number;

  function automatic mask_t random_mask(int style);
    mask_t m;
    int bits;
    int p;
    int t1;
    int t2;
    int c;
    m = '0;
    case (style)
      0: m = {$urandom(), $urandom()};
      1: begin
        bits = 1 + $urandom_range(0, 5);
        for (int i = 0; i < bits; i++) m[$urandom_range(0, NODES-1)] = 1'b1;
      end
      2: m = '1;
      3: m[$urandom_range(0, NODES-1)] = 1'b1;
      4: begin
        // the same columns on two tiers, so the tier counts tie
        t1   = $urandom_range(0, MESH_Z - 1);
        t2   = $urandom_range(0, MESH_Z - 1);
        bits = 1 + $urandom_range(0, 2);
        for (int i = 0; i < bits; i++) begin
          c = $urandom_range(0, COLS - 1);
          m[t1*COLS+c] = 1'b1;
          m[t2*COLS+c] = 1'b1;
        end
      end
      default: begin
        // two columns of one tier at the same distance from a random node
        p  = $urandom_range(0, NODES - 1);
        t1 = $urandom_range(0, MESH_Z - 1);
        for (int a = 0; a < COLS; a++) begin
          for (int b = a + 1; b < COLS; b++) begin
            if (abs_of(
                    x_of(a) - x_of(p)
                ) + abs_of(
                    y_of(a) - y_of(p)
                ) == abs_of(
                    x_of(b) - x_of(p)
                ) + abs_of(
                    y_of(b) - y_of(p)
                ) && $urandom_range(
                    0, 3
                ) == 0) begin
              m[t1*COLS+a] = 1'b1;
              m[t1*COLS+b] = 1'b1;
            end
          end
        end
      end
    endcase
    m &= mesh_mask;
    if (m == '0) m[$urandom_range(0, NODES-1)] = 1'b1;
    return m;
  endfunction

  task automatic drive(input logic valid, input mask_t mask, input int geometry);
    in_valid = valid;
    in_mask  = mask;
    in_part  = 2'(geometry);
    in_info  = INFO_BITS'(sequence_number);
    sequence_number++;
  endtask

  task automatic drain();
    in_valid  = 1'b0;
    out_ready = '1;
    repeat (6) @(negedge clk);
    check(busy == '0 && out_valid == '0, "pipelines empty after the drain");
  endtask

  // expected plan of the worked example, worked out by hand from the rules
  task automatic worked_example();
    mask_t mask;
    mask_t share[4];
    int src;
    int dests[10] = '{2, 3, 5, 9, 12, 22, 23, 32, 51, 63};
    src  = 45;
    mask = '0;
    foreach (dests[i]) mask[dests[i]] = 1'b1;
    for (int geometry = GEOM_ONE; geometry <= GEOM_QUAD; geometry++) begin
      @(negedge clk);
      out_ready = '1;
      drive(1'b1, mask, geometry);
      @(negedge clk);
      in_valid = 1'b0;
      @(negedge clk);
      check(out_valid[src] == 1'b0, "worked example still in the pipeline after two edges");
      @(negedge clk);
      check(out_valid[src] == 1'b1, "worked example out after three edges");
      for (int p = 0; p < 4; p++) share[p] = out_share[src][p*MASK_BITS+:MASK_BITS];
      case (geometry)
        GEOM_ONE: begin
          check(out_copy[src] == 4'b0001 && out_contact[src][5:0] == 45 && share[0] == mask,
                "worked example under ONE: one copy to 45 with all ten destinations");
        end
        GEOM_HALF: begin
          // tiers 1 and 3 tie with tier 0 on two each; 1 and 3 are equally near tier 2, so 1
          check(out_copy[src] == 4'b0011,
                "worked example under HALF: copies for partitions 0 and 1");
          check(out_contact[src][5:0] == 45 && out_contact[src][11:6] == 22,
                "worked example under HALF: contacts 45 and 22");
          check(
              share[0] == (64'd1 << 5 | 64'd1 << 9 | 64'd1 << 12 | 64'd1 << 32) &&
                    share[1] == (64'd1 << 2 | 64'd1 << 3 | 64'd1 << 22 | 64'd1 << 23 |
                                 64'd1 << 51 | 64'd1 << 63),
              "worked example under HALF: shares");
        end
        default: begin
          check(out_copy[src] == 4'b1111, "worked example under QUAD: four copies");
          check(
              out_contact[src][5:0] == 32 && out_contact[src][11:6] == 22 &&
                    out_contact[src][17:12] == 45 && out_contact[src][23:18] == 63,
              "worked example under QUAD: contacts 32, 22, 45 and 63");
          check(
              share[0] == (64'd1 << 5 | 64'd1 << 32) &&
                    share[1] == (64'd1 << 2 | 64'd1 << 3 | 64'd1 << 22 | 64'd1 << 23 |
                                 64'd1 << 51) &&
                    share[2] == (64'd1 << 9 | 64'd1 << 12) && share[3] == (64'd1 << 63),
              "worked example under QUAD: shares");
        end
      endcase
    end
    drain();
  endtask

  // a new multicast every cycle with every output ready
  task automatic throughput(int cycles);
    int stalls;
    int gaps;
    int early;
    stalls = 0;
    gaps = 0;
    early = 0;
    out_ready = '1;
    for (int k = 0; k < cycles + 4; k++) begin
      @(negedge clk);
      if (k < cycles) drive(1'b1, random_mask($urandom_range(0, 5)), $urandom_range(0, 2));
      else in_valid = 1'b0;
      #1;
      if (k < cycles && in_ready != '1) stalls++;
      if (k >= 3 && k < cycles + 3 && out_valid != '1) gaps++;
      if ((k < 3 || k >= cycles + 3) && out_valid != '0) early++;
    end
    check(stalls == 0, $sformatf("input never stalls at full rate (%0d stalls)", stalls));
    check(gaps == 0, $sformatf("one plan per cycle per node (%0d gaps)", gaps));
    check(early == 0, $sformatf("plans appear exactly three edges after acceptance (%0d off)", early
          ));
    drain();
  endtask

  task automatic random_traffic(int cycles, int style);
    for (int k = 0; k < cycles; k++) begin
      @(negedge clk);
      drive($urandom_range(0, 3) != 0, random_mask(style < 0 ? $urandom_range(0, 5) : style),
            $urandom_range(0, 2));
      for (int n = 0; n < NODES; n++) out_ready[n] = $urandom_range(0, 2) != 0;
    end
    drain();
  endtask

  initial begin
    done = 1'b0;
    passed = 0;
    failed = 0;
    tie_nearest_tier = 0;
    tie_lower_tier = 0;
    tie_lowest_id = 0;
    sequence_number = 0;
    busy_checks = 0;
    mesh_mask = (NODES >= MASK_BITS) ? '1 : (mask_t'(1) << NODES) - 1;
    in_valid = 1'b0;
    in_mask = '0;
    in_part = '0;
    in_info = '0;
    out_ready = '1;
    wait (start);

    if (NODES > 45) worked_example();
    throughput(200);
    for (int style = 0; style <= 5; style++) random_traffic(150, style);
    random_traffic(400, -1);

    check(busy_checks > 0, "busy compared with the plans inside");
    check(tie_nearest_tier > 0, "tier ties broken toward the nearest tier were exercised");
    if (MESH_Z > 2) check(tie_lower_tier > 0, "equidistant tier ties were exercised");
    // a 2x2 tier leaves one or two columns per partition at different distances
    if (COLS > 4) check(tie_lowest_id > 0, "distance ties broken to the lowest ID were exercised");
    $display("%0dx%0dx%0d: tier ties %0d nearest, %0d lower; distance ties %0d", MESH_X, MESH_Y,
             MESH_Z, tie_nearest_tier, tie_lower_tier, tie_lowest_id);
    done = 1'b1;
  end

endmodule
