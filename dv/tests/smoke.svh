task automatic test_smoke();
  int pairs[$];
  int s;
  int d;
  message_t m;

  // corners, self and a middle node
  pairs = '{0, NODES - 1, NODES - 1, 0, 0, 0, 1, NODES / 2 + 1, NODES / 2, 3, MESH_X, NODES - 2};

  // one class at a time at zero load
  for (int i = 0; i < pairs.size(); i += 2) begin
    s = pairs[i];
    d = pairs[i+1];
    probe(make_message(CLS_REQ, s, d, '0, 1'b0), "smoke REQ");
    probe(make_message(CLS_RSP, s, d, '0, 1'b0), "smoke RSP");
    probe(make_message(CLS_RSP, s, d, '0, 1'b1), "smoke line RSP");
    m = make_message(CLS_SNP, s, -1, '0, 1'b0);
    m.mask[d] = 1'b1;
    m.mask[(d+1)%NODES] = 1'b1;
    probe(m, "smoke SNP");
  end
  probe(make_message(CLS_SNP, 0, -1, mesh_mask(), 1'b0), "smoke broadcast");

  // a short burst of every class together
  for (int i = 0; i < 4 * NODES; i++) begin
    send_random(random_node(), NODES);
  end
  drain(4000, "smoke burst");

  $display("smoke: %0d copies delivered", scoreboard.delivered);
endtask
