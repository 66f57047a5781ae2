module tb_arb;

  parameter int unsigned N = 5;
  localparam int unsigned INDEX_WIDTH = (N > 1) ? $clog2(N) : 1;
  localparam int CYCLES = 20000;

  logic clk = 1'b0;
  logic rst_n = 1'b0;
  logic [N-1:0] req;
  logic advance;
  logic [N-1:0] rr_grant;
  logic [INDEX_WIDTH-1:0] rr_index;
  logic [N-1:0] prio_grant;
  logic [INDEX_WIDTH-1:0] first_index;
  logic first_found;

  int pointer;  // model: first index to consider
  int passed;
  int failed;
  int grants[N];

  zam_rr_arb #(
      .N(N)
  ) u_rr (
      .clk_i        (clk),
      .rst_ni       (rst_n),
      .req_i        (req),
      .advance_i    (advance),
      .grant_o      (rr_grant),
      .grant_index_o(rr_index)
  );

  zam_prio_arb #(
      .N(N)
  ) u_prio (
      .req_i  (req),
      .grant_o(prio_grant)
  );

  zam_find_first #(
      .N(N)
  ) u_first (
      .in_i   (req),
      .index_o(first_index),
      .found_o(first_found)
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

  function automatic int model_rr(logic [N-1:0] request);
    for (int step = 0; step < N; step++) begin
      int index = (pointer + step) % N;
      if (request[index]) return index;
    end
    return -1;
  endfunction

  function automatic int model_lowest(logic [N-1:0] request);
    for (int index = 0; index < N; index++) begin
      if (request[index]) return index;
    end
    return -1;
  endfunction

  function automatic logic [N-1:0] random_request(int percent);
    logic [N-1:0] request;
    for (int index = 0; index < N; index++) request[index] = $urandom_range(99) < percent;
    return request;
  endfunction

  // Inputs are applied after the falling edge and the outputs compared there.
  task automatic step(logic [N-1:0] request, bit take);
    int winner;
    int lowest;
    req = request;
    advance = take;
    #1;
    winner = model_rr(request);
    lowest = model_lowest(request);
    if (winner < 0) begin
      check(rr_grant == '0, $sformatf("grant %b without request", rr_grant));
    end else begin
      check(rr_grant == N'(1) << winner, $sformatf(
            "rr grant %b model %0d, request %b", rr_grant, winner, request));
      check(int'(rr_index) == winner, "rr index");
    end
    if (lowest < 0) begin
      check(prio_grant == '0 && !first_found, "prio grant without request");
    end else begin
      check(prio_grant == N'(1) << lowest, $sformatf("prio grant %b request %b", prio_grant, request
            ));
      check(first_found && int'(first_index) == lowest, "find first");
    end
    if (take && winner >= 0) begin
      pointer = (winner + 1) % N;
      grants[winner]++;
    end
    @(negedge clk);
  endtask

  task automatic apply_reset();
    rst_n = 1'b0;
    repeat (2) begin
      step(random_request(50), 1'b1);
      pointer = 0;
    end
    rst_n = 1'b1;
  endtask

  initial begin
    passed = 0;
    failed = 0;
    pointer = 0;
    req = '0;
    advance = 1'b0;
    @(negedge clk);
    apply_reset();

    // FAIRNESS WITH ALL REQUESTS ON
    for (int round = 0; round < 8; round++) begin
      for (int index = 0; index < N; index++) grants[index] = 0;
      repeat (N) step('1, 1'b1);
      for (int index = 0; index < N; index++) begin
        check(grants[index] == 1, $sformatf(
              "index %0d granted %0d times in %0d cycles", index, grants[index], N));
      end
    end

    // RANDOM REQUESTS AND ADVANCE
    repeat (CYCLES / 2) step(random_request(30), $urandom_range(99) < 70);

    // Reset in mid-traffic
    apply_reset();
    repeat (CYCLES / 2) step(random_request(70), $urandom_range(99) < 50);

    // EXHAUSTIVE PRIORITY CASES
    if (N <= 10) begin
      for (int value = 0; value < (1 << N); value++) step(N'(value), 1'b0);
    end

    $display("%0d passed, %0d failed", passed, failed);
    if (failed != 0) $fatal(1, "tb_arb failed");
    $finish;
  end

endmodule
