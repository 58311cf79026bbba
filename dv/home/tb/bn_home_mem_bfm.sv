module bn_home_mem_bfm (
    input int   home,
    input logic clk,
    input logic rst_n,

    input logic mem_rd_req_valid,
    output logic mem_rd_req_ready,
    input logic [39:0] mem_rd_req_addr,
    input logic [4:0] mem_rd_req_id,
    output logic mem_rd_rsp_valid,
    input logic mem_rd_rsp_ready,
    output logic [4:0] mem_rd_rsp_id,
    output logic [511:0] mem_rd_rsp_data,

    input logic mem_wr_req_valid,
    output logic mem_wr_req_ready,
    input logic [39:0] mem_wr_req_addr,
    input logic [4:0] mem_wr_req_id,
    input logic [511:0] mem_wr_req_data,
    output logic mem_wr_rsp_valid,
    input logic mem_wr_rsp_ready,
    output logic [4:0] mem_wr_rsp_id
);
  import bn_home_ref_pkg::*;
  import bn_home_tb_pkg::*;

  typedef struct {
    int id;
    bit [39:0] addr;
    bit [511:0] data;
    longint due;
  } pending_t;

  bn_home_memory memory;
  pending_t reads[$];
  pending_t writes[$];
  bit id_busy[32];
  bit [39:0] id_addr[32];
  int release_edges;
  longint edges;

  function automatic bit idle();
    foreach (id_busy[i]) if (id_busy[i]) return 1'b0;
    return 1'b1;
  endfunction

  function automatic void take(bit write, bit [39:0] addr, int id);
    string what = $sformatf("memory %s id %0d of 0x%010h", write ? "write" : "read", id, addr);
    if ($isunknown(addr) || id < 0) begin
      fail({what, ": unknown fields"});
      return;
    end
    if (id_busy[id]) fail($sformatf("%s: id %0d already has a request outstanding", what, id));
    foreach (id_busy[i]) begin
      if (id_busy[i] && id_addr[i] == addr) begin
        fail($sformatf("%s: id %0d already has a request for the line outstanding", what, i));
      end
    end
    id_busy[id] = 1'b1;
    id_addr[id] = addr;
  endfunction

  function automatic longint latency();
    return $urandom_range(memory.latency_max, memory.latency_min);
  endfunction

  // any response whose latency has passed, in random order
  function automatic int pick(ref pending_t queue[$]);
    int eligible[$];
    foreach (queue[i]) if (queue[i].due <= edges) eligible.push_back(i);
    if (eligible.size() == 0) return -1;
    return eligible[$urandom_range(eligible.size()-1)];
  endfunction

  always @(posedge clk or negedge rst_n) begin
    pending_t entry;
    int chosen;
    if (!rst_n) begin
      release_edges <= 0;
      reads.delete();
      writes.delete();
      foreach (id_busy[i]) id_busy[i] = 1'b0;
      mem_rd_req_ready <= 1'b0;
      mem_wr_req_ready <= 1'b0;
      mem_rd_rsp_valid <= 1'b0;
      mem_wr_rsp_valid <= 1'b0;
    end else begin
      edges++;
      if (memory == null) memory = memories[home];
      if (release_edges < 2) release_edges <= release_edges + 1;
      if (release_edges >= 1 && memory != null) begin

        // responses taken
        if (mem_rd_rsp_valid && mem_rd_rsp_ready) id_busy[mem_rd_rsp_id] = 1'b0;
        if (mem_wr_rsp_valid && mem_wr_rsp_ready) id_busy[mem_wr_rsp_id] = 1'b0;

        // requests
        if (mem_rd_req_valid && mem_rd_req_ready) begin
          take(1'b0, mem_rd_req_addr, mem_rd_req_id);
          entry.id   = mem_rd_req_id;
          entry.addr = mem_rd_req_addr;
          entry.data = memory.read(mem_rd_req_addr);
          entry.due  = edges + latency();
          reads.push_back(entry);
          memory.reads++;
        end
        if (mem_wr_req_valid && mem_wr_req_ready) begin
          take(1'b1, mem_wr_req_addr, mem_wr_req_id);
          memory.write(mem_wr_req_addr, mem_wr_req_data);
          entry.id   = mem_wr_req_id;
          entry.addr = mem_wr_req_addr;
          entry.data = '0;
          entry.due  = edges + latency();
          writes.push_back(entry);
          memory.writes++;
        end

        // a response stays on its port until taken
        if (!mem_rd_rsp_valid || mem_rd_rsp_ready) begin
          chosen = pick(reads);
          mem_rd_rsp_valid <= chosen >= 0;
          if (chosen >= 0) begin
            mem_rd_rsp_id   <= 5'(reads[chosen].id);
            mem_rd_rsp_data <= reads[chosen].data;
            reads.delete(chosen);
          end
        end
        if (!mem_wr_rsp_valid || mem_wr_rsp_ready) begin
          chosen = pick(writes);
          mem_wr_rsp_valid <= chosen >= 0;
          if (chosen >= 0) begin
            mem_wr_rsp_id <= 5'(writes[chosen].id);
            writes.delete(chosen);
          end
        end

        mem_rd_req_ready <= $urandom_range(99) < memory.ready_percent;
        mem_wr_req_ready <= $urandom_range(99) < memory.ready_percent;
      end
    end
  end

endmodule
