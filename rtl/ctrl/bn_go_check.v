module bn_go_check (
    gc_part,
    gc_elev,
    gc_ok
);

  parameter MESH_X = 4;
  parameter MESH_Y = 4;
  parameter MESH_Z = 4;

  `include "bn_defs.vh"
  `include "bn_mesh.vh"

  localparam integer HALF_MODE = {30'd0, PART_HALF};
  localparam integer QUAD_MODE = {30'd0, PART_QUAD};

  input [PART_W-1:0] gc_part;
  input [ELEV_W-1:0] gc_elev;
  output gc_ok;

  wire [COLS-1:0] gc_self_serving;
  wire [COLS-1:0] gc_col_ok;

  genvar col;
  genvar elev;
  generate
    for (col = 0; col < COLS; col = col + 1) begin : g_self
      assign gc_self_serving[col] =
          gc_elev[col*ELEV_ENTRY_W+:ELEV_ENTRY_W] == col[ELEV_ENTRY_W-1:0];
    end

    // column c may ride elevator e when e serves itself and shares c's partition
    for (col = 0; col < COLS; col = col + 1) begin : g_col
      wire [MAX_COLS-1:0] gc_allowed;
      wire [ELEV_ENTRY_W-1:0] gc_entry = gc_elev[col*ELEV_ENTRY_W+:ELEV_ENTRY_W];

      for (elev = 0; elev < MAX_COLS; elev = elev + 1) begin : g_elev
        if (elev < COLS) begin : g_in_mesh
          localparam SAME_HALF = col_part(col, HALF_MODE) == col_part(elev, HALF_MODE);
          localparam SAME_QUAD = col_part(col, QUAD_MODE) == col_part(elev, QUAD_MODE);
          reg gc_same_part;

          always @(*) begin
            case (gc_part)
              PART_ONE:  gc_same_part = 1'b1;
              PART_HALF: gc_same_part = SAME_HALF;
              PART_QUAD: gc_same_part = SAME_QUAD;
              // no coverage: the partition shadow refuses the value 3
              /* verilator coverage_off */
              default:   gc_same_part = 1'b0;
              /* verilator coverage_on */
            endcase
          end

          assign gc_allowed[elev] = gc_self_serving[elev] & gc_same_part;
        end else begin : g_outside
          assign gc_allowed[elev] = 1'b0;
        end
      end

      assign gc_col_ok[col] = gc_allowed[gc_entry];
    end
  endgenerate

  assign gc_ok = &gc_col_ok;

endmodule
