module bn_rr_arb_chk #(
    parameter int N = 4
) (
    input logic clk,
    input logic rst_n,
    input logic [N-1:0] arb_req,
    input logic arb_adv,
    input logic [N-1:0] arb_gnt
);

  // reference pointer
  int pointer;

  function automatic logic [N-1:0] expected_grant(input logic [N-1:0] req, input int start);
    int best;
    expected_grant = '0;
    best = N;
    for (int index = 0; index < N; index++) begin
      int distance;
      distance = (index + N - start) % N;
      if (req[index] && distance < best) begin
        best = distance;
        expected_grant = '0;
        expected_grant[index] = 1'b1;
      end
    end
  endfunction

  function automatic int grant_index(input logic [N-1:0] gnt);
    grant_index = 0;
    for (int index = 0; index < N; index++) begin
      if (gnt[index]) grant_index = index;
    end
  endfunction

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pointer <= 0;
    end else if (arb_adv && |arb_req) begin
      pointer <= (grant_index(expected_grant(arb_req, pointer)) + 1) % N;
    end
  end

  // grant shape
  a_onehot :
  assert property (@(posedge clk) disable iff (!rst_n) $onehot0(arb_gnt))
  else $error("bn_rr_arb_chk: grant %b is not one-hot", $sampled(arb_gnt));

  a_to_requester :
  assert property (@(posedge clk) disable iff (!rst_n) (arb_gnt & ~arb_req) == '0)
  else $error("bn_rr_arb_chk: grant %b without request %b", $sampled(arb_gnt), $sampled(arb_req));

  a_work_conserving :
  assert property (@(posedge clk) disable iff (!rst_n) |arb_req |-> |arb_gnt)
  else $error("bn_rr_arb_chk: requests %b and no grant", $sampled(arb_req));

  // round-robin order
  a_order :
  assert property (@(posedge clk) disable iff (!rst_n) arb_gnt == expected_grant(arb_req, pointer))
  else
    $error(
        "bn_rr_arb_chk: grant %b for requests %b from pointer %0d",
        $sampled(
            arb_gnt
        ),
        $sampled(
            arb_req
        ),
        $sampled(
            pointer
        )
    );

endmodule

bind bn_rr_arb bn_rr_arb_chk #(
    .N(N)
) u_bn_rr_arb_chk (
    .clk(clk),
    .rst_n(rst_n),
    .arb_req(arb_req),
    .arb_adv(arb_adv),
    .arb_gnt(arb_gnt)
);
