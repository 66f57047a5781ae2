module tb_skid;

  localparam int unsigned WIDTH = 32;
  localparam int CYCLES = 20000;

  logic clk = 1'b0;
  logic rst_n = 1'b0;
  logic in_valid;
  logic in_ready;
  logic [WIDTH-1:0] in_data;
  logic out_valid;
  logic out_ready;
  logic [WIDTH-1:0] out_data;

  logic [WIDTH-1:0] expected[$];
  int passed;
  int failed;
  int transfers;
  bit break_input;
  bit input_taken;  // the input handshake completes at the coming edge

  zam_skid #(
      .WIDTH(WIDTH)
  ) u_dut (
      .clk_i      (clk),
      .rst_ni     (rst_n),
      .in_valid_i (in_valid),
      .in_ready_o (in_ready),
      .in_data_i  (in_data),
      .out_valid_o(out_valid),
      .out_ready_i(out_ready),
      .out_data_o (out_data)
  );

  // Both channels follow the valid/ready rules, the input by construction of
  // this testbench and the output by design.
  zam_handshake_chk #(
      .WIDTH(WIDTH)
  ) u_in_chk (
      .clk_i  (clk),
      .rst_ni (rst_n),
      .valid_i(in_valid),
      .ready_i(in_ready),
      .data_i (in_data)
  );

  zam_handshake_chk #(
      .WIDTH(WIDTH)
  ) u_out_chk (
      .clk_i  (clk),
      .rst_ni (rst_n),
      .valid_i(out_valid),
      .ready_i(out_ready),
      .data_i (out_data)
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

  // Inputs change and outputs are compared at the falling edge. The model is
  // a two-entry queue.
  task automatic run_phase(int cycles, int valid_percent, int ready_percent);
    repeat (cycles) begin
      bit push;
      bit pop;

      check(in_ready == (expected.size() < 2), "in_ready");
      check(out_valid == (expected.size() != 0), "out_valid");
      if (expected.size() != 0) begin
        check(out_data == expected[0], $sformatf("out_data %h model %h", out_data, expected[0]));
      end

      // A pending input is held until taken unless the rule is broken on purpose.
      if (input_taken || !in_valid || break_input) begin
        in_valid = $urandom_range(99) < valid_percent;
        in_data  = $urandom();
      end
      out_ready = $urandom_range(99) < ready_percent;

      push = in_valid && (expected.size() < 2);
      pop = out_ready && (expected.size() != 0);
      if (pop) begin
        void'(expected.pop_front());
        transfers++;
      end
      if (push) expected.push_back(in_data);
      input_taken = push;
      @(negedge clk);
    end
  endtask

  task automatic apply_reset();
    rst_n = 1'b0;
    in_valid = 1'b0;
    out_ready = 1'b1;
    input_taken = 1'b0;
    repeat (2) begin
      @(negedge clk);
      check(!in_ready && !out_valid, "ready or valid in reset");
    end
    expected.delete();
    rst_n = 1'b1;
    #1;
  endtask

  initial begin
    int streamed;
    passed = 0;
    failed = 0;
    transfers = 0;
    break_input = $test$plusargs("break_input");
    in_valid = 1'b0;
    in_data = '0;
    out_ready = 1'b0;
    @(negedge clk);
    apply_reset();

    // FULL THROUGHPUT
    run_phase(1, 100, 100);
    streamed = transfers;
    run_phase(1000, 100, 100);
    check(transfers - streamed == 1000, $sformatf(
          "%0d transfers in 1000 streaming cycles", transfers - streamed));

    // BACKPRESSURE
    run_phase(CYCLES / 4, 50, 50);
    run_phase(CYCLES / 4, 90, 30);
    run_phase(CYCLES / 4, 30, 90);

    // Reset in mid-traffic
    run_phase(5, 100, 0);
    apply_reset();
    run_phase(CYCLES / 4, 70, 70);
    run_phase(10, 0, 100);

    $display("%0d transfers", transfers);
    $display("%0d passed, %0d failed", passed, failed);
    if (failed != 0) $fatal(1, "tb_skid failed");
    $finish;
  end

endmodule
