// INPUTS HELD INTO A RESET
// In the first cycle of each reset the models keep their offers, add every
// fill beat, acknowledge and recall they have pending, and raise every
// ready. The unit may take these transfers inside in that cycle, and its
// reset must discard them with the rest of its state. The reset lands in
// random traffic with evictions, fills and recalls under way. Nothing is
// sent for a while after it, so any valid output, a register away from its
// reset value or a raised irq_o shows state that survived. Traffic then
// resumes against the model, and the home node never reuses a transaction
// ID that was in flight at a reset.
task test_reset_inputs_held();
  localparam int Rounds = 10;
  zam_tb_lines_t lines = traffic_lines(120);
  bit [11:0] zero_regs[$] = '{
      REG_IRQ_STATUS,
      REG_ERRLOG_INFO,
      REG_ERRLOG_ADDR_LO,
      REG_ERRLOG_ADDR_HI,
      REG_ERRLOG_OVERFLOW,
      REG_CNT_ECC_SINGLE,
      REG_CNT_ILLEGAL,
      REG_CNT_BARRIER_ERR,
      REG_CNT_WATCH_FULL,
      REG_ECC_INJECT,
      REG_PERF_OPS,
      REG_PERF_PASSES,
      REG_PERF_MERGED,
      REG_PERF_FILLS,
      REG_PERF_WRITE_BACKS,
      REG_PERF_RECALLS,
      REG_PERF_WAKES,
      REG_PERF_RELEASES,
      REG_PERF_SET_FULL_HOLD
  };
  string figure = "";
  backpressure_knobs();
  env.recall.pool = lines;
  env.home.keep_log = 1'b0;
  env.hold_into_reset = 1'b1;

  for (int round = 0; round < Rounds; round++) begin
    int length = round % 3 == 0 ? 1 : 1 + env.rng.below(6);
    longint responded;
    int events;
    longint reads;
    longint writes;
    longint answers;
    longint outputs;
    bit [31:0] value;

    // Traffic, then registers away from reset
    random_traffic(lines, 3000);
    step(300 + env.rng.below(1200));
    apb_write(REG_IRQ_ENABLE, 32'h3F);
    apb_read(REG_PERF_OPS, value);
    expect_true(value != 0, "case not covered: PERF_OPS zero before the reset");

    // Reset
    env.recall.random_pct = 0;
    env.request_reset(length);
    step(1);
    expect_true(!env.home.busy(), "home node model still busy across reset");
    responded = env.home.responded;
    events = env.evt.events.size();
    reads = env.llc.rus_accepted;
    writes = env.llc.wbs_seen;
    answers = env.recall.answered_back + env.recall.answered_absent;
    outputs = env.output_valid_cycles;

    // Quiet after the reset
    step(length + 2);
    apb_expect(REG_ID, 32'h5A41_4D01, "ID after reset");
    apb_expect(REG_CTRL, 32'h1, "CTRL after reset");
    apb_expect(REG_STATUS, 32'h1, "STATUS after reset");
    apb_expect(REG_IRQ_ENABLE, 32'h1, "IRQ_ENABLE after reset");
    foreach (zero_regs[i]) apb_expect(zero_regs[i], 32'h0, "register after reset");
    expect_true(!env.irq, "irq_o high after reset");
    step(100);
    expect_true(
        env.output_valid_cycles == outputs, $sformatf(
        "%0d cycles with a valid output after a %0d-cycle reset with nothing sent since: %0d responses, %0d events, %0d ReadUniques, %0d write-backs, %0d recall responses",
        env.output_valid_cycles - outputs,
        length,
        env.home.responded - responded,
        env.evt.events.size() - events,
        env.llc.rus_accepted - reads,
        env.llc.wbs_seen - writes,
        env.recall.answered_back + env.recall.answered_absent - answers
        ));
    env.recall.random_pct = 2;
  end

  // Traffic after the last reset
  random_traffic(lines, 2000);
  wait_home_idle();
  env.recall.random_pct = 0;

  expect_true(env.first_reset_cycles == longint'(Rounds), $sformatf(
              "%0d first reset cycles seen at the ports, expected %0d",
              env.first_reset_cycles,
              Rounds
              ));
  expect_true(env.reset_with_flight == longint'(Rounds), $sformatf(
              "case not covered: only %0d of %0d resets met requests in flight",
              env.reset_with_flight,
              Rounds
              ));
  for (int i = 0; i < env.HeldInputs; i++) begin
    figure = {
      figure, $sformatf(" %s %0d/%0d", env.held_name(i), env.held_high[i], env.held_on[i])
    };
    expect_true(env.held_high[i] > 0, $sformatf(
                "case not covered: %s never high in the first cycle of a reset", env.held_name(i)));
  end
  finish(1'b1, $sformatf("%0d resets; inputs high in the first reset cycle, of them high before:%s", env.resets, figure),
         "");
endtask

// RESET AFTER AN APB SETUP PHASE
// An APB read of ID or a write of CTRL has its setup phase in the cycle
// before a one-cycle reset. One master keeps PSEL and raises PENABLE in the
// reset cycle, the other drops PSEL as rst_ni falls. The access must be
// discarded without a checker firing, and a read of ID set up in the first
// cycle after the reset must complete with one wait state. Half the cases
// land in random traffic, which resumes against the model after the reset.
task test_reset_after_apb_setup();
  zam_tb_lines_t lines = traffic_lines(40);
  int reached = 0;
  for (int index = 0; index < 8; index++) begin
    bit write = index[0];
    bit carry = index[1];
    bit busy = index[2];
    string what = $sformatf("%s with PSEL %s in the reset cycle%s", write ? "write of CTRL" : "read of ID",
                            carry ? "and PENABLE high" : "low", busy ? ", in traffic" : "");
    bit setup_seen;
    bit reset_pins_seen;
    int ticket;
    bit [31:0] value;

    // Setup phase in the cycle before the reset
    if (busy) random_traffic(lines, 400);
    step(busy ? 30 + env.rng.below(60) : 4);
    while (env.apb.queue.size() > 0 || env.apb.completed < env.apb.issued) step(1);
    env.apb.run_into_reset = carry;
    void'(env.apb.post(write, write ? REG_CTRL : REG_ID, 32'h0, write ? 4'h1 : 4'h0));
    step(1);
    setup_seen = env.apb.psel && !env.apb.penable && env.apb.pwrite == write;
    env.request_reset(1);
    step(1);
    reset_pins_seen = carry ? env.apb.psel && env.apb.penable : !env.apb.psel;
    expect_true(!env.drv.rst_n, $sformatf("%s: rst_ni not low in the cycle after the setup phase",
                                          what));

    // Read of ID set up in the first cycle after the reset
    ticket = env.apb.post(1'b0, REG_ID, 32'h0, 4'h0);
    step(4);
    expect_true(first_cycles_ok(1'b0, 1'b0), $sformatf(
                "%s: ports after the reset did not behave as specified", what));
    while (env.apb.completed < ticket) step(1);
    expect_true(ticket == 1 && env.apb.completed == 1, $sformatf(
                "%s: an APB access completed across the reset", what));
    expect_true(!env.apb.slverr[ticket] && env.apb.rdata[ticket] == 32'h5A41_4D01, $sformatf(
                "%s: read of ID after the reset returned 0x%08x with PSLVERR %0d",
                what,
                env.apb.rdata[ticket],
                env.apb.slverr[ticket]
                ));
    apb_read(REG_CTRL, value);
    expect_true(value == 32'h1, $sformatf("%s: CTRL reads 0x%08x after the reset, expected 0x1",
                                          what, value));
    if (setup_seen && reset_pins_seen) reached++;
    if (busy) begin
      random_traffic(lines, 300);
      wait_home_idle();
    end
  end
  env.apb.run_into_reset = 1'b0;
  finish(reached == 8, $sformatf("%0d resets after an APB setup phase", reached), $sformatf(
         "case not covered: %0d of 8 resets fell in the cycle after an APB setup phase", reached));
endtask
