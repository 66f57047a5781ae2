// RACE STORM
// Random traffic on a few hot lines that crowd one or two sets, so misses
// wait for victims and fills and write-backs never stop. Runs of same-word
// ops of one class can merge, and ops of other sizes and kinds land on the
// same words. The recall agent takes the hot lines back at random moments,
// also right after a last fill beat and while a write-back waits for its
// acknowledge. Fill latency, write-back acceptance, the response, event and
// recall response channels all stall at random. The scoreboard checks every
// response, write-back and event. The races are counted from the port models
// and the performance counters, and each count has a floor. Set-full holds
// vary most from seed to seed, so a phase on one set is followed by crowding
// of that set until PERF_SET_FULL_HOLD has its share of StormHoldTarget.
typedef struct {
  bit [41:0] line;
  longint    accepted;
  bit        held;              // the unit held the line
  int        ops_in_flight;     // accepted before the recall, not yet answered
  bit        near_op;           // an op to the line accepted within StormNear cycles
  bit        read_outstanding;  // ReadUnique of the line accepted, last beat not given
  longint    since_fill;        // cycles since the line's last fill beat, or -1
  bit        wb_unacked;        // write-back of the line not yet acknowledged
} storm_recall_t;

localparam longint StormNear = 3;
localparam int StormHoldTarget = 2400;  // set-full hold cycles due by the end of the traffic
localparam longint StormCrowdCycles = 2000;  // watchdog of one crowding
localparam int StormCrowdFill = 48;  // shortest fill while crowding, in cycles

storm_recall_t storm_recalls[$];
int storm_open[bit [41:0]];  // line to its record in storm_recalls
zam_tb_lines_t storm_pool;
bit storm_held[bit [41:0]];
longint storm_last_fill[bit [41:0]];
longint storm_last_accept[bit [41:0]];
int storm_wb_pct = 0;  // chance per cycle of a recall aimed at an unacknowledged write-back
int storm_on_fill_pct = 0;  // chance that a burst also asks for a recall after the next fill
longint storm_crowd_cycles = 0;

// HOT LINES
function zam_tb_lines_t storm_lines(int set, int count);
  zam_tb_lines_t lines;
  for (int k = 0; k < count; k++) lines.push_back(line_in(set, 4000 + k));
  return lines;
endfunction

// BURSTS
// Same word, size and class from different requesters, so consecutive
// members can join one group. Compare values and swap values come from a
// small set, so compares succeed as well as fail.
function void storm_merge_run(bit [41:0] line);
  int kind = env.rng.below(5);
  int size = env.rng.below(4);
  int length = 2 + env.rng.below(5);
  bit [3:0] extreme = 4'(ZAM_FN_SMAX + env.rng.below(4));
  bit [3:0] logic_func;
  bit [127:0] compare = 128'(env.rng.below(3));
  bit [47:0] addr;
  if (kind == 4 && env.rng.chance(30)) size = 4;
  addr = addr_of(line, env.rng.below(64 >> size) << size);
  for (int i = 0; i < length; i++) begin
    bit [3:0] opcode = env.rng.chance(60) ? ZAM_OP_LOAD : ZAM_OP_STORE;
    logic_func = 4'(ZAM_FN_CLR + env.rng.below(3));
    case (kind)
      0: void'(send(make_op(opcode, ZAM_FN_ADD, 3'(size), addr, pick_value(size))));
      1: void'(send(make_op(opcode, logic_func, 3'(size), addr, pick_value(size))));
      2: void'(send(make_op(opcode, extreme, 3'(size), addr, pick_value(size))));
      3: void'(send(make_op(ZAM_OP_SWAP, 4'd0, 3'(size), addr, 128'(env.rng.below(3)))));
      default:
      void'(send(make_op(ZAM_OP_COMPARE, 4'd0, 3'(size), addr, 128'(env.rng.below(3)), compare)));
    endcase
  end
endfunction

// Ops of every kind and size inside one 8-byte word, FP and 16-byte
// compares over it included.
function void storm_word_mix(bit [41:0] line);
  int word = env.rng.below(8);
  int length = 2 + env.rng.below(4);
  for (int i = 0; i < length; i++) begin
    int kind = env.rng.below(100);
    int size = env.rng.below(4);
    int fmt = env.rng.below(4);
    bit [3:0] opcode = env.rng.chance(60) ? ZAM_OP_LOAD : ZAM_OP_STORE;
    bit [3:0] func = 4'(env.rng.below(8));
    bit [127:0] operand;
    bit [127:0] compare = '0;
    int offset;
    if (kind < 10) begin
      size = fp_size(fmt);
      func = 4'(ZAM_FN_FADD + env.rng.below(3));
      operand = 128'(fp_special(fmt, env.rng.below(20)));
    end else if (kind < 35) begin
      if (kind < 20) size = 4;
      opcode  = ZAM_OP_COMPARE;
      operand = pick_value(size);
      compare = pick_value(size);
    end else if (kind < 50) begin
      opcode  = ZAM_OP_SWAP;
      operand = pick_value(size);
    end else begin
      operand = pick_value(size);
    end
    offset = size == 4 ? 16 * (word / 2) : 8 * word + (env.rng.below(8 >> size) << size);
    void'(send(make_op(opcode, func, 3'(size), addr_of(line, offset), operand, compare, 2'(fmt))));
  end
endfunction

// A swap of the expected value right in front, so the WAIT usually arms.
function void storm_wait(bit [41:0] line);
  int size = env.rng.below(4);
  bit [47:0] addr = addr_of(line, env.rng.below(64 >> size) << size);
  bit [127:0] value = pick_value(size);
  void'(send(make_op(ZAM_OP_SWAP, 4'd0, 3'(size), addr, value)));
  void'(send(make_op(ZAM_OP_WAIT, 4'd0, 3'(size), addr, '0, value)));
endfunction

function int storm_burst(bit [41:0] line);
  int first = label_next;
  int kind = env.rng.below(100);
  if (kind < 45) storm_merge_run(line);
  else if (kind < 70) storm_word_mix(line);
  else if (kind < 76) storm_wait(line);
  else for (int i = 0; i < 1 + env.rng.below(3); i++) void'(send(random_op(line)));
  if (env.rng.chance(storm_on_fill_pct) && !env.recall.on_fill.exists(line))
    env.recall.on_fill[line] = 1;
  return label_next - first;
endfunction

// AIMED RECALLS
// A line whose write-back is out but not acknowledged, so the recall
// crosses it.
function void storm_aim();
  if (env.recall.queue.size() > 0 || env.recall.rcq_valid || !env.rng.chance(storm_wb_pct)) return;
  foreach (env.llc.wb_open[line]) begin
    if (storm_held.exists(line) && env.recall.eligible(line)) begin
      env.recall.queue.push_back(line);
      return;
    end
  end
endfunction

// OBSERVATION
// One cycle, then what the port models saw in it. A recall is noted in the
// cycle after its acceptance, with the state of its line at the acceptance.
task storm_step();
  bit offered = env.home.offering;
  bit [41:0] offered_line = env.home.cur.addr[47:6];
  longint accepted = env.home.accepted;
  longint now;
  bit [41:0] answered[$];
  step();
  now = env.cycle - 1;

  if (offered && env.home.accepted != accepted) begin
    storm_last_accept[offered_line] = now;
    if (storm_open.exists(offered_line)) begin
      int r = storm_open[offered_line];
      if (now - storm_recalls[r].accepted <= StormNear) storm_recalls[r].near_op = 1'b1;
    end
  end

  foreach (storm_pool[i]) begin
    bit [41:0] line = storm_pool[i];
    bit held = env.llc.held.exists(line);
    if (held && !storm_held[line]) storm_last_fill[line] = now;
    storm_held[line] = held;
  end

  foreach (storm_open[line]) begin
    longint noted = storm_recalls[storm_open[line]].accepted;
    if (!env.recall.open.exists(line) || env.recall.open[line].accepted != noted)
      answered.push_back(line);
  end
  foreach (answered[i]) storm_open.delete(answered[i]);

  foreach (env.recall.open[line]) begin
    storm_recall_t r;
    if (storm_open.exists(line)) continue;
    r.line = line;
    r.accepted = env.recall.open[line].accepted;
    r.held = env.recall.open[line].held;
    r.ops_in_flight = 0;
    for (int t = 0; t < 4096; t++)
    if (env.home.txn_busy[t] && env.home.flight[t].op.addr[47:6] == line &&
        env.home.flight[t].accept_cycle < r.accepted)
      r.ops_in_flight++;
    r.near_op = storm_last_accept.exists(line) && r.accepted - storm_last_accept[line] <= StormNear;
    r.read_outstanding = env.llc.read_pending(line);
    r.since_fill = storm_last_fill.exists(line) ? r.accepted - storm_last_fill[line] : -1;
    r.wb_unacked = env.llc.wb_open.exists(line);
    storm_open[line] = storm_recalls.size();
    storm_recalls.push_back(r);
  end
endtask

// KNOBS
task storm_knobs();
  env.home.gap_pct = env.rng.below(20);
  env.rsp.ready_pct = 55 + env.rng.below(46);
  env.evt.ready_pct = 40 + env.rng.below(61);
  env.llc.lrq_ready_pct = 50 + env.rng.below(51);
  env.llc.fill_min = 1;
  env.llc.fill_max = 16 + env.rng.below(65);
  env.llc.beat_gap_max = env.rng.below(7);
  env.llc.lwr_ready_pct = 30 + env.rng.below(71);
  env.llc.ack_delay = 1 + env.rng.below(10);
  env.llc.ack_jitter = env.rng.below(41);
  env.recall.rcs_ready_pct = 20 + env.rng.below(81);
  env.recall.random_pct = 3 + env.rng.below(13);
  env.recall.external_pct = 30;
  storm_wb_pct = 5 + env.rng.below(20);
  storm_on_fill_pct = 5 + env.rng.below(20);
endtask

// TRAFFIC AND COUNTER READS
task storm_cycle(zam_tb_lines_t lines, inout int sent);
  if (env.home.queue.size() < 6) sent += storm_burst(lines[env.rng.below(lines.size())]);
  storm_aim();
  storm_step();
endtask

// Traffic goes on while the APB read is in progress.
task storm_read(bit [11:0] addr, zam_tb_lines_t lines, inout int sent, output bit [31:0] data);
  int ticket = env.apb.post(1'b0, addr, '0, 4'h0);
  while (env.apb.completed < ticket) storm_cycle(lines, sent);
  if (env.apb.slverr[ticket]) fail($sformatf("APB read of 0x%03x raised PSLVERR", addr));
  data = env.apb.rdata[ticket];
  env.apb.rdata.delete(ticket);
  env.apb.slverr.delete(ticket);
endtask

// CROWDING
// All 14 lines of the set and long fills keep its eight ways busy, so misses
// hold. Crowding stops once the hold count reaches due, or at the watchdog,
// in which case the floor check reports the shortfall.
task storm_crowd(zam_tb_lines_t lines, bit [31:0] due, inout int sent);
  longint start;
  bit [31:0] hold;
  storm_read(REG_PERF_SET_FULL_HOLD, lines, sent, hold);
  if (hold >= due) return;
  start = env.cycle;
  env.llc.fill_min = StormCrowdFill;
  if (env.llc.fill_max < StormCrowdFill) env.llc.fill_max = StormCrowdFill;
  while (hold < due && env.cycle - start < StormCrowdCycles)
    storm_read(REG_PERF_SET_FULL_HOLD, lines, sent, hold);
  storm_crowd_cycles += env.cycle - start;
endtask

function string storm_floor(string what, int seen, int floor);
  return seen >= floor ? "" : $sformatf(", %s %0d (floor %0d)", what, seen, floor);
endfunction

task test_race_storm();
  localparam int Phases = 24;
  localparam int PhaseOps = 2000;
  zam_tb_lines_t first_set = storm_lines(6, 14);
  zam_tb_lines_t second_set = storm_lines(13, 14);
  int line_ops = 0;
  int wakes[3] = '{0, 0, 0};
  int with_ops = 0;
  int ops_caught = 0;
  int near_op = 0;
  int read_outstanding = 0;
  int after_fill = 0;
  int crossing = 0;
  int held = 0;
  bit [31:0] ops;
  bit [31:0] passes;
  bit [31:0] merged;
  bit [31:0] set_full;
  bit [31:0] hold_due = 0;
  string figures;
  string missed;

  apb_write(REG_PERF_CLEAR, 32'h1);
  storm_pool = first_set;
  foreach (second_set[i]) storm_pool.push_back(second_set[i]);
  foreach (storm_pool[i]) storm_held[storm_pool[i]] = 1'b0;
  env.recall.pool = storm_pool;

  // TRAFFIC
  // A phase has 9 to 14 hot lines in one set, or 9 to 12 in each of two.
  // Crowding follows a phase on one set if holds are behind.
  for (int phase = 0; phase < Phases; phase++) begin
    zam_tb_lines_t active;
    int sent = 0;
    bit two_sets = phase % 2 == 1;
    int count = 9 + env.rng.below(two_sets ? 4 : 6);
    storm_knobs();
    for (int k = 0; k < count; k++) begin
      active.push_back(first_set[k]);
      if (two_sets) active.push_back(second_set[k]);
    end
    while (sent < PhaseOps) storm_cycle(active, sent);
    if (!two_sets) begin
      hold_due += StormHoldTarget / (Phases / 2);
      storm_crowd(first_set, hold_due, sent);
    end
  end

  // DRAIN
  env.recall.random_pct = 0;
  env.recall.on_fill.delete();
  storm_wb_pct = 0;
  for (int i = 0; env.home.busy() || env.recall.busy(); i++) begin
    storm_step();
    if (i > 200000) fail("traffic did not drain");
  end
  settle();

  // COUNTERS AGAINST THE PORT MODELS
  foreach (env.home.done[i]) line_ops += env.home.done[i].status != ZAM_ST_ILLEGAL;
  foreach (env.evt.events[i]) if (!env.evt.events[i].type_) wakes[env.evt.events[i].reason]++;
  apb_read(REG_PERF_OPS, ops);
  apb_read(REG_PERF_PASSES, passes);
  apb_read(REG_PERF_MERGED, merged);
  apb_read(REG_PERF_SET_FULL_HOLD, set_full);
  expect_true(ops == 32'(line_ops), $sformatf("PERF_OPS %0d, %0d ops accepted", ops, line_ops));
  expect_true(passes + merged == 32'(line_ops), $sformatf(
              "PERF_PASSES %0d plus PERF_MERGED %0d differs from %0d ops", passes, merged, line_ops
              ));
  apb_expect(REG_PERF_FILLS, 32'(env.llc.rus_accepted), "PERF_FILLS against ReadUniques accepted");
  apb_expect(REG_PERF_WRITE_BACKS, 32'(env.llc.wbs_seen),
             "PERF_WRITE_BACKS against write-backs seen");
  apb_expect(REG_PERF_RECALLS, 32'(env.recall.accepted), "PERF_RECALLS against recalls accepted");
  apb_expect(REG_PERF_WAKES, 32'(wakes[0] + wakes[1] + wakes[2]), "PERF_WAKES against wake events");
  expect_true(storm_recalls.size() == int'(env.recall.accepted), $sformatf(
              "%0d recalls noted, %0d accepted", storm_recalls.size(), env.recall.accepted));

  // RACES
  foreach (storm_recalls[i]) begin
    storm_recall_t r = storm_recalls[i];
    held += r.held;
    with_ops += r.ops_in_flight > 0;
    ops_caught += r.ops_in_flight;
    near_op += r.near_op;
    read_outstanding += r.read_outstanding;
    after_fill += r.since_fill >= 0 && r.since_fill <= StormNear;
    crossing += r.wb_unacked;
  end
  figures = $sformatf(
      {
        "%0d ops in %0d cycles, %0d recalls (%0d held, %0d written back, %0d not present), ",
        "%0d with ops in flight (%0d ops), %0d within %0d cycles of an op, ",
        "%0d with a ReadUnique outstanding, %0d within %0d cycles of the last fill beat, ",
        "%0d crossing a write-back, %0d merged, %0d set-full hold cycles (%0d crowding), ",
        "%0d fills, %0d write-backs, wakes %0d write %0d recall %0d evict"
      },
      line_ops,
      env.home.last_rsp - env.home.first_accept + 1,
      env.recall.accepted,
      held,
      env.recall.answered_back,
      env.recall.answered_absent,
      with_ops,
      ops_caught,
      near_op,
      StormNear,
      read_outstanding,
      after_fill,
      StormNear,
      crossing,
      merged,
      set_full,
      storm_crowd_cycles,
      env.llc.rus_accepted,
      env.llc.wbs_seen,
      wakes[0],
      wakes[1],
      wakes[2]
  );
  $display("race_storm: %s", figures);

  // FLOORS
  // About half of what seed 221 reached in its first run.
  missed = {
    storm_floor("recalls with ops in flight", with_ops, 1800),
    storm_floor("recalls near an op", near_op, 400),
    storm_floor("recalls with a ReadUnique outstanding", read_outstanding, 20),
    storm_floor("recalls right after a last fill beat", after_fill, 700),
    storm_floor("recalls crossing a write-back", crossing, 750),
    storm_floor("merged ops", int'(merged), 8000),
    storm_floor("set-full hold cycles", int'(set_full), 1200)
  };
  finish(missed == "", figures, {"races below their floors:", missed.substr(1, missed.len() - 1)});
endtask
