module tb_rf;

  parameter int unsigned DEPTH = 64;
  parameter int unsigned WIDTH = 72;
  localparam int unsigned ADDR_WIDTH = $clog2(DEPTH);
  localparam int CYCLES = 20000;

  logic clk = 1'b0;
  logic rd_en;
  logic [ADDR_WIDTH-1:0] rd_addr;
  logic [WIDTH-1:0] rd_data;
  logic wr_en;
  logic [ADDR_WIDTH-1:0] wr_addr;
  logic [WIDTH-1:0] wr_data;
  logic [WIDTH-1:0] wr_mask;

  // Model rows and the bits of each row written so far
  logic [WIDTH-1:0] model_data[int];
  logic [WIDTH-1:0] model_known[int];
  bit read_pending;
  logic [WIDTH-1:0] read_expected;
  logic [WIDTH-1:0] read_known;
  int passed;
  int failed;
  int collisions;
  int checked_reads;

  zam_rf_1r1w #(
      .DEPTH(DEPTH),
      .WIDTH(WIDTH)
  ) u_dut (
      .clk_i    (clk),
      .rd_en_i  (rd_en),
      .rd_addr_i(rd_addr),
      .rd_data_o(rd_data),
      .wr_en_i  (wr_en),
      .wr_addr_i(wr_addr),
      .wr_data_i(wr_data),
      .wr_mask_i(wr_mask)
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

  function automatic logic [WIDTH-1:0] random_bits();
    logic [WIDTH-1:0] value;
    for (int i = 0; i < WIDTH; i += 32) value = (value << 32) | WIDTH'($urandom());
    return value;
  endfunction

  function automatic logic [WIDTH-1:0] random_mask();
    case ($urandom_range(
        3
    ))
      0: return '1;
      1: return random_bits();
      2: return random_bits() & random_bits();
      default: return WIDTH'(64'hffff_ffff_ffff_ffff) << (64 * $urandom_range((WIDTH - 1) / 64));
    endcase
  endfunction

  // Addresses come from a small window most of the time so rows are re-read,
  // partly rewritten and hit by same-row reads.
  function automatic logic [ADDR_WIDTH-1:0] random_address(int window_base);
    if ($urandom_range(3) == 0) return ADDR_WIDTH'($urandom_range(DEPTH - 1));
    return ADDR_WIDTH'((window_base + $urandom_range(3)) % DEPTH);
  endfunction

  // Inputs change at the falling edge, and a read issued at one edge is
  // compared at the next falling edge.
  task automatic step(bit do_read, logic [ADDR_WIDTH-1:0] read_address, bit do_write,
                      logic [ADDR_WIDTH-1:0] write_address, logic [WIDTH-1:0] data,
                      logic [WIDTH-1:0] mask);
    if (read_pending) begin
      check(((rd_data ^ read_expected) & read_known) == '0, $sformatf(
            "read data %h expected %h known %h", rd_data, read_expected, read_known));
      checked_reads++;
    end

    rd_en = do_read;
    rd_addr = read_address;
    wr_en = do_write;
    wr_addr = write_address;
    wr_data = data;
    wr_mask = mask;

    read_pending = do_read;
    if (do_read) begin
      int row = int'(read_address);
      read_expected = model_data.exists(row) ? model_data[row] : '0;
      read_known = model_known.exists(row) ? model_known[row] : '0;
      if (do_write && write_address == read_address) collisions++;
    end
    if (do_write) begin
      int row = int'(write_address);
      if (!model_data.exists(row)) begin
        model_data[row]  = '0;
        model_known[row] = '0;
      end
      model_data[row]  = (model_data[row] & ~mask) | (data & mask);
      model_known[row] = model_known[row] | mask;
    end
    @(negedge clk);
  endtask

  initial begin
    int window;
    passed = 0;
    failed = 0;
    collisions = 0;
    checked_reads = 0;
    read_pending = 1'b0;
    rd_en = 1'b0;
    wr_en = 1'b0;
    @(negedge clk);

    // FILL EVERY ROW
    for (int row = 0; row < DEPTH; row++) begin
      step(1'b0, '0, 1'b1, ADDR_WIDTH'(row), random_bits(), '1);
    end
    for (int row = 0; row < DEPTH; row++) begin
      step(1'b1, ADDR_WIDTH'(row), 1'b0, '0, '0, '0);
    end

    // READ DURING WRITE OF THE SAME ROW
    for (int n = 0; n < 200; n++) begin
      automatic logic [ADDR_WIDTH-1:0] row = ADDR_WIDTH'($urandom_range(DEPTH - 1));
      step(1'b1, row, 1'b1, row, random_bits(), random_mask());
      step(1'b1, row, 1'b0, '0, '0, '0);
    end

    // Read data holds while the read enable is low
    step(1'b1, '0, 1'b0, '0, '0, '0);
    rd_en = 1'b0;
    @(negedge clk);
    check(((rd_data ^ read_expected) & read_known) == '0, "read data not held");
    read_pending = 1'b0;

    // RANDOM TRAFFIC
    window = 0;
    for (int n = 0; n < CYCLES; n++) begin
      if (n % 64 == 0) window = $urandom_range(DEPTH - 1);
      step($urandom_range(99) < 70, random_address(window), $urandom_range(99) < 60, random_address(
           window), random_bits(), random_mask());
    end
    step(1'b0, '0, 1'b0, '0, '0, '0);

    check(collisions > 100, $sformatf("only %0d same-row collisions", collisions));
    $display("%0d reads checked, %0d same-row collisions", checked_reads, collisions);
    $display("%0d passed, %0d failed", passed, failed);
    if (failed != 0) $fatal(1, "tb_rf failed");
    $finish;
  end

endmodule
