// POISONED FILL PAIRS
// Fills are held until every ReadUnique of a round is out, then released in
// pairs. With the LLC model in its measuring mode the two fills of a pair
// share their cycles on the two lanes, so both poisoned last beats arrive
// together, and successive pairs follow two cycles apart. Every line takes
// exactly one op, so the log keeps the first poisoned fill and counts all
// later ones.
task test_poison_fill_pairs();
  int pairs[] = '{1, 1, 2, 4, 8, 16, 16};
  int total = 0;
  bit [41:0] first_pair[2];
  bit [31:0] info;
  bit [31:0] address;
  env.llc.measure = 1'b1;
  foreach (pairs[round]) begin
    zam_tb_lines_t lines;
    int labels[$];
    for (int k = 0; k < 2 * pairs[round]; k++) begin
      bit [41:0] line = line_in(k % 16, 2000 + 40 * round + k);
      env.llc.poison_line(env.cycle, line, 2'b10);
      env.llc.hold_fill[line] = 1'b1;
      lines.push_back(line);
      labels.push_back(load_add(addr_of(line, 8 * env.rng.below(8)), env.rng.next()));
    end
    for (int i = 0;; i++) begin
      int pending = 0;
      foreach (lines[k]) if (env.llc.read_pending(lines[k])) pending++;
      if (pending == lines.size()) break;
      if (i > 4000) fail($sformatf("round %0d: ReadUniques not all sent", round));
      step();
    end
    for (int k = 0; k < lines.size(); k += 2) begin
      env.llc.release_fill(env.cycle, lines[k]);
      env.llc.release_fill(env.cycle, lines[k+1]);
      step();
    end
    foreach (labels[k]) begin
      zam_tb_done_t d;
      wait_done(labels[k], d);
      expect_true(
          d.status == ZAM_ST_POISON, $sformatf(
          "round %0d: op on poisoned line 0x%011x answered status %0d", round, lines[k], d.status));
    end
    settle();
    if (round == 0) begin
      first_pair[0] = lines[0];
      first_pair[1] = lines[1];
    end
    total += lines.size();
    apb_expect(REG_ERRLOG_OVERFLOW, 32'(total - 1), $sformatf(
               "ERRLOG_OVERFLOW after %0d poisoned fills", total));
  end
  env.llc.measure = 1'b0;

  // LOG CONTENTS
  apb_read(REG_ERRLOG_INFO, info);
  expect_true(info[31] && info[2:0] == 3'd1, $sformatf(
              "ERRLOG_INFO 0x%08x after poisoned fills, expected VALID and kind 1", info));
  apb_read(REG_ERRLOG_ADDR_LO, address);
  expect_true(address == first_pair[0][31:0] || address == first_pair[1][31:0], $sformatf(
              "ERRLOG_ADDR_LO 0x%08x, expected a line of the first pair (0x%08x or 0x%08x)",
              address,
              first_pair[0][31:0],
              first_pair[1][31:0]
              ));
  apb_expect(REG_ERRLOG_ADDR_HI, 32'h0, "ERRLOG_ADDR_HI");
  apb_read(REG_IRQ_STATUS, info);
  expect_true(info[1], $sformatf("IRQ_STATUS 0x%08x, POISON not set", info));
  apb_write(REG_ERRLOG_CLEAR, 32'h1);
  apb_expect(REG_ERRLOG_INFO, 32'h0, "ERRLOG_INFO after ERRLOG_CLEAR");
  apb_expect(REG_ERRLOG_OVERFLOW, 32'h0, "ERRLOG_OVERFLOW after ERRLOG_CLEAR");
  finish(1'b1, $sformatf("%0d poisoned fills in %0d pairs", total, total / 2), "");
endtask

// WAKES BEHIND A STREAM OF STORE WAKES
// Eight lines carry 14 watches each. Stores to all eight wake 112 watchers
// while the event channel is ready for a share of the cycles that changes
// by round, and a watched line of another set is recalled or evicted in the
// middle of that stream. Every watcher must be woken once with its own
// reason. The line must leave while more than 8 store wakes are still to
// come, and the cycles from its write-back to its own wake are reported.
//
// A transaction ID is free again once its response is accepted, so two
// armed WAITs can share it. The watchers of one line therefore use distinct
// requesters, and a wake is matched on requester, ID and line.
task arm_watches(bit [41:0] line, int count, ref zam_tb_done_t armed[$]);
  bit [63:0] value;
  int labels[$];
  read_word(addr_of(line, 0), value);
  for (int i = 0; i < count; i++)
    labels.push_back(
        send(make_op(ZAM_OP_WAIT, 4'd0, ZAM_SIZE_8, addr_of(line, 0), '0, 128'(value), 2'd0, i)));
  foreach (labels[i]) begin
    zam_tb_done_t d;
    wait_done(labels[i], d);
    expect_true(d.status == ZAM_ST_OK, $sformatf("WAIT on line 0x%011x not armed", line));
    armed.push_back(d);
  end
endtask

task expect_wakes(zam_tb_done_t armed[$], bit [1:0] want, string what, output longint first,
                  output longint last);
  first = -1;
  last  = -1;
  foreach (armed[i]) begin
    bit [1:0] reason = '0;
    int wakes = 0;
    foreach (env.evt.events[k]) begin
      zam_tb_evt_t e = env.evt.events[k];
      if (!e.type_ && e.txn == armed[i].txn && e.src == armed[i].op.src &&
          e.line == armed[i].op.addr[47:6] && e.cycle > armed[i].accept_cycle) begin
        reason = e.reason;
        wakes++;
        if (first < 0 || e.cycle < first) first = e.cycle;
        if (e.cycle > last) last = e.cycle;
      end
    end
    expect_true(wakes == 1 && reason == want, $sformatf(
                "%s: watcher %0d of line 0x%011x woken %0d times, last reason %0d, expected once with %0d",
                what,
                i,
                armed[i].op.addr[47:6],
                wakes,
                reason,
                want
                ));
  end
endtask

task test_wake_behind_store_wakes();
  int ready_pct[] = '{50, 50, 100, 100, 90, 90, 75, 75};
  int wakes_seen = 0;
  int overlapped = 0;
  longint longest_hold = 0;
  int most_ahead = 0;
  foreach (ready_pct[round]) begin
    bit evict = round % 2 == 1;
    bit [41:0] target = line_in(evict ? 11 : 10, 2600 + round);
    zam_tb_lines_t busy_lines;
    zam_tb_lines_t filling;
    zam_tb_done_t store_watchers[$];
    zam_tb_done_t target_watchers[$];
    longint stores_first;
    longint stores_last;
    longint target_first;
    longint target_last;
    longint gone = -1;
    for (int k = 0; k < 8; k++) busy_lines.push_back(line_in(k, 2500 + 10 * round + k));
    warm(busy_lines);
    warm('{target});
    foreach (busy_lines[k]) arm_watches(busy_lines[k], 14, store_watchers);
    arm_watches(target, 2, target_watchers);
    if (evict) begin
      for (int k = 0; k < 7; k++) begin
        filling.push_back(line_in(11, 2700 + 10 * round + k));
        env.llc.hold_fill[filling[k]] = 1'b1;
        void'(load_add(addr_of(filling[k], 0), 64'd1));
      end
      step(40);
    end
    env.evt.ready_pct = ready_pct[round];

    // STORES AND THE COMPETING WAKE
    foreach (busy_lines[k])
    void'(send(make_op(ZAM_OP_STORE, ZAM_FN_ADD, ZAM_SIZE_8, addr_of(busy_lines[k], 0), 128'd1)));
    step(20 + 5 * round);
    if (evict) void'(load_add(addr_of(line_in(11, 2790 + round), 0), 64'd1));
    else env.recall.queue.push_back(target);
    for (int i = 0; i < 60; i++) begin
      step();
      if (gone < 0 && !env.llc.held.exists(target)) gone = env.cycle - 1;
    end
    foreach (filling[k]) env.llc.release_fill(env.cycle, filling[k]);
    settle();
    env.evt.ready_pct = 100;

    if (evict)
      expect_true(!env.llc.held.exists(target), "case not covered: watched line not evicted");
    expect_wakes(store_watchers, ZAM_WAKE_WRITE, $sformatf("round %0d, store wakes", round),
                 stores_first, stores_last);
    expect_wakes(target_watchers, evict ? ZAM_WAKE_EVICT : ZAM_WAKE_RECALL, $sformatf(
                 "round %0d, %s wakes", round, evict ? "eviction" : "recall"), target_first,
                 target_last);
    if (gone > stores_first && gone + 8 < stores_last) overlapped++;
    if (gone >= 0 && target_first - gone > longest_hold) longest_hold = target_first - gone;

    // STORE WAKES AHEAD OF THE LEAVE WAKE
    // The leave wake is marked within 18 cycles of the line leaving and then
    // drains first, so only one store wake a cycle until the mark, the three
    // rows of the output queue and its read stage can go ahead of it.
    if (gone >= 0) begin
      int ahead = 0;
      foreach (env.evt.events[k]) begin
        zam_tb_evt_t e = env.evt.events[k];
        if (!e.type_ && e.reason == ZAM_WAKE_WRITE && e.cycle > gone && e.cycle < target_first)
          ahead++;
      end
      if (ahead > most_ahead) most_ahead = ahead;
      expect_true(ahead <= 22, $sformatf(
                  "round %0d: %0d store wakes left between the line leaving and its %s wake",
                  round,
                  ahead,
                  evict ? "eviction" : "recall"
                  ));
    end
    wakes_seen += store_watchers.size() + target_watchers.size();
  end
  expect_true(overlapped > 0,
              "case not covered: no recalled or evicted line left inside a stream of store wakes");
  finish(1'b1, $sformatf(
         "%0d wakes in 4 recall and 4 eviction rounds, %0d inside the store stream, wake up to %0d cycles after the write-back, at most %0d store wakes ahead",
         wakes_seen,
         overlapped,
         longest_hold,
         most_ahead
         ), "");
endtask

// APB ADDRESSES AND STROBES
// An unaligned offset is not a register offset, so it must raise PSLVERR,
// read as zero and write nothing. Partial strobes must leave the unwritten
// bytes alone, also for the fields of ECC_INJECT and BARRIER_CLEAR.
task test_apb_unaligned_strobes();
  bit [11:0] registers[] = '{REG_ID, REG_CTRL, REG_IRQ_ENABLE, REG_ECC_INJECT, REG_BARRIER_CLEAR};
  bit [31:0] data;
  bit err;
  zam_tb_done_t d;
  int label;
  foreach (registers[i]) begin
    for (int offset = 1; offset < 4; offset++) begin
      bit [11:0] addr = registers[i] + 12'(offset);
      apb_access(1'b0, addr, '0, 4'h0, data, err);
      expect_true(err && data == 0, $sformatf(
                  "read of unaligned offset 0x%03x: PSLVERR %0d, data 0x%08x", addr, err, data));
      apb_access(1'b1, addr, 32'h0, 4'hf, data, err);
      expect_true(err, $sformatf("write to unaligned offset 0x%03x gave no PSLVERR", addr));
    end
  end
  apb_expect(REG_CTRL, 32'h1, "CTRL after writes of zero to unaligned offsets");
  apb_expect(REG_IRQ_ENABLE, 32'h1, "IRQ_ENABLE after writes of zero to unaligned offsets");
  apb_expect(REG_ECC_INJECT, 32'h0, "ECC_INJECT after writes to unaligned offsets");

  // ECC_INJECT FIELDS
  // ARM is never set here, because an armed injection would land in the
  // next pass.
  apb_write(REG_ECC_INJECT, 32'h0000_4702, 4'b0010);
  apb_expect(REG_ECC_INJECT, 32'h0000_4700, "ECC_INJECT after a write of byte 1 only");
  apb_write(REG_ECC_INJECT, 32'h0000_0002, 4'b0001);
  apb_expect(REG_ECC_INJECT, 32'h0000_4702, "ECC_INJECT after a write of byte 0 only");
  apb_write(REG_ECC_INJECT, 32'h0000_0500, 4'b1100);
  apb_expect(REG_ECC_INJECT, 32'h0000_4702, "ECC_INJECT after a write of bytes 3 and 2 only");
  apb_write(REG_ECC_INJECT, 32'h0000_0500, 4'b0010);
  apb_expect(REG_ECC_INJECT, 32'h0000_0502, "ECC_INJECT after a second write of byte 1");
  apb_write(REG_ECC_INJECT, 32'h0000_0000, 4'b0001);
  apb_expect(REG_ECC_INJECT, 32'h0000_0500, "ECC_INJECT after clearing DOUBLE");
  apb_write(REG_ECC_INJECT, 32'h0);
  apb_expect(REG_ECC_INJECT, 32'h0, "ECC_INJECT after a full write of zero");

  // CTRL AND IRQ_ENABLE BYTES
  apb_write(REG_CTRL, 32'h0, 4'b1110);
  apb_expect(REG_CTRL, 32'h1, "CTRL after a write of zero without byte 0");
  apb_write(REG_IRQ_ENABLE, 32'h0000_003F, 4'b1110);
  apb_expect(REG_IRQ_ENABLE, 32'h1, "IRQ_ENABLE after a write without byte 0");

  // BARRIER_CLEAR FIELDS
  // The full write names barrier 0, so the write with byte 0 low clears
  // barrier 0 whether the unwritten ID byte reads as zero or as its last
  // written value. Barrier 7 is named in the data and must keep its count.
  apb_write(REG_BARRIER_CLEAR, 32'h8000_0000);
  void'(barrier_arrive(0, 3, 1'b0));
  void'(barrier_arrive(7, 3, 1'b0));
  settle();
  apb_write(REG_BARRIER_CLEAR, 32'h8000_0007, 4'b1000);
  apb_write(REG_BARRIER_CLEAR, 32'h8000_0007, 4'b0001);
  apb_write(REG_BARRIER_CLEAR, 32'h8000_0007, 4'b0111);
  label = barrier_arrive(0, 3, 1'b0);
  wait_done(label, d);
  expect_true(d.status == ZAM_ST_OK && d.data[12:0] == 13'd0, $sformatf(
              "arrival at barrier 0 after its clear: status %0d, data 0x%04x, expected index 0",
              d.status,
              d.data[15:0]
              ));
  label = barrier_arrive(7, 3, 1'b0);
  wait_done(label, d);
  expect_true(d.status == ZAM_ST_OK && d.data[12:0] == 13'd1, $sformatf(
              "arrival at barrier 7 after clears without GO or ID: status %0d, data 0x%04x, expected index 1",
              d.status,
              d.data[15:0]
              ));
  apb_write(REG_BARRIER_CLEAR, 32'h8000_0007, 4'b1001);
  label = barrier_arrive(7, 3, 1'b0);
  wait_done(label, d);
  expect_true(d.status == ZAM_ST_OK && d.data[12:0] == 13'd0, $sformatf(
              "arrival at barrier 7 after its clear: status %0d, data 0x%04x, expected index 0",
              d.status,
              d.data[15:0]
              ));
  apb_write(REG_BARRIER_CLEAR, 32'h8000_0000);
  apb_write(REG_BARRIER_CLEAR, 32'h8000_0007);
  finish(1'b1, "15 unaligned offsets, ECC_INJECT and BARRIER_CLEAR strobes", "");
endtask

// MERGED MIN, MAX AND COMPARE GROUPS
// A run of k ops of one class between ops of another class can form a group
// of at most k members. Runs of one to four are sent back to back from 64
// requesters, so the line stays busy and the runs queue up.
function void send_minmax_runs(bit [41:0] line, bit [3:0] func, int size, int repeats);
  bit [47:0] addr = addr_of(line, env.rng.below(64 >> size) << size);
  int requester = 0;
  for (int r = 0; r < repeats; r++) begin
    for (int k = 1; k <= 4; k++) begin
      for (int m = 0; m < k; m++)
      void'(send(
          make_op(
              env.rng.chance(
                  50
              ) ? ZAM_OP_LOAD : ZAM_OP_STORE,
              func,
              3'(size),
              addr,
              pick_value(
                  size
              ),
              '0,
              2'd0,
              requester++)
      ));
      void'(send(
          make_op(ZAM_OP_LOAD, ZAM_FN_EOR, 3'(size), addr, pick_value(size), '0, 2'd0, requester++)
      ));
    end
  end
endfunction

// Each run starts from a swap. It writes the compare value, so the run has
// successes until one compare writes another value and the rest fail, or
// it writes a different value and the whole run fails.
function void send_compare_runs(bit [41:0] line, int size, int repeats);
  bit [47:0] addr = addr_of(line, env.rng.below(64 >> size) << size);
  bit [127:0] mask = (128'(1) << (8 << size)) - 1;
  int requester = 0;
  for (int r = 0; r < repeats; r++) begin
    for (int k = 1; k <= 4; k++) begin
      bit [127:0] compare = pick_value(size);
      bit [127:0] start = env.rng.chance(70) ? compare : (compare ^ 128'd1) & mask;
      void'(send(make_op(ZAM_OP_SWAP, 4'd0, 3'(size), addr, start, '0, 2'd0, requester++)));
      for (int m = 0; m < k; m++) begin
        bit [127:0] swap = m < k - 1 && env.rng.chance(60) ? compare : pick_value(size);
        void'(send(
            make_op(ZAM_OP_COMPARE, 4'd0, 3'(size), addr, swap, compare, 2'd0, requester++)
        ));
      end
    end
  end
endfunction

task test_merged_minmax_compare();
  bit [3:0] kinds[] = '{ZAM_FN_SMAX, ZAM_FN_SMIN, ZAM_FN_UMAX, ZAM_FN_UMIN};
  string names[] = '{"SMAX", "SMIN", "UMAX", "UMIN"};
  bit [31:0] merged_then;
  bit [31:0] merged_now;
  string figure = "";
  foreach (kinds[i]) begin
    bit [41:0] line = line_in(5, 2400 + i);
    warm('{line});
    apb_read(REG_PERF_MERGED, merged_then);
    for (int size = 0; size < 4; size++) send_minmax_runs(line, kinds[i], size, 12);
    wait_home_idle();
    apb_read(REG_PERF_MERGED, merged_now);
    expect_true(merged_now != merged_then, $sformatf("no %s op merged", names[i]));
    figure = {figure, $sformatf("%s %0d, ", names[i], merged_now - merged_then)};
  end
  for (int size = 0; size < 4; size++) begin
    bit [41:0] line = line_in(6, 2410 + size);
    warm('{line});
    apb_read(REG_PERF_MERGED, merged_then);
    send_compare_runs(line, size, 12);
    wait_home_idle();
    apb_read(REG_PERF_MERGED, merged_now);
    expect_true(merged_now != merged_then, $sformatf("no %0d-bit compare merged", 8 << size));
    figure = {
      figure,
      $sformatf("compare%0d %0d%s", 8 << size, merged_now - merged_then, size < 3 ? ", " : "")
    };
  end
  finish(1'b1, {"merged ops: ", figure}, "");
endtask
