// CYCLES OF INTEREST
// The boundary probes of zam_tb_coverage count them at the unit interfaces,
// which the tests cannot see from the ports.
typedef enum int {
  PROBE_ALLOC_LINE,  // append takes an op on the line allocated in the cycle before
  PROBE_ALLOC_SET,  // on another line of that line's set
  PROBE_EVICT_LINE,  // on the line whose way was allocated in the cycle before
  PROBE_RELEASE_REFILL_LOOKUP,  // on the line released with a refill in the cycle before
  PROBE_RELEASE_EMPTY_LOOKUP,  // on the line released without a refill in the cycle before
  PROBE_RELEASE_REFILL_APPEND,  // hit or link on a slot in the cycle of its release with refill
  PROBE_RELEASE_EMPTY_APPEND,  // hit on a slot in the cycle of its release without refill
  PROBE_REFILL_APPEND_NEXT,  // hit or link on a slot in the cycle after its release with refill
  PROBE_EMPTY_MISS_NEXT,  // new slot asked for the line in the cycle after a release without refill
  PROBE_FILL_CLEAN,  // both beats of a clean fill in consecutive cycles on one lane
  PROBE_FILL_POISON_FIRST,
  PROBE_FILL_POISON_SECOND,
  PROBE_FILL_POISON_BOTH,
  PROBE_FILL_PAIR_POISON,  // such fills end on both lanes in one cycle, at least one poisoned
  PROBE_FILL_STREAM_CHANGE,  // beat 0 right behind another fill's beat 1 on a lane, other poison
  PROBE_RESET_HANDOFF,  // rst_ni falls in the cycle of a recall write-back handoff
  PROBE_RESET_RELEASE,  // in the cycle after it, when the slot release is due
  PROBE_RESET_FIRST_BEAT,  // in the cycle after a beat 0 was accepted
  PROBE_RESET_LAST_BEAT,  // after a last beat
  PROBE_RESET_POISON_BEAT,  // after a poisoned beat
  PROBE_RESET_LAST_PAIR,  // after last beats on both lanes in one cycle
  PROBE_RESET_POP,  // in the cycle of a chain queue pop
  PROBE_RESET_AFTER_POP,  // in the cycle after a pop, with the next head valid
  PROBE_CASES
} probe_e;

static longint probe_hits[PROBE_CASES];

// Events of the current cycle, for tests that place a reset after them.
typedef enum int {
  MOVED_HANDOFF,
  MOVED_FIRST_BEAT,
  MOVED_LAST_BEAT,
  MOVED_LAST_PAIR,
  MOVED_POP,
  MOVED_EVENTS
} moved_e;

static bit moved_now[MOVED_EVENTS];

task wait_reads_out(zam_tb_lines_t lines, string what);
  for (int i = 0;; i++) begin
    int pending = 0;
    foreach (lines[k]) if (env.llc.read_pending(lines[k])) pending++;
    if (pending == lines.size()) return;
    if (i > 4000) fail($sformatf("%s: %0d of %0d ReadUniques sent", what, pending, lines.size()));
    step();
  end
endtask

function string probe_list(probe_e first, probe_e last);
  string text = "";
  for (int k = int'(first); k <= int'(last); k++) begin
    probe_e which = probe_e'(k);
    text = {text, k == int'(first) ? "" : ", ", $sformatf("%s %0d", which.name(), probe_hits[k])};
  end
  return text;
endfunction

// LOOKUP AFTER AN ALLOCATION OR A RELEASE
// Ops reach the first append stage in the cycle after their line's way was
// allocated, taken from it by an eviction, or released by a recall. Hits on
// the warm lines of sets 12 to 15 set the distance, which is swept so that
// some rounds land the op in exactly that cycle.
task test_lookup_after_alloc_release();
  zam_tb_lines_t hot = bank_lines();
  int ops = 0;
  warm(hot);

  // ALLOCATION
  // A miss on a new line, then ops on it and on another new line of its set.
  for (int round = 0; round < 24; round++) begin
    int set = round % 12;
    bit [41:0] fresh = line_in(set, 3000 + 2 * round);
    bit [41:0] other = line_in(set, 3001 + 2 * round);
    bit fresh_first = (round / 6) % 2 == 0;
    void'(send(random_op(fresh)));
    bank_burst(hot, round % 6);
    for (int k = 0; k < 4; k++) void'(send(random_op((k % 2 == 0) == fresh_first ? fresh : other)));
    ops += 5 + round % 6;
    settle();
  end

  // EVICTION
  // Seven ways of the set wait on held fills, so the miss can only take the
  // way of the resident line. Ops on the resident line follow it.
  for (int round = 0; round < 12; round++) begin
    int set = round % 12;
    bit [41:0] resident = line_in(set, 3100 + round);
    bit [41:0] fresh = line_in(set, 3120 + round);
    zam_tb_lines_t filling;
    zam_tb_done_t d;
    for (int k = 0; k < 7; k++) begin
      filling.push_back(line_in(set, 3140 + 8 * round + k));
      env.llc.hold_fill[filling[k]] = 1'b1;
      void'(send(random_op(filling[k], 0)));
    end
    wait_reads_out(filling, $sformatf("eviction round %0d", round));
    wait_done(load_add(addr_of(resident, 0), 64'd0), d);
    step(8);
    void'(send(random_op(fresh)));
    bank_burst(hot, round % 6);
    void'(send(random_op(resident)));
    void'(send(random_op(resident)));
    void'(send(random_op(fresh)));
    void'(send(random_op(resident)));
    ops += 16 + round % 6;
    step(60);
    foreach (filling[k]) env.llc.release_fill(env.cycle, filling[k]);
    settle();
  end

  // RELEASE
  // A line with a short queue is recalled 0 to 15 cycles after the queue, so
  // that the queue is still waiting or has issued, and a burst of ops on it
  // follows at the swept distance.
  for (int round = 0; round < 48; round++) begin
    bit [41:0] line = line_in(round % 12, 3300 + round);
    warm('{line});
    for (int i = 0; i < 3; i++) void'(send(random_op(line)));
    step(5 * (round / 12));
    env.recall.queue.push_back(line);
    step(round % 12);
    for (int i = 0; i < 4; i++) void'(send(random_op(line)));
    ops += 7;
    settle();
  end
  expect_recall_answers(48, 0, "recalls of held lines");

  $display("hits: %s", probe_list(PROBE_ALLOC_LINE, PROBE_RELEASE_EMPTY_LOOKUP));
  expect_true(probe_hits[PROBE_ALLOC_LINE] > 0,
              "case not covered: no op on a line in the cycle after its allocation");
  expect_true(
      probe_hits[PROBE_ALLOC_SET] > 0,
      "case not covered: no op on another line of the set in the cycle after an allocation");
  expect_true(
      probe_hits[PROBE_EVICT_LINE] > 0,
      "case not covered: no op on an evicted line in the cycle after its way was allocated");
  expect_true(probe_hits[PROBE_RELEASE_REFILL_LOOKUP] > 0,
              "case not covered: no op on a line in the cycle after its release with refill");
  expect_true(probe_hits[PROBE_RELEASE_EMPTY_LOOKUP] > 0,
              "case not covered: no op on a line in the cycle after its release without refill");
  finish(1'b1, $sformatf(
         "%0d ops, cycle after allocation: same line %0d, same set %0d, evicted line %0d, cycle after release: with refill %0d, without %0d",
         ops,
         probe_hits[PROBE_ALLOC_LINE],
         probe_hits[PROBE_ALLOC_SET],
         probe_hits[PROBE_EVICT_LINE],
         probe_hits[PROBE_RELEASE_REFILL_LOOKUP],
         probe_hits[PROBE_RELEASE_EMPTY_LOOKUP]
         ), "");
endtask

// RECALL RELEASE MEETING AN APPEND
// A line with a queue of adds is recalled, straight away or once the queue
// has issued, and two more adds follow at a swept distance, so that one of
// them appends in the cycle of the slot's release or in the cycle after.
// Both release outcomes must occur. Independently of the scoreboard, the
// line must end as its fill plus every operand once, and each recall must
// write back within 48 cycles.
task test_recall_release_append();
  int rounds = 128;
  int ops = 0;
  int reacquired = 0;
  int not_ok = 0;
  for (int round = 0; round < rounds; round++) begin
    bit [41:0] line = line_in(round % 12, 3500 + round);
    int lead = 3 * (round / 16);
    int offset = round % 16;
    int labels[$];
    bit [63:0] want[8];
    bit [511:0] image;
    longint fills;
    warm('{line});
    fills = env.llc.fills_given;
    image = env.llc.line_data(line);
    for (int w = 0; w < 8; w++) want[w] = image[64*w+:64];
    for (int i = 0; i < 3 + round % 4; i++) begin
      int word = env.rng.below(8);
      bit [63:0] operand = env.rng.next();
      want[word] += operand;
      labels.push_back(load_add(addr_of(line, 8 * word), operand));
    end
    step(lead);
    env.recall.queue.push_back(line);
    step(offset);
    for (int i = 0; i < 2; i++) begin
      int word = env.rng.below(8);
      bit [63:0] operand = env.rng.next();
      want[word] += operand;
      labels.push_back(load_add(addr_of(line, 8 * word), operand));
    end
    ops += labels.size();
    settle();
    if (env.llc.fills_given > fills) reacquired++;
    if (env.llc.held.exists(line)) begin
      env.recall.queue.push_back(line);
      settle();
    end
    foreach (labels[i]) begin
      zam_tb_done_t d;
      wait_done(labels[i], d);
      if (d.status != ZAM_ST_OK) not_ok++;
    end
    for (int w = 0; w < 8; w++)
    expect_true(env.llc.mem[line][64*w+:64] == want[w], $sformatf(
                "round %0d, recall %0d cycles after the queue, adds %0d cycles later: word %0d written back as 0x%016x, expected 0x%016x",
                round,
                lead,
                offset,
                w,
                env.llc.mem[line][64*w+:64],
                want[w]
                ));
  end
  expect_true(not_ok == 0, $sformatf("%0d adds answered with a status other than OK", not_ok));
  expect_true(
      env.recall.answered_absent == 0 && env.recall.latency_count == env.recall.answered_back,
      $sformatf(
      "%0d recalls answered not present, %0d of %0d written back without a timed write-back",
      env.recall.answered_absent,
      env.recall.answered_back - env.recall.latency_count,
      env.recall.answered_back
      ));
  expect_true(
      env.recall.latency_max <= 48, $sformatf(
      "recall to last write-back beat took up to %0d cycles, target 48", env.recall.latency_max));

  $display("hits: %s", probe_list(PROBE_RELEASE_REFILL_LOOKUP, PROBE_EMPTY_MISS_NEXT));
  expect_true(probe_hits[PROBE_RELEASE_REFILL_APPEND] > 0,
              "case not covered: no append in the cycle of a release with refill");
  expect_true(probe_hits[PROBE_RELEASE_EMPTY_APPEND] > 0,
              "case not covered: no hit in the cycle of a release without refill");
  expect_true(probe_hits[PROBE_REFILL_APPEND_NEXT] > 0,
              "case not covered: no append in the cycle after a release with refill");
  expect_true(
      probe_hits[PROBE_EMPTY_MISS_NEXT] > 0,
      "case not covered: no new slot asked for in the cycle after a release without refill");
  finish(1'b1, $sformatf(
         "%0d adds over %0d recalls (max %0d cycles), %0d rounds reacquired, release cycle: append with refill %0d, hit without refill %0d, cycle after: append with refill %0d, new slot without refill %0d",
         ops,
         env.recall.answered_back,
         env.recall.latency_max,
         reacquired,
         probe_hits[PROBE_RELEASE_REFILL_APPEND],
         probe_hits[PROBE_RELEASE_EMPTY_APPEND],
         probe_hits[PROBE_REFILL_APPEND_NEXT],
         probe_hits[PROBE_EMPTY_MISS_NEXT]
         ), "");
endtask

// FILL BEATS BACK TO BACK
// Fills of a round are held until all their ReadUniques are out and are
// then released so that the two beats of each come in consecutive cycles on
// one lane. In pairs the two lanes share their cycles, in a single stream
// one fill's beat 0 follows another's beat 1 on the same lane, and staggered
// fills alternate the lanes cycle by cycle. The lines are clean or poisoned
// in beat 0, beat 1 or both, while hits on warm lines and clean misses go
// on. After each round the log must hold the first poisoned fill and count
// every other one once, and recalls must write the poison back.
task test_fill_beats_back_to_back();
  zam_tb_lines_t hot = bank_lines();
  bit [1:0] patterns[4] = '{2'b00, 2'b01, 2'b10, 2'b11};
  int poisoned_total = 0;
  int fills_total = 0;
  longint recalls = 0;
  warm(hot);
  env.llc.fill_latency = 6;
  start_fill_watch();
  for (int round = 0; round < 18; round++) begin
    int mode = round % 3;
    zam_tb_lines_t lines;
    zam_tb_lines_t clean;
    bit [1:0] beats[$];
    int labels[$];
    int owner[$];
    int poisoned;
    int logged;
    for (int k = 0; k < 12; k++) begin
      bit [41:0] line = line_in(k, 4000 + 16 * round + k);
      bit [ 1:0] pattern = patterns[(k+round)%4];
      if (pattern != 2'b00) env.llc.poison_line(env.cycle, line, pattern);
      env.llc.hold_fill[line] = 1'b1;
      lines.push_back(line);
      beats.push_back(pattern);
      for (int i = 0; i < 3; i++) begin
        labels.push_back(send(random_op(line)));
        owner.push_back(k);
      end
    end
    wait_reads_out(lines, $sformatf("round %0d", round));

    // RELEASE
    for (int k = 0; k < 4; k++) clean.push_back(line_in(k, 4500 + 8 * round + k));
    foreach (clean[k]) begin
      labels.push_back(send(random_op(clean[k])));
      owner.push_back(-1 - k);
    end
    bank_burst(hot, 40);
    for (int k = 0; k < 12; k++) begin
      env.llc.release_fill(env.cycle, lines[k]);
      if (mode == 0 && k % 2 == 0) continue;
      step(mode == 2 ? 1 : 2);
    end
    bank_burst(hot, 20);

    // RESPONSES AND LOG
    foreach (labels[i]) begin
      bit [41:0] line = owner[i] >= 0 ? lines[owner[i]] : clean[-1-owner[i]];
      expect_status(labels[i], line, $sformatf("round %0d", round));
    end
    settle();
    check_errlog($sformatf("round %0d", round), poisoned, logged);
    poisoned_total += poisoned;

    // WRITE-BACK
    // Readouts of poisoned beats are not logged again.
    foreach (lines[k]) env.recall.queue.push_back(lines[k]);
    recalls += longint'(lines.size());
    settle();
    foreach (lines[k])
    expect_true(!env.llc.held.exists(lines[k]) && env.llc.mem_poison[lines[k]] == beats[k],
                $sformatf(
                "round %0d: line 0x%011x written back with poison %b, expected %b",
                round,
                lines[k],
                env.llc.mem_poison[lines[k]],
                beats[k]
                ));
    check_errlog($sformatf("round %0d recalls", round), poisoned, logged);
    expect_true(poisoned == 0, $sformatf(
                "round %0d: %0d poisoned fills during the recalls", round, poisoned));
  end
  env.llc.fill_latency = 0;
  check_fill_watch();
  fills_total = fill_history.size();
  expect_recall_answers(recalls, 0, "recalls of the filled lines");

  $display("hits: %s", probe_list(PROBE_FILL_CLEAN, PROBE_FILL_STREAM_CHANGE));
  expect_true(probe_hits[PROBE_FILL_POISON_FIRST] > 0,
              "case not covered: no back-to-back fill poisoned in beat 0 only");
  expect_true(probe_hits[PROBE_FILL_POISON_SECOND] > 0,
              "case not covered: no back-to-back fill poisoned in beat 1 only");
  expect_true(probe_hits[PROBE_FILL_POISON_BOTH] > 0,
              "case not covered: no back-to-back fill poisoned in both beats");
  expect_true(probe_hits[PROBE_FILL_PAIR_POISON] > 0,
              "case not covered: no poisoned back-to-back fills ending on both lanes in one cycle");
  expect_true(
      probe_hits[PROBE_FILL_STREAM_CHANGE] > 0,
      "case not covered: no fill starting right behind another of other poison on one lane");
  finish(1'b1, $sformatf(
         "%0d fills, %0d poisoned, back to back on one lane: clean %0d, beat 0 poisoned %0d, beat 1 %0d, both %0d, on both lanes in one cycle with poison %0d, poison changing between fills on a lane %0d",
         fills_total,
         poisoned_total,
         probe_hits[PROBE_FILL_CLEAN],
         probe_hits[PROBE_FILL_POISON_FIRST],
         probe_hits[PROBE_FILL_POISON_SECOND],
         probe_hits[PROBE_FILL_POISON_BOTH],
         probe_hits[PROBE_FILL_PAIR_POISON],
         probe_hits[PROBE_FILL_STREAM_CHANGE]
         ), "");
endtask

// RESETS IN THE MOVED CYCLES
// Resets land in the cycles that the registered release, fill beat and head
// copy created: the handoff of a recall write-back and the cycle after it,
// the cycle after a fill beat, and the cycle after a chain queue pop. Each
// event is swept over offsets around it, and one-cycle and longer resets
// alternate. The home node never reuses a transaction ID that was in flight
// at a reset, and the LLC model stops owning the lines the unit held, so a
// response, wake or write-back from before a reset fails. After every reset
// a burst of ops, a recall of a line held before it and an APB read start in
// the first cycle. The recall must be answered not present, only lines asked
// for since the reset may be held, and the error log must stay empty.
longint moved_gap[int];  // distance from mark to event, by round shape
longint moved_hits[PROBE_CASES][2];  // by one-cycle and longer resets
longint moved_absent;

function string moved_case(probe_e which);
  case (which)
    PROBE_RESET_HANDOFF: return "handoff cycle";
    PROBE_RESET_RELEASE: return "release cycle";
    PROBE_RESET_FIRST_BEAT: return "after beat 0";
    PROBE_RESET_LAST_BEAT: return "after a last beat";
    PROBE_RESET_POISON_BEAT: return "after a poisoned beat";
    PROBE_RESET_LAST_PAIR: return "after last beats on both lanes";
    PROBE_RESET_POP: return "pop cycle";
    default: return "after a pop with an op behind";
  endcase
endfunction

// Takes rst_ni low offset cycles after the cycle of the next event of the
// kind. A request made at the falling edge of cycle c takes rst_ni low in
// c + 1. Offsets of one and more wait for the event itself, and smaller ones
// count from the mark with the distance last seen for the same shape.
task moved_reset(moved_e kind, int shape, longint mark, int offset, int length);
  if (offset >= 1) begin
    for (int i = 0; !moved_now[kind]; i++) begin
      if (i > 1000)
        fail($sformatf("%s not seen by cycle %0d, mark %0d", kind.name(), env.cycle, mark));
      step();
    end
    moved_gap[shape] = env.cycle - mark;
    step(offset - 1);
  end else begin
    longint due;
    if (!moved_gap.exists(shape)) fail($sformatf("no distance known for shape %0d", shape));
    due = mark + moved_gap[shape] + longint'(offset) - 1;
    if (env.cycle > due)
      fail($sformatf(
           "shape %0d: reset due in cycle %0d, already in cycle %0d", shape, due, env.cycle));
    while (env.cycle < due) step();
  end
  env.request_reset(length);
  step(1);
endtask

// First-cycle traffic: ops on four new lines of sets 8 and 9, the first two
// on one line, a recall of a line held before the reset and a read of ID.
// The new lines are held afterwards and carry the next round.
task moved_restart(int round, int length, bit [41:0] recalled, output zam_tb_lines_t lines);
  int order[8] = '{0, 0, 1, 2, 0, 3, 1, 2};
  int labels[$];
  zam_tb_done_t d;
  longint absent = env.recall.answered_absent;
  longint back = env.recall.answered_back;
  bit [31:0] value;
  int ticket;
  expect_true(!env.home.busy(), "home node model still busy across reset");
  env.llc.hold_fill.delete();
  lines.delete();
  for (int k = 0; k < 4; k++) lines.push_back(line_in(8 + k / 2, 7000 + 4 * round + k));
  foreach (order[i]) labels.push_back(send(random_op(lines[order[i]])));
  expect_true(env.recall.eligible(recalled), $sformatf(
              "round %0d: line 0x%011x held before the reset cannot be recalled", round, recalled));
  env.recall.queue.push_front(recalled);
  ticket = env.apb.post(1'b0, REG_ID, '0, 4'h0);
  step(length + 3);

  expect_true(first_cycles_ok(1'b1, 1'b1), $sformatf(
              "round %0d: ports after a %0d-cycle reset did not behave as specified", round, length
              ));
  wait_done(labels[0], d);
  expect_true(d.accept_cycle == env.first_cycle + 1, $sformatf(
              "round %0d: request offered in the first cycle after a %0d-cycle reset accepted in cycle %0d, first cycle %0d",
              round,
              length,
              d.accept_cycle,
              env.first_cycle
              ));
  while (env.apb.completed < ticket) step(1);
  expect_true(env.apb.rdata[ticket] == 32'h5A41_4D01 && !env.apb.slverr[ticket], $sformatf(
              "round %0d: APB read of ID started in the first cycle returned 0x%08x",
              round,
              env.apb.rdata[ticket]
              ));
  settle();

  // nothing kept from before the reset
  expect_true(env.recall.answered_absent == absent + 1 && env.recall.answered_back == back,
              $sformatf(
              "round %0d: recall of line 0x%011x after the reset: %0d written back, %0d not present",
              round,
              recalled,
              env.recall.answered_back - back,
              env.recall.answered_absent - absent
              ));
  moved_absent++;
  foreach (env.llc.held[line])
    expect_true(env.home.asked.exists(line), $sformatf(
                "round %0d: line 0x%011x held after the reset, no request asked for it", round, line
                ));
  apb_read(REG_ERRLOG_INFO, value);
  expect_true(value == 0, $sformatf(
              "round %0d: ERRLOG_INFO 0x%08x after the reset, no error since", round, value));
  apb_read(REG_IRQ_STATUS, value);
  expect_true(value == 0, $sformatf(
              "round %0d: IRQ_STATUS 0x%08x after the reset, no error since", round, value));
endtask

task moved_round(moved_e kind, int shape, longint mark, int offset, int round, bit [41:0] recalled,
                 inout zam_tb_lines_t resident);
  longint start[PROBE_CASES] = probe_hits;
  int longer = round % 2;
  int length = longer != 0 ? 2 + env.rng.below(5) : 1;
  moved_reset(kind, shape, mark, offset, length);
  moved_restart(round, length, recalled, resident);
  for (int k = PROBE_RESET_HANDOFF; k < PROBE_CASES; k++)
    moved_hits[k][longer] += probe_hits[k] - start[k];
endtask

task test_reset_in_moved_cycles();
  int offsets[8] = '{1, 1, 0, 0, 2, 2, -1, -1};
  int pop_offsets[10] = '{1, 1, 0, 0, 2, 2, -1, -1, 3, 3};
  bit [1:0] patterns[4] = '{2'b00, 2'b01, 2'b10, 2'b11};
  probe_e required[$] = '{
      PROBE_RESET_HANDOFF,
      PROBE_RESET_RELEASE,
      PROBE_RESET_FIRST_BEAT,
      PROBE_RESET_LAST_BEAT,
      PROBE_RESET_POISON_BEAT,
      PROBE_RESET_LAST_PAIR,
      PROBE_RESET_POP,
      PROBE_RESET_AFTER_POP
  };
  zam_tb_lines_t resident;
  string figure = "";
  int round = 0;
  env.home.fence_on_reset = 1'b1;
  env.llc.fill_latency = 6;
  for (int k = 0; k < 4; k++) resident.push_back(line_in(8 + k / 2, 6900 + k));
  warm(resident);

  // RECALL RELEASE
  // The line is idle or has three adds queued, and adds on the other resident
  // lines go on around the recall.
  for (int i = 0; i < 32; i++, round++) begin
    int queued = (i / 8) % 2;
    bit [41:0] line = resident[0];
    if (queued != 0)
      for (int w = 0; w < 3; w++) void'(load_add(addr_of(line, 8 * w), env.rng.next()));
    for (int k = 1; k < 4; k++) void'(load_add(addr_of(resident[k], 8 * k), env.rng.next()));
    env.recall.queue.push_back(line);
    for (int t = 0; !env.recall.open.exists(line); t++) begin
      if (t > 1000)
        fail($sformatf("round %0d: recall of line 0x%011x never accepted", round, line));
      step();
    end
    moved_round(MOVED_HANDOFF, queued, env.recall.open[line].accepted, offsets[i%8], round, line,
                resident);
  end

  // FILL BEATS
  // Two new lines of sets 0 to 3 wait on held fills with two ops each. One
  // fill is released, for a reset after its beat 0 or its last beat, or both
  // are, for a reset after last beats on both lanes. Poison rotates over
  // the beats and the offsets.
  for (int i = 0; i < 72; i++, round++) begin
    int group = i / 8;
    int mode = group % 3;
    moved_e kind = mode == 0 ? MOVED_FIRST_BEAT : (mode == 1 ? MOVED_LAST_BEAT : MOVED_LAST_PAIR);
    zam_tb_lines_t lines;
    longint mark;
    lines.push_back(line_in(i % 4, 8000 + 2 * i));
    lines.push_back(line_in((i + 1) % 4, 8001 + 2 * i));
    foreach (lines[k]) begin
      bit [1:0] pattern = patterns[(i%8+group+2*k)%4];
      if (pattern != 2'b00) env.llc.poison_line(env.cycle, lines[k], pattern);
      env.llc.hold_fill[lines[k]] = 1'b1;
      for (int n = 0; n < 2; n++) void'(send(random_op(lines[k])));
    end
    wait_reads_out(lines, $sformatf("round %0d", round));
    for (int k = 0; k < 4; k++) void'(load_add(addr_of(resident[k], 8 * k), env.rng.next()));
    step(2);
    mark = env.cycle;
    env.llc.release_fill(env.cycle, lines[0]);
    if (mode == 2) env.llc.release_fill(env.cycle, lines[1]);
    moved_round(kind, 10 + mode, mark, offsets[i%8], round, resident[1], resident);
  end

  // CHAIN QUEUE POPS
  // Eight new lines of one set wait on held fills, so a ninth misses with
  // no way free and holds the append stage while six hits queue behind it.
  // One fill is then released, and the first pop comes once its way is
  // granted to the ninth line.
  for (int i = 0; i < 20; i++, round++) begin
    int set = 4 + i % 4;
    zam_tb_lines_t filling;
    longint mark;
    for (int k = 0; k < 8; k++) begin
      filling.push_back(line_in(set, 9000 + 16 * i + k));
      env.llc.hold_fill[filling[k]] = 1'b1;
      void'(load_add(addr_of(filling[k], 0), 64'd1));
    end
    wait_reads_out(filling, $sformatf("round %0d", round));
    void'(load_add(addr_of(line_in(set, 9008 + 16 * i), 0), 64'd1));
    for (int k = 0; k < 6; k++) void'(load_add(addr_of(resident[k%4], 8 * k), env.rng.next()));
    step(16);
    mark = env.cycle;
    env.llc.release_fill(env.cycle, filling[0]);
    moved_round(MOVED_POP, 20, mark, pop_offsets[i%10], round, resident[1], resident);
  end
  env.llc.fill_latency = 0;

  $display("hits: %s", probe_list(PROBE_RESET_HANDOFF, PROBE_RESET_AFTER_POP));
  foreach (required[i]) begin
    probe_e which = required[i];
    if (i > 0) figure = {figure, ", "};
    figure = {
      figure, $sformatf("%s %0d/%0d", moved_case(which), moved_hits[which][0], moved_hits[which][1])
    };
  end
  foreach (required[i]) begin
    probe_e which = required[i];
    for (int longer = 0; longer < 2; longer++)
    expect_true(moved_hits[which][longer] >= 2, $sformatf(
                "case not covered: reset %s reached %0d times with %s resets",
                moved_case(
                    which
                ),
                moved_hits[which][longer],
                longer != 0 ? "longer" : "one-cycle"
                ));
  end
  finish(1'b1, $sformatf(
         "%0d resets, %0d first-cycle recalls answered not present, reached with one-cycle/longer resets: %s",
         env.resets,
         moved_absent,
         figure
         ), "");
endtask
