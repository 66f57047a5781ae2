// Read-modify-write pipeline of the line buffer, from bank read to the write stage.
module zam_lb_rmw
  import zam_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,

    // PASS AT THE READ STAGE
    input logic      pass_valid_i,
    input zam_pass_t pass_i,

    // BANK WORDS, DECODED, ONE CYCLE AFTER THE READ
    input logic [ZAM_WORDS-1:0][ZAM_WORD_W-1:0] bank_data_i,
    input logic [ZAM_WORDS-1:0]                 bank_single_i,
    input logic [ZAM_WORDS-1:0]                 bank_double_i,

    // DIRECTORY
    input  logic      [ZAM_SLOTS-1:0][ZAM_BEATS-1:0] poison_i,
    input  zam_tag_t  [ZAM_SLOTS-1:0]                tag_i,
    output logic                                     ecc_poison_valid_o,
    output zam_slot_t                                ecc_poison_slot_o,
    output logic      [ZAM_BEATS-1:0]                ecc_poison_beats_o,

    // ERROR INJECTION
    input  logic       inject_valid_i,
    input  logic       inject_double_i,
    input  logic [6:0] inject_bit_i,
    output logic       inject_done_o,

    // BANK WRITE AT THE WRITE STAGE
    output logic                                           wr_valid_o,
    output zam_slot_t                                      wr_slot_o,
    output logic      [ZAM_WORD_IDX_W-1:0]                 wr_word_o,
    output logic                                           wr_pair_o,
    output logic      [               1:0][ZAM_WORD_W-1:0] wr_data_o,
    output logic      [     ZAM_ECC_W-1:0]                 wr_flip_o,

    // RESULT AND RETIRE
    output logic             result_valid_o,
    output zam_pass_result_t result_o,
    output logic             retire_valid_o,
    output zam_slot_t        retire_slot_o,

    // WATCH
    output logic           arm_valid_o,
    output zam_watch_arm_t arm_o,
    input  logic           armed_i,
    output logic           store_valid_o,
    output zam_slot_t      store_slot_o,

    // ECC ERRORS OF USED WORDS, PER BANK, AT DECODE
    output logic           [ZAM_WORDS-1:0] ecc_single_o,
    output logic           [ZAM_WORDS-1:0] ecc_double_o,
    output zam_line_addr_t                 ecc_line_o,

    // OCCUPANCY AND COUNTS
    output logic [ZAM_SLOTS-1:0] in_flight_o,
    output logic                 passes_o
);

  localparam int unsigned WORD_BYTES = ZAM_WORD_W / 8;
  localparam int unsigned WAIT_ID_W = ZAM_SRC_W + ZAM_TXN_W;

  typedef logic [1:0][ZAM_WORD_W-1:0] pair_t;

  typedef struct packed {
    zam_entry_t                head;
    zam_members_t              members;
    zam_slot_t                 slot;
    logic [ZAM_WORD_IDX_W-1:0] word;
    logic [ZAM_BYTE_IDX_W-1:0] byte_offset;
    zam_size_e                 size;
    zam_class_e                op_class;
    zam_fp_op_e                fp_op;
    zam_fp_fmt_e               fp_fmt;
  } op_t;

  // LANE FUNCTIONS
  function automatic logic [ZAM_WORD_W-1:0] place(input logic [ZAM_WORD_W-1:0] value,
                                                  input zam_size_e size);
    unique case (size)
      ZAM_SIZE_1: return {8{value[7:0]}};
      ZAM_SIZE_2: return {4{value[15:0]}};
      ZAM_SIZE_4: return {2{value[31:0]}};
      default:    return value;
    endcase
  endfunction

  function automatic logic [ZAM_WORD_W-1:0] lane_mask(input zam_size_e size,
                                                      input logic [ZAM_BYTE_IDX_W-1:0] offset);
    logic [WORD_BYTES-1:0] bytes;
    logic [ZAM_WORD_W-1:0] mask;
    unique case (size)
      ZAM_SIZE_1: bytes = 8'h01 << offset;
      ZAM_SIZE_2: bytes = 8'h03 << offset;
      ZAM_SIZE_4: bytes = 8'h0f << offset;
      default:    bytes = 8'hff;
    endcase
    for (int index = 0; index < WORD_BYTES; index++) begin
      mask[8*index+:8] = {8{bytes[index]}};
    end
    return mask;
  endfunction

  function automatic logic [ZAM_WORD_W-1:0] extract(input logic [ZAM_WORD_W-1:0] word,
                                                    input zam_size_e size,
                                                    input logic [ZAM_BYTE_IDX_W-1:0] offset);
    logic [ZAM_WORD_W-1:0] shifted;
    shifted = word >> {offset, 3'd0};
    unique case (size)
      ZAM_SIZE_1: return {56'd0, shifted[7:0]};
      ZAM_SIZE_2: return {48'd0, shifted[15:0]};
      ZAM_SIZE_4: return {32'd0, shifted[31:0]};
      default:    return shifted;
    endcase
  endfunction

  // STAGE REGISTERS
  logic                                valid_q        [               1:ZAM_STAGE_WRITE+1];
  op_t                                 op_q           [                 1:ZAM_STAGE_WRITE];
  pair_t                               combined_q     [                  1:ZAM_STAGE_EXEC];
  pair_t                               compare_q      [                  1:ZAM_STAGE_EXEC];
  zam_status_e                         status_q       [    ZAM_STAGE_EXEC:ZAM_STAGE_WRITE];
  logic           [               1:0] near_low_q;
  logic           [               1:0] near_high_q;
  logic           [               1:0] fp_near_q;
  logic           [               1:0] base_sel_q;
  pair_t                               base_q;
  zam_line_addr_t                      line_q         [    ZAM_STAGE_EXEC:ZAM_STAGE_WRITE];
  pair_t                               new_q          [ZAM_STAGE_EXEC+1:ZAM_STAGE_WRITE+1];
  pair_t                               old_q          [ZAM_STAGE_EXEC+1:ZAM_STAGE_WRITE-1];
  zam_value_t                          old_value_q;
  logic                                stores_q       [  ZAM_STAGE_EXEC+1:ZAM_STAGE_WRITE];
  logic                                equal_q        [  ZAM_STAGE_EXEC+1:ZAM_STAGE_WRITE];
  logic           [     WAIT_ID_W-1:0] wait_id_q      [  ZAM_STAGE_EXEC+1:ZAM_STAGE_WRITE];
  zam_slot_t                           history_slot_q;
  logic           [ZAM_WORD_IDX_W-1:0] history_word_q;
  logic                                history_pair_q;

  logic           [ ZAM_STAGE_WRITE:1] pair;

  for (genvar stage = 1; stage <= ZAM_STAGE_WRITE; stage++) begin : g_pair
    assign pair[stage] = op_q[stage].size == ZAM_SIZE_16;
  end

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      for (int stage = 1; stage <= ZAM_STAGE_WRITE + 1; stage++) begin
        valid_q[stage] <= 1'b0;
      end
    end else begin
      valid_q[1] <= pass_valid_i;
      for (int stage = 2; stage <= ZAM_STAGE_WRITE + 1; stage++) begin
        valid_q[stage] <= valid_q[stage-1];
      end
    end
  end

  always_ff @(posedge clk_i) begin
    for (int stage = 2; stage <= ZAM_STAGE_WRITE; stage++) begin
      op_q[stage] <= op_q[stage-1];
    end
    for (int stage = ZAM_STAGE_EXEC + 1; stage <= ZAM_STAGE_WRITE; stage++) begin
      status_q[stage] <= status_q[stage-1];
      line_q[stage]   <= line_q[stage-1];
    end
    for (int stage = ZAM_STAGE_EXEC + 2; stage <= ZAM_STAGE_WRITE; stage++) begin
      new_q[stage] <= new_q[stage-1];
      stores_q[stage] <= stores_q[stage-1];
      equal_q[stage] <= equal_q[stage-1];
      wait_id_q[stage] <= wait_id_q[stage-1];
    end
    for (int stage = ZAM_STAGE_EXEC + 2; stage <= ZAM_STAGE_WRITE - 1; stage++) begin
      old_q[stage] <= old_q[stage-1];
    end
  end

  // READ STAGE
  // The combined operand and compare value are replicated across the word so
  // that every aligned lane holds them. FP and WAIT keep the raw operand.
  logic                  raw_operand;
  logic [ZAM_WORD_W-1:0] placed_operand;
  logic [ZAM_WORD_W-1:0] read_operand;

  assign raw_operand = pass_i.op_class inside {ZAM_CL_FP, ZAM_CL_WAIT};
  assign placed_operand = place(pass_i.combined[63:0], pass_i.size);
  assign read_operand = raw_operand ? pass_i.combined[63:0] : placed_operand;

  always_ff @(posedge clk_i) begin
    op_q[1] <= '{
        head: pass_i.head,
        members: pass_i.members,
        slot: pass_i.slot,
        word: pass_i.word,
        byte_offset: pass_i.byte_offset,
        size: pass_i.size,
        op_class: pass_i.op_class,
        fp_op: pass_i.fp_op,
        fp_fmt: pass_i.fp_fmt
    };
    combined_q[1][0] <= read_operand;
    combined_q[1][1] <= place(pass_i.combined[127:64], pass_i.size);
    compare_q[1][0] <= place(pass_i.compare[63:0], pass_i.size);
    compare_q[1][1] <= pass_i.compare[127:64];
  end

  // DECODE STAGE
  logic  [ZAM_WORD_IDX_W-1:0] decode_word   [2];
  pair_t                      decode_bank;
  logic  [               1:0] decode_single;
  logic  [               1:0] decode_double;
  logic  [               1:0] decode_half;

  assign decode_word[0] = op_q[1].word;
  assign decode_word[1] = op_q[1].word | 3'd1;
  assign decode_half = {pair[1], 1'b1};

  for (genvar half = 0; half < 2; half++) begin : g_decode
    assign decode_bank[half]   = bank_data_i[decode_word[half]];
    assign decode_single[half] = bank_single_i[decode_word[half]];
    assign decode_double[half] = bank_double_i[decode_word[half]];
  end

  // FORWARDING
  localparam int unsigned OLDER = ZAM_STAGE_WRITE;
  localparam int unsigned VALUES = ZAM_STAGE_WRITE - 1;

  logic      [ OLDER-1:0]                                     older_valid;
  zam_slot_t [ OLDER-1:0]                                     older_slot;
  logic      [ OLDER-1:0][ZAM_WORD_IDX_W-1:0]                 older_word;
  logic      [ OLDER-1:0]                                     older_pair;
  logic      [VALUES-1:0][               1:0][ZAM_WORD_W-1:0] older_value;
  pair_t                                                      write_word;
  logic      [       1:0]                                     near_low;
  logic      [       1:0]                                     near_high;
  logic      [       1:0]                                     fp_near;
  logic      [       1:0]                                     base_sel;
  pair_t                                                      base;
  logic      [       1:0]                                     bank_used;
  pair_t                                                      exec_old;
  pair_t                                                      exec_far;

  for (genvar older = 0; older < OLDER - 1; older++) begin : g_older
    assign older_valid[older] = valid_q[older+2];
    assign older_slot[older]  = op_q[older+2].slot;
    assign older_word[older]  = op_q[older+2].word;
    assign older_pair[older]  = pair[older+2];
  end

  assign older_valid[OLDER-1] = valid_q[ZAM_STAGE_WRITE+1];
  assign older_slot[OLDER-1] = history_slot_q;
  assign older_word[OLDER-1] = history_word_q;
  assign older_pair[OLDER-1] = history_pair_q;

  assign older_value[0] = new_q[ZAM_STAGE_EXEC+1];
  assign older_value[1] = new_q[ZAM_STAGE_EXEC+2];
  assign older_value[2] = write_word;
  assign older_value[3] = new_q[ZAM_STAGE_WRITE+1];

  zam_lb_forward u_forward (
      .reader_slot_i(op_q[1].slot),
      .reader_word_i(op_q[1].word),
      .reader_pair_i(pair[1]),
      .older_valid_i(older_valid),
      .older_slot_i (older_slot),
      .older_word_i (older_word),
      .older_pair_i (older_pair),
      .fp_pending_i (op_q[ZAM_STAGE_EXEC+2].op_class == ZAM_CL_FP),
      .older_value_i(older_value),
      .bank_i       (decode_bank),
      .near_low_o   (near_low),
      .near_high_o  (near_high),
      .fp_o         (fp_near),
      .base_sel_o   (base_sel),
      .base_o       (base),
      .bank_used_o  (bank_used),
      .fp_i         (fp_near_q),
      .base_sel_i   (base_sel_q),
      .base_i       (base_q),
      .fp_word_i    (write_word[0]),
      .far_o        (exec_far)
  );

  // POISON AND DOUBLE-BIT ERRORS
  // A double-bit error counts only when the bank word is used. The poison bit
  // is set at the end of decode, so every younger pass on the line sees it in
  // its own decode stage. A pass on a line that is already poisoned reports
  // and poisons nothing, because its POISON answer must not count again.
  logic [1:0] double_used;
  logic [1:0] single_used;
  logic       line_poisoned;
  logic       decode_ecc;
  logic       decode_report;

  assign double_used = decode_double & bank_used & decode_half;
  assign single_used = decode_single & bank_used & decode_half;
  assign line_poisoned = |poison_i[op_q[1].slot];
  assign decode_ecc = |double_used;
  assign decode_report = valid_q[1] & ~line_poisoned;

  assign ecc_poison_valid_o = decode_report & decode_ecc;
  assign ecc_poison_slot_o = op_q[1].slot;

  always_comb begin
    ecc_poison_beats_o = '0;
    for (int half = 0; half < 2; half++) begin
      if (double_used[half]) begin
        ecc_poison_beats_o[decode_word[half][ZAM_WORD_IDX_W-1]] = 1'b1;
      end
    end
  end

  zam_line_addr_t decode_line;

  assign decode_line = {tag_i[op_q[1].slot], op_q[1].slot[ZAM_SLOT_W-1:ZAM_WAY_W]};

  always_ff @(posedge clk_i) begin
    combined_q[2] <= combined_q[1];
    compare_q[2] <= compare_q[1];
    status_q[2] <= line_poisoned ? ZAM_ST_POISON : decode_ecc ? ZAM_ST_ECC : ZAM_ST_OK;
    near_low_q <= near_low & decode_half;
    near_high_q <= near_high & decode_half;
    fp_near_q <= fp_near & decode_half;
    base_sel_q <= base_sel & decode_half;
    base_q <= base;
    line_q[2] <= decode_line;
  end

  // ECC ERRORS
  // A pair pass reads two banks, so it can find two errors in one cycle.
  always_comb begin
    ecc_single_o = '0;
    ecc_double_o = '0;
    for (int half = 0; half < 2; half++) begin
      if (decode_report && single_used[half]) begin
        ecc_single_o[decode_word[half]] = 1'b1;
      end
      if (decode_report && double_used[half]) begin
        ecc_double_o[decode_word[half]] = 1'b1;
      end
    end
  end

  assign ecc_line_o = decode_line;

  // EXECUTE STAGE
  pair_t                  exec_new;
  logic                   exec_stores;
  logic                   exec_equal;
  logic  [ZAM_WORD_W-1:0] fp_result;
  /* verilator lint_off UNUSEDSIGNAL */
  // The FP valid only feeds the bound checker, which matches it to the write stage.
  logic                   fp_out_valid;
  /* verilator lint_on UNUSEDSIGNAL */

  logic  [ZAM_WORD_W-1:0] exec_aligned;

  assign exec_aligned = extract(exec_old[0], op_q[2].size, op_q[2].byte_offset);

  zam_int_alu u_int_alu (
      .op_class_i     (op_q[2].op_class),
      .size_i         (op_q[2].size),
      .byte_offset_i  (op_q[2].byte_offset),
      .near_i         (new_q[ZAM_STAGE_EXEC+1]),
      .far_i          (exec_far),
      .near_low_i     (near_low_q),
      .near_high_i    (near_high_q),
      .far_sel_i      (fp_near_q | base_sel_q),
      .combined_i     (combined_q[2]),
      .compare_i      (compare_q[2]),
      .old_o          (exec_old),
      .new_o          (exec_new),
      .stores_o       (exec_stores),
      .compare_equal_o(exec_equal)
  );

  zam_fp_alu u_fp_alu (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .in_valid_i (valid_q[2] && op_q[2].op_class == ZAM_CL_FP),
      .op_i       (op_q[2].fp_op),
      .fmt_i      (op_q[2].fp_fmt),
      .old_i      (exec_aligned),
      .operand_i  (combined_q[2][0]),
      .out_valid_o(fp_out_valid),
      .result_o   (fp_result)
  );

  // The forward register is cleared at reset and loaded only by a pass. Its
  // value reaches the ALU logic even when the forward is not selected, and an
  // unknown value there shows as X on the netlist in gate-level simulation.
  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      new_q[ZAM_STAGE_EXEC+1] <= '0;
    end else if (valid_q[ZAM_STAGE_EXEC]) begin
      new_q[ZAM_STAGE_EXEC+1] <= exec_new;
    end
  end

  always_ff @(posedge clk_i) begin
    old_q[ZAM_STAGE_EXEC+1] <= exec_old;
    stores_q[ZAM_STAGE_EXEC+1] <= exec_stores;
    equal_q[ZAM_STAGE_EXEC+1] <= exec_equal;
    wait_id_q[ZAM_STAGE_EXEC+1] <= combined_q[2][0][WAIT_ID_W-1:0];
  end

  // OLD VALUE, RIGHT-ALIGNED
  // The FP lane merge is prepared here, so that the FP result reaches the
  // forwarding muxes through one AND-OR level.
  logic      [    ZAM_WORD_W-1:0]      fp_keep_q;  // old word outside the lane
  logic      [    WORD_BYTES-1:0][3:0] fp_byte_q;  // per lane byte, one-hot FP size
  logic                                write_fp_q;
  zam_size_e                           merge_size;
  logic      [ZAM_BYTE_IDX_W-1:0]      merge_offset;
  logic      [    ZAM_WORD_W-1:0]      merge_mask;
  logic      [    ZAM_WORD_W-1:0]      old_aligned;

  assign merge_size   = op_q[ZAM_STAGE_WRITE-1].size;
  assign merge_offset = op_q[ZAM_STAGE_WRITE-1].byte_offset;
  assign merge_mask   = lane_mask(merge_size, merge_offset);
  assign old_aligned  = extract(old_q[ZAM_STAGE_WRITE-1][0], merge_size, merge_offset);

  always_ff @(posedge clk_i) begin
    fp_keep_q <= old_q[ZAM_STAGE_WRITE-1][0] & ~merge_mask;
    for (int index = 0; index < WORD_BYTES; index++) begin
      fp_byte_q[index] <= merge_mask[8*index] ? 4'b0001 << merge_size[1:0] : 4'b0000;
    end
    write_fp_q  <= op_q[ZAM_STAGE_WRITE-1].op_class == ZAM_CL_FP;
    old_value_q <= pair[ZAM_STAGE_WRITE-1] ? old_q[ZAM_STAGE_WRITE-1] : {64'd0, old_aligned};
  end

  // WRITE STAGE
  logic        write_valid;
  logic        write_ok;
  logic        write_fp;
  logic        write_stores;
  zam_status_e write_status;

  assign write_valid = valid_q[ZAM_STAGE_WRITE];
  assign write_ok = status_q[ZAM_STAGE_WRITE] == ZAM_ST_OK;
  assign write_fp = write_fp_q;

  // FP results are right-aligned. Byte i of the lane takes result byte i
  // modulo the size.
  logic [ZAM_WORD_W-1:0] fp_word;

  for (genvar index = 0; index < WORD_BYTES; index++) begin : g_fp_byte
    assign fp_word[8*index+:8] = fp_keep_q[8*index+:8]
        | ({8{fp_byte_q[index][0]}} & fp_result[7:0])
        | ({8{fp_byte_q[index][1]}} & fp_result[8*(index%2)+:8])
        | ({8{fp_byte_q[index][2]}} & fp_result[8*(index%4)+:8])
        | ({8{fp_byte_q[index][3]}} & fp_result[8*index+:8]);
  end

  assign write_word[0] = write_fp ? fp_word : new_q[ZAM_STAGE_WRITE][0];
  assign write_word[1] = new_q[ZAM_STAGE_WRITE][1];

  // Poisoned and uncorrectable words are left as stored. Every later pass on
  // the line is poisoned too, so the value such a pass forwards is never used.
  assign wr_valid_o = write_valid & write_ok;
  assign wr_slot_o = op_q[ZAM_STAGE_WRITE].slot;
  assign wr_word_o = op_q[ZAM_STAGE_WRITE].word;
  assign wr_pair_o = pair[ZAM_STAGE_WRITE];
  assign wr_data_o = write_word;

  // ERROR INJECTION
  // The control bit stays set until the CSR sees the done pulse, so a taken
  // injection is held off until the bit drops.
  logic                 inject_fire;
  logic                 inject_taken_q;
  logic [ZAM_ECC_W-1:0] inject_first;
  logic [ZAM_ECC_W-1:0] inject_second;
  logic [          6:0] inject_next_bit;

  assign inject_fire = wr_valid_o & inject_valid_i & ~inject_taken_q;
  assign inject_next_bit = (inject_bit_i == 7'(ZAM_ECC_W - 1)) ? 7'd0 : inject_bit_i + 7'd1;
  assign inject_first = ZAM_ECC_W'(1) << inject_bit_i;
  assign inject_second = inject_double_i ? ZAM_ECC_W'(1) << inject_next_bit : '0;
  assign wr_flip_o = inject_fire ? (inject_first | inject_second) : '0;

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      inject_taken_q <= 1'b0;
      inject_done_o  <= 1'b0;
    end else begin
      inject_taken_q <= inject_valid_i & (inject_taken_q | inject_fire);
      inject_done_o  <= inject_fire;
    end
  end

  // WATCH, RESULT AND RETIRE
  logic wait_op;

  assign wait_op = op_q[ZAM_STAGE_WRITE].op_class == ZAM_CL_WAIT;
  assign write_stores = write_fp | stores_q[ZAM_STAGE_WRITE];

  assign arm_valid_o = write_valid & wait_op & write_ok & equal_q[ZAM_STAGE_WRITE];
  assign arm_o = '{
          entry: op_q[ZAM_STAGE_WRITE].head,
          slot: op_q[ZAM_STAGE_WRITE].slot,
          line_addr: line_q[ZAM_STAGE_WRITE],
          src_id: wait_id_q[ZAM_STAGE_WRITE][WAIT_ID_W-1:ZAM_TXN_W],
          txn_id: wait_id_q[ZAM_STAGE_WRITE][ZAM_TXN_W-1:0]
      };

  always_comb begin
    write_status = status_q[ZAM_STAGE_WRITE];
    if (write_ok && wait_op && !(equal_q[ZAM_STAGE_WRITE] && armed_i)) begin
      write_status = ZAM_ST_NOT_ARMED;
    end
  end

  assign store_valid_o = write_valid & write_ok & write_stores;
  assign store_slot_o = op_q[ZAM_STAGE_WRITE].slot;

  assign result_valid_o = write_valid;
  assign result_o = '{
          head: op_q[ZAM_STAGE_WRITE].head,
          members: op_q[ZAM_STAGE_WRITE].members,
          status: write_status,
          old_value: old_value_q,
          compare_equal: equal_q[ZAM_STAGE_WRITE]
      };

  assign retire_valid_o = write_valid;
  assign retire_slot_o = op_q[ZAM_STAGE_WRITE].slot;
  assign passes_o = write_valid;

  // FORWARDING HISTORY
  always_ff @(posedge clk_i) begin
    new_q[ZAM_STAGE_WRITE+1] <= write_word;
    history_slot_q <= op_q[ZAM_STAGE_WRITE].slot;
    history_word_q <= op_q[ZAM_STAGE_WRITE].word;
    history_pair_q <= pair[ZAM_STAGE_WRITE];
  end

  // OCCUPANCY
  always_comb begin
    in_flight_o = '0;
    if (pass_valid_i) begin
      in_flight_o[pass_i.slot] = 1'b1;
    end
    for (int stage = 1; stage <= ZAM_STAGE_WRITE; stage++) begin
      if (valid_q[stage]) begin
        in_flight_o[op_q[stage].slot] = 1'b1;
      end
    end
  end

endmodule
