// sends of every class and an APB read in the first cycle after E2, on disjoint routes
task automatic first_cycle_checks(string when);
  message_t sends[3];
  message_t sent;
  bit [31:0] status;
  bit [63:0] snoop_mask;
  bit used[int];
  int keys[$];
  int snoop_target;
  bit clash;
  string name;
  int delay;

  foreach (sends[i]) sends[i].cls = -1;
  sends[0] = make_message(CLS_REQ, 0, NODES - 1, '0, 1'b0);
  sends[1] = make_message(CLS_RSP, NODES - 1, 0, '0, 1'b1);
  route_ports(0, NODES - 1, keys);
  foreach (keys[k]) used[keys[k]] = 1'b1;
  route_ports(NODES - 1, 0, keys);
  foreach (keys[k]) used[keys[k]] = 1'b1;

  // farthest snoop target from node 1 that shares no port with the others
  snoop_target = 1;
  for (int d = 0; d < NODES; d++) begin
    route_ports(1, d, keys);
    clash = 1'b0;
    foreach (keys[k]) clash |= used.exists(keys[k]);
    if (!clash && hops(mesh_cfg, 1, d) > hops(mesh_cfg, 1, snoop_target)) snoop_target = d;
  end
  snoop_mask = '0;
  snoop_mask[snoop_target] = 1'b1;
  sends[2] = make_message(CLS_SNP, 1, -1, snoop_mask, 1'b0);

  start_logs();
  fork
    begin
      foreach (sends[i]) agents[sends[i].src].tx_queue[sends[i].cls].push_back(sends[i]);
    end
    apb.apb_read(REG_EPOCH_STATUS, status);
  join
  if (status !== 32'h10) fail($sformatf("%s: EPOCH_STATUS 0x%08h, expected 0x10", when, status));

  wait_rx_logged(3, 400, when);
  stop_logs();
  foreach (sends[i]) begin
    if (agents[sends[i].src].tx_log.size() != 1) begin
      fail($sformatf("%s: %s from %0d not accepted", when, class_name(sends[i].cls), sends[i].src));
      continue;
    end
    sent  = agents[sends[i].src].tx_log[0];
    name  = class_name(sent.cls);
    delay = int'(sent.accept_cycle - start_cycle);
    if (delay != 1) begin
      fail($sformatf("%s: %s from %0d accepted %0d cycles after E2", when, name, sent.src, delay));
    end
    check_copy(sent, sent.cls == CLS_SNP ? snoop_target : sent.dst, when);
  end
endtask

task automatic test_reset_first_cycle();
  first_cycle_checks("after power-on reset");
  apb.apb_check(REG_MESH_INFO, mesh_info(mesh_cfg), "MESH_INFO");
  drain(1000, "reset_first_cycle");

  // a second reset on an idle block, released at an odd point of the cycle
  reset_block($urandom_range(1, 6), random_offset(), random_offset());
  wait_start();
  first_cycle_checks("after a second reset");
  drain(1000, "reset_first_cycle");
endtask
