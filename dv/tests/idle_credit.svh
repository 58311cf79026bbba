task automatic test_idle_credit();
  real first_rate;
  real second_rate;

  offer_load(1'b1, 300, 1500, first_rate);
  drain(20000, "idle_credit first burst");
  wait_cycles(500);

  // zero-load timing after the idle gap
  probe(make_message(CLS_SNP, random_node(), -1, mesh_mask(), 1'b0), "broadcast after idle");
  probe(make_message(CLS_RSP, 0, NODES - 1, '0, 1'b1), "line RSP after idle");
  probe(make_message(CLS_REQ, NODES - 1, 0, '0, 1'b0), "REQ after idle");

  offer_load(1'b1, 300, 1500, second_rate);
  drain(20000, "idle_credit second burst");

  $display("idle_credit: accepted %0.3f then %0.3f flits per node per cycle", first_rate,
           second_rate);
  if (first_rate <= 0.0 || second_rate < 0.9 * first_rate) begin
    fail($sformatf("accepted rate fell from %0.3f to %0.3f", first_rate, second_rate));
  end
endtask
