// Open-group table and pipelined operand folds on the append side of the combiner.
(* keep_hierarchy *) module zam_combiner_merge
  import zam_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,
    input logic merge_enable_i,

    // APPEND
    input  logic           append_valid_i,
    /* verilator lint_off UNUSEDSIGNAL */
    // The line address, the store flag and the FP fields play no part in a merge.
    input  zam_chain_req_t append_req_i,
    /* verilator lint_on UNUSEDSIGNAL */
    input  zam_slot_t      append_slot_i,
    input  logic           merge_i,

    // OPEN-GROUP TABLE
    output logic       [ZAM_OPEN_GROUPS-1:0]                     open_o,
    output zam_slot_t  [ZAM_OPEN_GROUPS-1:0]                     open_slot_o,
    output zam_entry_t [ZAM_OPEN_GROUPS-1:0]                     open_group_o,
    output logic       [ZAM_OPEN_GROUPS-1:0][  ZAM_MEMBER_W-1:0] open_last_o,
    output logic       [ZAM_OPEN_GROUPS-1:0][ZAM_WORD_IDX_W-1:0] open_word_o,
    output logic       [ZAM_OPEN_GROUPS-1:0][ZAM_BYTE_IDX_W-1:0] open_offset_o,
    output zam_size_e  [ZAM_OPEN_GROUPS-1:0]                     open_size_o,
    output zam_class_e [ZAM_OPEN_GROUPS-1:0]                     open_class_o,
    output zam_value_t [ZAM_OPEN_GROUPS-1:0]                     open_compare_o,

    // CLOSE AND BUSY
    input  logic                         close_valid_i,
    input  zam_slot_t                    close_slot_i,
    input  logic                         close_last_i,
    output logic       [ZAM_ENTRIES-1:0] group_busy_o,

    // GROUP AND MEMBER WRITES
    output logic       group_write_o,
    output zam_entry_t group_write_entry_o,
    output zam_value_t group_write_value_o,
    output logic       member_write_o,
    output zam_entry_t member_write_entry_o,
    output zam_value_t member_write_prefix_o,
    output zam_class_e member_write_class_o,
    output zam_size_e  member_write_size_o,
    output logic       member_write_head_o
);

  localparam int unsigned TABLE_W = $clog2(ZAM_OPEN_GROUPS);
  localparam logic [ZAM_MEMBER_W-1:0] LAST_INDEX = ZAM_MEMBER_W'(ZAM_MAX_MEMBERS - 1);
  typedef logic [TABLE_W-1:0] table_index_t;

  // HELPERS
  // Mask of a value as it leaves the combiner. LOGIC keeps mask and toggle in
  // two halves, and WAIT carries requester IDs that do not follow the size.
  function automatic zam_value_t output_mask(zam_class_e op_class, zam_size_e size);
    zam_value_t mask;
    mask = zam_size_mask(size);
    case (op_class)
      ZAM_CL_LOGIC: return {mask[ZAM_WORD_W-1:0], mask[ZAM_WORD_W-1:0]};
      ZAM_CL_WAIT:  return '1;
      default:      return mask;
    endcase
  endfunction

  // OPEN-GROUP TABLE
  logic       [ZAM_OPEN_GROUPS-1:0]                      open_q;
  zam_slot_t  [ZAM_OPEN_GROUPS-1:0]                      open_slot_q;
  zam_entry_t [ZAM_OPEN_GROUPS-1:0]                      open_group_q;
  logic       [ZAM_OPEN_GROUPS-1:0][   ZAM_MEMBER_W-1:0] open_last_q;  // index of the newest member
  logic       [ZAM_OPEN_GROUPS-1:0][ ZAM_WORD_IDX_W-1:0] open_word_q;
  logic       [ZAM_OPEN_GROUPS-1:0][ ZAM_BYTE_IDX_W-1:0] open_offset_q;
  zam_size_e  [ZAM_OPEN_GROUPS-1:0]                      open_size_q;
  zam_class_e [ZAM_OPEN_GROUPS-1:0]                      open_class_q;
  zam_value_t [ZAM_OPEN_GROUPS-1:0]                      open_compare_q;
  zam_value_t [ZAM_OPEN_GROUPS-1:0]                      accumulator_q;
  logic       [ZAM_OPEN_GROUPS-1:0][ZAM_OPEN_GROUPS-1:0] older_q;  // row allocated before column

  // APPEND OPERANDS
  zam_value_t                                            operand_mask;
  zam_value_t                                            operand;
  zam_value_t                                            compare;

  always_comb begin
    operand_mask = zam_size_mask(append_req_i.size);
    compare = append_req_i.compare & operand_mask;
    case (append_req_i.op_class)
      ZAM_CL_LOGIC: begin
        operand = {
          append_req_i.operand[2*ZAM_WORD_W-1:ZAM_WORD_W] & operand_mask[ZAM_WORD_W-1:0],
          append_req_i.operand[ZAM_WORD_W-1:0] & operand_mask[ZAM_WORD_W-1:0]
        };
      end
      ZAM_CL_SMAX, ZAM_CL_SMIN: begin
        operand = {
          ZAM_WORD_W'(0),
          zam_sign_extend(
            append_req_i.operand[ZAM_WORD_W-1:0] & operand_mask[ZAM_WORD_W-1:0], append_req_i.size
          )
        };
      end
      ZAM_CL_WAIT: operand = append_req_i.operand;
      default: operand = append_req_i.operand & operand_mask;
    endcase
  end

  // TABLE LOOKUP
  // The merge decision and the merge ports come from zam_combiner.
  logic         [ZAM_OPEN_GROUPS-1:0] slot_hit;
  logic         [ZAM_OPEN_GROUPS-1:0] closing;
  logic                               merge;
  table_index_t                       hit_index;
  logic                               hit_found;
  logic         [   ZAM_MEMBER_W-1:0] hit_next;

  for (genvar index = 0; index < ZAM_OPEN_GROUPS; index++) begin : g_match
    assign slot_hit[index] = open_q[index] && (open_slot_q[index] == append_slot_i);
    assign closing[index] = close_valid_i && close_last_i && (open_slot_q[index] == close_slot_i);
  end

  zam_find_first #(
      .N(ZAM_OPEN_GROUPS)
  ) u_hit_index (
      .in_i   (slot_hit),
      .index_o(hit_index),
      .found_o(hit_found)
  );

  assign merge = merge_i;
  assign hit_next = open_last_q[hit_index] + ZAM_MEMBER_W'(1);

  assign open_o = open_q;
  assign open_slot_o = open_slot_q;
  assign open_group_o = open_group_q;
  assign open_last_o = open_last_q;
  assign open_word_o = open_word_q;
  assign open_offset_o = open_offset_q;
  assign open_size_o = open_size_q;
  assign open_class_o = open_class_q;
  assign open_compare_o = open_compare_q;

  // NEW GROUP ENTRY
  // A new mergeable group takes the entry of its slot's closing group, else a
  // free entry, else the oldest entry, whose group then closes.
  logic                               open_new;
  logic         [ZAM_OPEN_GROUPS-1:0] oldest;
  table_index_t                       free_index;
  logic                               free_found;
  table_index_t                       oldest_index;
  logic                               oldest_found;
  table_index_t                       new_index;
  logic         [ZAM_OPEN_GROUPS-1:0] new_onehot;
  logic         [ZAM_OPEN_GROUPS-1:0] slot_close;

  assign open_new = append_valid_i && !merge && merge_enable_i && zam_mergeable(append_req_i.op_class);

  for (genvar row = 0; row < ZAM_OPEN_GROUPS; row++) begin : g_oldest
    logic [ZAM_OPEN_GROUPS-1:0] beats;
    for (genvar column = 0; column < ZAM_OPEN_GROUPS; column++) begin : g_column
      if (row == column) begin : g_self
        assign beats[column] = 1'b1;
      end else begin : g_other
        assign beats[column] = older_q[row][column] || !open_q[column];
      end
    end
    assign oldest[row] = open_q[row] && (&beats);
  end

  zam_find_first #(
      .N(ZAM_OPEN_GROUPS)
  ) u_free_index (
      .in_i   (~open_q),
      .index_o(free_index),
      .found_o(free_found)
  );

  zam_find_first #(
      .N(ZAM_OPEN_GROUPS)
  ) u_oldest_index (
      .in_i   (oldest),
      .index_o(oldest_index),
      .found_o(oldest_found)
  );

  always_comb begin
    if (hit_found) begin
      new_index = hit_index;
    end else if (free_found || !oldest_found) begin
      new_index = free_index;
    end else begin
      new_index = oldest_index;
    end
  end

  for (genvar index = 0; index < ZAM_OPEN_GROUPS; index++) begin : g_new
    assign new_onehot[index] = open_new && (new_index == TABLE_W'(index));
    assign slot_close[index] = append_valid_i && !merge && slot_hit[index];
  end

  // TABLE UPDATE
  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      open_q <= '0;
    end else begin
      for (int index = 0; index < ZAM_OPEN_GROUPS; index++) begin
        if (new_onehot[index]) begin
          open_q[index] <= 1'b1;
        end else if (merge && slot_hit[index]) begin
          open_q[index] <= hit_next != LAST_INDEX;
        end else if (closing[index] || slot_close[index]) begin
          open_q[index] <= 1'b0;
        end
      end
    end
  end

  always_ff @(posedge clk_i) begin
    for (int index = 0; index < ZAM_OPEN_GROUPS; index++) begin
      if (new_onehot[index]) begin
        open_slot_q[index]    <= append_slot_i;
        open_group_q[index]   <= append_req_i.entry;
        open_last_q[index]    <= '0;
        open_word_q[index]    <= append_req_i.word;
        open_offset_q[index]  <= append_req_i.byte_offset;
        open_size_q[index]    <= append_req_i.size;
        open_class_q[index]   <= append_req_i.op_class;
        open_compare_q[index] <= compare;
      end else if (merge && slot_hit[index]) begin
        open_last_q[index] <= hit_next;
      end
    end
  end

  // AGE ORDER
  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      older_q <= '0;
    end else if (open_new) begin
      for (int index = 0; index < ZAM_OPEN_GROUPS; index++) begin
        if (new_onehot[index]) begin
          older_q[index] <= '0;
        end else begin
          older_q[index][new_index] <= 1'b1;
        end
      end
    end
  end

  // FOLD STAGE REGISTERS
  logic         fold_valid_q;
  logic         fold_new_q;  // first member, the group starts from the operand
  logic         fold_table_q;  // the group has an open-table entry
  table_index_t fold_index_q;
  logic         fold_forward_q;  // previous fold went to the same entry
  zam_entry_t   fold_group_q;
  zam_entry_t   fold_entry_q;
  zam_class_e   fold_class_q;
  zam_size_e    fold_size_q;
  zam_value_t   fold_operand_q;
  zam_value_t   fold_compare_q;
  zam_value_t   fold_accumulator_q;

  // WRITE STAGE REGISTERS
  logic         write_valid_q;
  logic         write_head_q;
  zam_entry_t   write_group_q;
  zam_entry_t   write_entry_q;
  zam_class_e   write_class_q;
  zam_size_e    write_size_q;
  zam_value_t   write_value_q;
  zam_value_t   write_prefix_q;

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      fold_valid_q <= 1'b0;
    end else begin
      fold_valid_q <= append_valid_i;
    end
  end

  always_ff @(posedge clk_i) begin
    if (append_valid_i) begin
      fold_new_q         <= !merge;
      fold_table_q       <= merge || open_new;
      fold_index_q       <= merge ? hit_index : new_index;
      fold_forward_q     <= merge && fold_valid_q && fold_table_q && (fold_index_q == hit_index);
      fold_group_q       <= merge ? open_group_q[hit_index] : append_req_i.entry;
      fold_entry_q       <= append_req_i.entry;
      fold_class_q       <= append_req_i.op_class;
      fold_size_q        <= append_req_i.size;
      fold_operand_q     <= operand;
      fold_compare_q     <= compare;
      fold_accumulator_q <= accumulator_q[hit_index];
    end
  end

  // FOLD
  // The fold result is forwarded from the write stage register so that the
  // loop holds one 64-bit add or compare behind a 2:1 mux.
  zam_value_t fold_in;
  zam_value_t fold_result;
  zam_word_t  fold_sum;
  logic       fold_signed_greater;
  logic       fold_unsigned_greater;
  zam_value_t fold_logic;
  zam_value_t fold_cmp;

  assign fold_in = fold_forward_q ? write_value_q : fold_accumulator_q;
  assign fold_sum = fold_in[ZAM_WORD_W-1:0] + fold_operand_q[ZAM_WORD_W-1:0];
  assign fold_signed_greater = $signed(
      fold_operand_q[ZAM_WORD_W-1:0]
  ) > $signed(
      fold_in[ZAM_WORD_W-1:0]
  );
  assign fold_unsigned_greater = fold_operand_q[ZAM_WORD_W-1:0] > fold_in[ZAM_WORD_W-1:0];
  assign fold_logic = {
    (fold_in[2*ZAM_WORD_W-1:ZAM_WORD_W] & fold_operand_q[ZAM_WORD_W-1:0]) ^
        fold_operand_q[2*ZAM_WORD_W-1:ZAM_WORD_W],
    fold_in[ZAM_WORD_W-1:0] & fold_operand_q[ZAM_WORD_W-1:0]
  };
  assign fold_cmp = (fold_in == fold_compare_q) ? fold_operand_q : fold_in;

  always_comb begin
    if (fold_new_q) begin
      fold_result = fold_operand_q;
    end else begin
      case (fold_class_q)
        ZAM_CL_ADD:   fold_result = {ZAM_WORD_W'(0), fold_sum};
        ZAM_CL_LOGIC: fold_result = fold_logic;
        ZAM_CL_SMAX:  fold_result = fold_signed_greater ? fold_operand_q : fold_in;
        ZAM_CL_SMIN:  fold_result = fold_signed_greater ? fold_in : fold_operand_q;
        ZAM_CL_UMAX:  fold_result = fold_unsigned_greater ? fold_operand_q : fold_in;
        ZAM_CL_UMIN:  fold_result = fold_unsigned_greater ? fold_in : fold_operand_q;
        ZAM_CL_CMP:   fold_result = fold_cmp;
        default:      fold_result = fold_operand_q;
      endcase
    end
  end

  // ACCUMULATORS
  always_ff @(posedge clk_i) begin
    for (int index = 0; index < ZAM_OPEN_GROUPS; index++) begin
      if (fold_valid_q && fold_table_q && (fold_index_q == TABLE_W'(index))) begin
        accumulator_q[index] <= fold_result;
      end
    end
  end

  // WRITE STAGE
  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      write_valid_q <= 1'b0;
    end else begin
      write_valid_q <= fold_valid_q;
    end
  end

  always_ff @(posedge clk_i) begin
    if (fold_valid_q) begin
      write_head_q   <= fold_new_q;
      write_group_q  <= fold_group_q;
      write_entry_q  <= fold_entry_q;
      write_class_q  <= fold_class_q;
      write_size_q   <= fold_size_q;
      write_value_q  <= fold_result;
      write_prefix_q <= fold_new_q ? '0 : fold_in;
    end
  end

  zam_value_t write_mask;

  assign write_mask = output_mask(write_class_q, write_size_q);

  assign group_write_o = rst_ni && write_valid_q;
  assign group_write_entry_o = write_group_q;
  assign group_write_value_o = write_value_q & write_mask;
  assign member_write_o = rst_ni && write_valid_q;
  assign member_write_entry_o = write_entry_q;
  assign member_write_prefix_o = write_prefix_q & write_mask;
  assign member_write_class_o = write_class_q;
  assign member_write_size_o = write_size_q;
  assign member_write_head_o = write_head_q;

  // BUSY GROUPS
  // A group stays busy from its append until the group RAM holds the fold.
  for (genvar group = 0; group < ZAM_ENTRIES; group++) begin : g_busy
    assign group_busy_o[group] =
        (fold_valid_q && (fold_group_q == ZAM_ENTRY_W'(group))) ||
        (write_valid_q && (write_group_q == ZAM_ENTRY_W'(group)));
  end

endmodule
