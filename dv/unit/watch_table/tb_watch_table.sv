// Self-checking testbench of the watch table against a behavioural model.
module tb_watch_table;
  import zam_pkg::*;

  localparam int unsigned WATCHES = ZAM_WATCHES;
  localparam int unsigned ENTRIES = ZAM_ENTRIES;

  // CLOCK, RESET AND DUT
  logic clk = 1'b0;
  logic rst_n = 1'b0;
  bit   reset_request = 1'b1;

  always #5 clk = ~clk;

  zam_watch_if watch ();
  zam_free_if free ();
  zam_evt_if wake ();
  logic     err_valid;
  zam_err_t err;
  logic     wake_pulse;
  logic     wake_accepted = 1'b0;

  zam_watch_table dut (
      .clk_i          (clk),
      .rst_ni         (rst_n),
      .watch          (watch),
      .free           (free),
      .wake           (wake),
      .wake_accepted_i(wake_accepted),
      .err_valid_o    (err_valid),
      .err_o          (err),
      .wake_o         (wake_pulse)
  );

  // CHECK COUNTS
  int passed = 0;
  int failed = 0;
  longint cycle = 0;

  function automatic void check(bit ok, string what);
    if (ok) begin
      passed++;
    end else begin
      failed++;
      if (failed <= 20) $display("FAIL cycle %0d: %s", cycle, what);
    end
  endfunction

  // EVENT PORT STAND-IN
  // Like the event arbiter, it holds two events, takes a wake only while its
  // second row is free, and reports each wake accepted at the port one
  // cycle later.
  int port_queue[$];
  bit port_taken = 1'b0;
  int port_taken_key;
  int accepted_key;

  // MODEL
  // A watch lives from its arm until its wake is accepted at the event port.
  // It is keyed by its requester and transaction ID, which the stimulus
  // keeps unique.
  typedef struct {
    int               entry;
    zam_slot_t        slot;
    zam_line_addr_t   line_addr;
    longint           arm_cycle;
    bit               marked;
    zam_wake_reason_e reason;
    longint           mark_cycle;
    bit               freed;
    longint           free_cycle;
    bit               sent;
  } watch_t;

  watch_t         live            [int];
  int             live_by_entry   [ENTRIES];  // key of the armed WAIT awaiting its response, or -1
  zam_line_addr_t err_expected    [      $];
  int             woken = 0;
  int             refused = 0;
  int             armed_count = 0;
  int             marks = 0;
  int             reason_seen     [      3];
  int             pulse_count = 0;
  int             taken_count = 0;

  // Entry owners on the stimulus side: the WAIT whose response is still due.
  bit             entry_busy      [ENTRIES];
  longint         entry_due       [ENTRIES];

  function automatic void model_reset();
    live.delete();
    port_queue.delete();
    port_taken  = 1'b0;
    pulse_count = 0;
    taken_count = 0;
    err_expected.delete();
    for (int e = 0; e < ENTRIES; e++) begin
      live_by_entry[e] = -1;
      entry_busy[e] = 1'b0;
    end
  endfunction

  function automatic logic [ZAM_SLOTS-1:0] model_watched();
    logic [ZAM_SLOTS-1:0] watched;
    watched = '0;
    foreach (live[key]) begin
      if (!live[key].marked) watched[live[key].slot] = 1'b1;
    end
    return watched;
  endfunction

  // STIMULUS
  int        key_counter = 1;
  int        arm_pct = 30;
  int        mark_pct = 20;
  int        free_pct = 60;
  int        other_free_pct = 10;
  int        wake_ready_pct = 100;  // the event arbiter serving wakes, not releases
  int        port_ready_pct = 100;
  int        slot_span = 16;
  int        response_delay_max = 12;
  bit        force_arm = 1'b0;
  zam_slot_t force_arm_slot;
  bit        force_mark = 1'b0;
  zam_slot_t force_mark_slot;
  bit        no_free = 1'b0;
  bit        no_arm = 1'b0;
  bit        no_mark = 1'b0;
  bit        expect_first_arm = 1'b0;
  bit        wake_was_valid = 1'b0;
  bit        wake_was_taken = 1'b0;
  longint    wake_offer_cycle = 0;
  int        arm_key;

  function automatic int alloc_entry();
    int start;
    start = $urandom_range(ENTRIES - 1);
    for (int i = 0; i < ENTRIES; i++) begin
      int e;
      e = (start + i) % ENTRIES;
      if (!entry_busy[e]) return e;
    end
    return -1;
  endfunction

  function automatic zam_line_addr_t line_of(zam_slot_t slot, int key);
    return ZAM_LINE_ADDR_W'({key, slot});
  endfunction

  // CYCLE LOOP
  // Inputs change at the falling edge and are checked once the outputs have
  // settled for the coming edge.
  // A caller hands the cycle to one process and waits for it. Verilator then
  // inlines the cycle body once rather than at every call, which keeps its
  // C++ several times smaller and quicker to compile.
  bit cycle_wanted;

  task automatic run_cycle();
    cycle_wanted = 1'b1;
    wait (!cycle_wanted);
  endtask

  always begin
    wait (cycle_wanted);
    cycle_body();
    cycle_wanted = 1'b0;
  end

  task automatic cycle_body();
    int arm_entry;
    @(negedge clk);
    cycle++;
    rst_n = !reset_request;
    if (cycle > 400000) begin
      $display("FAIL watchdog");
      $display("%0d passed, %0d failed", passed, failed + 1);
      $fatal(1, "watchdog");
    end

    // Arm
    watch.arm_valid = 1'b0;
    watch.arm = '0;
    arm_entry = -1;
    if (force_arm || (!no_arm && $urandom_range(99) < arm_pct)) begin
      arm_entry = alloc_entry();
    end
    if (arm_entry >= 0) begin
      zam_slot_t slot;
      slot = force_arm ? force_arm_slot : zam_slot_t'($urandom_range(slot_span - 1) * 8 + 3);
      arm_key = key_counter++;
      watch.arm_valid = 1'b1;
      watch.arm = '{
          entry: ZAM_ENTRY_W'(arm_entry),
          slot: slot,
          line_addr: line_of(slot, arm_key),
          src_id: ZAM_SRC_W'(arm_key >> ZAM_TXN_W),
          txn_id: ZAM_TXN_W'(arm_key)
      };
    end
    force_arm = 1'b0;

    // Wake mark
    watch.wake_valid = 1'b0;
    watch.wake_slot = '0;
    watch.wake_reason = ZAM_WAKE_WRITE;
    if (force_mark || (!no_mark && $urandom_range(99) < mark_pct)) begin
      watch.wake_valid = 1'b1;
      watch.wake_slot = force_mark ? force_mark_slot :
          zam_slot_t'($urandom_range(slot_span - 1) * 8 + 3);
      watch.wake_reason = zam_wake_reason_e'($urandom_range(2));
    end
    force_mark = 1'b0;

    // Response frees, one per cycle like the response unit
    free.valid = 1'b0;
    free.entry = '0;
    if (!no_free && $urandom_range(99) < free_pct) begin
      int start;
      start = $urandom_range(ENTRIES - 1);
      for (int i = 0; i < ENTRIES; i++) begin
        int e;
        e = (start + i) % ENTRIES;
        if (entry_busy[e] && entry_due[e] <= cycle && !(watch.arm_valid && arm_entry == e)) begin
          free.valid = 1'b1;
          free.entry = ZAM_ENTRY_W'(e);
          break;
        end
      end
    end
    if (!free.valid && !no_free && $urandom_range(99) < other_free_pct) begin
      // Another unit's response frees an entry no WAIT holds.
      int e;
      e = $urandom_range(ENTRIES - 1);
      if (!entry_busy[e] && !(watch.arm_valid && arm_entry == e)) begin
        free.valid = 1'b1;
        free.entry = ZAM_ENTRY_W'(e);
      end
    end

    // Event port
    wake_accepted = rst_n && port_taken;
    accepted_key = port_taken_key;
    wake.ready = (port_queue.size() < 2) && ($urandom_range(99) < wake_ready_pct);
    port_taken = rst_n && (port_queue.size() != 0) && ($urandom_range(99) < port_ready_pct);
    if (port_taken) port_taken_key = port_queue.pop_front();

    #1;
    monitor();
  endtask

  task automatic monitor();
    int live_start;
    live_start = live.size();
    if (!rst_n) begin
      check(!watch.armed && !wake.valid, "outputs quiet in reset");
      wake_was_valid = 1'b0;
      return;
    end

    if (expect_first_arm) begin
      check(watch.arm_valid && watch.armed, "arm accepted in the first cycle after reset");
      expect_first_arm = 1'b0;
    end

    // Slot summary from the state woken_start this cycle's events
    begin
      logic [ZAM_SLOTS-1:0] want;
      want = model_watched();
      if (watch.slot_watched != want) begin
        check(1'b0, $sformatf("slot summary %032h, expected %032h", watch.slot_watched, want));
      end
    end

    // Wake counter pulse of the previous cycle
    if (wake_pulse) pulse_count++;

    // Error report of the previous cycle
    if (err_valid) begin
      check(err_expected.size() != 0, "unexpected watch error report");
      if (err_expected.size() != 0) begin
        zam_line_addr_t want;
        want = err_expected.pop_front();
        check(err.kind == ZAM_ERR_WATCH_FULL && err.line_addr == want, "watch-full report fields");
      end
    end else if (err_expected.size() != 0) begin
      check(1'b0, "missing watch-full report");
      err_expected.delete();
    end

    // Wake event
    if (wake.valid) begin
      int key;
      key = int'({wake.evt.src_id, wake.evt.txn_id});
      if (!wake_was_valid || wake_was_taken) wake_offer_cycle = cycle;
      check(wake.evt.kind == ZAM_EVT_WAKE && wake.evt.barrier == '0 && wake.evt.generation == 1'b0,
            "wake event fields");
      if (!live.exists(key)) begin
        check(1'b0, $sformatf("wake for unknown watch %0d", key));
      end else if (live[key].sent) begin
        check(1'b0, $sformatf("second wake for watch %0d", key));
      end else begin
        check(live[key].marked && live[key].mark_cycle < wake_offer_cycle, $sformatf(
              "watch %0d woken before its mark", key));
        check(live[key].freed && live[key].free_cycle < wake_offer_cycle, $sformatf(
              "watch %0d woken before its response", key));
        check(wake.evt.line_addr == live[key].line_addr, "wake line address");
        check(wake.evt.reason == live[key].reason, $sformatf(
              "watch %0d wake reason %0d, expected %0d", key, wake.evt.reason, live[key].reason));
        if (wake.ready) begin
          taken_count++;
          reason_seen[int'(wake.evt.reason)]++;
          live[key].sent = 1'b1;
          port_queue.push_back(key);
          woken++;
        end
      end
    end
    wake_was_valid = wake.valid;
    wake_was_taken = wake.valid && wake.ready;

    // Marks apply to watches armed in earlier cycles only
    if (watch.wake_valid) begin
      foreach (live[key]) begin
        if (live[key].slot == watch.wake_slot && !live[key].marked) begin
          live[key].marked = 1'b1;
          live[key].reason = watch.wake_reason;
          live[key].mark_cycle = cycle;
          marks++;
        end
      end
    end

    // Response accepted
    if (free.valid) begin
      int e;
      e = int'(free.entry);
      if (live_by_entry[e] >= 0) begin
        live[live_by_entry[e]].freed = 1'b1;
        live[live_by_entry[e]].free_cycle = cycle;
        live_by_entry[e] = -1;
      end
      entry_busy[e] = 1'b0;
    end

    // Arm
    // An entry freed by the acceptance pulse of this cycle is free from the
    // next, so the live count from the start of the cycle decides.
    check(watch.armed == (live_start < WATCHES), $sformatf(
          "armed %0b with %0d watches live", watch.armed, live_start));
    if (watch.arm_valid) begin
      int e;
      e = int'(watch.arm.entry);
      entry_busy[e] = 1'b1;
      entry_due[e] = cycle + 2 + $urandom_range(response_delay_max);
      if (watch.armed) begin
        live[arm_key] = '{
            e,
            watch.arm.slot,
            watch.arm.line_addr,
            cycle,
            1'b0,
            ZAM_WAKE_WRITE,
            0,
            1'b0,
            0,
            1'b0
        };
        live_by_entry[e] = arm_key;
        armed_count++;
      end else begin
        err_expected.push_back(watch.arm.line_addr);
        refused++;
      end
    end

    // Entry freed by the acceptance of its wake
    if (wake_accepted) begin
      check(live.exists(accepted_key) && live[accepted_key].sent, $sformatf(
            "acceptance for watch %0d, which has no wake out", accepted_key));
      live.delete(accepted_key);
    end
  endtask

  task automatic reset_unit(int cycles);
    reset_request = 1'b1;
    model_reset();
    repeat (cycles) run_cycle();
    reset_request = 1'b0;
  endtask

  // Marks every slot and frees every response so that all live watches wake.
  task automatic flush(int limit);
    int spins;
    int saved_free;
    saved_free = free_pct;
    no_arm = 1'b1;
    wake_ready_pct = 100;
    port_ready_pct = 100;
    for (int s = 0; s < ZAM_SLOTS; s++) begin
      force_mark = 1'b1;
      force_mark_slot = zam_slot_t'(s);
      run_cycle();
    end
    free_pct = 100;
    spins = 0;
    while ((live.size() != 0 || wake.valid || port_taken) && spins < limit) begin
      no_mark = 1'b1;
      run_cycle();
      spins++;
    end
    repeat (4) run_cycle();
    no_mark  = 1'b0;
    no_arm   = 1'b0;
    free_pct = saved_free;
    check(live.size() == 0, $sformatf("%0d watches never woken", live.size()));
    check(pulse_count == taken_count, $sformatf(
          "%0d wake counter pulses for %0d wakes", pulse_count, taken_count));
    check(!wake.valid && watch.slot_watched == '0, "table empty after flush");
  endtask

  // DIRECTED TESTS
  task automatic test_arm_and_wake_same_cycle();
    int woken_start;
    free_pct = 100;
    no_arm = 1'b1;
    no_mark = 1'b1;
    force_arm = 1'b1;
    force_arm_slot = 7'd9;
    run_cycle();
    // A second watch arms on the slot in the cycle that marks it.
    force_arm = 1'b1;
    force_arm_slot = 7'd9;
    force_mark = 1'b1;
    force_mark_slot = 7'd9;
    run_cycle();
    repeat (30) run_cycle();
    woken_start = woken;
    check(live.size() == 1, "watch armed with the mark is still live");
    check(watch.slot_watched[9], "slot still watched by the newer watch");
    force_mark = 1'b1;
    force_mark_slot = 7'd9;
    run_cycle();
    repeat (30) run_cycle();
    check(woken == woken_start + 1 && live.size() == 0, "newer watch woken by the next mark");
    free_pct = 60;
    no_arm   = 1'b0;
    no_mark  = 1'b0;
  endtask

  task automatic test_full_table();
    int refused_before;
    refused_before = refused;
    // Responses come back two cycles after each arm, so tracker entries
    // never run out while the table fills.
    no_arm = 1'b1;
    no_mark = 1'b1;
    free_pct = 100;
    other_free_pct = 0;
    response_delay_max = 0;
    for (int arms = 0; arms < int'(WATCHES) + 3; arms++) begin
      force_arm = 1'b1;
      force_arm_slot = zam_slot_t'((arms % 4) * 16 + 1);
      run_cycle();
    end
    repeat (4) run_cycle();
    check(refused - refused_before == 3, $sformatf(
          "three arms refused on a full table, saw %0d", refused - refused_before));
    check(live.size() == int'(WATCHES), "table holds 128 watches");
    check(!watch.armed, "armed low with the table full");

    // Marked and answered watches wake, after which an arm succeeds again.
    force_mark = 1'b1;
    force_mark_slot = 7'd1;
    run_cycle();
    repeat (40) run_cycle();
    check(watch.armed, "armed again after wakes");
    force_arm = 1'b1;
    force_arm_slot = 7'd2;
    run_cycle();
    no_mark = 1'b0;
    no_arm = 1'b0;
    other_free_pct = 10;
    free_pct = 60;
    response_delay_max = 12;
    flush(2000);
  endtask

  // With the event port stalled, every woken entry stays in use, and one
  // acceptance frees exactly one entry.
  task automatic test_entry_held_until_accepted();
    int refused_before;
    int woken_start;
    int spins;
    no_arm = 1'b1;
    no_mark = 1'b1;
    free_pct = 100;
    other_free_pct = 0;
    response_delay_max = 0;
    for (int arms = 0; arms < int'(WATCHES); arms++) begin
      force_arm = 1'b1;
      force_arm_slot = zam_slot_t'((arms % 2) * 32 + 5);
      run_cycle();
    end
    repeat (4) run_cycle();
    check(live.size() == int'(WATCHES) && !watch.armed, "table full before the wakes");

    // Wakes out, none accepted
    woken_start = woken;
    port_ready_pct = 0;
    wake_ready_pct = 100;
    force_mark = 1'b1;
    force_mark_slot = 7'd5;
    run_cycle();
    force_mark = 1'b1;
    force_mark_slot = 7'd37;
    run_cycle();
    repeat (40) run_cycle();
    check(port_queue.size() == 2 && woken - woken_start == 2, $sformatf(
          "%0d wakes wait at the stalled port, expected 2", port_queue.size()));
    check(!watch.armed, "no entry free while every wake waits at the port");
    refused_before = refused;
    force_arm = 1'b1;
    force_arm_slot = 7'd9;
    run_cycle();
    check(refused == refused_before + 1, "arm refused while every wake waits at the port");

    // One acceptance
    port_ready_pct = 100;
    run_cycle();
    port_ready_pct = 0;
    check(!watch.armed, "entry still in use in the cycle of the handshake");
    run_cycle();
    check(!watch.armed, "entry still in use in the cycle of the acceptance pulse");
    run_cycle();
    check(watch.armed, "entry free after one wake was accepted");
    force_arm = 1'b1;
    force_arm_slot = 7'd9;
    run_cycle();
    run_cycle();
    check(!watch.armed, "table full again after the freed entry was taken");

    // Release the rest
    spins = 0;
    port_ready_pct = 50;
    while (woken - woken_start < int'(WATCHES) && spins < 1000) begin
      run_cycle();
      spins++;
    end
    check(woken - woken_start == int'(WATCHES), "every marked watch woken once");
    port_ready_pct = 100;
    no_mark = 1'b0;
    no_arm = 1'b0;
    other_free_pct = 10;
    free_pct = 60;
    response_delay_max = 12;
    flush(2000);
  endtask

  task automatic test_wake_waits_for_response();
    int woken_start;
    no_arm = 1'b1;
    no_mark = 1'b1;
    no_free = 1'b1;
    force_arm = 1'b1;
    force_arm_slot = 7'd40;
    run_cycle();
    force_mark = 1'b1;
    force_mark_slot = 7'd40;
    run_cycle();
    woken_start = woken;
    repeat (50) run_cycle();
    check(woken == woken_start && !wake.valid, "no wake before the response is accepted");
    no_free  = 1'b0;
    free_pct = 100;
    repeat (20) run_cycle();
    check(woken == woken_start + 1, "wake follows the response");
    free_pct = 60;
    no_arm   = 1'b0;
    no_mark  = 1'b0;
  endtask

  task automatic test_reasons();
    no_arm  = 1'b1;
    no_mark = 1'b1;
    for (int r = 0; r < 3; r++) begin
      force_arm = 1'b1;
      force_arm_slot = zam_slot_t'(60 + r);
      run_cycle();
    end
    for (int r = 0; r < 3; r++) begin
      // The stimulus draws the reason, so mark until each slot has one.
      force_mark = 1'b1;
      force_mark_slot = zam_slot_t'(60 + r);
      run_cycle();
    end
    repeat (30) run_cycle();
    no_arm  = 1'b0;
    no_mark = 1'b0;
    for (int r = 0; r < 40; r++) begin
      force_arm = 1'b1;
      force_arm_slot = zam_slot_t'(60 + (r % 3));
      force_mark = 1'b1;
      force_mark_slot = zam_slot_t'(60 + ((r + 1) % 3));
      run_cycle();
    end
    flush(2000);
    check(reason_seen[0] != 0 && reason_seen[1] != 0 && reason_seen[2] != 0,
          "every wake reason seen");
  endtask

  task automatic test_drain_rate();
    longint start;
    int woken_start;
    // Fill the table, let every response through, then mark all at once.
    no_mark = 1'b1;
    arm_pct = 100;
    free_pct = 100;
    other_free_pct = 0;
    slot_span = 16;
    while (live.size() < int'(WATCHES)) run_cycle();
    no_arm = 1'b1;
    repeat (40) run_cycle();
    wake_ready_pct = 100;
    woken_start = woken;
    for (int s = 0; s < 16; s++) begin
      force_mark = 1'b1;
      force_mark_slot = zam_slot_t'(s * 8 + 3);
      run_cycle();
    end
    start = cycle - 16;
    while (live.size() != 0 && cycle < start + 1000) run_cycle();
    $display("wake drain: %0d wakes in %0d cycles", woken - woken_start, cycle - start);
    check(woken - woken_start == int'(WATCHES), "every watch woken once");
    check((cycle - start) <= int'(WATCHES) + 8, "wakes drain at one per cycle");
    no_arm = 1'b0;
    no_mark = 1'b0;
    arm_pct = 30;
    free_pct = 60;
    other_free_pct = 10;
  endtask

  task automatic random_phase(int cycles, bit with_reset);
    int reset_at;
    reset_at = with_reset ? $urandom_range(cycles / 4, 3 * cycles / 4) : -1;
    for (int i = 0; i < cycles; i++) begin
      if (i == reset_at) begin
        reset_unit(3);
        force_arm = 1'b1;
        force_arm_slot = 7'd3;
        expect_first_arm = 1'b1;
      end
      run_cycle();
    end
    flush(4000);
  endtask

  // MAIN
  initial begin
    int seed;
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    void'($urandom(seed));
    watch.arm_valid = 1'b0;
    watch.arm = '0;
    watch.wake_valid = 1'b0;
    watch.wake_slot = '0;
    watch.wake_reason = ZAM_WAKE_WRITE;
    free.valid = 1'b0;
    free.entry = '0;
    wake.ready = 1'b0;

    reset_unit(4);
    force_arm = 1'b1;
    force_arm_slot = 7'd3;
    expect_first_arm = 1'b1;
    run_cycle();
    flush(500);

    test_arm_and_wake_same_cycle();
    test_wake_waits_for_response();
    test_reasons();
    test_full_table();
    test_entry_held_until_accepted();
    test_drain_rate();

    // Light and heavy traffic, with wake and port backpressure
    arm_pct = 30;
    mark_pct = 10;
    wake_ready_pct = 70;
    port_ready_pct = 60;
    random_phase(6000, 1'b1);
    arm_pct = 80;
    mark_pct = 3;
    wake_ready_pct = 30;
    port_ready_pct = 20;
    slot_span = 4;
    random_phase(6000, 1'b0);
    arm_pct = 60;
    mark_pct = 30;
    wake_ready_pct = 90;
    port_ready_pct = 90;
    slot_span = 128 / 8;
    response_delay_max = 60;
    random_phase(6000, 1'b1);

    $display(
        "watches: %0d armed, %0d refused, %0d marked, %0d woken (write %0d, recall %0d, evict %0d)",
        armed_count, refused, marks, woken, reason_seen[0], reason_seen[1], reason_seen[2]);
    $display("%0d passed, %0d failed", passed, failed);
    if (failed != 0) $fatal(1, "watch table test failed");
    $finish;
  end

endmodule
