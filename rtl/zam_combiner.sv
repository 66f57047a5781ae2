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

  // OPEN GROUPS OF U_MERGE
  logic       [ZAM_OPEN_GROUPS-1:0]                     open;
  zam_slot_t  [ZAM_OPEN_GROUPS-1:0]                     open_slot;
  zam_entry_t [ZAM_OPEN_GROUPS-1:0]                     open_group;
  logic       [ZAM_OPEN_GROUPS-1:0][  ZAM_MEMBER_W-1:0] open_last;
  logic       [ZAM_OPEN_GROUPS-1:0][ZAM_WORD_IDX_W-1:0] open_word;
  logic       [ZAM_OPEN_GROUPS-1:0][ZAM_BYTE_IDX_W-1:0] open_offset;
  zam_size_e  [ZAM_OPEN_GROUPS-1:0]                     open_size;
  zam_class_e [ZAM_OPEN_GROUPS-1:0]                     open_class;
  zam_value_t [ZAM_OPEN_GROUPS-1:0]                     open_compare;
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

  // MERGE DECISION
  // The merge ports are decided here from the append and the open-group table
  // of u_merge. Both sides below keep their own hierarchy in synthesis, so abc
  // maps this logic alone and times the paths from the append to the merge
  // ports as its critical ones. In one module with the fold loop, abc spends
  // the slack of these paths on area.
  logic [ZAM_OPEN_GROUPS-1:0] slot_hit;
  logic [ZAM_OPEN_GROUPS-1:0] key_match;
  logic [ZAM_OPEN_GROUPS-1:0] compare_match;
  logic [ZAM_OPEN_GROUPS-1:0] merge_hit;
  logic                       append_compare;

  assign append_compare = merge.append_req.op_class == ZAM_CL_CMP;

  // The compare value is masked with the group's own size, which equals the
  // append's size whenever the key matches. This keeps the size decode of the
  // append off the merge path. Stored bits above the size must be zero.
  for (genvar index = 0; index < ZAM_OPEN_GROUPS; index++) begin : g_match
    assign slot_hit[index] = open[index] && (open_slot[index] == merge.append_slot);
    assign key_match[index] =
        (open_word[index] == merge.append_req.word) &&
        (open_offset[index] == merge.append_req.byte_offset) &&
        (open_size[index] == merge.append_req.size) &&
        (open_class[index] == merge.append_req.op_class);
    assign compare_match[index] =
        !(|((merge.append_req.compare ^ open_compare[index]) & zam_size_mask(open_size[index]))) &&
        !(|(open_compare[index] & ~zam_size_mask(open_size[index])));
    assign merge_hit[index] =
        slot_hit[index] && key_match[index] && (!append_compare || compare_match[index]);
  end

  // At most one open group per slot, so the slot hit alone selects the entry.
  assign merge.merge = merge.append_valid && ctrl_i.merge_enable &&
      zam_mergeable(merge.append_req.op_class) && !merge.append_first && !merge.close_append &&
      (|merge_hit);

  // MERGE GROUP AND INDEX
  // A tree of 2:1 muxes picks the lowest hit, and no hit selects entry 0. Each
  // level passes on the left value when the left half has a hit.
  localparam int unsigned SELECT_LEVELS = $clog2(ZAM_OPEN_GROUPS);

  logic       [SELECT_LEVELS:0][ZAM_OPEN_GROUPS-1:0]                   select_hit;
  zam_entry_t [SELECT_LEVELS:0][ZAM_OPEN_GROUPS-1:0]                   select_group;
  logic       [SELECT_LEVELS:0][ZAM_OPEN_GROUPS-1:0][ZAM_MEMBER_W-1:0] select_index;

  always_comb begin
    select_hit = '0;
    select_group = '0;
    select_index = '0;
    for (int index = 0; index < ZAM_OPEN_GROUPS; index++) begin
      select_hit[0][index] = slot_hit[index];
      select_group[0][index] = open_group[index];
      select_index[0][index] = open_last[index] + ZAM_MEMBER_W'(1);
    end

    for (int level = 0; level < SELECT_LEVELS; level++) begin
      for (int node = 0; node < (ZAM_OPEN_GROUPS >> (level + 1)); node++) begin
        select_hit[level+1][node] = select_hit[level][2*node] || select_hit[level][2*node+1];
        if (select_hit[level][2*node]) begin
          select_group[level+1][node] = select_group[level][2*node];
          select_index[level+1][node] = select_index[level][2*node];
        end else begin
          select_group[level+1][node] = select_group[level][2*node+1];
          select_index[level+1][node] = select_index[level][2*node+1];
        end
      end
    end
  end

  assign merge.merge_group = select_hit[SELECT_LEVELS][0] ?
      select_group[SELECT_LEVELS][0] : open_group[0];
  assign merge.merge_index = select_hit[SELECT_LEVELS][0] ?
      select_index[SELECT_LEVELS][0] : select_index[0][0];

  // MERGE SIDE
  zam_combiner_merge u_merge (
      .clk_i                (clk_i),
      .rst_ni               (rst_ni),
      .merge_enable_i       (ctrl_i.merge_enable),
      .append_valid_i       (merge.append_valid),
      .append_req_i         (merge.append_req),
      .append_slot_i        (merge.append_slot),
      .merge_i              (merge.merge),
      .open_o               (open),
      .open_slot_o          (open_slot),
      .open_group_o         (open_group),
      .open_last_o          (open_last),
      .open_word_o          (open_word),
      .open_offset_o        (open_offset),
      .open_size_o          (open_size),
      .open_class_o         (open_class),
      .open_compare_o       (open_compare),
      .close_valid_i        (merge.close_valid),
      .close_slot_i         (merge.close_slot),
      .close_last_i         (merge.close_last),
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
