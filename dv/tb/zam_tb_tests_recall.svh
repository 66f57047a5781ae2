// BANK TRAFFIC
// Hits on warm lines of sets 12 to 15 keep the bank ports busy.
function zam_tb_lines_t bank_lines();
  zam_tb_lines_t hot;
  for (int s = 12; s < 16; s++) for (int k = 0; k < 4; k++) hot.push_back(line_in(s, 700 + k));
  return hot;
endfunction

function void bank_burst(zam_tb_lines_t hot, int ops);
  for (int i = 0; i < ops; i++)
  void'(load_add(addr_of(hot[env.rng.below(hot.size())], 8 * env.rng.below(8)), env.rng.next()));
endfunction

// A request that stays queued behind the ones already pushed is accepted
// once this many acceptances have been seen.
function longint accept_mark();
  return env.home.accepted + longint'(env.home.queue.size()) + longint'(env.home.offering) + 1;
endfunction

// One cycle, noting when the ReadUnique of a line was accepted.
task step_watching(bit [41:0] line, inout longint read_at);
  step();
  if (read_at < 0 && (env.llc.read_pending(line) || env.llc.held.exists(line)))
    read_at = env.cycle - 1;
endtask

// Steps until the recall of a line has been accepted.
task wait_recall_accepted(bit [41:0] recalled, bit [41:0] fresh, inout longint read_at,
                          output longint accepted, output bit held);
  accepted = -1;
  for (int i = 0; accepted < 0; i++) begin
    step_watching(fresh, read_at);
    if (env.recall.open.exists(recalled)) begin
      accepted = env.recall.open[recalled].accepted;
      held = env.recall.open[recalled].held;
    end else if (i > 2000) fail("recall never accepted");
  end
endtask

task expect_recall_answers(longint back, longint absent, string what);
  expect_true(env.recall.answered_back == back && env.recall.answered_absent == absent, $sformatf(
              "%s: %0d written back and %0d not present, expected %0d and %0d",
              what,
              env.recall.answered_back,
              env.recall.answered_absent,
              back,
              absent
              ));
endtask

// RECALL OF A CHOSEN VICTIM
// Aims at a recall of V accepted between the victim choice and the readout.
// Seven ways wait on held fills, so the miss can only choose V, and bank
// traffic delays the readout. The recall follows the miss's acceptance by a
// growing distance, then a new op on V must wait for the answer. The new
// line's ReadUnique stands for the victim choice.
task test_recall_of_chosen_victim();
  zam_tb_lines_t hot = bank_lines();
  int covered = 0;
  warm(hot);
  env.llc.ack_delay = 40;
  for (int round = 0; round < 12; round++) begin
    int set = round % 12;
    bit [41:0] victim = line_in(set, 1600 + round);
    bit [41:0] fresh = line_in(set, 1620 + round);
    bit [41:0] filling[7];
    longint mark;
    longint read_at = -1;
    longint accepted;
    bit held;
    void'(send(random_op(victim, 0)));
    settle();
    for (int k = 0; k < 7; k++) begin
      filling[k] = line_in(set, 1640 + 8 * round + k);
      env.llc.hold_fill[filling[k]] = 1'b1;
      void'(send(random_op(filling[k], 0)));
    end
    step(40);
    bank_burst(hot, 24);
    mark = accept_mark();
    void'(send(random_op(fresh, 0)));
    bank_burst(hot, 40);
    while (env.home.accepted < mark) step_watching(fresh, read_at);
    for (int i = 0; i < round; i++) step_watching(fresh, read_at);
    env.recall.queue.push_back(victim);
    wait_recall_accepted(victim, fresh, read_at, accepted, held);
    step(1);
    void'(send(random_op(victim, 0)));
    step(60);
    foreach (filling[k]) env.llc.release_fill(env.cycle, filling[k]);
    settle();
    if (held && read_at >= 0 && read_at <= accepted) covered++;
    expect_recall_answers(longint'(round) + 1, 0, $sformatf(
                          "round %0d, recall accepted in cycle %0d, new line's ReadUnique in %0d",
                          round,
                          accepted,
                          read_at
                          ));
  end
  expect_true(covered > 0,
              "case not covered: no recall between the victim choice and the victim's write-back");
  finish(1'b1, $sformatf("12 victims recalled, %0d after the choice", covered), "");
endtask

// RECALL MEETING THE ACKNOWLEDGE
// Aims at a recall of an evicted line L accepted in the cycle of L's
// write-back acknowledge. In the first ten rounds the recall is offered in
// the cycle the LLC model presents the acknowledge, and at one and two
// cycles either side. In the last ten, four recalls with stalled responses
// fill the recall entries, L's recall waits on rcq, and rcs_ready is raised
// so that an entry frees near the acknowledge. Accepted no later than the
// acknowledge the recall must be answered written back, later not present.
task test_recall_meets_ack();
  longint back = 0;
  longint absent = 0;
  longint blocking = 0;
  int covered = 0;
  env.llc.ack_delay = 30;
  for (int round = 0; round < 20; round++) begin
    int set = round % 10;
    bit entries_full = round >= 10;
    int offset = entries_full ? round % 5 - 3 : round % 5 - 2;
    bit [41:0] line = line_in(set, 1000 + round);
    longint due = -1;
    longint ack_cycle = -1;
    longint accepted = -1;
    warm('{line});
    if (entries_full) begin
      zam_tb_lines_t blockers;
      for (int k = 0; k < 4; k++) blockers.push_back(line_in(12 + k, 1090 + round));
      warm(blockers);
      env.recall.rcs_ready_pct = 0;
      step(2);
      foreach (blockers[k]) env.recall.queue.push_back(blockers[k]);
      blocking += 4;
      for (int i = 0; env.recall.open.size() < 4; i++) begin
        step();
        if (i > 2000) fail("blocking recalls not accepted");
      end
    end
    for (int k = 0; k < 8; k++) void'(load_add(addr_of(line_in(set, 1010 + 8 * round + k), 0), 0));
    for (int wait_cycles = 0; due < 0; wait_cycles++) begin
      step();
      foreach (env.llc.acks[i]) if (env.llc.acks[i].line == line) due = env.llc.acks[i].due;
      if (wait_cycles > 4000) fail("case not covered: line not evicted");
    end
    if (entries_full) env.recall.queue.push_front(line);
    while (env.cycle < due - 1 + longint'(offset)) begin
      step();
      if (ack_cycle < 0 && !env.llc.wb_open.exists(line)) ack_cycle = env.cycle - 1;
    end
    if (entries_full) env.recall.rcs_ready_pct = 100;
    else env.recall.queue.push_front(line);
    for (int i = 0; accepted < 0 || ack_cycle < 0; i++) begin
      step();
      if (ack_cycle < 0 && !env.llc.wb_open.exists(line)) ack_cycle = env.cycle - 1;
      if (accepted < 0 && env.recall.open.exists(line)) accepted = env.recall.open[line].accepted;
      if (i > 4000) fail("recall of the evicted line never accepted");
    end
    if (accepted <= ack_cycle) back++;
    else absent++;
    if (accepted == ack_cycle) covered++;
    settle();
    expect_recall_answers(back + blocking, absent, $sformatf(
                          "round %0d, recall accepted in cycle %0d, acknowledge in cycle %0d",
                          round,
                          accepted,
                          ack_cycle
                          ));
  end
  expect_true(covered > 0, "case not covered: no recall accepted in its acknowledge cycle");
  finish(1'b1, $sformatf("%0d recalls, %0d in the acknowledge cycle", back + absent, covered), "");
endtask

// RECALL MEETING A VICTIM CHOICE
// Aims at a recall of L accepted in the cycle a held miss to L's set chooses
// L's way. Seven ways wait on held fills and L has a short queue, so the
// miss waits for L's last pass. The recall follows the miss's acceptance at
// a growing distance. An armed watch on L sees only failing compares after
// it, so the recall or the eviction is the first thing to wake it.
//
// The choice is not seen at the ports. The new line's ReadUnique is queued
// in the cycle of the choice, and here lrq is always ready and no other
// ReadUnique waits, so it is accepted at most ChoiceLead cycles after the
// choice. A recall accepted more than ChoiceLead cycles before that
// ReadUnique came before the choice and must wake with RECALL. One accepted
// no earlier than the ReadUnique came after it and must wake with EVICT.
// Between the two either reason is right.
task test_recall_meets_victim_choice();
  localparam longint ChoiceLead = 4;
  int close_calls = 0;
  int before_choice = 0;
  int in_window = 0;
  int after_choice = 0;
  int extra_writebacks = 0;
  int wrong_wakes = 0;
  string first_wrong = "";
  for (int round = 0; round < 20; round++) begin
    int set = round % 12;
    bit [41:0] resident = line_in(set, 1800 + round);
    bit [41:0] fresh = line_in(set, 1830 + round);
    bit [41:0] filling[7];
    bit [63:0] value;
    zam_tb_done_t armed;
    bit [1:0] reason;
    longint wake_cycle;
    int wakes;
    longint mark;
    longint read_at = -1;
    longint accepted;
    int writebacks;
    bit held;
    bit allowed;
    void'(send(random_op(resident, 0)));
    settle();
    read_word(addr_of(resident, 56), value);
    wait_done(wait_op(addr_of(resident, 56), 3, 128'(value)), armed);
    expect_true(armed.status == ZAM_ST_OK, $sformatf("round %0d: WAIT not armed", round));
    writebacks = env.llc.writebacks(resident);
    for (int k = 0; k < 7; k++) begin
      filling[k] = line_in(set, 1860 + 8 * round + k);
      env.llc.hold_fill[filling[k]] = 1'b1;
      void'(send(random_op(filling[k], 0)));
    end
    step(40);
    for (int i = 0; i < 3; i++)
    void'(send(
        make_op(
            ZAM_OP_COMPARE, 4'd0, ZAM_SIZE_8, addr_of(resident, 56), pick_value(3), 128'(~value))
    ));
    mark = accept_mark();
    void'(send(random_op(fresh, 0)));
    while (env.home.accepted < mark) step_watching(fresh, read_at);
    for (int i = 0; i < round; i++) step_watching(fresh, read_at);
    env.recall.queue.push_back(resident);
    wait_recall_accepted(resident, fresh, read_at, accepted, held);
    void'(send(random_op(fresh, 0)));
    for (int i = 0; i < 50; i++) step_watching(fresh, read_at);
    foreach (filling[k]) env.llc.release_fill(env.cycle, filling[k]);
    for (int i = 0; env.recall.open.exists(resident); i++) begin
      step_watching(fresh, read_at);
      if (i > 4000) fail($sformatf("round %0d: recall never answered", round));
    end
    for (int i = 0; read_at < 0; i++) begin
      step_watching(fresh, read_at);
      if (i > 4000) fail($sformatf("round %0d: no ReadUnique of the new line", round));
    end
    writebacks = env.llc.writebacks(resident) - writebacks;
    settle();
    if (read_at >= 0 && read_at - accepted <= 2 && accepted - read_at <= 2) close_calls++;
    expect_recall_answers(longint'(round) + 1, 0, $sformatf(
                          "round %0d, recall accepted in cycle %0d, new line's ReadUnique in %0d",
                          round,
                          accepted,
                          read_at
                          ));
    if (writebacks != 1) extra_writebacks++;
    wakes = count_wakes(armed, reason, wake_cycle);
    if (read_at - accepted > ChoiceLead) begin
      before_choice++;
      allowed = reason == ZAM_WAKE_RECALL;
    end else if (accepted >= read_at) begin
      after_choice++;
      allowed = reason == ZAM_WAKE_EVICT;
    end else begin
      in_window++;
      allowed = reason == ZAM_WAKE_RECALL || reason == ZAM_WAKE_EVICT;
    end
    if (wakes != 1 || !allowed) begin
      if (wrong_wakes == 0)
        first_wrong = $sformatf(
            "first in round %0d: %0d wakes, last reason %0d, recall accepted in cycle %0d, ReadUnique in %0d",
            round,
            wakes,
            reason,
            accepted,
            read_at
        );
      wrong_wakes++;
    end
  end
  expect_true(close_calls > 0,
              "case not covered: no recall within two cycles of the victim choice");
  $display("recall before the choice in %0d rounds, in the race window in %0d, after it in %0d",
           before_choice, in_window, after_choice);
  finish(extra_writebacks == 0 && wrong_wakes == 0, $sformatf(
         "20 recalls, %0d within two cycles of the victim choice (%0d before, %0d in the window, %0d after)",
         close_calls,
         before_choice,
         in_window,
         after_choice
         ), $sformatf(
         "%0d of 20 recalled lines not written back exactly once, %0d of 20 watchers not woken exactly once with the reason their order demands (%s)",
         extra_writebacks,
         wrong_wakes,
         first_wrong
         ));
endtask

// APPEND IN THE RECALL READOUT CYCLE
// Aims at an op on L reaching the append stage in the cycle the recall
// readout of L frees the way. L has an empty chain when it is recalled, and
// from a growing distance after the recall one op to it is offered every
// cycle until well after the answer.
task test_append_in_recall_readout_cycle();
  int count = 0;
  for (int round = 0; round < 12; round++) begin
    bit [41:0] line = line_in(round, 1200);
    warm('{line});
    env.recall.queue.push_back(line);
    step(round);
    for (int i = 0; i < 60; i++) begin
      void'(send(random_op(line, 0)));
      count++;
      step();
    end
    settle();
  end
  expect_recall_answers(12, 0, "recalls of lines with an empty chain");
  finish(1'b1, $sformatf("%0d ops across 12 recalls", count), "");
endtask

// NEW SLOT WAITS FOR THE RECALL RESPONSE
// One op on L, a recall in the cycle after the last beat and rcs_ready held
// low. A new op on L after the write-back acknowledge takes a new slot, and
// its ReadUnique must follow the rcs handshake.
task test_recall_new_slot_waits_response();
  for (int round = 0; round < 4; round++) begin
    bit [41:0] line = line_in(round + 4, 1300);
    longint answered = -1;
    longint read = -1;
    bit seen = 1'b0;
    env.recall.rcs_ready_pct = 0;
    env.recall.on_fill[line] = 1;
    void'(send(random_op(line, 0)));
    for (int wait_cycles = 0; !(seen && !env.llc.wb_open.exists(line)); wait_cycles++) begin
      step();
      if (env.llc.wb_open.exists(line)) seen = 1'b1;
      if (wait_cycles > 4000) fail("no write-back of the recalled line");
    end
    step(2 + round);
    void'(send(random_op(line, 0)));
    for (int i = 0; i < 20 + 10 * round; i++) begin
      step();
      if (env.llc.read_pending(line) || env.llc.held.exists(line))
        fail($sformatf("round %0d: ReadUnique of line 0x%011x before the rcs handshake", round, line
             ));
    end
    env.recall.rcs_ready_pct = 100;
    for (int wait_cycles = 0; read < 0; wait_cycles++) begin
      step();
      if (answered < 0 && !env.recall.open.exists(line)) answered = env.cycle - 1;
      if (read < 0 && (env.llc.read_pending(line) || env.llc.held.exists(line)))
        read = env.cycle - 1;
      if (wait_cycles > 4000) fail("the new op's ReadUnique never came");
    end
    expect_true(answered >= 0 && read >= answered, $sformatf(
                "round %0d: ReadUnique accepted in cycle %0d, rcs handshake in cycle %0d",
                round,
                read,
                answered
                ));
    settle();
  end
  expect_recall_answers(4, 0, "recalls after the last beat");
  finish(1'b1, "4 recalls", "");
endtask

// RECALL DURING FILL STAGING
// The fill of L replaces a victim while hits on other lines keep the bank
// ports busy, so the fill's writes may wait. The recall is offered in the
// cycle after L's last beat. L's write-back must carry L's data with its one
// op applied.
task test_recall_during_fill_staging();
  zam_tb_lines_t hot = bank_lines();
  warm(hot);
  env.llc.fill_min = 1;
  env.llc.fill_max = 2;
  env.llc.beat_gap_max = 0;
  for (int round = 0; round < 8; round++) begin
    int set = round;
    bit [41:0] line = line_in(set, 1410 + round);
    zam_tb_lines_t residents;
    bit [511:0] original;
    bit [511:0] want;
    bit [63:0] value = env.rng.next();
    int word = env.rng.below(8);
    for (int k = 0; k < 8; k++) residents.push_back(line_in(set, 1400 + 20 * round + k));
    warm(residents);
    original = env.llc.line_data(line);
    want = original;
    want[64*word+:64] = original[64*word+:64] + value;
    env.recall.on_fill[line] = 1;
    bank_burst(hot, 20);
    void'(load_add(addr_of(line, 8 * word), value));
    bank_burst(hot, 60);
    settle();
    expect_true(!env.llc.held.exists(line), $sformatf("round %0d: line not recalled", round));
    expect_true(env.llc.mem[line] == want, $sformatf(
                "round %0d: write-back of line 0x%011x carries 0x%0128x, expected 0x%0128x",
                round,
                line,
                env.llc.mem[line],
                want
                ));
  end
  expect_recall_answers(8, 0, "recalls after the last beat");
  finish(1'b1, "8 recalls during fill staging", "");
endtask
