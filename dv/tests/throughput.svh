task automatic test_throughput();
  real rate;

  offer_load(1'b0, 300, 1200, rate);
  $display("throughput: %0.3f flits per node per cycle accepted, target 0.30", rate);
  if (rate < 0.30) fail($sformatf("accepted throughput %0.3f below 0.30", rate));

  drain(20000, "throughput");
endtask
