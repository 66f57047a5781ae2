module tb_fifo;

  parameter int unsigned DEPTH = 4;
  localparam int unsigned WIDTH = 16;
  localparam int unsigned COUNT_WIDTH = $clog2(DEPTH + 1);
  localparam int CYCLES = 20000;

  logic clk = 1'b0;
  logic rst_n = 1'b0;
  logic push_valid;
  logic push_ready;
  logic [WIDTH-1:0] push_data;
  logic pop_valid;
  logic pop_ready;
  logic [WIDTH-1:0] pop_data;
  logic [COUNT_WIDTH-1:0] count;

  logic [WIDTH-1:0] expected[$];
  int passed;
  int failed;
  int full_cycles;
  int empty_cycles;
  int full_pop_cycles;
  int pushes;
  int pops;

  zam_fifo #(
      .WIDTH(WIDTH),
      .DEPTH(DEPTH)
  ) u_dut (
      .clk_i       (clk),
      .rst_ni      (rst_n),
      .push_valid_i(push_valid),
      .push_ready_o(push_ready),
      .push_data_i (push_data),
      .pop_valid_o (pop_valid),
      .pop_ready_i (pop_ready),
      .pop_data_o  (pop_data),
      .count_o     (count)
  );

  always #5 clk = ~clk;

  task automatic check(bit condition, string what);
    if (condition) begin
      passed++;
    end else begin
      failed++;
      if (failed <= 20) $display("FAIL %0t %s", $time, what);
    end
  endtask

  // Inputs change and outputs are compared at the falling edge.
  task automatic apply_reset(int cycles);
    rst_n = 1'b0;
    push_valid = 1'b1;
    pop_ready = 1'b1;
    push_data = WIDTH'($urandom());
    repeat (cycles) begin
      @(negedge clk);
      check(!push_ready && !pop_valid, "ready or valid in reset");
    end
    expected.delete();
    rst_n = 1'b1;
    #1;
  endtask

  task automatic run_phase(int cycles, int push_percent, int pop_percent);
    repeat (cycles) begin
      bit push;
      bit pop;

      // OUTPUTS AGAINST MODEL
      check(int'(count) == expected.size(), $sformatf("count %0d model %0d", count, expected.size()
            ));
      check(push_ready == (expected.size() < DEPTH), "push_ready");
      check(pop_valid == (expected.size() != 0), "pop_valid");
      if (expected.size() != 0) begin
        check(pop_data == expected[0], $sformatf("pop_data %h model %h", pop_data, expected[0]));
      end
      if (expected.size() == DEPTH) full_cycles++;
      if (expected.size() == 0) empty_cycles++;

      // NEW INPUTS
      push_valid = $urandom_range(99) < push_percent;
      pop_ready = $urandom_range(99) < pop_percent;
      push_data = WIDTH'($urandom());
      push = push_valid && (expected.size() < DEPTH);
      pop = pop_ready && (expected.size() != 0);
      if (expected.size() == DEPTH && pop_ready && push_valid) full_pop_cycles++;
      if (pop) begin
        void'(expected.pop_front());
        pops++;
      end
      if (push) begin
        expected.push_back(push_data);
        pushes++;
      end
      @(negedge clk);
    end
  endtask

  initial begin
    passed = 0;
    failed = 0;
    full_cycles = 0;
    empty_cycles = 0;
    full_pop_cycles = 0;
    pushes = 0;
    pops = 0;

    @(negedge clk);
    apply_reset(3);

    // First push straight after reset
    run_phase(1, 100, 0);
    check(pushes == 1, "push in first cycle after reset");

    run_phase(CYCLES / 4, 50, 50);
    run_phase(CYCLES / 8, 90, 20);
    run_phase(CYCLES / 8, 20, 90);
    run_phase(CYCLES / 8, 100, 100);
    run_phase(CYCLES / 8, 70, 70);

    // Reset in mid-traffic
    run_phase(DEPTH, 100, 0);
    apply_reset(2);
    run_phase(CYCLES / 4, 60, 40);

    // DRAIN
    run_phase(4 * DEPTH, 0, 100);

    check(full_cycles > 0, "never full");
    check(empty_cycles > 0, "never empty");
    check(full_pop_cycles > 0, "no push while full and popping");
    $display("%0d pushes, %0d pops, %0d full cycles, %0d empty cycles", pushes, pops, full_cycles,
             empty_cycles);
    $display("%0d passed, %0d failed", passed, failed);
    if (failed != 0) $fatal(1, "tb_fifo failed");
    $finish;
  end

endmodule
