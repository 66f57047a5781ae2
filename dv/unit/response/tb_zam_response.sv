// Self-checking testbench of the response unit against a behavioural model.
module tb_zam_response;
  import zam_pkg::*;

  localparam int unsigned SPLIT_LAT = ZAM_SPLIT_LAT;

  logic clk = 1'b0;
  logic rst_n = 1'b0;

  always #5 clk = ~clk;

  // DUT
  zam_meta_if entry_meta ();
  zam_result_if pass_result ();
  zam_split_if split ();
  zam_direct_rsp_if illegal ();
  zam_direct_rsp_if barrier ();
  zam_free_if free ();
  zam_evt_if release_evt ();
  zam_evt_if wake_evt ();

  logic                            rsp_valid;
  logic                            rsp_ready;
  logic      [      ZAM_TXN_W-1:0] rsp_txn_id;
  logic      [      ZAM_SRC_W-1:0] rsp_src_id;
  logic      [                3:0] rsp_status;
  logic      [      ZAM_RET_W-1:0] rsp_data;
  logic                            evt_valid;
  logic                            evt_ready;
  logic                            evt_type;
  logic      [      ZAM_SRC_W-1:0] evt_src_id;
  logic      [      ZAM_TXN_W-1:0] evt_txn_id;
  logic      [ZAM_LINE_ADDR_W-1:0] evt_addr;
  logic      [                1:0] evt_reason;
  logic      [  ZAM_BARRIER_W-1:0] evt_barrier;
  logic                            evt_generation;
  zam_perf_t                       perf;

  zam_response dut (
      .clk_i           (clk),
      .rst_ni          (rst_n),
      .entry_meta      (entry_meta),
      .pass_result     (pass_result),
      .split           (split),
      .illegal         (illegal),
      .barrier         (barrier),
      .free            (free),
      .release_evt     (release_evt),
      .wake_evt        (wake_evt),
      .rsp_valid_o     (rsp_valid),
      .rsp_ready_i     (rsp_ready),
      .rsp_txn_id_o    (rsp_txn_id),
      .rsp_src_id_o    (rsp_src_id),
      .rsp_status_o    (rsp_status),
      .rsp_data_o      (rsp_data),
      .evt_valid_o     (evt_valid),
      .evt_ready_i     (evt_ready),
      .evt_type_o      (evt_type),
      .evt_src_id_o    (evt_src_id),
      .evt_txn_id_o    (evt_txn_id),
      .evt_addr_o      (evt_addr),
      .evt_reason_o    (evt_reason),
      .evt_barrier_o   (evt_barrier),
      .evt_generation_o(evt_generation),
      .perf_o          (perf)
  );

  // MODEL STATE
  // Each allocated entry has a unique transaction number, so a response is
  // matched to its entry by the transaction and requester IDs alone.
  typedef enum int {
    ST_FREE,
    ST_ALLOCATED,
    ST_DISPATCHED,
    ST_ANSWERED
  } entry_state_e;

  entry_state_e state[ZAM_ENTRIES];
  logic [ZAM_TXN_W-1:0] txn_of[ZAM_ENTRIES];
  logic [ZAM_SRC_W-1:0] src_of[ZAM_ENTRIES];
  logic no_data_of[ZAM_ENTRIES];
  zam_value_t prefix_of[ZAM_ENTRIES];  // stored by the combiner model
  logic [3:0] status_of[ZAM_ENTRIES];
  zam_value_t expect_of[ZAM_ENTRIES];
  int head_of[ZAM_ENTRIES];
  int others_left[ZAM_ENTRIES];  // for heads, members not yet answered
  int entry_of_txn[int];

  int ready_list[$];  // allocated, waiting for dispatch
  zam_direct_rsp_t illegal_queue[$];
  zam_direct_rsp_t barrier_queue[$];
  zam_event_t release_queue[$];
  zam_event_t wake_queue[$];
  zam_event_t release_sent[$];
  zam_event_t wake_sent[$];

  int passed;
  int failed;
  int txn_counter;
  int responses;
  int split_requests;

  // knobs of the current phase
  int ready_percent;
  int evt_ready_percent;
  int meta_percent;
  int result_percent;
  int direct_percent;
  int max_members;
  bit allocate_enable;
  bit random_events;

  // split model pipeline
  logic split_valid_pipe[SPLIT_LAT];
  zam_value_t split_value_pipe[SPLIT_LAT];

  // free expected one cycle after a handshake
  logic free_expected;
  zam_entry_t free_expected_entry;
  logic wake_pulse_expected;  // wake accepted at the port in the last cycle
  logic release_pulse_expected;

  function automatic void check(input bit condition, input string message);
    if (condition) begin
      passed++;
    end else begin
      failed++;
      $display("%0t FAIL %s", $time, message);
    end
  endfunction

  // Return value of a member as the combiner would form it from its stored
  // prefix. Only consistency matters here, not the class arithmetic.
  function automatic zam_value_t split_value(input int entry, input zam_value_t old_value,
                                             input logic compare_equal);
    return old_value + prefix_of[entry] + zam_value_t'(compare_equal);
  endfunction

  function automatic zam_value_t expected_data(input int entry, input logic [3:0] status,
                                               input zam_value_t value);
    if ((status == ZAM_ST_OK && !no_data_of[entry]) || status == ZAM_ST_NOT_ARMED) begin
      return value;
    end
    return '0;
  endfunction

  function automatic logic [3:0] random_pass_status();
    int pick;
    pick = $urandom_range(0, 99);
    if (pick < 70) return ZAM_ST_OK;
    if (pick < 80) return ZAM_ST_NOT_ARMED;
    if (pick < 90) return ZAM_ST_POISON;
    return ZAM_ST_ECC;
  endfunction

  task automatic model_reset();
    for (int entry = 0; entry < ZAM_ENTRIES; entry++) begin
      state[entry] = ST_FREE;
      others_left[entry] = 0;
    end
    entry_of_txn.delete();
    ready_list.delete();
    illegal_queue.delete();
    barrier_queue.delete();
    release_queue.delete();
    wake_queue.delete();
    release_sent.delete();
    wake_sent.delete();
    for (int stage = 0; stage < SPLIT_LAT; stage++) begin
      split_valid_pipe[stage] = 1'b0;
    end
    free_expected = 1'b0;
    wake_pulse_expected = 1'b0;
    release_pulse_expected = 1'b0;
  endtask

  // DRIVERS
  // Inputs change after the falling edge and are sampled on the rising edge.
  task automatic drive_cycle();
    int free_entries[$];
    int entry;
    int members;
    zam_pass_result_t pass;

    // direct response or pass result from entries allocated in earlier cycles
    pass_result.valid = 1'b0;
    if (ready_list.size() != 0 && $urandom_range(0, 99) < direct_percent) begin
      entry = ready_list.pop_front();
      state[entry] = ST_DISPATCHED;
      head_of[entry] = -1;
      if ($urandom_range(0, 1) == 0) begin
        status_of[entry] = ZAM_ST_ILLEGAL;
        expect_of[entry] = '0;
        illegal_queue.push_back('{entry: zam_entry_t'(entry), status: ZAM_ST_ILLEGAL, data: '0});
      end else begin
        zam_value_t data;
        data = zam_value_t'($urandom_range(0, 8191));
        status_of[entry] = ($urandom_range(0, 3) == 0) ? ZAM_ST_BAR_ERR : ZAM_ST_OK;
        if (status_of[entry] != ZAM_ST_OK) begin
          data = '0;
        end
        expect_of[entry] = expected_data(entry, status_of[entry], data);
        barrier_queue.push_back('{entry: zam_entry_t'(entry),
                                status: zam_status_e'(status_of[entry]), data: data});
      end
    end else if (ready_list.size() != 0 && $urandom_range(0, 99) < result_percent) begin
      members = $urandom_range(1, max_members);
      if (members > ready_list.size()) begin
        members = ready_list.size();
      end
      pass = '0;
      pass.head = zam_entry_t'(ready_list[0]);
      pass.members.count_minus_one = ZAM_MEMBER_W'(members - 1);
      pass.status = zam_status_e'(random_pass_status());
      pass.old_value = {$urandom, $urandom, $urandom, $urandom};
      pass.compare_equal = 1'($urandom);
      for (int member = 0; member < members; member++) begin
        entry = ready_list.pop_front();
        if (member > 0) begin
          pass.members.others[member-1] = zam_entry_t'(entry);
        end
        state[entry] = ST_DISPATCHED;
        head_of[entry] = int'(pass.head);
        // Members merged behind the head meet the beat that the head's
        // double-bit error poisoned.
        status_of[entry] = (member > 0 && pass.status == ZAM_ST_ECC) ? ZAM_ST_POISON : pass.status;
        expect_of[entry] = expected_data(entry, status_of[entry],
                                         split_value(entry, pass.old_value, pass.compare_equal));
      end
      others_left[pass.head] = members - 1;
      pass_result.valid = 1'b1;
      pass_result.result = pass;
    end


    // metadata for a new entry
    entry_meta.valid = 1'b0;
    if (allocate_enable && $urandom_range(0, 99) < meta_percent) begin
      for (int index = 0; index < ZAM_ENTRIES; index++) begin
        if (state[index] == ST_FREE) begin
          free_entries.push_back(index);
        end
      end
      if (free_entries.size() != 0) begin
        entry = free_entries[$urandom_range(0, free_entries.size()-1)];
        txn_counter++;
        state[entry] = ST_ALLOCATED;
        txn_of[entry] = ZAM_TXN_W'(txn_counter);
        src_of[entry] = ZAM_SRC_W'($urandom);
        no_data_of[entry] = $urandom_range(0, 3) == 0;
        prefix_of[entry] = {$urandom, $urandom, $urandom, $urandom};
        entry_of_txn[int'({src_of[entry], txn_of[entry]})] = entry;
        entry_meta.valid = 1'b1;
        entry_meta.meta = '{
            entry: zam_entry_t'(entry),
            txn_id: txn_of[entry],
            src_id: src_of[entry],
            no_data: no_data_of[entry]
        };
        ready_list.push_back(entry);
      end
    end

    // direct sources hold their request until taken
    illegal.valid = illegal_queue.size() != 0;
    if (illegal.valid) begin
      illegal.rsp = illegal_queue[0];
    end
    barrier.valid = barrier_queue.size() != 0;
    if (barrier.valid) begin
      barrier.rsp = barrier_queue[0];
    end

    // event sources
    if (random_events && $urandom_range(0, 99) < 20) begin
      zam_event_t event_value;
      event_value = zam_event_t'({$urandom, $urandom, $urandom});
      event_value.kind = ZAM_EVT_RELEASE;
      release_queue.push_back(event_value);
    end
    if (random_events && $urandom_range(0, 99) < 30) begin
      zam_event_t event_value;
      event_value = zam_event_t'({$urandom, $urandom, $urandom});
      event_value.kind = ZAM_EVT_WAKE;
      wake_queue.push_back(event_value);
    end
    release_evt.valid = release_queue.size() != 0;
    if (release_evt.valid) begin
      release_evt.evt = release_queue[0];
    end
    wake_evt.valid = wake_queue.size() != 0;
    if (wake_evt.valid) begin
      wake_evt.evt = wake_queue[0];
    end

    // split model output
    split.rsp_valid = split_valid_pipe[SPLIT_LAT-1];
    split.rsp_value = split_value_pipe[SPLIT_LAT-1];

    rsp_ready = $urandom_range(0, 99) < ready_percent;
    evt_ready = $urandom_range(0, 99) < evt_ready_percent;
  endtask

  // MONITORS
  // Everything is sampled just before the rising edge, with the DUT outputs
  // settled for this cycle.
  task automatic sample_cycle();
    int entry;
    int key;
    zam_entry_t answered_entry;
    zam_event_t expected_event;

    // response port
    if (rsp_valid && rsp_ready) begin
      responses++;
      key = int'({rsp_src_id, rsp_txn_id});
      if (!entry_of_txn.exists(key)) begin
        check(1'b0, $sformatf("response for unknown src %0d txn %0d", rsp_src_id, rsp_txn_id));
      end else begin
        entry = entry_of_txn[key];
        check(state[entry] == ST_DISPATCHED, $sformatf(
              "entry %0d answered in state %0d", entry, state[entry]));
        check(rsp_status == status_of[entry], $sformatf(
              "entry %0d status %0d expected %0d", entry, rsp_status, status_of[entry]));
        check(rsp_data == expect_of[entry], $sformatf(
              "entry %0d data %h expected %h", entry, rsp_data, expect_of[entry]));
        if (head_of[entry] >= 0) begin
          if (head_of[entry] == entry) begin
            check(others_left[entry] == 0, $sformatf(
                  "head %0d answered with %0d members left", entry, others_left[entry]));
          end else begin
            others_left[head_of[entry]]--;
          end
        end
        state[entry] = ST_ANSWERED;
        entry_of_txn.delete(key);
        answered_entry = zam_entry_t'(entry);
      end
    end

    // entry release one cycle after the handshake
    check(free.valid == free_expected, "entry release timing");
    if (free.valid && free_expected) begin
      check(free.entry == free_expected_entry, "released entry");
      check(state[free.entry] == ST_ANSWERED, $sformatf("release of entry %0d", free.entry));
      state[free.entry] = ST_FREE;
    end
    free_expected = rsp_valid && rsp_ready;
    free_expected_entry = answered_entry;

    // direct sources
    if (illegal.valid && illegal.ready) begin
      void'(illegal_queue.pop_front());
    end
    if (barrier.valid && barrier.ready) begin
      void'(barrier_queue.pop_front());
    end

    // split model
    for (int stage = SPLIT_LAT - 1; stage > 0; stage--) begin
      split_valid_pipe[stage] = split_valid_pipe[stage-1];
      split_value_pipe[stage] = split_value_pipe[stage-1];
    end
    split_valid_pipe[0] = split.req_valid;
    if (split.req_valid) begin
      split_requests++;
      split_value_pipe[0] =
          split_value(int'(split.req_entry), split.req_old_value, split.req_compare_equal);
    end

    // events
    // The watch table frees entries on the wake pulse, so it is checked every cycle.
    check(perf.wakes == wake_pulse_expected, "wake acceptance pulse");
    check(perf.releases == release_pulse_expected, "release acceptance pulse");
    wake_pulse_expected = evt_valid && evt_ready && evt_type == ZAM_EVT_WAKE;
    release_pulse_expected = evt_valid && evt_ready && evt_type == ZAM_EVT_RELEASE;

    // The port holds one event, so a source event is taken exactly when the
    // port is empty or taken in this cycle, and otherwise stays in its source.
    check(!(release_evt.valid && wake_evt.ready), "wake taken while a release waits");
    check(
        (release_evt.valid && release_evt.ready) || (wake_evt.valid && wake_evt.ready)
          || (evt_valid && !evt_ready) || !(release_evt.valid || wake_evt.valid),
        "source event taken when the port frees");
    check(
        !((release_evt.valid && release_evt.ready) || (wake_evt.valid && wake_evt.ready))
          || !evt_valid || evt_ready,
        "source event kept while the port holds one");
    if (release_evt.valid && release_evt.ready) begin
      release_sent.push_back(release_queue.pop_front());
    end
    if (wake_evt.valid && wake_evt.ready) begin
      wake_sent.push_back(wake_queue.pop_front());
    end
    if (evt_valid && evt_ready) begin
      if (evt_type == ZAM_EVT_RELEASE) begin
        if (release_sent.size() == 0) begin
          check(1'b0, "release event without a source event");
        end else begin
          expected_event = release_sent.pop_front();
          check(
              evt_barrier == expected_event.barrier && evt_generation == expected_event.generation
                && evt_src_id == '0 && evt_txn_id == '0 && evt_addr == '0 && evt_reason == '0,
              "release event fields");
        end
      end else begin
        if (wake_sent.size() == 0) begin
          check(1'b0, "wake event without a source event");
        end else begin
          expected_event = wake_sent.pop_front();
          check(
              evt_src_id == expected_event.src_id && evt_txn_id == expected_event.txn_id
                && evt_addr == expected_event.line_addr && evt_reason == expected_event.reason
                && evt_barrier == '0 && evt_generation == 1'b0,
              "wake event fields");
        end
      end
    end
  endtask

  // A caller hands each cycle to one process and waits for it. Verilator then
  // inlines the cycle body once rather than at every call, which keeps its
  // C++ several times smaller and quicker to compile.
  bit cycle_wanted;

  task automatic run_cycles(input int cycles);
    repeat (cycles) begin
      cycle_wanted = 1'b1;
      wait (!cycle_wanted);
    end
  endtask

  always begin
    wait (cycle_wanted);
    @(negedge clk);
    if (rst_n) begin
      drive_cycle();
    end
    #4;
    if (rst_n) begin
      sample_cycle();
    end
    cycle_wanted = 1'b0;
  end

  task automatic apply_reset(input int cycles);
    @(negedge clk);
    rst_n = 1'b0;
    entry_meta.valid = 1'b0;
    pass_result.valid = 1'b0;
    illegal.valid = 1'b0;
    barrier.valid = 1'b0;
    release_evt.valid = 1'b0;
    wake_evt.valid = 1'b0;
    split.rsp_valid = 1'b0;
    rsp_ready = 1'b0;
    evt_ready = 1'b0;
    repeat (cycles) begin
      @(negedge clk);
      check(
          !rsp_valid && !evt_valid && !illegal.ready && !barrier.ready
            && !release_evt.ready && !wake_evt.ready,
          "quiet in reset");
    end
    model_reset();
    rst_n = 1'b1;
  endtask

  // Stop new work and let everything in flight leave.
  task automatic drain();
    allocate_enable = 1'b0;
    ready_percent = 100;
    evt_ready_percent = 100;
    direct_percent = 50;
    result_percent = 100;
    repeat (2000) begin
      run_cycles(1);
      if (ready_list.size() == 0 && illegal_queue.size() == 0 && barrier_queue.size() == 0
          && release_queue.size() == 0 && wake_queue.size() == 0) begin
        bit idle;
        idle = 1'b1;
        for (int entry = 0; entry < ZAM_ENTRIES; entry++) begin
          if (state[entry] != ST_FREE) begin
            idle = 1'b0;
          end
        end
        if (idle && release_sent.size() == 0 && wake_sent.size() == 0) begin
          break;
        end
      end
    end
    for (int entry = 0; entry < ZAM_ENTRIES; entry++) begin
      check(state[entry] == ST_FREE, $sformatf("entry %0d left in state %0d", entry, state[entry]));
    end
    check(release_sent.size() == 0 && wake_sent.size() == 0, "events left");
    allocate_enable = 1'b1;
  endtask

  // Events behind a stalled port stay in their sources, and a wake already
  // offered leaves ahead of a release that comes later.
  task automatic test_event_port();
    zam_event_t event_value;
    drain();
    random_events = 1'b0;
    set_phase(100, 0, 100, 0, 1);
    allocate_enable   = 1'b0;
    evt_ready_percent = 0;
    for (int index = 0; index < 2; index++) begin
      event_value = zam_event_t'({$urandom, $urandom, $urandom});
      event_value.kind = ZAM_EVT_RELEASE;
      release_queue.push_back(event_value);
    end
    event_value = zam_event_t'({$urandom, $urandom, $urandom});
    event_value.kind = ZAM_EVT_WAKE;
    wake_queue.push_back(event_value);
    run_cycles(10);
    check(release_queue.size() == 1 && wake_queue.size() == 1,
          "one event taken from the sources while the port is stalled");
    check(evt_valid && evt_type == ZAM_EVT_RELEASE, "release offered first");
    evt_ready_percent = 100;
    run_cycles(1);
    evt_ready_percent = 0;
    run_cycles(1);
    check(release_queue.size() == 0 && wake_queue.size() == 1, "second release follows");
    evt_ready_percent = 100;
    run_cycles(1);
    evt_ready_percent = 0;
    run_cycles(3);
    check(wake_queue.size() == 0 && evt_valid && evt_type == ZAM_EVT_WAKE, "wake offered");
    event_value = zam_event_t'({$urandom, $urandom, $urandom});
    event_value.kind = ZAM_EVT_RELEASE;
    release_queue.push_back(event_value);
    run_cycles(3);
    check(release_queue.size() == 1 && evt_type == ZAM_EVT_WAKE,
          "offered wake held ahead of a release");
    evt_ready_percent = 100;
    run_cycles(1);
    check(release_queue.size() == 0 && wake_sent.size() == 0, "offered wake left first");
    random_events = 1'b1;
    drain();
  endtask

  task automatic set_phase(input int ready, input int meta, input int result, input int direct,
                           input int members);
    ready_percent = ready;
    evt_ready_percent = ready;
    meta_percent = meta;
    result_percent = result;
    direct_percent = direct;
    max_members = members;
    allocate_enable = 1'b1;
  endtask

  initial begin
    int  seed;
    int  start_responses;
    real rate;

    if (!$value$plusargs("seed=%d", seed)) begin
      seed = 1;
    end
    void'($urandom(seed));
    passed = 0;
    failed = 0;
    txn_counter = 0;
    responses = 0;
    split_requests = 0;
    random_events = 1'b1;
    model_reset();
    set_phase(100, 100, 100, 0, 1);
    apply_reset(5);

    // single groups at full rate, one response per cycle
    set_phase(100, 100, 100, 0, 1);
    run_cycles(200);
    start_responses = responses;
    run_cycles(2000);
    rate = real'(responses - start_responses) / 2000.0;
    $display("single groups: %0.3f responses per cycle", rate);
    check(rate >= 0.95, "one response per cycle for single groups");
    drain();

    // merged groups at full rate
    set_phase(100, 100, 100, 0, 4);
    run_cycles(200);
    start_responses = responses;
    run_cycles(2000);
    rate = real'(responses - start_responses) / 2000.0;
    $display("merged groups: %0.3f responses per cycle", rate);
    check(rate >= 0.95, "one response per cycle for merged groups");
    drain();

    // random mix with backpressure and direct responses
    for (int round = 0; round < 6; round++) begin
      set_phase($urandom_range(20, 100), $urandom_range(30, 100), $urandom_range(30, 100),
                $urandom_range(0, 40), $urandom_range(1, 4));
      run_cycles(3000);
      if (round % 2 == 1) begin
        apply_reset($urandom_range(1, 4));
      end
    end
    drain();

    // merged groups with the response port dropping after one response, so
    // freed entries are reused while their groups are still being walked
    set_phase(50, 100, 100, 10, 4);
    for (int burst = 0; burst < 200; burst++) begin
      ready_percent = 100;
      run_cycles($urandom_range(1, 3));
      ready_percent = 0;
      run_cycles($urandom_range(1, 8));
    end
    drain();

    // reset in mid-traffic, then traffic in the first cycle after reset
    set_phase(80, 100, 100, 20, 4);
    run_cycles(500);
    apply_reset(3);
    run_cycles(1000);
    drain();

    test_event_port();

    check(split_requests > 0, "split requests seen");
    $display("%0d responses checked", responses);
    $display("%0d passed, %0d failed", passed, failed);
    if (failed != 0) begin
      $fatal(1);
    end
    $finish;
  end

endmodule
