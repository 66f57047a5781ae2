// Combiner that merges queued same-word ops into groups and splits their return values.
module zam_combiner
  import zam_pkg::*;
(
    input logic                 clk_i,
    input logic                 rst_ni,
    /* verilator lint_off UNUSEDSIGNAL */
    // Only the merge enable of the control word concerns the combiner.
    input zam_ctrl_t            ctrl_i,
    /* verilator lint_on UNUSEDSIGNAL */
          zam_merge_if.combiner merge,
          zam_split_if.combiner split,
          zam_free_if.sink      free
);

  logic       group_write;
  zam_entry_t group_write_entry;
  zam_value_t group_write_value;
  logic       member_write;
  zam_entry_t member_write_entry;
  zam_value_t member_write_prefix;
  zam_class_e member_write_class;
  zam_size_e  member_write_size;
  logic       member_write_head;
  logic       prefix_read;
  zam_entry_t prefix_read_entry;
  zam_value_t prefix;

  // MERGE SIDE
  zam_combiner_merge u_merge (
      .clk_i                (clk_i),
      .rst_ni               (rst_ni),
      .merge_enable_i       (ctrl_i.merge_enable),
      .append_valid_i       (merge.append_valid),
      .append_req_i         (merge.append_req),
      .append_slot_i        (merge.append_slot),
      .append_first_i       (merge.append_first),
      .merge_o              (merge.merge),
      .merge_group_o        (merge.merge_group),
      .merge_index_o        (merge.merge_index),
      .close_valid_i        (merge.close_valid),
      .close_slot_i         (merge.close_slot),
      .close_last_i         (merge.close_last),
      .close_append_i       (merge.close_append),
      .group_busy_o         (merge.group_busy),
      .group_write_o        (group_write),
      .group_write_entry_o  (group_write_entry),
      .group_write_value_o  (group_write_value),
      .member_write_o       (member_write),
      .member_write_entry_o (member_write_entry),
      .member_write_prefix_o(member_write_prefix),
      .member_write_class_o (member_write_class),
      .member_write_size_o  (member_write_size),
      .member_write_head_o  (member_write_head)
  );

  // GROUP RAM
  // Issue never reads a busy group, so a read never meets the write of its row.
  zam_rf_1r1w #(
      .DEPTH(ZAM_ENTRIES),
      .WIDTH(ZAM_RET_W)
  ) u_group_ram (
      .clk_i    (clk_i),
      .rd_en_i  (rst_ni && merge.read_valid),
      .rd_addr_i(merge.read_group),
      .rd_data_o(merge.read_combined),
      .wr_en_i  (group_write),
      .wr_addr_i(group_write_entry),
      .wr_data_i(group_write_value),
      .wr_mask_i('1)
  );

  // PREFIX RAM
  zam_rf_1r1w #(
      .DEPTH(ZAM_ENTRIES),
      .WIDTH(ZAM_RET_W)
  ) u_prefix_ram (
      .clk_i    (clk_i),
      .rd_en_i  (prefix_read),
      .rd_addr_i(prefix_read_entry),
      .rd_data_o(prefix),
      .wr_en_i  (member_write),
      .wr_addr_i(member_write_entry),
      .wr_data_i(member_write_prefix),
      .wr_mask_i('1)
  );

  // SPLIT SIDE
  zam_combiner_split u_split (
      .clk_i               (clk_i),
      .rst_ni              (rst_ni),
      .member_write_i      (member_write),
      .member_write_entry_i(member_write_entry),
      .member_write_class_i(member_write_class),
      .member_write_size_i (member_write_size),
      .member_write_head_i (member_write_head),
      .req_valid_i         (split.req_valid),
      .req_entry_i         (split.req_entry),
      .req_old_value_i     (split.req_old_value),
      .req_compare_equal_i (split.req_compare_equal),
      .prefix_read_o       (prefix_read),
      .prefix_read_entry_o (prefix_read_entry),
      .prefix_i            (prefix),
      .rsp_valid_o         (split.rsp_valid),
      .rsp_value_o         (split.rsp_value)
  );

endmodule
