// the model against the figures that the specification gives at the default size
function automatic void check_model_figures();
  bit word[$];
  bit [31:0] value = 0;
  if (geometry.frame_w != 176) return;
  check_value("CRC of an all-zero frame", geometry.frame_crc('0), 16'h0947);
  check_value("CRC of an all-one frame", geometry.frame_crc(geometry.all_ones()), 16'hba15);
  check_value("lanes 31 to 0 in pattern cycle 0", geometry.pattern_lanes(0) & 32'hffffffff,
              32'h20007fff);
  check_value("lanes 31 to 0 in pattern cycle 1", geometry.pattern_lanes(1) & 32'hffffffff,
              32'h10003fff);
  geometry.make_word(WORD_DOWN, '0, word);
  foreach (word[i]) value = {value[30:0], word[i]};
  check_value("DOWN word", value, 32'he450bb05);
  geometry.make_word(WORD_TREQ, 1, word);
  foreach (word[i]) value = {value[30:0], word[i]};
  check_value("TREQ word with FRESH", value, 32'he411e3e0);
endfunction

// training words that each end sent during one bring-up
function automatic void check_training_words(bit fresh, string what);
  for (int s = 0; s < SIDES; s++) begin
    word_t treq = bond.last_word(s, WORD_TREQ);
    check(bond.words_seen(s, WORD_TREQ) >= 2, $sformatf(
          "%s: end %s sent %0d TREQ words", what, side_name(s), bond.words_seen(s, WORD_TREQ)));
    check(bond.words_seen(s, WORD_TACK) >= 1, $sformatf(
          "%s: end %s sent no TACK", what, side_name(s)));
    check(bond.words_seen(s, WORD_READY) >= 1, $sformatf(
          "%s: end %s sent no READY", what, side_name(s)));
    check(bond.words_seen(s, WORD_DOWN) == 0, $sformatf("%s: end %s sent DOWN", what, side_name(s)
          ));
    check(treq.stamp >= 0 && treq.payload[0] == fresh, $sformatf(
          "%s: end %s TREQ carries FRESH %0b, expected %0b",
          what,
          side_name(
              s
          ),
          treq.payload[0],
          fresh
          ));
    check_map_word(s, what);
  end
endfunction

// two fresh ends come up, carry traffic both ways and deliver all of it
task automatic test_smoke();  /*verilator no_inline_task*/
  check_model_figures();
  power_on_reset();
  bring_up("smoke: bring-up");

  // the first TREQ starts within 4 cycles of E2, so its last bit is on the lanes 31 cycles later
  for (int s = 0; s < SIDES; s++) begin
    word_t first;
    first.stamp = -1;
    for (int i = 0; i < bond.words[s].size() && first.stamp < 0; i++) begin
      if (bond.words[s][i].kind == WORD_TREQ) first = bond.words[s][i];
    end
    check_range($sformatf(
                "smoke: edges from E2 to the end of the first TREQ of end %s", side_name(s)),
                first.stamp - e2_edge[s], 32, 36);
  end
  check_training_words(1'b1, "smoke: bring-up");
  expect_errors(SIDE_A, 0, 0, "smoke: bring-up");
  expect_errors(SIDE_B, 0, 0, "smoke: bring-up");
  clear_counters();

  add_random(SIDE_A, 300, 30);
  add_random(SIDE_B, 300, 30);
  finish_traffic(quiet_link(), "smoke");
  check(bond.frames_checked[0] > 500 && bond.frames_checked[1] > 500,
        "smoke: frames on the lanes were checked");
  check(bond.patterns_checked[0] == PATTERN_CYCLES && bond.patterns_checked[1] == PATTERN_CYCLES,
        "smoke: the lane pattern of each end was checked");

  // line RSPs only, on both RSP VCs, with the receivers slow
  clear_counters();
  credit_mode(SIDE_A, CREDIT_DELAYED, 4, 20);
  credit_mode(SIDE_B, CREDIT_DELAYED, 4, 20);
  for (int i = 0; i < 40; i++) begin
    add_packet(SIDE_A, 3 + 4 * (i % 2), 5, i % 2, 0);
    add_packet(SIDE_B, 7 - 4 * (i % 2), 5, 1 - i % 2, 0);
  end
  finish_traffic(quiet_link(), "smoke line RSPs");
endtask

// a flit and an APB access at both ends in the first cycle after the reset ends
task automatic test_first_cycle();  /*verilator no_inline_task*/
  bit [31:0] info[SIDES];
  bit [31:0] expected_info;
  longint start_edge;

  expected_info = (LANES & 8'hff) | (LANE_GROUPS << 8) | (GROUP_SPARES << 12) |
      ((REPLAY_DEPTH & 8'hff) << 16) | ((TXQ_DEPTH & 8'hff) << 24);
  fork
    power_on_reset();
    begin
      wait (rst_n[SIDE_A] === 1'b0);
      #(1ns);
      ports[SIDE_A].add_packet(0, 1, 0);
      ports[SIDE_B].add_packet(3, 5, 1);
    end
  join
  wait_start(SIDE_A);
  start_edge = e2_edge[SIDE_A];
  fork
    reg_read(SIDE_A, DREG_INFO, info[SIDE_A]);
    reg_read(SIDE_B, DREG_INFO, info[SIDE_B]);
  join
  check_value("first cycle: INFO at A", info[SIDE_A], expected_info);
  check_value("first cycle: INFO at B", info[SIDE_B], expected_info);
  check_value("first cycle: access cycles of the APB read at A", apb_a.max_wait, 1);
  check_value("first cycle: access cycles of the APB read at B", apb_b.max_wait, 1);
  check_value("first cycle: A's flit offered at E2", ports[SIDE_A].first_send_cycle, start_edge);
  check_value("first cycle: B's head flit offered at E2", ports[SIDE_B].first_send_cycle,
              start_edge);

  bring_up("first cycle: bring-up");
  drain(4000, "first cycle: flits held through training");
  check_value("first cycle: flits delivered at B", streams[SIDE_A].delivered, 1);
  check_value("first cycle: flits delivered at A", streams[SIDE_B].delivered, 5);
  expect_errors(SIDE_A, 0, 0, "first cycle");
  expect_errors(SIDE_B, 0, 0, "first cycle");

  // a reset of both ends in mid-traffic, and the first cycle after it
  start_traffic(SIDE_A);
  start_traffic(SIDE_B);
  wait_cycles(300);
  stream_on[SIDE_A] = 1'b0;
  stream_on[SIDE_B] = 1'b0;
  fork
    reset_both(5);
    begin
      wait (rst_n[SIDE_A] === 1'b0);
      #(1ns);
      ports[SIDE_A].add_packet(7, 5, 0);
      ports[SIDE_B].add_packet(2, 1, 1);
    end
  join
  wait_start(SIDE_A);
  start_edge = e2_edge[SIDE_A];
  fork
    reg_read(SIDE_A, DREG_CNT + 4 * CNT_FLITS_TX, info[SIDE_A]);
    reg_read(SIDE_B, DREG_ERR_STATUS, info[SIDE_B]);
  join
  check_value("first cycle after a stack reset: FLITS_TX at A", info[SIDE_A], 0);
  check_value("first cycle after a stack reset: ERR_STATUS at B", info[SIDE_B], 0);
  check_value("first cycle after a stack reset: A's flit offered at E2",
              ports[SIDE_A].first_send_cycle, start_edge);
  check_value("first cycle after a stack reset: B's flit offered at E2",
              ports[SIDE_B].first_send_cycle, start_edge);
  bring_up("first cycle: bring-up after a stack reset");
  drain(4000, "first cycle: flits after a stack reset");
  check_value("first cycle: flits delivered at B after the stack reset",
              streams[SIDE_A].pending.size(), 0);
  clear_counters();
  add_random(SIDE_A, 100, 20);
  add_random(SIDE_B, 100, 20);
  finish_traffic(quiet_link(), "first cycle: traffic after the stack reset");
endtask
