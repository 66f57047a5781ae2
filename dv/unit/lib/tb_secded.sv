module tb_secded;

  localparam int DATA = 64;
  localparam int CHECK = 8;
  localparam int CODE = 72;
  localparam int RANDOM_WORDS = 2000;
  localparam int SINGLE_WORDS = 40;
  localparam int DOUBLE_ERRORS = 5000;

  logic [DATA-1:0] data;
  logic [CODE-1:0] code;
  logic [CODE-1:0] received;
  logic [DATA-1:0] corrected;
  logic single;
  logic double;
  logic [CHECK-1:0] syndrome;

  logic [CHECK-1:0] column[CODE];
  int passed;
  int failed;

  zam_secded_enc u_enc (
      .data_i(data),
      .code_o(code)
  );

  zam_secded_dec u_dec (
      .code_i    (received),
      .data_o    (corrected),
      .single_o  (single),
      .double_o  (double),
      .syndrome_o(syndrome)
  );

  // Hsiao columns: every weight-3 pattern in lexicographic order, then the
  // complements of the eight cyclic triples, then the unit check columns.
  function automatic void build_columns();
    int next = 0;
    for (int a = 0; a < CHECK; a++) begin
      for (int b = a + 1; b < CHECK; b++) begin
        for (int c = b + 1; c < CHECK; c++) begin
          column[next] = '0;
          column[next][a] = 1'b1;
          column[next][b] = 1'b1;
          column[next][c] = 1'b1;
          next++;
        end
      end
    end
    for (int r = 0; r < CHECK; r++) begin
      logic [CHECK-1:0] triple = '0;
      triple[r] = 1'b1;
      triple[(r+1)%CHECK] = 1'b1;
      triple[(r+2)%CHECK] = 1'b1;
      column[next] = ~triple;
      next++;
    end
    for (int r = 0; r < CHECK; r++) begin
      column[DATA+r] = CHECK'(1) << r;
    end
  endfunction

  function automatic logic [CHECK-1:0] model_check(logic [DATA-1:0] word);
    logic [CHECK-1:0] parity = '0;
    for (int i = 0; i < DATA; i++) begin
      if (word[i]) parity ^= column[i];
    end
    return parity;
  endfunction

  function automatic logic [DATA-1:0] random_word();
    return {$urandom(), $urandom()};
  endfunction

  task automatic check(bit condition, string what);
    if (condition) begin
      passed++;
    end else begin
      failed++;
      if (failed <= 20) $display("FAIL %s", what);
    end
  endtask

  task automatic clean_word(logic [DATA-1:0] word);
    data = word;
    #1;
    received = code;
    #1;
    check(code == {model_check(word), word}, $sformatf("encode %h got %h", word, code));
    check(corrected == word && !single && !double && syndrome == '0, $sformatf(
          "clean decode %h", word));
  endtask

  initial begin
    passed = 0;
    failed = 0;
    build_columns();

    // CODE STRUCTURE
    for (int i = 0; i < CODE; i++) begin
      check($countones(column[i]) % 2 == 1, $sformatf("column %0d weight", i));
      for (int j = i + 1; j < CODE; j++) begin
        check(column[i] != column[j], $sformatf("columns %0d and %0d equal", i, j));
      end
    end

    // CLEAN WORDS
    clean_word('0);
    clean_word('1);
    for (int i = 0; i < DATA; i++) clean_word(DATA'(1) << i);
    for (int i = 0; i < RANDOM_WORDS; i++) clean_word(random_word());

    // EVERY SINGLE-BIT ERROR
    for (int w = 0; w < SINGLE_WORDS; w++) begin
      data = (w == 0) ? '0 : (w == 1) ? '1 : random_word();
      #1;
      for (int position = 0; position < CODE; position++) begin
        received = code ^ (CODE'(1) << position);
        #1;
        check(corrected == data && single && !double && syndrome == column[position], $sformatf(
              "single at %0d on %h: data %h single %b double %b syndrome %h",
              position,
              data,
              corrected,
              single,
              double,
              syndrome
              ));
      end
    end

    // RANDOM DOUBLE-BIT ERRORS
    for (int n = 0; n < DOUBLE_ERRORS; n++) begin
      automatic int first = $urandom_range(CODE - 1);
      automatic int second = $urandom_range(CODE - 2);
      if (second >= first) second++;
      data = random_word();
      #1;
      received = code ^ (CODE'(1) << first) ^ (CODE'(1) << second);
      #1;
      check(double && !single && syndrome == (column[first] ^ column[second]), $sformatf(
            "double at %0d,%0d: single %b double %b", first, second, single, double));
    end

    $display("%0d passed, %0d failed", passed, failed);
    if (failed != 0) $fatal(1, "tb_secded failed");
    $finish;
  end

endmodule
