// DIRECTED: INTEGER FUNCTIONS
// Every function at every size in every byte lane, as AtomicLoad and as
// AtomicStore, spread over the words of two lines.
task test_directed_int();
  int labels[$];
  int count = 0;
  bit [41:0] lines[2] = '{line_in(1, 1), line_in(2, 1)};
  for (int opcode = 0; opcode < 2; opcode++)
    for (int func = 0; func < 8; func++)
      for (int size = 0; size < 4; size++)
        for (int lane = 0; lane < (8 >> size); lane++) begin
          int word = (func + lane + size) % 8;
          int offset = 8 * word + (lane << size);
          labels.push_back(send(
                           make_op(
                               4'(opcode),
                               4'(func),
                               3'(size),
                               addr_of(
                                   lines[opcode], offset
                               ),
                               pick_value(
                                   size))
                           ));
          count++;
        end
  settle();
  foreach (env.home.done[i]) begin
    zam_tb_done_t d = env.home.done[i];
    if (d.status != ZAM_ST_OK)
      fail($sformatf(
           "opcode %0d func %0d size %0d addr 0x%012x: status %0d, expected OK",
           d.op.opcode,
           d.op.func,
           d.op.size,
           d.op.addr,
           d.status
           ));
    if (d.op.opcode == ZAM_OP_STORE && d.data != 0)
      fail($sformatf(
           "AtomicStore func %0d size %0d: response data 0x%032x, expected zero",
           d.op.func,
           d.op.size,
           d.data
           ));
  end
  finish(env.home.done.size() == count, $sformatf("%0d ops", count), "missing responses");
endtask

// DIRECTED: SWAP
task test_directed_swap();
  int count = 0;
  bit [41:0] line = line_in(3, 1);
  for (int round = 0; round < 2; round++)
    for (int size = 0; size < 4; size++)
      for (int lane = 0; lane < (64 >> size); lane++) begin
        void'(send(
            make_op(
                ZAM_OP_SWAP,
                4'(env.rng.next()),
                3'(size),
                addr_of(
                    line, lane << size
                ),
                pick_value(
                    size))
        ));
        count++;
      end
  settle();
  foreach (env.home.done[i])
    if (env.home.done[i].status != ZAM_ST_OK)
      fail($sformatf(
           "AtomicSwap addr 0x%012x: status %0d", env.home.done[i].op.addr, env.home.done[i].status
           ));
  finish(1'b1, $sformatf("%0d ops", count), "");
endtask

// DIRECTED: COMPARE
// Per lane: a compare that very likely fails and returns the value, one with
// the value now known that must succeed, and one that must fail and return
// the swap value just written. One line per size keeps the lanes apart.
task test_directed_compare();
  bit [127:0] known[5][64];
  bit [127:0] compare[5][64];
  bit [127:0] swap[5][64];
  int labels[5][64];
  int count = 0;
  for (int phase = 0; phase < 3; phase++) begin
    for (int size = 0; size < 5; size++)
    for (int lane = 0; lane < (64 >> size); lane++) begin
      bit [127:0] mask = size == 4 ? '1 : (128'(1) << (8 << size)) - 1;
      swap[size][lane] = pick_value(size) & mask;
      case (phase)
        0: compare[size][lane] = {env.rng.next(), env.rng.next()} & mask;
        1: compare[size][lane] = known[size][lane];
        default: compare[size][lane] = known[size][lane] ^ 128'd1;
      endcase
      labels[size][lane] = send(
          make_op(
              ZAM_OP_COMPARE,
              4'(env.rng.next()),
              3'(size),
              addr_of(
                  line_in(4, size + 1), lane << size
              ),
              swap[size][lane],
              compare[size][lane])
      );
      count++;
    end
    settle();
    for (int size = 0; size < 5; size++)
    for (int lane = 0; lane < (64 >> size); lane++) begin
      zam_tb_done_t d = env.home.done[find_done(labels[size][lane])];
      if (d.status != ZAM_ST_OK)
        fail($sformatf("AtomicCompare size %0d lane %0d: status %0d", size, lane, d.status));
      if (phase > 0 && d.data != known[size][lane])
        fail($sformatf(
             "AtomicCompare size %0d lane %0d: returned 0x%032x, the line held 0x%032x",
             size,
             lane,
             d.data,
             known[size][lane]
             ));
      known[size][lane] = d.data == compare[size][lane] ? swap[size][lane] : d.data;
    end
  end
  finish(1'b1, $sformatf("%0d ops", count), "");
endtask

// DIRECTED: FP
// Each operand pair is set up with an AtomicSwap of the old value, then the
// FP operation runs on it.
task test_directed_fp();
  int count = 0;
  for (int fmt = 0; fmt < 4; fmt++) begin
    int size = fp_size(fmt);
    bit [41:0] line = line_in(5, fmt + 1);
    for (int func = 8; func < 11; func++)
    for (int a = 0; a < 16; a++)
    for (int b = 0; b < 16; b++) begin
      int lane = (a * 16 + b + func) % (64 >> size);
      bit [47:0] addr = addr_of(line, lane << size);
      void'(send(make_op(ZAM_OP_SWAP, 4'd0, 3'(size), addr, 128'(fp_special(fmt, a)))));
      void'(send(
          make_op(
              (a + b) % 5 == 0 ? ZAM_OP_STORE : ZAM_OP_LOAD,
              4'(func),
              3'(size),
              addr,
              128'(fp_special(
                  fmt, b
              )),
              '0,
              2'(fmt))
      ));
      count += 2;
    end
  end
  settle();
  foreach (env.home.done[i])
    if (env.home.done[i].status != ZAM_ST_OK)
      fail($sformatf(
           "opcode %0d func %0d fmt %0d addr 0x%012x: status %0d",
           env.home.done[i].op.opcode,
           env.home.done[i].op.func,
           env.home.done[i].op.fmt,
           env.home.done[i].op.addr,
           env.home.done[i].status
           ));
  finish(1'b1, $sformatf("%0d ops", count), "");
endtask

// DIRECTED: ILLEGAL REQUESTS
task test_directed_illegal();
  int count = 0;
  int legal_count = 0;
  bit [31:0] count_then;
  bit [31:0] count_now;
  bit [31:0] irq_status;
  bit [41:0] line = line_in(6, 1);
  apb_read(REG_CNT_ILLEGAL, count_then);
  for (int opcode = 6; opcode < 16; opcode++) begin
    void'(send(make_op(4'(opcode), 4'd0, ZAM_SIZE_8, addr_of(line, 8), pick_value(3))));
    count++;
  end
  for (int opcode = 0; opcode < 2; opcode++)
    for (int func = 11; func < 16; func++) begin
      void'(send(make_op(4'(opcode), 4'(func), ZAM_SIZE_4, addr_of(line, 4), pick_value(2))));
      count++;
    end
  for (int opcode = 0; opcode < 5; opcode++)
    for (int size = 4; size < 8; size++) begin
      if (opcode == int'(ZAM_OP_COMPARE) && size == 4) continue;
      void'(send(make_op(4'(opcode), 4'd0, 3'(size), addr_of(line, 0), pick_value(3))));
      count++;
    end
  for (int fmt = 0; fmt < 4; fmt++)
    for (int size = 0; size < 5; size++) begin
      if (size == fp_size(fmt)) continue;
      void'(send(
          make_op(
              ZAM_OP_LOAD,
              4'(8 + (size % 3)),
              3'(size),
              addr_of(
                  line, 0
              ),
              pick_value(
                  1
              ),
              '0,
              2'(fmt))
      ));
      count++;
    end
  for (int opcode = 0; opcode < 5; opcode++)
    for (int size = 1; size < 5; size++) begin
      if (size == 4 && opcode != int'(ZAM_OP_COMPARE)) continue;
      for (int offset = 1; offset < (1 << size); offset += (size > 2 ? 3 : 1)) begin
        void'(send(
            make_op(4'(opcode), 4'd0, 3'(size), addr_of(line, 16 + offset), pick_value(size))
        ));
        count++;
      end
    end
  // legal neighbours of the cases above
  void'(send(
      make_op(ZAM_OP_COMPARE, 4'd0, ZAM_SIZE_16, addr_of(line, 32), pick_value(4), pick_value(4))
  ));
  void'(send(
      make_op(ZAM_OP_LOAD, ZAM_FN_FADD, ZAM_SIZE_2, addr_of(line, 2), pick_value(1), '0, ZAM_BF16)
  ));
  legal_count = 2;
  settle();
  foreach (env.home.done[i]) begin
    zam_tb_done_t d = env.home.done[i];
    if (i >= count) continue;
    if (d.status != ZAM_ST_ILLEGAL || d.data != 0)
      fail($sformatf(
           "opcode %0d func %0d size %0d fmt %0d addr 0x%012x: status %0d data 0x%032x, expected ILLEGAL and zero",
           d.op.opcode,
           d.op.func,
           d.op.size,
           d.op.fmt,
           d.op.addr,
           d.status,
           d.data
           ));
  end
  apb_read(REG_CNT_ILLEGAL, count_now);
  if (count_now - count_then != count)
    fail($sformatf(
         "CNT_ILLEGAL moved by %0d for %0d illegal requests", count_now - count_then, count));
  apb_read(REG_IRQ_STATUS, irq_status);
  if (!irq_status[2]) fail("IRQ_STATUS.ILLEGAL not set after illegal requests");
  finish(env.home.done.size() == count + legal_count, $sformatf("%0d illegal", count),
         "missing responses");
endtask

// HOT COUNTER
task test_hot_counter();
  localparam int Ops = 20000;
  bit [47:0] addr = addr_of(line_in(9, 1), 24);
  longint cycles;
  real value;
  void'(load_add(addr, 64'd0));
  settle();
  env.home.clear_stats();
  env.home.keep_log = 1'b0;
  for (int i = 0; i < Ops; i++) void'(load_add(addr, env.rng.next(), i % 64));
  wait_home_idle();
  cycles = env.home.last_rsp - env.home.first_accept + 1;
  value  = real'(Ops) / real'(cycles);
  finish(value >= 0.95, $sformatf(
         "%s responses/cycle (%0d ops, %0d cycles)", rate(value), Ops, cycles), $sformatf(
         "%s responses per cycle, target 0.95 (%0d ops in %0d cycles)", rate(value), Ops, cycles));
endtask

// SCATTERED MIX
task test_scattered_mix();
  localparam int Ops = 20000;
  zam_tb_lines_t lines;
  longint cycles;
  real value;
  void'($value$plusargs("fp=%d", with_fp));
  for (int set = 0; set < 16; set++)
    for (int i = 0; i < 4; i++) lines.push_back(line_in(set, 16 + i));
  warm(lines);
  env.home.clear_stats();
  env.home.keep_log = 1'b0;
  wait_pct = 4;
  barrier_pct = 2;
  for (int i = 0; i < Ops; i++) void'(send(mixed_op(lines)));
  wait_home_idle();
  cycles = env.home.last_accept - env.home.first_accept + 1;
  value  = real'(Ops) / real'(cycles);
  finish(value >= 0.95, $sformatf("%s ops/cycle (%0d ops, %0d cycles)", rate(value), Ops, cycles),
         $sformatf(
         "%s accepted requests per cycle, target 0.95 (%0d ops in %0d cycles)",
         rate(
             value
         ),
         Ops,
         cycles
         ));
endtask

// MISS STREAM
task test_miss_stream();
  localparam int Ops = 4000;
  bit seen[bit [41:0]];
  longint cycles;
  real value;
  real reuse;
  bit [31:0] holds;
  bit [31:0] fills;
  env.llc.measure = 1'b1;
  apb_write(REG_PERF_CLEAR, 32'h1);
  env.home.clear_stats();
  env.llc.clear_stats();
  env.home.keep_log = 1'b0;
  for (int i = 0; i < Ops; i++) begin
    bit [41:0] line;
    do line = {2'b00, 40'(env.rng.next())}; while (seen.exists(line));
    seen[line] = 1'b1;
    void'(send(random_op(line, 0)));
  end
  wait_home_idle();
  cycles = env.home.last_accept - env.home.first_accept + 1;
  value  = real'(Ops) / real'(cycles);
  apb_read(REG_PERF_SET_FULL_HOLD, holds);
  apb_read(REG_PERF_FILLS, fills);
  reuse = env.llc.reuse_count > 0 ? real'(env.llc.reuse_sum) / real'(env.llc.reuse_count) : 0.0;
  $display(
      "miss_stream: %0d ops in %0d cycles, responses end at %0d, PERF_SET_FULL_HOLD %0d, PERF_FILLS %0d, ReadUniques %0d",
      Ops, cycles, env.home.last_rsp - env.home.first_accept + 1, holds, fills,
      env.llc.rus_accepted);
  $display(
      "miss_stream: MSHR reuse at saturation %0.2f cycles mean, %0d max, over %0d reuses; %0d cycles with 32 outstanding",
      reuse, env.llc.reuse_max, env.llc.reuse_count, env.llc.saturated_cycles);
  finish(value >= 0.75, $sformatf(
         "%s ops/cycle (%0d ops, %0d cycles), set_full_hold %0d, mshr_reuse %0.1f",
         rate(
             value
         ),
         Ops,
         cycles,
         holds,
         reuse
         ), $sformatf(
         "%s accepted requests per cycle, target 0.75 (%0d ops in %0d cycles, set_full_hold %0d, mshr_reuse %0.1f)",
         rate(
             value
         ),
         Ops,
         cycles,
         holds,
         reuse
         ));
endtask

// POISON
// Three lines with beat 0, beat 1 and both poisoned. Ops on them interleave
// with ops on clean lines. Eviction by eight new lines of the set carries
// the poison back, and a refill brings it in again.
task test_poison();
  bit [41:0] bad[3] = '{line_in(7, 1), line_in(8, 1), line_in(10, 1)};
  bit [1:0] beats[3] = '{2'b01, 2'b10, 2'b11};
  zam_tb_lines_t clean;
  bit is_bad[bit [41:0]];
  int count = 0;
  for (int i = 0; i < 6; i++) clean.push_back(line_in(11 + i % 4, 1 + i));
  for (int b = 0; b < 3; b++) begin
    env.llc.poison_line(env.cycle, bad[b], beats[b]);
    is_bad[bad[b]] = 1'b1;
  end
  for (int round = 0; round < 2; round++) begin
    env.home.clear_stats();
    for (int i = 0; i < 300; i++) begin
      bit [41:0] line = env.rng.chance(
          40
      ) ? bad[env.rng.below(
          3
      )] : clean[env.rng.below(
          clean.size()
      )];
      void'(send(random_op(line)));
      count++;
    end
    settle();
    foreach (env.home.done[i]) begin
      zam_tb_done_t d = env.home.done[i];
      bit [41:0] line = d.op.addr[47:6];
      if (is_bad[line] && (d.status != ZAM_ST_POISON || d.data != 0))
        fail($sformatf(
             "op on poisoned line 0x%011x answered status %0d data 0x%032x, expected POISON and zero",
             line,
             d.status,
             d.data
             ));
      if (!is_bad[line] && d.status != ZAM_ST_OK)
        fail($sformatf("op on clean line 0x%011x answered status %0d", line, d.status));
    end
    for (int b = 0; b < 3; b++)
    for (int k = 0; k < 8; k++)
    void'(load_add(addr_of(line_in(int'(set_of(bad[b])), 100 + 10 * round + k), 0), 0));
    settle();
    for (int b = 0; b < 3; b++) begin
      if (env.llc.held.exists(bad[b]))
        fail($sformatf("poisoned line 0x%011x not evicted by eight new lines of its set", bad[b]));
      if (env.llc.mem_poison[bad[b]] != beats[b])
        fail($sformatf(
             "write-back of line 0x%011x carried poison %b, expected %b",
             bad[b],
             env.llc.mem_poison[bad[b]],
             beats[b]
             ));
    end
  end
  finish(1'b1, $sformatf("%0d ops", count), "");
endtask

// POISON ERROR LOG
// The log keeps the first poisoned line. A second poisoned line is counted
// in ERRLOG_OVERFLOW.
task test_poison_errlog();
  bit [41:0] bad = line_in(12, 3);
  bit [41:0] later = line_in(13, 3);
  bit [31:0] info;
  zam_tb_done_t d;
  int label;
  env.llc.poison_line(env.cycle, bad, 2'b10);
  env.llc.poison_line(env.cycle, later, 2'b01);
  label = load_add(addr_of(bad, 40), 64'd1);
  wait_done(label, d);
  expect_true(d.status == ZAM_ST_POISON, $sformatf(
              "op on poisoned line answered status %0d", d.status));
  settle();
  apb_read(REG_ERRLOG_INFO, info);
  expect_true(info[31] && info[2:0] == 3'd1, $sformatf(
              "ERRLOG_INFO 0x%08x after a poisoned op, expected VALID and kind 1", info));
  apb_expect(REG_ERRLOG_ADDR_LO, bad[31:0], "ERRLOG_ADDR_LO");
  apb_expect(REG_ERRLOG_ADDR_HI, 32'(bad[41:32]), "ERRLOG_ADDR_HI");
  apb_expect(REG_ERRLOG_OVERFLOW, 32'd0, "ERRLOG_OVERFLOW after the first poisoned line");
  apb_read(REG_IRQ_STATUS, info);
  expect_true(info[1], $sformatf("IRQ_STATUS 0x%08x, POISON not set", info));
  expect_true(!env.irq, "irq_o high with only ECC_DOUBLE enabled");
  apb_write(REG_IRQ_ENABLE, 32'h3);
  step(2);
  expect_true(env.irq, "irq_o low with IRQ_STATUS.POISON set and enabled");
  label = load_add(addr_of(later, 0), 64'd1);
  wait_done(label, d);
  expect_true(d.status == ZAM_ST_POISON, $sformatf(
              "op on second poisoned line answered status %0d", d.status));
  settle();
  apb_expect(REG_ERRLOG_OVERFLOW, 32'd1, "ERRLOG_OVERFLOW after a second poisoned line");
  apb_expect(REG_ERRLOG_ADDR_LO, bad[31:0], "ERRLOG_ADDR_LO after a second poisoned line");
  apb_write(REG_IRQ_STATUS, 32'h2);
  step(2);
  expect_true(!env.irq, "irq_o still high after IRQ_STATUS.POISON was cleared");
  apb_write(REG_ERRLOG_CLEAR, 32'h1);
  apb_expect(REG_ERRLOG_INFO, 32'h0, "ERRLOG_INFO after ERRLOG_CLEAR");
  apb_expect(REG_ERRLOG_OVERFLOW, 32'h0, "ERRLOG_OVERFLOW after ERRLOG_CLEAR");
  finish(1'b1, "log, overflow and irq", "");
endtask

// RANDOM TRAFFIC
// Lines crowd into four sets so that evictions are frequent.
function zam_tb_lines_t traffic_lines(int count);
  zam_tb_lines_t lines;
  for (int i = 0; i < count; i++)
  lines.push_back(line_in(i % 3 == 0 ? env.rng.below(16) : env.rng.below(4), 200 + i));
  return lines;
endfunction

// Half the WAITs follow a swap of their expected value, so they arm.
task random_traffic(zam_tb_lines_t lines, int ops);
  for (int i = 0; i < ops; i++) begin
    zam_tb_op_t op = mixed_op(lines);
    if (op.opcode == ZAM_OP_WAIT && env.rng.chance(50)) begin
      int bytes = 1 << op.size;
      bit [127:0] value = op.data[255:128] & ((128'(1) << (8 * bytes)) - 1);
      void'(send(make_op(ZAM_OP_SWAP, 4'd0, op.size, op.addr, value)));
      i++;
    end
    void'(send(op));
  end
endtask

task backpressure_knobs();
  env.rsp.ready_pct = 45;
  env.evt.ready_pct = 50;
  env.llc.lrq_ready_pct = 50;
  env.llc.lwr_ready_pct = 40;
  env.llc.fill_min = 1;
  env.llc.fill_max = 60;
  env.llc.beat_gap_max = 6;
  env.llc.ack_delay = 2;
  env.llc.ack_jitter = 40;
  env.home.gap_pct = 15;
  env.recall.rcs_ready_pct = 50;
  env.recall.random_pct = 2;
  env.recall.external_pct = 30;
  wait_pct = 4;
  barrier_pct = 3;
endtask

// BACKPRESSURE
task test_backpressure();
  localparam int Ops = 20000;
  zam_tb_lines_t lines = traffic_lines(160);
  backpressure_knobs();
  env.recall.pool   = lines;
  env.home.keep_log = 1'b0;
  random_traffic(lines, Ops);
  wait_home_idle();
  env.recall.random_pct = 0;
  finish(1'b1, $sformatf(
         "%0d ops in %0d cycles, %0d recalls, %0d events",
         Ops,
         env.home.last_rsp - env.home.first_accept + 1,
         env.recall.accepted,
         env.evt.events.size()
         ), "");
endtask

// RESET IN MID-TRAFFIC
// Resets of random length, or of one cycle only, land in random traffic
// with evictions and recalls under way. A request, a recall when a line is
// eligible and an APB read are offered in the first cycle after each reset.
task reset_rounds(int rounds, int max_length);
  zam_tb_lines_t lines = traffic_lines(120);
  int late = 0;
  int recalls = 0;
  backpressure_knobs();
  env.recall.pool   = lines;
  env.home.keep_log = 1'b0;
  for (int round = 0; round < rounds; round++) begin
    int length = 1 + env.rng.below(max_length);
    int ticket;
    bit recall_offered = 1'b0;
    random_traffic(lines, 3000);
    step(300 + env.rng.below(1200));
    env.request_reset(length);
    step(1);
    expect_true(!env.home.busy(), "home node model still busy across reset");

    // Offers for the first cycle
    env.home.gap_pct = 0;
    random_traffic(lines, 1);
    foreach (lines[i]) begin
      if (!recall_offered && env.recall.eligible(lines[i])) begin
        env.recall.queue.push_front(lines[i]);
        recall_offered = 1'b1;
      end
    end
    ticket = env.apb.post(1'b0, REG_ID, '0, 4'h0);
    step(length + 3);
    env.home.gap_pct = 15;

    if (!first_cycles_ok(1'b1, recall_offered)) late++;
    if (recall_offered) recalls++;
    while (env.apb.completed < ticket) step(1);
    expect_true(env.apb.rdata[ticket] == 32'h5A41_4D01 && !env.apb.slverr[ticket], $sformatf(
                "APB read of ID started in the first cycle after reset returned 0x%08x",
                env.apb.rdata[ticket]
                ));
  end
  random_traffic(lines, 2000);
  wait_home_idle();
  env.recall.random_pct = 0;
  expect_true(
      late == 0, $sformatf(
      "ports not taking the first-cycle offers as specified after %0d of %0d resets", late, rounds
      ));
  finish(1'b1, $sformatf("%0d resets, %0d with a first-cycle recall", env.resets, recalls), "");
endtask

// Every port is closed in the first cycle after reset and takes a transfer
// offered then in the second cycle. An APB setup phase in the first cycle
// gets one wait state. No fill beat or write-back acknowledge can be
// offered, because nothing was requested from the LLC since the reset.
function bit first_cycles_ok(bit request, bit recall);
  zam_tb_port_view_t first = env.after_reset[0];
  zam_tb_port_view_t second = env.after_reset[1];
  zam_tb_port_view_t third = env.after_reset[2];
  bit ok = 1'b1;
  if (first.req_ready || first.rcq_ready || first.lrd_ready != 2'b00 || first.lwa_ready) begin
    zam_tb_log::note(env.first_cycle, "a ready output was high in the first cycle after reset");
    ok = 1'b0;
  end
  if (!second.req_ready || !second.rcq_ready || second.lrd_ready != 2'b11 || !second.lwa_ready) begin
    zam_tb_log::note(env.first_cycle + 1, "a ready output was low in the second cycle after reset");
    ok = 1'b0;
  end
  if (first.lrd_valid != 2'b00 || first.lwa_valid || second.lrd_valid != 2'b00 || second.lwa_valid)
  begin
    zam_tb_log::note(env.first_cycle, "the LLC model offered a beat or acknowledge after reset");
    ok = 1'b0;
  end
  if (request && !(first.req_valid && second.req_valid)) begin
    zam_tb_log::note(env.first_cycle, "no request was offered from the first cycle after reset");
    ok = 1'b0;
  end
  if (recall && !(first.rcq_valid && second.rcq_valid)) begin
    zam_tb_log::note(env.first_cycle, "no recall was offered from the first cycle after reset");
    ok = 1'b0;
  end
  if (!(first.psel && !first.penable && second.psel && second.penable && !second.pready &&
        third.psel && third.penable && third.pready)) begin
    zam_tb_log::note(env.first_cycle,
                     "APB access started in the first cycle after reset did not end in the third");
    ok = 1'b0;
  end
  return ok;
endfunction

task test_reset_mid_traffic();
  reset_rounds(4, 8);
endtask

task test_reset_one_cycle();
  reset_rounds(12, 1);
endtask

// FIRST CYCLE AFTER RESET
// Even cases start a write of CTRL in the first cycle and odd cases a read
// of ID, so a lost setup phase shows as a wrong value.
task first_cycle_case(int length, bit busy);
  zam_tb_op_t   op;
  zam_tb_done_t d;
  int           ticket;
  bit           write = length % 2 == 0;
  if (busy) random_traffic(traffic_lines(40), 200);
  step(busy ? 20 + env.rng.below(60) : 4);
  env.request_reset(length);
  step(1);
  op = make_op(ZAM_OP_LOAD, ZAM_FN_ADD, ZAM_SIZE_8, addr_of(line_in(1, 7), 8), 128'd3);
  void'(send(op));
  ticket = env.apb.post(write, write ? REG_CTRL : REG_ID, 32'h0, write ? 4'h1 : 4'h0);
  step(length + 3);
  wait_done(op.label, d);
  expect_true(first_cycles_ok(1'b1, 1'b0), $sformatf(
              "ports after a %0d-cycle reset did not behave as specified", length));
  expect_true(d.accept_cycle == env.first_cycle + 1, $sformatf(
              "request offered in the first cycle after a %0d-cycle reset accepted in cycle %0d, first cycle %0d",
              length,
              d.accept_cycle,
              env.first_cycle
              ));
  while (env.apb.completed < ticket) step(1);
  expect_true(!env.apb.slverr[ticket], "APB access started in the first cycle raised PSLVERR");
  if (write) begin
    apb_expect(REG_CTRL, 32'h0, "CTRL written in the first cycle after reset");
    apb_write(REG_CTRL, 32'h1, 4'h1);
  end else begin
    expect_true(env.apb.rdata[ticket] == 32'h5A41_4D01, $sformatf(
                "ID read in the first cycle after reset returned 0x%08x", env.apb.rdata[ticket]));
  end
  wait_home_idle();
endtask

task test_first_cycle_after_reset();
  for (int i = 1; i <= 6; i++) first_cycle_case(i, i > 3);
  finish(1'b1, "6 resets", "");
endtask

// The recalled line was filled before the reset, which dropped it, so the
// recall must be answered with status 0.
task test_first_cycle_after_reset_recall();
  for (int i = 1; i <= 3; i++) begin
    bit [47:0] addr = addr_of(line_in(2 + i, 5), 0);
    longint absent = env.recall.answered_absent;
    int ticket;
    void'(load_add(addr, 64'd1));
    wait_home_idle();
    step(8);
    env.request_reset(i);
    step(1);
    expect_true(env.recall.eligible(addr[47:6]), "recall line not eligible after its fill");
    env.recall.queue.push_front(addr[47:6]);
    ticket = env.apb.post(1'b0, REG_ID, '0, 4'h0);
    step(i + 3);
    expect_true(first_cycles_ok(1'b0, 1'b1), $sformatf(
                "ports after a %0d-cycle reset did not behave as specified", i));
    while (env.recall.busy() || env.apb.completed < ticket) step(1);
    expect_true(env.recall.answered_absent == absent + 1, $sformatf(
                "recall offered in the first cycle after a %0d-cycle reset not answered absent", i
                ));
  end
  finish(1'b1, "3 resets", "");
endtask

// APB REGISTERS
task hot_burst(bit [47:0] addr, int ops);
  for (int i = 0; i < ops; i++) void'(load_add(addr, env.rng.next(), i % 64));
  wait_home_idle();
endtask

task test_apb_registers();
  longint accepted;
  bit [31:0] ops_before;
  bit [31:0] ops_after;
  bit [31:0] passes_before;
  bit [31:0] passes_after;
  bit [31:0] merged_before;
  bit [31:0] merged_after;
  bit [31:0] value;
  bit [47:0] hot = addr_of(line_in(13, 1), 16);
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
  bit [11:0] unmapped[$] = '{
      12'h00C,
      12'h018,
      12'h01C,
      12'h044,
      12'h054,
      12'h064,
      12'h074,
      12'h0A4,
      12'h100,
      12'h800,
      12'hFFC
  };

  // reset values
  apb_expect(REG_ID, 32'h5A41_4D01, "ID");
  apb_expect(REG_CTRL, 32'h1, "CTRL reset value");
  apb_expect(REG_STATUS, 32'h1, "STATUS when idle");
  apb_expect(REG_IRQ_ENABLE, 32'h1, "IRQ_ENABLE reset value");
  foreach (zero_regs[i]) apb_expect(zero_regs[i], 32'h0, "reset value");

  // error responses
  foreach (unmapped[i]) begin
    apb_expect_error(1'b0, unmapped[i], "unmapped offset");
    apb_expect_error(1'b1, unmapped[i], "unmapped offset");
  end
  apb_expect_error(1'b1, REG_ID, "read-only register");
  apb_expect_error(1'b1, REG_STATUS, "read-only register");
  apb_expect_error(1'b1, REG_PERF_OPS, "read-only register");
  apb_expect_error(1'b1, REG_CNT_ILLEGAL, "read-only register");
  apb_expect_error(1'b0, REG_ERRLOG_CLEAR, "write-only register");
  apb_expect_error(1'b0, REG_BARRIER_CLEAR, "write-only register");
  apb_expect_error(1'b0, REG_PERF_CLEAR, "write-only register");
  apb_expect(REG_ID, 32'h5A41_4D01, "ID after a refused write");
  apb_expect(REG_PERF_OPS, 32'h0, "PERF_OPS after a refused write");

  // byte strobes
  apb_write(REG_CTRL, 32'h0, 4'h0);
  apb_expect(REG_CTRL, 32'h1, "CTRL after a write with no strobe");
  apb_write(REG_IRQ_ENABLE, 32'h3F, 4'h2);
  apb_expect(REG_IRQ_ENABLE, 32'h1, "IRQ_ENABLE after a write with strobe 0010");
  apb_write(REG_IRQ_ENABLE, 32'h3F, 4'h1);
  apb_expect(REG_IRQ_ENABLE, 32'h3F, "IRQ_ENABLE after a write with strobe 0001");
  apb_write(REG_IRQ_ENABLE, 32'h1);

  // merging off
  void'(load_add(hot, 64'd0));
  settle();
  apb_read(REG_PERF_OPS, ops_before);
  apb_read(REG_PERF_PASSES, passes_before);
  apb_read(REG_PERF_MERGED, merged_before);
  apb_write(REG_CTRL, 32'h0, 4'h1);
  apb_expect(REG_CTRL, 32'h0, "CTRL after clearing MERGE_EN");
  env.sb.set_merge_enable(1'b0);
  hot_burst(hot, 3000);
  apb_read(REG_PERF_OPS, ops_after);
  apb_read(REG_PERF_PASSES, passes_after);
  apb_read(REG_PERF_MERGED, merged_after);
  expect_true(ops_after - ops_before == 3000, $sformatf(
              "PERF_OPS moved by %0d for 3000 ops", ops_after - ops_before));
  expect_true(merged_after == merged_before, $sformatf(
              "PERF_MERGED moved by %0d with MERGE_EN clear", merged_after - merged_before));
  expect_true(passes_after - passes_before == 3000, $sformatf(
              "PERF_PASSES moved by %0d for 3000 unmerged ops", passes_after - passes_before));

  // merging on
  apb_write(REG_CTRL, 32'h1);
  env.sb.set_merge_enable(1'b1);
  ops_before = ops_after;
  passes_before = passes_after;
  merged_before = merged_after;
  hot_burst(hot, 3000);
  apb_read(REG_PERF_OPS, ops_after);
  apb_read(REG_PERF_PASSES, passes_after);
  apb_read(REG_PERF_MERGED, merged_after);
  expect_true(ops_after - ops_before == 3000, $sformatf(
              "PERF_OPS moved by %0d for 3000 ops", ops_after - ops_before));
  expect_true(merged_after != merged_before,
              "PERF_MERGED did not move on a hot word with MERGE_EN set");
  expect_true((passes_after - passes_before) + (merged_after - merged_before) == 3000, $sformatf(
              "PERF_PASSES moved by %0d and PERF_MERGED by %0d for 3000 ops",
              passes_after - passes_before,
              merged_after - merged_before
              ));

  // fills and write-backs
  apb_read(REG_PERF_FILLS, value);
  expect_true(longint'(value) == env.llc.rus_accepted, $sformatf(
              "PERF_FILLS %0d, ReadUniques accepted %0d", value, env.llc.rus_accepted));
  for (int k = 0; k < 8; k++) void'(load_add(addr_of(line_in(13, 50 + k), 0), 64'd0));
  settle();
  apb_read(REG_PERF_WRITE_BACKS, value);
  expect_true(longint'(value) == env.llc.wbs_seen, $sformatf(
              "PERF_WRITE_BACKS %0d, write-backs seen %0d", value, env.llc.wbs_seen));

  // illegal count and interrupt
  for (int i = 0; i < 3; i++) void'(send(make_op(4'd9, 4'd0, ZAM_SIZE_8, hot, 128'd0)));
  settle();
  apb_expect(REG_CNT_ILLEGAL, 32'd3, "CNT_ILLEGAL after three illegal requests");
  apb_read(REG_IRQ_STATUS, value);
  expect_true(value[2], "IRQ_STATUS.ILLEGAL not set");
  expect_true(!env.irq, "irq_o high with ILLEGAL not enabled");
  apb_write(REG_IRQ_ENABLE, 32'h5);
  step(2);
  expect_true(env.irq, "irq_o low with ILLEGAL set and enabled");
  apb_write(REG_IRQ_STATUS, 32'h4);
  apb_read(REG_IRQ_STATUS, value);
  expect_true(!value[2], "IRQ_STATUS.ILLEGAL still set after writing 1 to it");
  step(2);
  expect_true(!env.irq, "irq_o high after IRQ_STATUS was cleared");

  // entries in use
  env.rsp.ready_pct = 0;
  accepted = env.home.accepted;
  for (int i = 0; i < 10; i++) void'(load_add(addr_of(line_in(13, 60 + i), 8), 64'd1));
  while (env.home.accepted < accepted + 10) step(1);
  step(200);
  apb_expect(REG_STATUS, 32'd10 << 8, "STATUS with ten requests waiting for their responses");
  env.rsp.ready_pct = 100;
  wait_home_idle();
  step(4);
  apb_expect(REG_STATUS, 32'h1, "STATUS once every response is accepted");

  // clear
  apb_write(REG_PERF_CLEAR, 32'h1);
  foreach (zero_regs[i])
    if (zero_regs[i] >= REG_PERF_OPS) apb_expect(zero_regs[i], 32'h0, "after PERF_CLEAR");
  finish(1'b1, "reset values, errors, strobes, counters", "");
endtask

// ECC INJECTION
task wait_inject_done();
  bit [31:0] value;
  for (int i = 0; i < 50; i++) begin
    apb_read(REG_ECC_INJECT, value);
    if (!value[0]) return;
  end
  fail("ECC_INJECT.ARM still set long after the op that should carry the injection");
endtask

task test_ecc_single();
  bit [41:0] line = line_in(14, 1);
  bit [31:0] value;
  int bits[3] = '{5, 63, 68};
  zam_tb_done_t d;
  warm('{line});
  foreach (bits[i]) begin
    int word = 2 + i;
    apb_write(REG_ECC_INJECT, 32'(bits[i]) << 8 | 32'h1);
    apb_read(REG_ECC_INJECT, value);
    expect_true(value[0], "ECC_INJECT.ARM reads 0 before any op");
    void'(load_add(addr_of(line, 8 * word), 64'd7));
    wait_home_idle();
    wait_inject_done();
    void'(load_add(addr_of(line, 8 * word), 64'd1));
    void'(load_add(addr_of(line, 8 * word), 64'd0));
    wait_home_idle();
    apb_expect(REG_CNT_ECC_SINGLE, 32'(i + 1), $sformatf(
               "CNT_ECC_SINGLE after injection at bit %0d", bits[i]));
  end
  apb_read(REG_IRQ_STATUS, value);
  expect_true(value[4], "IRQ_STATUS.ECC_SINGLE not set after corrected errors");
  apb_read(REG_ERRLOG_INFO, value);
  expect_true(!value[31], "ERRLOG_INFO valid after correctable errors only");

  // a flipped word that only the eviction reads must leave corrected
  apb_write(REG_ECC_INJECT, 32'(30) << 8 | 32'h1);
  void'(load_add(addr_of(line, 48), 64'd9));
  wait_home_idle();
  wait_inject_done();
  for (int k = 0; k < 8; k++) void'(load_add(addr_of(line_in(14, 20 + k), 0), 64'd0));
  settle();
  expect_true(!env.llc.held.exists(line), "case not covered: line not evicted");
  expect_true(env.llc.mem_poison[line] == 2'b00,
              "write-back after a single-bit error carries poison");
  finish(1'b1, "4 single-bit injections corrected", "");
endtask

task inject_double(bit [41:0] line, int word, int bit_index);
  apb_write(REG_ECC_INJECT, 32'(bit_index) << 8 | 32'h3);
  env.home.inject_armed = 1'b1;
  env.home.inject_line = line;
  env.home.inject_word = 3'(word);
  env.home.inject_bit = 7'(bit_index);
  env.home.inject_double = 1'b1;
  void'(load_add(addr_of(line, 8 * word), 64'd5));
  wait_home_idle();
  wait_inject_done();
endtask

task test_ecc_double();
  bit [41:0] line = line_in(15, 1);
  bit [41:0] other = line_in(15, 2);
  bit [41:0] third = line_in(11, 2);
  bit [31:0] value;
  zam_tb_done_t d;
  int label;
  warm('{line, other, third});
  inject_double(line, 5, 10);
  label = load_add(addr_of(line, 40), 64'd1);
  wait_done(label, d);
  expect_true(d.status == ZAM_ST_ECC, $sformatf(
              "op on the double-error word answered status %0d, expected ECC", d.status));
  label = load_add(addr_of(line, 8), 64'd1);
  wait_done(label, d);
  expect_true(d.status == ZAM_ST_POISON, $sformatf(
              "later op on the line answered status %0d, expected POISON", d.status));
  label = load_add(addr_of(other, 8), 64'd1);
  wait_done(label, d);
  expect_true(d.status == ZAM_ST_OK, $sformatf("op on another line answered status %0d", d.status));
  settle();
  apb_read(REG_ERRLOG_INFO, value);
  expect_true(value[31] && value[2:0] == 3'd0 && value[10:8] == 3'd5, $sformatf(
              "ERRLOG_INFO 0x%08x, expected VALID, kind 0, word 5", value));
  apb_expect(REG_ERRLOG_ADDR_LO, line[31:0], "ERRLOG_ADDR_LO");
  apb_read(REG_IRQ_STATUS, value);
  expect_true(value[0], "IRQ_STATUS.ECC_DOUBLE not set");
  expect_true(env.irq, "irq_o low with ECC_DOUBLE set and enabled");

  // the second bit wraps from 71 to 0
  inject_double(other, 0, 71);
  label = load_add(addr_of(other, 0), 64'd1);
  wait_done(label, d);
  expect_true(d.status == ZAM_ST_ECC, $sformatf(
              "op on a word with bits 71 and 0 flipped answered status %0d, expected ECC", d.status
              ));
  settle();
  apb_expect(REG_ERRLOG_OVERFLOW, 32'd1, "ERRLOG_OVERFLOW after a second double-bit error");
  apb_expect(REG_ERRLOG_ADDR_LO, line[31:0], "ERRLOG_ADDR_LO after a second double-bit error");

  // a double error that only the eviction reads poisons its beat
  inject_double(third, 6, 33);
  for (int k = 0; k < 8; k++) void'(load_add(addr_of(line_in(11, 20 + k), 0), 64'd0));
  settle();
  expect_true(!env.llc.held.exists(third), "case not covered: line not evicted");
  expect_true(env.llc.mem_poison[third] == 2'b10, $sformatf(
              "write-back with a double-bit error in word 6 carries poison %b, expected 10",
              env.llc.mem_poison[third]
              ));
  finish(1'b1, "3 double-bit errors, poison, log and irq", "");
endtask

// PERFORMANCE AND ERROR COUNTERS
// Counters against what the models saw on the ports, over traffic with
// fills, write-backs, recalls, wakes, releases and refused requests.
task test_perf_counters();
  zam_tb_lines_t lines = traffic_lines(60);
  int line_ops = 0;
  int illegal = 0;
  int barrier_errors = 0;
  int wakes = 0;
  int releases = 0;
  bit [31:0] ops;
  bit [31:0] passes;
  bit [31:0] merged;
  apb_write(REG_PERF_CLEAR, 32'h1);
  env.home.clear_stats();
  env.llc.clear_stats();
  env.recall.clear_stats();
  env.evt.events.delete();
  env.recall.pool = lines;
  env.recall.random_pct = 3;
  wait_pct = 8;
  barrier_pct = 6;
  random_traffic(lines, 3000);
  for (int i = 0; i < 7; i++)
    void'(send(make_op(4'(9 + i), 4'd0, ZAM_SIZE_8, addr_of(lines[i], 0), '0)));
  wait_home_idle();
  env.recall.random_pct = 0;
  settle();
  foreach (env.home.done[i]) begin
    zam_tb_done_t d = env.home.done[i];
    if (d.status == ZAM_ST_ILLEGAL) illegal++;
    else if (d.op.opcode == ZAM_OP_BARRIER) barrier_errors += d.status == ZAM_ST_BAR_ERR;
    else line_ops++;
  end
  foreach (env.evt.events[i]) begin
    if (env.evt.events[i].type_) releases++;
    else wakes++;
  end
  apb_expect(REG_PERF_OPS, 32'(line_ops), "PERF_OPS against accepted requests to lines");
  apb_read(REG_PERF_PASSES, passes);
  apb_read(REG_PERF_MERGED, merged);
  expect_true(passes + merged == 32'(line_ops), $sformatf(
              "PERF_PASSES %0d plus PERF_MERGED %0d differs from %0d ops", passes, merged, line_ops
              ));
  apb_expect(REG_PERF_FILLS, 32'(env.llc.rus_accepted), "PERF_FILLS against ReadUniques accepted");
  apb_expect(REG_PERF_WRITE_BACKS, 32'(env.llc.wbs_seen),
             "PERF_WRITE_BACKS against write-backs seen");
  apb_expect(REG_PERF_RECALLS, 32'(env.recall.accepted), "PERF_RECALLS against recalls accepted");
  apb_expect(REG_PERF_WAKES, 32'(wakes), "PERF_WAKES against wake events");
  apb_expect(REG_PERF_RELEASES, 32'(releases), "PERF_RELEASES against release events");
  apb_expect(REG_CNT_ILLEGAL, 32'(illegal), "CNT_ILLEGAL against ILLEGAL responses");
  apb_expect(REG_CNT_BARRIER_ERR, 32'(barrier_errors),
             "CNT_BARRIER_ERR against BARRIER_ERROR responses");
  finish(1'b1, $sformatf(
         "%0d ops, %0d recalls, %0d wakes, %0d releases",
         line_ops,
         env.recall.accepted,
         wakes,
         releases
         ), "");
endtask

// HOT LINE
// Back-to-back ops of every kind and size on the words of two lines, so
// that forwarding meets different sizes and lanes on one word.
task test_hot_line_mix();
  zam_tb_lines_t lines = '{line_in(3, 900), line_in(3, 901)};
  warm(lines);
  env.home.keep_log = 1'b0;
  env.rsp.ready_pct = 70;
  for (int i = 0; i < 8000; i++) begin
    zam_tb_op_t op = random_op(lines[env.rng.below(2)], 20);
    op.addr[5:3] = 3'(env.rng.below(3));
    if (op.size == 3'd4) op.addr[3] = 1'b0;
    void'(send(op));
  end
  wait_home_idle();
  finish(1'b1, $sformatf("8000 ops in %0d cycles", env.home.last_rsp - env.home.first_accept + 1),
         "");
endtask

// HOT FP WORD
// FP ops on one word execute in acceptance order, so every result is
// bit-exact. Each format gets a stream of FADD, FMIN and FMAX with special
// values among the operands.
task test_fp_hot_word();
  bit [41:0] line = line_in(2, 910);
  warm('{line});
  env.home.keep_log = 1'b0;
  for (int fmt = 0; fmt < 4; fmt++) begin
    int size = fp_size(fmt);
    bit [47:0] addr = addr_of(line, 16 + (env.rng.below(8 >> size) << size));
    void'(send(make_op(ZAM_OP_SWAP, 4'd0, 3'(size), addr, 128'(fp_special(fmt, 10)))));
    for (int i = 0; i < 1500; i++) begin
      int kind = env.rng.below(100);
      int func = kind < 70 ? 8 : (kind < 85 ? 9 : 10);
      int value = env.rng.chance(90) ? 14 : env.rng.below(14);
      void'(send(
          make_op(
              env.rng.chance(
                  80
              ) ? ZAM_OP_LOAD : ZAM_OP_STORE,
              4'(func),
              3'(size),
              addr,
              128'(fp_special(
                  fmt, value
              )),
              '0,
              2'(fmt),
              i % 64)
      ));
    end
    wait_home_idle();
  end
  finish(1'b1, $sformatf("6000 ops in %0d cycles", env.home.last_rsp - env.home.first_accept + 1),
         "");
endtask
