// Epoch flags against the flits that each router sent and the far router has not received. A
// flit sets its flag from the cycle after it is accepted; the flag may stay until the
// acknowledgment of its delivery returns, which the specification leaves to timing, so it must
// be clear EPOCH_SETTLE cycles after the last such flit was delivered.
localparam int EPOCH_SETTLE = 24;

task automatic watch_epochs(int cycles);  /*verilator no_inline_task*/
  longint last_held[SIDES][NUM_EPOCHS];
  int missing = 0;
  int stale = 0;
  for (int s = 0; s < SIDES; s++) for (int e = 0; e < NUM_EPOCHS; e++) last_held[s][e] = cycle;
  repeat (cycles) begin
    @(posedge clk);
    for (int s = 0; s < SIDES; s++) begin
      int old_enough[NUM_EPOCHS] = '{0, 0};
      int any[NUM_EPOCHS] = '{0, 0};
      if (!running[s]) continue;
      for (int i = 0; i < streams[s].pending.size(); i++) begin
        any[streams[s].pending[i].epoch]++;
        if (streams[s].pending[i].stamp <= cycle - 2) old_enough[streams[s].pending[i].epoch]++;
      end
      for (int e = 0; e < NUM_EPOCHS; e++) begin
        if (any[e] != 0) last_held[s][e] = cycle;
        if (old_enough[e] != 0 && epoch_held[s][e] !== 1'b1) begin
          missing++;
          if (missing <= 5)
            fail($sformatf(
                 "end %s: st_epoch_held[%0d] clear with %0d flits of that epoch held",
                 side_name(
                     s
                 ),
                 e,
                 old_enough[e]
                 ));
        end
        if (cycle - last_held[s][e] > EPOCH_SETTLE && epoch_held[s][e] !== 1'b0) begin
          stale++;
          if (stale <= 5)
            fail($sformatf(
                 "end %s: st_epoch_held[%0d] set %0d cycles after its last flit arrived",
                 side_name(
                     s
                 ),
                 e,
                 cycle - last_held[s][e]
                 ));
        end
      end
    end
  end
  check_value("epoch flags: cycles with a held epoch not flagged", missing, 0);
  check_value("epoch flags: cycles with a delivered epoch still flagged", stale, 0);
endtask

// Data frames whose flit and lookahead bits, more than half of the lanes, spell TREQ words while
// the receivers watch the voted channel after every bad frame. A voted 1 needs all but
// VOTE_DISSENT lanes at 1, which no frame with a good CRC can give, so nothing retrains.
task automatic spell_treq(int s, int count);  /*verilator no_inline_task*/
  bit word[$];
  bit fresh = 1'b0;
  int sent = 0;
  geometry.make_word(WORD_TREQ, '0, word);
  while (sent < count) begin
    if (ports[s].queued() < 16) begin
      for (int i = 0; i < word.size(); i++) begin
        flit_t f = plain_flit(s, sent % NUM_VC, 1'b1, 1'b1, 0, word[i]);
        f.la = word[i] ? '1 : '0;
        ports[s].add_flit(f);
        sent++;
      end
      fresh = !fresh;
      geometry.make_word(WORD_TREQ, MAX_LANES'(fresh), word);
    end
    @(posedge clk);
  end
endtask

task automatic test_d1_treq();  /*verilator no_inline_task*/
  int down_cycles = 0;
  longint since;

  start_link("d1_treq: bring-up");
  set_timer_both(T_TRAIN_ARM, 1);
  credit_mode(SIDE_A, CREDIT_AT_ONCE);
  credit_mode(SIDE_B, CREDIT_AT_ONCE);
  bond.set_errors(0, 50);
  bond.set_errors(1, 50);
  fork
    spell_treq(SIDE_A, 8000);
    spell_treq(SIDE_B, 8000);
    begin
      since = cycle;
      while (cycle - since < 9000) begin
        @(posedge clk);
        if (link_up[SIDE_A] !== 1'b1 || link_up[SIDE_B] !== 1'b1) down_cycles++;
        if ((cycle - since) % 1000 == 500) begin
          bond.kill(0, KILL_ANY, 20);
          bond.kill(1, KILL_ANY, 20);
        end
      end
    end
  join
  bond.set_errors(0, 0);
  bond.set_errors(1, 0);
  check_value("d1_treq: cycles with the link down", down_cycles, 0);
  check(bond.words_seen(0, WORD_TREQ) == 0 && bond.words_seen(1, WORD_TREQ) == 0,
        "d1_treq: no TREQ word on the voted channel");
  finish_traffic(quiet_link(), "d1_treq");
endtask

// A reset of end r alone in mid-traffic, line RSPs crossing both ways and the surviving
// router's RSP VC full. The survivor goes DOWN and stays there until its own reset.
task automatic test_reset_one(int r);  /*verilator no_inline_task*/
  int s = 1 - r;
  string what = $sformatf("reset_%s", r == SIDE_A ? "a" : "b");
  bit [31:0] value;
  bit [31:0] info;
  longint waited;
  longint received_at_reset;
  longint sent_by_survivor;
  longint dropped_min;
  longint delivered_from_survivor;
  longint start_edge;
  bit [7:0] survivor_allowed = (1 << ERR_FAR_RESET) | (1 << ERR_REWIND_LIMIT);
  bit [7:0] reset_allowed = (1 << ERR_FAR_DOWN) | (1 << ERR_LINK_FAILED) | (1 << ERR_TRAIN_TIMEOUT);

  start_link({what, ": bring-up"});
  credit_mode(SIDE_A, CREDIT_DELAYED, 1, 10);
  credit_mode(SIDE_B, CREDIT_DELAYED, 1, 10);
  ports[s].hold[3] = 1'b1;
  stream_line_percent[SIDE_A] = 60;
  stream_line_percent[SIDE_B] = 60;
  start_traffic(SIDE_A, 10);
  start_traffic(SIDE_B, 10);
  waited = 0;
  while (ports[s].buffer_due[3].size() < vc_depth(
      3
  ) && waited < 5000) begin
    @(posedge clk);
    waited++;
  end
  check_value({what, ": the survivor's RSP VC full"}, ports[s].buffer_due[3].size(), vc_depth(3));
  wait_cycles($urandom_range(150, 50));

  // the reset, and an access in the first cycle after it
  for (int d = 0; d < SIDES; d++) bond.clear_log(d);
  reset_end(r, 8);
  received_at_reset = received_at_cut[s];
  delivered_from_survivor = streams[s].delivered;
  wait_start(r);
  reg_read(r, DREG_STATUS, value);
  check_value({what, ": BEEN_ACTIVE of the reset end in its first cycle"}, value[DST_BEEN_ACTIVE],
              0);

  // the survivor sees FRESH and goes DOWN
  waited = 0;
  while (link_down[s] !== 1'b1 && waited < 3000) begin
    @(posedge clk);
    waited++;
  end
  check(link_down[s] === 1'b1, {what, ": the survivor never reached DOWN"});
  fork
    hold_down(r, 3000, {what, ": the reset end stays out of ACTIVE"});
    begin
      wait_cycles(1000);
      stream_on[s] = 1'b0;
      wait_cycles(100);
      check_value({what, ": credits the survivor's router still waits for"}, ports[s].owed_total(),
                  0);
      check(link_up[s] === 1'b0 && link_down[s] === 1'b1, {what, ": survivor status in DOWN"});
      expect_state(s, STATE_DOWN, what);
      reg_read(s, DREG_CREDITS, value);
      check_value({what, ": survivor CREDITS in DOWN"}, value[15:0], 0);
      reg_read(s, DREG_STATUS, value);
      check_value({what, ": survivor STATUS.STEP in DOWN"}, value[DST_STEP_HI:DST_STEP_LO],
                  STEP_REQ);
      check_value({what, ": survivor STATUS.WINDOW in DOWN"}, value[DST_WINDOW_HI:DST_WINDOW_LO],
                  0);
      reg_write(s, DREG_CTRL, (1 << DCTRL_AUTO_REPAIR) | (1 << DCTRL_RETRAIN));
      wait_cycles(20);
      expect_state(s, STATE_DOWN, {what, ": RETRAIN written in DOWN"});
    end
  join
  stream_on[r] = 1'b0;
  check_value({what, ": flits delivered at the survivor after the reset end's last frame"},
              ports[s].received - received_at_reset, 0);
  check_value({what, ": flits delivered at the reset end"}, ports[r].received, 0);
  check(bond.words_seen(s, WORD_DOWN) >= 1, {what, ": the survivor answers training with DOWN"});
  expect_errors(s, 1 << ERR_FAR_RESET, survivor_allowed, what);
  expect_first_error(s, survivor_allowed, -1, what);
  expect_errors(r, 1 << ERR_FAR_DOWN, reset_allowed, what);

  // Dropped flits: those of the survivor that the reset end never acknowledged. The last few
  // delivered before the reset may have had their acknowledgment cut by it, and those that the
  // reset end delivered to its router in reset are lost without a drop.
  sent_by_survivor = ports[s].sent - base_sent[s];
  dropped_min = sent_by_survivor - delivered_from_survivor - ports[r].lost_in_reset;
  read_counter(s, CNT_DROPPED, value);
  check_range({what, ": survivor DROPPED"}, value, dropped_min, dropped_min + 8);
  read_counter(s, CNT_FLITS_TX, value);
  check_range({what, ": survivor FLITS_TX"}, value, delivered_from_survivor, sent_by_survivor);
  read_counter(s, CNT_RETRAINS, value);
  check_value({what, ": survivor RETRAINS"}, value, 1);
  read_counter(s, CNT_FLITS_RX, value);
  check_value({what, ": survivor FLITS_RX"}, value, received_at_reset - base_received[s]);
  read_counter(r, CNT_TRAIN_FAILS, value);
  check(value >= 1, {what, ": the reset end's attempts fail on DOWN"});
  read_counter(r, CNT_DROPPED, value);
  check_value({what, ": reset end DROPPED"}, value, 0);

  // the survivor's own reset with its router, a flit and an access in its first cycle
  ports[s].gap_percent = 0;
  fork
    reset_end(s, 8);
    begin
      wait (rst_n[s] === 1'b0);
      #(1ns);
      ports[s].add_packet(7, 5, 1);
    end
  join
  wait_start(s);
  start_edge = e2_edge[s];
  reg_read(s, DREG_INFO, info);
  check(info != 0, {what, ": INFO in the survivor's first cycle"});
  check_value({what, ": the survivor's flit offered at E2"}, ports[s].first_send_cycle, start_edge);
  void'(plan_training(SIDE_A));
  void'(plan_training(SIDE_B));
  wait_link_up(geometry.timer_reset[T_BACKOFF_CYCLES] + 3000, {what, ": link after both resets"});
  adopt_training(SIDE_A);
  adopt_training(SIDE_B);
  drain(4000, {what, ": flits held by the reset end"});
  check_maps(what);

  // the survivor may time out while the reset end backs off
  expect_errors(s, 0, (1 << ERR_TRAIN_TIMEOUT) | (1 << ERR_LINK_FAILED), what);
  clear_errors(s);
  clear_errors(r);
  clear_counters();
  start_traffic(SIDE_A, 10);
  start_traffic(SIDE_B, 10);
  wait_cycles(1500);
  finish_traffic(quiet_link(), {what, ": traffic after both resets"});
endtask

// Flits of one epoch wait in the link through a retrain: the flag of that epoch stays set while
// any is held and clears once they are delivered.
task automatic test_epoch_held();  /*verilator no_inline_task*/
  expect_t e = quiet_link();
  longint  resume_cycles;
  longint  held_checks = 0;

  start_link("epoch_held: bring-up");
  credit_mode(SIDE_A, CREDIT_DELAYED, 0, 10);
  credit_mode(SIDE_B, CREDIT_DELAYED, 0, 10);
  fork
    watch_epochs(9000);
  join_none
  stream_epoch[SIDE_A] = 1;
  stream_epoch[SIDE_B] = 0;
  start_traffic(SIDE_A, 30);
  start_traffic(SIDE_B, 30);
  wait_cycles(1000);
  stop_traffic();

  // A's router sends epoch 1 flits while the link retrains
  fork
    begin
      void'(plan_training(SIDE_A));
      void'(plan_training(SIDE_B));
      reg_write(SIDE_A, DREG_CTRL, (1 << DCTRL_AUTO_REPAIR) | (1 << DCTRL_RETRAIN));
      wait_link_down(SIDE_A, 100, "epoch_held: retrain");
      add_random(SIDE_A, 10, 0, 0, 1);
      wait_cycles(20);
      while (link_up[SIDE_A] !== 1'b1) begin
        @(posedge clk);
        held_checks++;
        check(epoch_held[SIDE_A] === 2'b10, $sformatf(
              "epoch_held: A holds epoch 1 flits through the retrain, flags %b", epoch_held[SIDE_A]
              ));
      end
      adopt_training(SIDE_A);
      adopt_training(SIDE_B);
    end
  join
  check(held_checks > 100, "epoch_held: flags watched through the retrain");
  drain(4000, "epoch_held: held flits");
  wait_cycles(EPOCH_SETTLE);
  check_value("epoch_held: A's flags once delivered", epoch_held[SIDE_A], 0);

  // both epochs at both ends
  stream_epoch[SIDE_A] = -1;
  stream_epoch[SIDE_B] = -1;
  start_traffic(SIDE_A, 20);
  start_traffic(SIDE_B, 20);
  wait_cycles(2000);
  e.crc_exact = 1'b0;
  e.retrains[SIDE_A] = 1;
  e.retrains[SIDE_B] = 1;
  finish_traffic(e, "epoch_held");
endtask
