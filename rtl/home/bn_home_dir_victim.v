module bn_home_dir_victim (
    dr_d3_rdata,
    dr_d3_tag,
    dr_d3_alloc,
    dr_d3_set_hold,
    tt_way_hold,
    tt_way_all,
    dr_d3_pointer,
    dr_d3_hit,
    dr_d3_invalid,
    dr_d3_victim,
    dr_d3_full,
    dr_d3_way,
    dr_d3_word,
    dr_d3_holder
);

  parameter SETS = 256;
  parameter WAYS = 8;
  parameter TT_ENTRIES = 32;

  `include "bn_defs.vh"
  `include "bn_home_defs.vh"

  localparam SET_W = $clog2(SETS);
  localparam WAY_W = $clog2(WAYS);
  localparam SF_TAG_W = ADDR_W - SET_W;

  // set word as read, one DIR_RAM_W slice per way
  input [WAYS*DIR_RAM_W-1:0] dr_d3_rdata;
  input [SF_TAG_W-1:0] dr_d3_tag;
  input dr_d3_alloc;

  // entries that held a way of this set in D2
  input [TT_ENTRIES-1:0] dr_d3_set_hold;
  input [TT_ENTRIES-1:0] tt_way_hold;
  input [TT_ENTRIES*WAY_W-1:0] tt_way_all;
  input [WAY_W-1:0] dr_d3_pointer;

  output dr_d3_hit;
  output dr_d3_invalid;
  output dr_d3_victim;
  output dr_d3_full;
  output [WAY_W-1:0] dr_d3_way;
  output [DIR_RAM_W-1:0] dr_d3_word;
  output [TT_IDX_W-1:0] dr_d3_holder;

  function [WAYS-1:0] lowest_one;
    input [WAYS-1:0] bits;
    integer i;
    reg seen;
    begin
      lowest_one = {WAYS{1'b0}};
      seen = 1'b0;
      for (i = 0; i < WAYS; i = i + 1) begin
        lowest_one[i] = bits[i] & ~seen;
        seen = seen | bits[i];
      end
    end
  endfunction

  function [WAY_W-1:0] way_index;
    input [WAYS-1:0] hot;
    integer i;
    begin
      way_index = {WAY_W{1'b0}};
      for (i = 0; i < WAYS; i = i + 1) begin
        if (hot[i]) begin
          way_index = way_index | i[WAY_W-1:0];
        end
      end
    end
  endfunction

  function [TT_IDX_W-1:0] entry_index;
    input [TT_ENTRIES-1:0] hot;
    integer i;
    begin
      entry_index = {TT_IDX_W{1'b0}};
      for (i = 0; i < TT_ENTRIES; i = i + 1) begin
        if (hot[i]) begin
          entry_index = entry_index | i[TT_IDX_W-1:0];
        end
      end
    end
  endfunction

  genvar way;
  genvar entry;

  wire [WAYS-1:0] dr_d3_valid_ways;
  wire [WAYS-1:0] dr_d3_hit_ways;
  wire [WAYS-1:0] dr_d3_busy_ways;
  wire [WAYS-1:0] dr_d3_after_pointer;
  wire [TT_ENTRIES-1:0] dr_d3_holds_set;
  wire [TT_ENTRIES-1:0] dr_d3_at_pointer;

  // The set compare was registered in D2 for timing. Taking the hold again here drops an entry
  // that completed since, and no entry can start to hold a way of a set under lookup.
  assign dr_d3_holds_set = dr_d3_set_hold & tt_way_hold;

  // tag compare and busy ways
  generate
    for (way = 0; way < WAYS; way = way + 1) begin : g_way
      wire [ DIR_RAM_W-1:0] dr_d3_way_word = dr_d3_rdata[way*DIR_RAM_W+:DIR_RAM_W];
      wire [TT_ENTRIES-1:0] dr_d3_way_held;

      for (entry = 0; entry < TT_ENTRIES; entry = entry + 1) begin : g_entry
        assign dr_d3_way_held[entry] = dr_d3_holds_set[entry] &
            (tt_way_all[entry*WAY_W+:WAY_W] == way);
      end

      assign dr_d3_valid_ways[way] = dr_d3_way_word[DIR_VALID];
      assign dr_d3_hit_ways[way] = dr_d3_way_word[DIR_VALID] &
          (dr_d3_way_word[DIR_TAG_LO+:SF_TAG_W] == dr_d3_tag);
      assign dr_d3_busy_ways[way] = |dr_d3_way_held;
      assign dr_d3_after_pointer[way] = way >= dr_d3_pointer;
    end

    for (entry = 0; entry < TT_ENTRIES; entry = entry + 1) begin : g_pointer
      assign dr_d3_at_pointer[entry] = dr_d3_holds_set[entry] &
          (tt_way_all[entry*WAY_W+:WAY_W] == dr_d3_pointer);
    end
  endgenerate

  // victim choice
  wire [WAYS-1:0] dr_d3_open_ways = dr_d3_valid_ways & ~dr_d3_busy_ways;
  wire [WAYS-1:0] dr_d3_open_upper = dr_d3_open_ways & dr_d3_after_pointer;
  wire [WAYS-1:0] dr_d3_first_invalid = lowest_one(~dr_d3_valid_ways);
  wire [WAYS-1:0] dr_d3_upper_first = lowest_one(dr_d3_open_upper);
  wire [WAYS-1:0] dr_d3_lower_first = lowest_one(dr_d3_open_ways);
  wire [WAYS-1:0] dr_d3_first_open = |dr_d3_open_upper ? dr_d3_upper_first : dr_d3_lower_first;

  wire dr_d3_miss_alloc = ~dr_d3_hit & dr_d3_alloc;
  wire dr_d3_any_invalid = ~&dr_d3_valid_ways;
  wire dr_d3_any_open = |dr_d3_open_ways;

  assign dr_d3_hit = |dr_d3_hit_ways;
  assign dr_d3_invalid = dr_d3_miss_alloc & dr_d3_any_invalid;
  assign dr_d3_victim = dr_d3_miss_alloc & ~dr_d3_any_invalid & dr_d3_any_open;
  assign dr_d3_full = dr_d3_miss_alloc & ~dr_d3_any_invalid & ~dr_d3_any_open;

  // chosen way and its word
  wire [WAYS-1:0] dr_d3_chosen = dr_d3_hit ? dr_d3_hit_ways :
      dr_d3_any_invalid ? dr_d3_first_invalid : dr_d3_first_open;

  reg [DIR_RAM_W-1:0] dr_d3_word_mux;
  integer i;

  always @(*) begin
    dr_d3_word_mux = {DIR_RAM_W{1'b0}};
    for (i = 0; i < WAYS; i = i + 1) begin
      dr_d3_word_mux = dr_d3_word_mux |
          (dr_d3_rdata[i*DIR_RAM_W+:DIR_RAM_W] & {DIR_RAM_W{dr_d3_chosen[i]}});
    end
  end

  assign dr_d3_way  = way_index(dr_d3_chosen);
  assign dr_d3_word = dr_d3_word_mux;

  // Every way is held when the set is full, so the way at the pointer has a holder. A refused
  // request and a later request for its line can hold one way together, hence the priority pick.
  wire [TT_ENTRIES-1:0] dr_d3_first_holder;

  generate
    for (entry = 0; entry < TT_ENTRIES; entry = entry + 1) begin : g_holder
      if (entry == 0) begin : g_first
        assign dr_d3_first_holder[entry] = dr_d3_at_pointer[entry];
      end else begin : g_later
        assign dr_d3_first_holder[entry] = dr_d3_at_pointer[entry] & ~|dr_d3_at_pointer[entry-1:0];
      end
    end
  endgenerate

  assign dr_d3_holder = entry_index(dr_d3_first_holder);

endmodule
