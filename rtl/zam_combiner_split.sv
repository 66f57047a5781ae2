// Return value of one group member from the pass result and its stored prefix.
(* keep_hierarchy *) module zam_combiner_split
  import zam_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,

    // MEMBER STATE FROM THE MERGE SIDE
    input logic       member_write_i,
    input zam_entry_t member_write_entry_i,
    input zam_class_e member_write_class_i,
    input zam_size_e  member_write_size_i,
    input logic       member_write_head_i,

    // REQUEST AND PREFIX READ
    input  logic       req_valid_i,
    input  zam_entry_t req_entry_i,
    input  zam_value_t req_old_value_i,
    input  logic       req_compare_equal_i,
    output logic       prefix_read_o,
    output zam_entry_t prefix_read_entry_o,
    input  zam_value_t prefix_i,

    // RETURN VALUE
    output logic       rsp_valid_o,
    output zam_value_t rsp_value_o
);

  if (ZAM_SPLIT_LAT != 2) begin : g_latency_check
    $error("zam_combiner_split has a read stage and a response stage only");
  end

  // PER-ENTRY MEMBER STATE
  zam_class_e [ZAM_ENTRIES-1:0] class_q;
  zam_size_e  [ZAM_ENTRIES-1:0] size_q;
  logic       [ZAM_ENTRIES-1:0] head_q;

  always_ff @(posedge clk_i) begin
    if (member_write_i) begin
      class_q[member_write_entry_i] <= member_write_class_i;
      size_q[member_write_entry_i]  <= member_write_size_i;
      head_q[member_write_entry_i]  <= member_write_head_i;
    end
  end

  // READ STAGE
  logic       read_valid_q;
  zam_class_e read_class_q;
  zam_size_e  read_size_q;
  logic       read_head_q;
  zam_value_t read_old_q;
  logic       read_equal_q;

  assign prefix_read_o = rst_ni && req_valid_i;
  assign prefix_read_entry_o = req_entry_i;

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      read_valid_q <= 1'b0;
    end else begin
      read_valid_q <= req_valid_i;
    end
  end

  always_ff @(posedge clk_i) begin
    if (req_valid_i) begin
      read_class_q <= class_q[req_entry_i];
      read_size_q  <= size_q[req_entry_i];
      read_head_q  <= head_q[req_entry_i];
      read_old_q   <= req_old_value_i;
      read_equal_q <= req_compare_equal_i;
    end
  end

  // RETURN VALUE
  zam_value_t mask;
  zam_value_t old_value;
  zam_word_t  old_extended;
  zam_word_t  prefix_extended;
  logic       signed_greater;
  logic       unsigned_greater;
  zam_value_t value;

  assign mask = zam_size_mask(read_size_q);
  assign old_value = read_old_q & mask;
  assign old_extended = zam_sign_extend(old_value[ZAM_WORD_W-1:0], read_size_q);
  assign prefix_extended = zam_sign_extend(prefix_i[ZAM_WORD_W-1:0], read_size_q);
  assign signed_greater = $signed(prefix_extended) > $signed(old_extended);
  assign unsigned_greater = prefix_i[ZAM_WORD_W-1:0] > old_value[ZAM_WORD_W-1:0];

  always_comb begin
    if (read_head_q) begin
      value = old_value;
    end else begin
      case (read_class_q)
        ZAM_CL_ADD:  value = {ZAM_WORD_W'(0), old_value[ZAM_WORD_W-1:0] + prefix_i[ZAM_WORD_W-1:0]};
        ZAM_CL_LOGIC: begin
          value = {
            ZAM_WORD_W'(0),
            (old_value[ZAM_WORD_W-1:0] & prefix_i[ZAM_WORD_W-1:0]) ^
                prefix_i[2*ZAM_WORD_W-1:ZAM_WORD_W]
          };
        end
        ZAM_CL_SMAX: value = signed_greater ? prefix_i : old_value;
        ZAM_CL_SMIN: value = signed_greater ? old_value : prefix_i;
        ZAM_CL_UMAX: value = unsigned_greater ? prefix_i : old_value;
        ZAM_CL_UMIN: value = unsigned_greater ? old_value : prefix_i;
        ZAM_CL_SWAP: value = prefix_i;
        ZAM_CL_CMP:  value = read_equal_q ? prefix_i : old_value;
        default:     value = old_value;
      endcase
    end
  end

  // RESPONSE STAGE
  logic       rsp_valid_q;
  zam_value_t rsp_value_q;

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      rsp_valid_q <= 1'b0;
    end else begin
      rsp_valid_q <= read_valid_q;
    end
  end

  always_ff @(posedge clk_i) begin
    if (read_valid_q) begin
      rsp_value_q <= value & mask;
    end
  end

  assign rsp_valid_o = rst_ni && rsp_valid_q;
  assign rsp_value_o = rsp_value_q;

endmodule
