// Unit testbench of the FP atomic ALU against the generated vector files.
module zam_fp_alu_tb;
  import zam_pkg::*;

  localparam int unsigned MAX_CYCLES = 400_000;
  localparam int unsigned RESETS = 6;  // resets under traffic, after the first one

  typedef struct {
    zam_fp_op_e            op;
    zam_fp_fmt_e           fmt;
    logic [ZAM_WORD_W-1:0] old_word;
    logic [ZAM_WORD_W-1:0] operand;
    logic [ZAM_WORD_W-1:0] expected;
    int unsigned           line;
  } vector_t;

  typedef struct {
    int unsigned index;
    longint      due;    // cycle in which the result must be valid
  } pending_t;

  logic                         clk_i;
  logic                         rst_ni;
  logic                         in_valid_i;
  zam_fp_op_e                   op_i;
  zam_fp_fmt_e                  fmt_i;
  logic        [ZAM_WORD_W-1:0] old_i;
  logic        [ZAM_WORD_W-1:0] operand_i;
  logic                         out_valid_o;
  logic        [ZAM_WORD_W-1:0] result_o;

  initial begin
    clk_i = 1'b0;
    forever #1 clk_i = ~clk_i;
  end

  zam_fp_alu u_dut (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .in_valid_i (in_valid_i),
      .op_i       (op_i),
      .fmt_i      (fmt_i),
      .old_i      (old_i),
      .operand_i  (operand_i),
      .out_valid_o(out_valid_o),
      .result_o   (result_o)
  );

  vector_t vectors[$];
  int unsigned todo[$];  // vector indices still to be issued
  pending_t in_flight[$];
  int unsigned passed = 0;
  int unsigned failed = 0;
  int unsigned dropped = 0;
  longint cycle = 0;  // cycle whose values the current edge samples

  // VECTOR FILES
  function automatic void load(input string path, input zam_fp_fmt_e fmt);
    int          file;
    int          count;
    int unsigned line_number = 0;
    string       text;
    string       name;
    vector_t     vector;

    file = $fopen(path, "r");
    if (file == 0) begin
      $display("ERROR: cannot open %s", path);
      failed++;
      return;
    end
    while ($fgets(
        text, file
    ) > 0) begin
      line_number++;
      if ((text.len() < 2) || (text[0] == "#")) begin
        continue;
      end
      count = $sscanf(text, "%s %h %h %h", name, vector.old_word, vector.operand, vector.expected);
      if (count != 4) begin
        $display("ERROR: %s:%0d: cannot parse '%s'", path, line_number, text);
        failed++;
        continue;
      end
      if (name == "fadd") begin
        vector.op = ZAM_FADD;
      end else if (name == "fmin") begin
        vector.op = ZAM_FMIN;
      end else if (name == "fmax") begin
        vector.op = ZAM_FMAX;
      end else begin
        $display("ERROR: %s:%0d: unknown op '%s'", path, line_number, name);
        failed++;
        continue;
      end
      vector.fmt  = fmt;
      vector.line = line_number;
      vectors.push_back(vector);
    end
    $fclose(file);
  endfunction

  function automatic string fmt_name(input zam_fp_fmt_e fmt);
    case (fmt)
      ZAM_FP32: return "fp32";
      ZAM_FP16: return "fp16";
      ZAM_BF16: return "bf16";
      default:  return "fp64";
    endcase
  endfunction

  // Narrow operands carry random upper bits, which the unit must ignore
  function automatic logic [ZAM_WORD_W-1:0] dirty(input logic [ZAM_WORD_W-1:0] word,
                                                  input zam_fp_fmt_e fmt);
    logic [ZAM_WORD_W-1:0] noise;
    noise = {$urandom, $urandom};
    case (fmt)
      ZAM_FP32: return {noise[63:32], word[31:0]};
      ZAM_FP16, ZAM_BF16: return {noise[47:0], word[15:0]};
      default: return word;
    endcase
  endfunction

  // STIMULUS AND SCOREBOARD
  task automatic drive_idle();
    in_valid_i <= 1'b0;
    op_i       <= zam_fp_op_e'($urandom_range(2));
    fmt_i      <= zam_fp_fmt_e'($urandom_range(3));
    old_i      <= {$urandom, $urandom};
    operand_i  <= {$urandom, $urandom};
  endtask

  task automatic drive_vector(input int unsigned index);
    in_valid_i <= 1'b1;
    op_i       <= vectors[index].op;
    fmt_i      <= vectors[index].fmt;
    old_i      <= dirty(vectors[index].old_word, vectors[index].fmt);
    operand_i  <= dirty(vectors[index].operand, vectors[index].fmt);
    in_flight.push_back('{index: index, due: cycle + longint'(ZAM_FP_LAT)});
  endtask

  // Outputs of the cycle that ends at this edge
  task automatic check_output(input logic startup);
    pending_t entry;
    vector_t  vector;
    if ($isunknown(out_valid_o) && !startup) begin
      $display("ERROR: cycle %0d: out_valid_o is unknown", cycle - 1);
      failed++;
    end
    if (in_flight.size() != 0 && in_flight[0].due == cycle - 1) begin
      entry  = in_flight.pop_front();
      vector = vectors[entry.index];
      if (out_valid_o !== 1'b1) begin
        $display("ERROR: cycle %0d: no result for %s line %0d", cycle - 1, fmt_name(vector.fmt),
                 vector.line);
        failed++;
      end else if (result_o !== vector.expected) begin
        $display("ERROR: %s line %0d: op %0d old %h operand %h: got %h, expected %h", fmt_name(
                 vector.fmt), vector.line, vector.op, vector.old_word, vector.operand, result_o,
                 vector.expected);
        failed++;
      end else begin
        passed++;
      end
    end else if (out_valid_o !== 1'b0 && !startup) begin
      $display("ERROR: cycle %0d: out_valid_o without an op in flight", cycle - 1);
      failed++;
    end
  endtask

  // Ops still in the pipeline when reset is sampled are lost and issued again.
  // The op due in the current cycle has already reached the output register.
  task automatic drop_in_flight();
    pending_t entry;
    while (in_flight.size() != 0 && in_flight[$].due > cycle) begin
      entry = in_flight.pop_back();
      todo.push_front(entry.index);
      dropped++;
    end
  endtask

  int unsigned gap_mode;
  int unsigned mode_cycles;
  int unsigned reset_cycles;
  int unsigned resets_done;
  int unsigned next_reset;
  logic        reset_now;
  logic        reset_before;
  logic        issue;

  initial begin
    string directory;
    if (!$value$plusargs("vectors=%s", directory)) begin
      directory = "dv/tests/cases";
    end
    load({directory, "/fp_vectors_fp64.txt"}, ZAM_FP64);
    load({directory, "/fp_vectors_fp32.txt"}, ZAM_FP32);
    load({directory, "/fp_vectors_fp16.txt"}, ZAM_FP16);
    load({directory, "/fp_vectors_bf16.txt"}, ZAM_BF16);
    $display("loaded %0d vectors from %s", vectors.size(), directory);
    for (int unsigned index = 0; index < vectors.size(); index++) begin
      todo.push_back(index);
    end
    todo.shuffle();
    if (vectors.size() == 0) begin
      failed++;
    end

    // Reset from random state, with random inputs that must be ignored
    rst_ni = 1'b0;
    drive_idle();
    in_valid_i <= 1'($urandom);
    reset_cycles = 4;
    gap_mode = 0;
    mode_cycles = 0;
    resets_done = 0;
    next_reset = 2000 + $urandom_range(3000);
    reset_before = 1'b1;

    while ((todo.size() != 0 || in_flight.size() != 0) && cycle < longint'(MAX_CYCLES)) begin
      @(posedge clk_i);
      cycle++;
      check_output(cycle == 1);

      // Reset under traffic, then an op in the first cycle after it
      reset_now = 1'b0;
      if (reset_cycles != 0) begin
        reset_cycles--;
        reset_now = 1'b1;
      end else if (resets_done < RESETS && cycle >= longint'(next_reset)) begin
        resets_done++;
        next_reset = int'(cycle) + 3000 + $urandom_range(4000);
        reset_cycles = $urandom_range(1, 3) - 1;
        reset_now = 1'b1;
      end
      rst_ni <= ~reset_now;
      if (reset_now) begin
        drop_in_flight();
      end

      // Traffic shape changes every few hundred cycles
      if (mode_cycles == 0) begin
        gap_mode = $urandom_range(3);
        mode_cycles = $urandom_range(50, 400);
      end
      mode_cycles--;
      case (gap_mode)
        0: issue = 1'b1;
        1: issue = $urandom_range(3) != 0;
        2: issue = $urandom_range(1) != 0;
        default: issue = $urandom_range(7) == 0;
      endcase
      if (reset_before && !reset_now) begin
        issue = 1'b1;
      end

      if (reset_now) begin
        drive_idle();
        in_valid_i <= 1'($urandom);
      end else if (issue && todo.size() != 0) begin
        drive_vector(todo.pop_front());
      end else begin
        drive_idle();
      end
      reset_before = reset_now;
    end

    if (cycle >= longint'(MAX_CYCLES)) begin
      $display("ERROR: timed out with %0d ops left", todo.size() + in_flight.size());
      failed++;
    end
    $display("%0d resets under traffic, %0d ops dropped by reset and issued again, %0d cycles",
             resets_done, dropped, cycle);
    $display("%0d passed, %0d failed", passed, failed);
    if (failed != 0) begin
      $fatal(1);
    end
    $finish;
  end

endmodule
