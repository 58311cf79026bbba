task automatic test_self_mask();
  message_t m;

  for (int s = 0; s < NODES; s++) begin
    m = make_message(CLS_SNP, s, -1, '0, 1'b0);
    m.mask[s] = 1'b1;
    probe(m, "snoop to its own source");

    m = make_message(CLS_SNP, s, -1, random_mask($urandom_range(1, 6)), 1'b0);
    m.mask[s] = 1'b1;
    probe(m, "snoop with the source among others");

    probe(make_message(CLS_REQ, s, s, '0, 1'b0), "REQ to itself");
    probe(make_message(CLS_RSP, s, s, '0, 1'b1), "line RSP to itself");
  end
  probe(make_message(CLS_SNP, random_node(), -1, mesh_mask(), 1'b0), "broadcast");

  $display("self_mask: %0d copies delivered from %0d sources", scoreboard.delivered, NODES);
endtask
