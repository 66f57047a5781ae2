module tb_fill_poison;
  import zam_pkg::*;

  localparam int unsigned BACKLOG_BOUND = ZAM_MSHRS / 2;
  localparam int RANDOM_CYCLES = 20000;

  typedef struct packed {
    zam_line_addr_t            line_addr;
    logic [ZAM_WORD_IDX_W-1:0] word;
  } report_t;

  typedef enum int {
    FREE,
    WAIT_FIRST,
    HOLD_FIRST
  } mshr_state_e;

  // Beat choice of the fill model
  typedef enum int {
    ANY_BEAT,
    FIRST_BEATS,
    LAST_BEATS
  } bias_e;

  // CLOCK, RESET AND DUT
  logic clk = 1'b0;
  logic rst_n = 1'b0;

  always #5 clk = ~clk;

  logic           [ZAM_FILL_LANES-1:0]                held_valid;
  zam_line_addr_t [ZAM_FILL_LANES-1:0]                held_line_addr;
  logic           [ZAM_FILL_LANES-1:0][ZAM_BEATS-1:0] held_poison;
  logic                                               err_valid;
  zam_err_t                                           err;

  zam_fill_poison u_dut (
      .clk_i           (clk),
      .rst_ni          (rst_n),
      .held_valid_i    (held_valid),
      .held_line_addr_i(held_line_addr),
      .held_poison_i   (held_poison),
      .err_valid_o     (err_valid),
      .err_o           (err)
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

  // EXPECTED REPORTS
  report_t expected[$];
  int reports_in = 0;
  int reports_out = 0;
  int reports_dropped = 0;  // queued when reset came
  int most_queued = 0;
  int full_pair_cycles = 0;  // 15 queued and two arrivals

  // FILL MODEL
  // Each outstanding fill keeps one lane for both of its beats, and a freed
  // MSHR can be issued again in the next cycle.
  mshr_state_e mshr_state[ZAM_MSHRS];
  int mshr_lane[ZAM_MSHRS];
  zam_line_addr_t mshr_line[ZAM_MSHRS];
  logic [ZAM_BEATS-1:0] mshr_poison[ZAM_MSHRS];
  zam_line_addr_t next_line;
  logic [ZAM_FILL_LANES-1:0] last_valid;  // held reports of the previous cycle
  zam_line_addr_t last_line[ZAM_FILL_LANES];
  logic [ZAM_FILL_LANES-1:0][ZAM_BEATS-1:0] last_poison;
  int poison_percent;
  bit beat_one_only;
  bit balance_lanes;  // new fills go to the lane with fewer

  function automatic logic [ZAM_BEATS-1:0] draw_poison();
    if ($urandom_range(99) >= poison_percent) return '0;
    if (beat_one_only) return 2'b10;
    return 2'($urandom_range(3, 1));
  endfunction

  function automatic void clear_fills();
    for (int mshr = 0; mshr < ZAM_MSHRS; mshr++) mshr_state[mshr] = FREE;
  endfunction

  function automatic void issue_fill(int mshr, int lane);
    next_line += zam_line_addr_t'(1 + $urandom_range(7));
    mshr_state[mshr]  = WAIT_FIRST;
    mshr_lane[mshr]   = lane;
    mshr_line[mshr]   = next_line;
    mshr_poison[mshr] = draw_poison();
  endfunction

  // ONE CYCLE
  // Inputs change and outputs are compared at the falling edge. The poison
  // bits of a held report are driven one cycle after its valid and address,
  // and random bits in a cycle that follows no report. A report counts as
  // arrived with its poison. The model sends one report per cycle while any
  // is waiting, and none before the cycle after its arrival.
  task automatic step(logic [ZAM_FILL_LANES-1:0] valid, zam_line_addr_t line[ZAM_FILL_LANES],
                      logic [ZAM_FILL_LANES-1:0][ZAM_BEATS-1:0] poison);
    bit      report_valid;
    report_t report;
    int      arrivals;

    held_valid = valid;
    for (int lane = 0; lane < ZAM_FILL_LANES; lane++) begin
      held_line_addr[lane] = line[lane];
      held_poison[lane] = last_valid[lane] ? last_poison[lane] : ZAM_BEATS'($urandom());
    end

    report_valid = 1'b0;
    if (rst_n) begin
      arrivals = 0;
      for (int lane = 0; lane < ZAM_FILL_LANES; lane++) begin
        if (last_valid[lane] && last_poison[lane] != '0) arrivals++;
      end
      if (expected.size() == int'(BACKLOG_BOUND) - 1 && arrivals == 2) full_pair_cycles++;

      for (int lane = 0; lane < ZAM_FILL_LANES; lane++) begin
        if (last_valid[lane] && last_poison[lane] != '0) begin
          report.line_addr = last_line[lane];
          report.word = last_poison[lane][0] ? '0 : ZAM_WORD_IDX_W'(ZAM_WORDS_PER_BEAT);
          expected.push_back(report);
          reports_in++;
        end
      end
      if (expected.size() != 0) begin
        report_valid = 1'b1;
        report = expected.pop_front();
      end
      check(expected.size() <= int'(BACKLOG_BOUND), $sformatf(
            "stimulus leaves %0d reports queued", expected.size()));
      if (expected.size() > most_queued) most_queued = expected.size();
    end
    last_valid = rst_n ? valid : '0;
    last_line = line;
    last_poison = poison;

    @(negedge clk);
    cycle++;

    check(err_valid == report_valid, $sformatf("err_valid %b, expected %b", err_valid, report_valid
          ));
    if (err_valid) reports_out++;
    if (err_valid && report_valid) begin
      check(err.kind == ZAM_ERR_POISON && err.syndrome == '0, $sformatf(
            "kind %0d syndrome %h", err.kind, err.syndrome));
      check(err.line_addr == report.line_addr && err.word == report.word, $sformatf(
            "report line %h word %0d, expected line %h word %0d",
            err.line_addr,
            err.word,
            report.line_addr,
            report.word
            ));
    end
  endtask

  task automatic idle(int cycles);
    zam_line_addr_t line[ZAM_FILL_LANES];
    line = '{default: '0};
    repeat (cycles) step('0, line, '0);
  endtask

  // Each lane carries at most one beat per cycle, drawn from the fills that
  // hold that lane, and a fill that completes frees its MSHR.
  task automatic fill_cycle(int issue_percent, int beat_percent, bias_e bias);
    logic           [ZAM_FILL_LANES-1:0]                valid;
    zam_line_addr_t                                     line      [ZAM_FILL_LANES];
    logic           [ZAM_FILL_LANES-1:0][ZAM_BEATS-1:0] poison;
    int                                                 candidates[             $];
    int                                                 preferred [             $];
    int                                                 mshr;
    int                                                 new_lane;
    int                                                 lane_fills[ZAM_FILL_LANES];

    lane_fills = '{default: 0};
    valid = '0;
    poison = '0;
    line = '{default: '0};

    // Beats
    for (int lane = 0; lane < ZAM_FILL_LANES; lane++) begin
      candidates.delete();
      preferred.delete();
      for (int index = 0; index < ZAM_MSHRS; index++) begin
        if (mshr_state[index] != FREE && mshr_lane[index] == lane) begin
          candidates.push_back(index);
          if ((bias == FIRST_BEATS && mshr_state[index] == WAIT_FIRST)
              || (bias == LAST_BEATS && mshr_state[index] == HOLD_FIRST)) begin
            preferred.push_back(index);
          end
        end
      end
      if (bias != ANY_BEAT) candidates = preferred;
      if (candidates.size() != 0 && $urandom_range(99) < beat_percent) begin
        mshr = candidates[$urandom_range(candidates.size()-1)];
        if (mshr_state[mshr] == WAIT_FIRST) begin
          mshr_state[mshr] = HOLD_FIRST;
        end else begin
          valid[lane] = 1'b1;
          line[lane] = mshr_line[mshr];
          poison[lane] = mshr_poison[mshr];
          mshr_state[mshr] = FREE;
        end
      end
    end

    step(valid, line, poison);

    // New fills
    for (int index = 0; index < ZAM_MSHRS; index++) begin
      if (mshr_state[index] != FREE) lane_fills[mshr_lane[index]]++;
    end
    for (int index = 0; index < ZAM_MSHRS; index++) begin
      if (mshr_state[index] == FREE && $urandom_range(99) < issue_percent) begin
        new_lane = balance_lanes ? int'(lane_fills[1] < lane_fills[0]) :
            $urandom_range(ZAM_FILL_LANES - 1);
        issue_fill(index, new_lane);
        lane_fills[new_lane]++;
      end
    end
  endtask

  task automatic apply_reset(int cycles);
    logic           [ZAM_FILL_LANES-1:0]                valid;
    zam_line_addr_t                                     line   [ZAM_FILL_LANES];
    logic           [ZAM_FILL_LANES-1:0][ZAM_BEATS-1:0] poison;

    rst_n = 1'b0;
    reports_dropped += expected.size();
    expected.delete();
    clear_fills();
    repeat (cycles) begin
      valid = ZAM_FILL_LANES'($urandom());
      for (int lane = 0; lane < ZAM_FILL_LANES; lane++) begin
        line[lane]   = zam_line_addr_t'({$urandom(), $urandom()});
        poison[lane] = ZAM_BEATS'($urandom());
      end
      step(valid, line, poison);
    end
    rst_n = 1'b1;
  endtask

  // CASES
  // All MSHRs take their first beat, half on each lane, and then both lanes
  // deliver a poisoned last beat in every cycle. The queue reaches 15 with
  // the bank being read full when the last pair arrives.
  task automatic back_to_back_pairs();
    int full_pairs_before;

    full_pairs_before = full_pair_cycles;
    poison_percent = 100;
    for (int mshr = 0; mshr < ZAM_MSHRS; mshr++) begin
      issue_fill(mshr, mshr % ZAM_FILL_LANES);
      mshr_poison[mshr] = (mshr % ZAM_FILL_LANES == 0) ? 2'b10 : 2'b01;
    end
    repeat (ZAM_MSHRS / ZAM_FILL_LANES) fill_cycle(0, 100, FIRST_BEATS);
    repeat (ZAM_MSHRS / ZAM_FILL_LANES) fill_cycle(0, 100, LAST_BEATS);
    idle(1);  // poison of the last pair
    check(most_queued == int'(BACKLOG_BOUND), $sformatf(
          "back-to-back pairs queue %0d reports, expected %0d", most_queued, BACKLOG_BOUND));
    check(full_pair_cycles > full_pairs_before, "no pair arrives with 15 queued");
    idle(2 * BACKLOG_BOUND);
  endtask

  task automatic random_traffic(int cycles);
    int full_pairs_before;

    full_pairs_before = full_pair_cycles;
    poison_percent = 30;
    repeat (cycles / 4) fill_cycle(20, 70, ANY_BEAT);

    // Bursts of first beats and then last beats drive the queue to its bound.
    repeat (cycles / 100) begin
      balance_lanes  = 1'($urandom_range(1));
      poison_percent = balance_lanes ? 100 : 90;
      repeat (25) fill_cycle(100, 100, FIRST_BEATS);
      repeat (25) fill_cycle(0, balance_lanes ? 100 : 90, LAST_BEATS);
    end
    balance_lanes = 1'b0;
    check(full_pair_cycles > full_pairs_before, "no random pair arrives with 15 queued");

    poison_percent = 50;
    repeat (cycles / 4) fill_cycle(60, 90, ANY_BEAT);
    idle(2 * BACKLOG_BOUND);
  endtask

  task automatic beat_one_poison();
    beat_one_only  = 1'b1;
    poison_percent = 60;
    repeat (1000) fill_cycle(50, 80, ANY_BEAT);
    idle(2 * BACKLOG_BOUND);
    beat_one_only = 1'b0;
  endtask

  // Reset comes with reports queued and a held report in its first cycle,
  // and both lanes deliver a poisoned last beat in the first cycle after it.
  task automatic reset_with_reports();
    zam_line_addr_t line[ZAM_FILL_LANES];

    clear_fills();
    poison_percent = 100;
    for (int mshr = 0; mshr < ZAM_MSHRS; mshr++) begin
      issue_fill(mshr, mshr % ZAM_FILL_LANES);
    end
    repeat (ZAM_MSHRS / ZAM_FILL_LANES) fill_cycle(0, 100, FIRST_BEATS);
    repeat (10) fill_cycle(0, 100, LAST_BEATS);
    check(expected.size() >= 8, $sformatf("%0d reports queued at reset", expected.size()));

    apply_reset(3);

    next_line += zam_line_addr_t'(1);
    line[0] = next_line;
    line[1] = next_line + zam_line_addr_t'(1);
    step(2'b11, line, {2'b10, 2'b11});
    idle(2 * BACKLOG_BOUND);
  endtask

  function automatic bit drained();
    for (int mshr = 0; mshr < ZAM_MSHRS; mshr++) begin
      if (mshr_state[mshr] != FREE) return 1'b0;
    end
    return expected.size() == 0;
  endfunction

  task automatic drain_fills();
    repeat (4 * ZAM_MSHRS) fill_cycle(0, 100, ANY_BEAT);
    idle(2 * BACKLOG_BOUND);
    check(drained(), "fills or reports left after drain");
  endtask

  initial begin
    int seed;
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    void'($urandom(seed));

    held_valid = '0;
    held_line_addr = '0;
    held_poison = '0;
    last_valid = '0;
    last_line = '{default: '0};
    last_poison = '0;
    next_line = zam_line_addr_t'({$urandom(), $urandom()});
    poison_percent = 0;
    beat_one_only = 1'b0;
    balance_lanes = 1'b0;
    clear_fills();

    @(negedge clk);
    apply_reset(3);

    back_to_back_pairs();
    drain_fills();
    random_traffic(RANDOM_CYCLES);
    drain_fills();
    beat_one_poison();
    drain_fills();
    reset_with_reports();
    drain_fills();

    check(reports_out == reports_in - reports_dropped, $sformatf(
          "%0d reports out, %0d in, %0d dropped at reset", reports_out, reports_in, reports_dropped
          ));
    $display(
        "reports: %0d in, %0d out, %0d dropped at reset, most queued %0d, %0d pairs arriving with 15 queued",
        reports_in, reports_out, reports_dropped, most_queued, full_pair_cycles);
    $display("%0d passed, %0d failed", passed, failed);
    if (failed != 0) $fatal(1, "fill poison test failed");
    $finish;
  end

endmodule
