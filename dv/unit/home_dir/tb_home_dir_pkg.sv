package tb_home_dir_pkg;

  // request, snoop and response opcodes of the home interface
  localparam int RD_SHARED = 0;
  localparam int RD_UNIQUE = 1;
  localparam int CLEAN_UNIQUE = 2;
  localparam int WRITE_BACK = 3;
  localparam int EVICT = 4;

  localparam int SNP_INV = 0;
  localparam int SNP_SHARE = 1;

  localparam int DATA_S = 0;
  localparam int DATA_E = 1;
  localparam int GRANT_E = 2;
  localparam int WB_GO = 3;
  localparam int EVICT_ACK = 4;

  localparam int WAIT_LINE = 0;
  localparam int WAIT_WAY = 1;
  localparam int WAIT_ENTRY = 2;

  // one way of the sequential directory
  typedef struct packed {
    bit valid;
    bit excl;
    bit [63:0] tag;
    bit [63:0] vec;
  } dir_way_t;

  // rows of the action table and the other outcomes that a lookup can take
  typedef enum int {
    ROW_RS_I,
    ROW_RS_S,
    ROW_RS_X,
    ROW_RU_I,
    ROW_RU_S_SNOOP,
    ROW_RU_S_ALONE,
    ROW_RU_X,
    ROW_CU_S_SNOOP,
    ROW_CU_S_ALONE,
    ROW_CU_I,
    ROW_CU_S_OUTSIDE,
    ROW_CU_X,
    ROW_ERR_RS,
    ROW_ERR_RU,
    ROW_ERR_CU,
    ROW_WB_OWNER,
    ROW_WB_SHARER,
    ROW_WB_LAST,
    ROW_WB_OTHER,
    ROW_WB_MISS,
    ROW_EVICT_OWNER,
    ROW_EVICT_SHARER,
    ROW_EVICT_LAST,
    ROW_EVICT_OTHER,
    ROW_EVICT_MISS,
    ROW_VICTIM_SHARED,
    ROW_VICTIM_EXCL,
    ROW_WAIT_WAY,
    ROW_WAIT_ENTRY,
    ROW_LINE_WAIT,
    ROW_SET_HOLD,
    ROW_POINTER_WRAP,
    ROW_POINTER_SKIP,
    ROW_INVALID_UPPER,
    ROW_BACK_TO_BACK,
    ROW_POINTER_FORWARD,
    ROW_RESET_MID,
    NUM_ROWS
  } row_t;

  typedef struct {
    row_t row;
    bit wait_way;
    bit wait_entry;
    int wait_rec;
    bit err;
    bit hold;
    int way;
    bit snp;
    int snp_op;
    bit [63:0] snp_mask;
    bit snp_data;
    bit rd;
    bit rd_clean;
    bit rsp;
    int rsp_op;
    bit wb;
    bit wb_keep;
    bit binv;
    int binv_idx;
    bit [39:0] binv_addr;
    bit binv_data;
    bit [63:0] binv_mask;
    bit write_must;
    bit write_may;
    dir_way_t new_way;
    int next_pointer;
  } outcome_t;

  function automatic bit is_read(int op);
    return op == RD_SHARED || op == RD_UNIQUE || op == CLEAN_UNIQUE;
  endfunction

  function automatic dir_way_t make_way(bit excl, bit [63:0] tag, bit [63:0] vec);
    dir_way_t way;
    way.valid = 1'b1;
    way.excl  = excl;
    way.tag   = tag;
    way.vec   = vec;
    return way;
  endfunction

  // One lookup of the sequential directory. busy and holder describe the ways held by entries in
  // progress, pointer is the victim pointer left by every earlier lookup.
  function automatic outcome_t reference_lookup(
      input dir_way_t ways[], input int op, input int src, input bit [63:0] tag, input bit busy[],
      input int holder[], input int pointer, input bit free_valid, input int free_idx,
      input int set, input int set_w);
    outcome_t result;
    int count;
    int hit;
    int invalid;
    int victim;
    bit [63:0] requester;
    bit [63:0] others;
    dir_way_t found;
    dir_way_t empty;

    result = '{row: ROW_RS_I, default: 0};
    result.way = -1;
    result.next_pointer = pointer;
    empty = '0;
    count = ways.size();
    requester = 64'd1 << src;

    hit = -1;
    for (int w = 0; w < count; w++) begin
      if (ways[w].valid && ways[w].tag == tag) hit = w;
    end

    // hit: the table row of the state found
    if (hit >= 0) begin
      found = ways[hit];
      others = found.vec & ~requester;
      result.way = hit;
      result.new_way = found;
      result.write_may = 1'b1;

      if (is_read(op)) begin
        if (found.excl && found.vec[src]) begin
          result.err = 1'b1;
          result.hold = 1'b1;
          result.write_may = 1'b0;
          result.row = op == RD_SHARED ? ROW_ERR_RS : op == RD_UNIQUE ? ROW_ERR_RU : ROW_ERR_CU;
          return result;
        end
        result.hold = 1'b1;
        result.rsp = 1'b1;
        if (found.excl) begin
          result.snp = 1'b1;
          result.snp_mask = found.vec;
          result.snp_data = 1'b1;
          result.rd_clean = 1'b1;
          if (op == RD_SHARED) begin
            result.snp_op = SNP_SHARE;
            result.rsp_op = DATA_S;
            result.new_way = make_way(1'b0, tag, found.vec | requester);
            result.row = ROW_RS_X;
          end else begin
            result.snp_op = SNP_INV;
            result.rsp_op = DATA_E;
            result.new_way = make_way(1'b1, tag, requester);
            result.row = op == RD_UNIQUE ? ROW_RU_X : ROW_CU_X;
          end
        end else if (op == RD_SHARED) begin
          result.rd = 1'b1;
          result.rsp_op = DATA_S;
          result.new_way = make_way(1'b0, tag, found.vec | requester);
          result.row = ROW_RS_S;
        end else begin
          if (others != 0) begin
            result.snp = 1'b1;
            result.snp_op = SNP_INV;
            result.snp_mask = others;
          end
          if (op == CLEAN_UNIQUE && found.vec[src]) begin
            result.rsp_op = GRANT_E;
            result.row = others != 0 ? ROW_CU_S_SNOOP : ROW_CU_S_ALONE;
          end else begin
            result.rd = 1'b1;
            result.rsp_op = DATA_E;
            if (op == CLEAN_UNIQUE) result.row = ROW_CU_S_OUTSIDE;
            else result.row = others != 0 ? ROW_RU_S_SNOOP : ROW_RU_S_ALONE;
          end
          result.new_way = make_way(1'b1, tag, requester);
        end
      end else begin
        result.rsp = 1'b1;
        result.rsp_op = op == WRITE_BACK ? WB_GO : EVICT_ACK;
        result.wb = op == WRITE_BACK;
        result.wb_keep = op == WRITE_BACK && found.excl && found.vec[src];
        if (!found.vec[src]) begin
          result.row = op == WRITE_BACK ? ROW_WB_OTHER : ROW_EVICT_OTHER;
        end else if (found.excl) begin
          result.row = op == WRITE_BACK ? ROW_WB_OWNER : ROW_EVICT_OWNER;
        end else if (others != 0) begin
          result.row = op == WRITE_BACK ? ROW_WB_SHARER : ROW_EVICT_SHARER;
        end else begin
          result.row = op == WRITE_BACK ? ROW_WB_LAST : ROW_EVICT_LAST;
        end
        if (others == 0) result.new_way = empty;
        else result.new_way = make_way(found.excl, tag, others);
        result.hold = result.new_way.valid;
      end
      result.write_must = result.new_way != found;
      return result;
    end

    // miss of WRITE_BACK or EVICT: nothing changes
    if (!is_read(op)) begin
      result.rsp = 1'b1;
      result.rsp_op = op == WRITE_BACK ? WB_GO : EVICT_ACK;
      result.wb = op == WRITE_BACK;
      result.row = op == WRITE_BACK ? ROW_WB_MISS : ROW_EVICT_MISS;
      return result;
    end

    // allocation: the lowest invalid way, else the first free valid way from the pointer on
    invalid = -1;
    for (int w = count - 1; w >= 0; w--) begin
      if (!ways[w].valid) invalid = w;
    end
    if (invalid >= 0) begin
      result.way = invalid;
    end else begin
      victim = -1;
      for (int k = 0; k < count && victim < 0; k++) begin
        if (!busy[(pointer+k)%count]) victim = (pointer + k) % count;
      end
      if (victim < 0) begin
        result.wait_way = 1'b1;
        result.wait_rec = holder[pointer];
        result.row = ROW_WAIT_WAY;
        return result;
      end
      if (!free_valid) begin
        result.wait_entry = 1'b1;
        result.row = ROW_WAIT_ENTRY;
        return result;
      end
      result.way = victim;
      result.binv = 1'b1;
      result.binv_idx = free_idx;
      result.binv_addr = 40'((ways[victim].tag << set_w) | 64'(set));
      result.binv_data = ways[victim].excl;
      result.binv_mask = ways[victim].vec;
      result.next_pointer = (victim + 1) % count;
    end
    result.hold = 1'b1;
    result.rsp = 1'b1;
    result.rd = 1'b1;
    result.rsp_op = DATA_E;
    result.new_way = make_way(1'b1, tag, requester);
    result.write_must = 1'b1;
    result.write_may = 1'b1;
    result.row = op == RD_SHARED ? ROW_RS_I : op == RD_UNIQUE ? ROW_RU_I : ROW_CU_I;
    return result;
  endfunction

endpackage
