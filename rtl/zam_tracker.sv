// Request tracker that links ops into per-line chains and issues one group per cycle.
module zam_tracker
  import zam_pkg::*;
(
    input logic                 clk_i,
    input logic                 rst_ni,
          zam_chain_if.sink     chain,
          zam_dir_if.tracker    dir,
          zam_victim_if.tracker victim,
          zam_merge_if.tracker  merge,
          zam_pass_if.tracker   pass,
          zam_residency_if.sink residency,
          zam_free_if.sink      free,

    // RECALL
    input  logic [ZAM_SLOTS-1:0] recall_block_next_i,  // block of the next cycle
    output logic [ZAM_SLOTS-1:0] inflight_zero_o,
    output logic [ZAM_SLOTS-1:0] first_pass_owed_o,

    // REFILL OF A RECALLED CHAIN
    output logic           refill_req_valid_o,
    output zam_slot_t      refill_req_slot_o,
    output zam_line_addr_t refill_req_line_addr_o,
    input  logic           refill_req_ready_i,

    // PERFORMANCE EVENTS
    output logic perf_ops_o,
    output logic perf_passes_o,
    output logic perf_merged_o,
    output logic perf_set_full_hold_o
);

  // ENTRY RAM ROW
  // The combined operand lives in the combiner, so a row keeps only what the
  // pass and a refill need from the group head.
  typedef struct packed {
    zam_line_addr_t            line_addr;
    logic [ZAM_WORD_IDX_W-1:0] word;
    logic [ZAM_BYTE_IDX_W-1:0] byte_offset;
    zam_size_e                 size;
    zam_class_e                op_class;
    zam_fp_op_e                fp_op;
    zam_fp_fmt_e               fp_fmt;
    zam_value_t                compare;
  } entry_row_t;

  localparam int unsigned ROW_W = $bits(entry_row_t);

  logic         [ZAM_SLOTS-1:0] chain_valid;
  zam_entry_t   [ZAM_SLOTS-1:0] chain_head;
  logic         [ZAM_SLOTS-1:0] chain_single;
  zam_slot_t                    look_slot;
  zam_entry_t                   look_group;
  zam_entry_t                   refill_group;
  zam_entry_t                   entry_read_group;
  logic         [ZAM_SLOTS-1:0] issue_grant;
  zam_members_t                 look_members;
  logic                         look_fp;
  logic                         look_next_last;
  logic                         issue_valid;
  zam_slot_t                    issue_slot;
  zam_entry_t                   issue_group;
  logic                         issue_last;
  logic                         append_ready;
  logic         [ZAM_SLOTS-1:0] issue_busy;
  logic                         refill_read;
  logic                         refill_read_copy;
  zam_slot_t                    refill_slot;
  entry_row_t                   write_row;
  entry_row_t                   read_row;

  // APPEND STAGE A1
  // The directory shows the state before this cycle's allocation and release,
  // so the registered lookup is corrected for both.
  logic                         lookup_taken;
  logic                         lookup_released;
  logic                         lookup_bypass;
  logic                         first_hit;
  zam_slot_t                    first_slot;

  assign dir.lookup_line_addr_next = chain.line_addr_next;
  assign dir.lookup_valid = chain.valid;
  assign dir.lookup_line_addr = chain.req.line_addr;

  assign lookup_taken = dir.alloc_valid && (dir.alloc_slot == dir.lookup_slot);
  assign lookup_released = residency.release_valid && !residency.release_refill &&
      (residency.release_slot == dir.lookup_slot);
  assign lookup_bypass = dir.alloc_valid && (dir.alloc_line_addr == chain.req.line_addr);

  assign first_hit = (dir.lookup_hit && !lookup_taken && !lookup_released) || lookup_bypass;
  assign first_slot = lookup_bypass ? dir.alloc_slot : dir.lookup_slot;

  // APPEND STAGE A2
  logic                         second_valid_q;
  zam_chain_req_t               second_req_q;
  logic                         second_hit_q;
  zam_slot_t                    second_slot_q;
  logic                         release_clash;
  logic                         step;
  logic                         advance;
  zam_slot_t                    step_slot;

  // A hit on a slot that its recall releases in this cycle without a refill
  // does not move on. The release saw no chain, so the op would be left on an
  // invalid slot. It asks for a victim in the next cycle instead.
  assign release_clash = second_valid_q && second_hit_q && residency.release_valid &&
      !residency.release_refill && (residency.release_slot == second_slot_q);

  assign victim.req_valid = rst_ni && second_valid_q && !second_hit_q;
  assign victim.req_line_addr = second_req_q.line_addr;

  assign step = rst_ni && second_valid_q && (second_hit_q ? !release_clash : victim.grant);
  assign advance = !second_valid_q || step;
  assign step_slot = second_hit_q ? second_slot_q : victim.slot;

  assign dir.alloc_valid = victim.req_valid && victim.grant;
  assign dir.alloc_slot = victim.slot;
  assign dir.alloc_line_addr = second_req_q.line_addr;

  always_ff @(posedge clk_i) begin
    if (advance) begin
      second_req_q  <= chain.req;
      second_slot_q <= first_slot;
    end
  end

  // The advance ports are computed from their own copies of the A2 valid and
  // hit flops. Shared with step, they sat at the end of the enable tree of
  // the A2 and A3 data flops, some 700 loads. Every flop of a pair is kept,
  // or synthesis merges the pair into one flop.
  (* keep *)
  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      second_valid_q <= 1'b0;
    end else if (advance) begin
      second_valid_q <= chain.valid;
    end
  end

  (* keep *)
  always_ff @(posedge clk_i) begin
    if (advance) begin
      second_hit_q <= first_hit;
    end else if (release_clash) begin
      second_hit_q <= 1'b0;
    end
  end

  // ADVANCE PORTS
  logic second_valid_copy_q;
  logic second_hit_copy_q;
  logic port_release_clash;
  logic port_advance;

  (* keep *)
  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      second_valid_copy_q <= 1'b0;
    end else if (advance) begin
      second_valid_copy_q <= chain.valid;
    end
  end

  (* keep *)
  always_ff @(posedge clk_i) begin
    if (advance) begin
      second_hit_copy_q <= first_hit;
    end else if (release_clash) begin
      second_hit_copy_q <= 1'b0;
    end
  end

  assign port_release_clash = residency.release_valid && !residency.release_refill &&
      (residency.release_slot == second_slot_q);
  assign port_advance = !second_valid_copy_q ||
      (rst_ni && (second_hit_copy_q ? !port_release_clash : victim.grant));
  assign chain.ready = rst_ni && port_advance;

  // APPEND STAGE A3
  // The op links from flops one cycle after its slot is known, so the victim
  // choice ends at these registers and not in the chain or the combiner.
  logic                         link_valid_q;
  zam_chain_req_t               link_req_q;
  logic                         link_hit_q;
  zam_slot_t                    link_slot_q;
  logic         [ZAM_SLOTS-1:0] link_slot_onehot_q;
  logic                         link;
  zam_slot_t                    link_slot;
  logic         [ZAM_SLOTS-1:0] link_pending;  // slot of the op in A3

  (* keep *)
  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      link_valid_q <= 1'b0;
    end else begin
      link_valid_q <= step;
    end
  end

  always_ff @(posedge clk_i) begin
    if (step) begin
      link_req_q  <= second_req_q;
      link_hit_q  <= second_hit_q;
      link_slot_q <= step_slot;
      for (int slot = 0; slot < ZAM_SLOTS; slot++) begin
        link_slot_onehot_q[slot] <= step_slot == ZAM_SLOT_W'(slot);
      end
    end
  end

  // The combiner append and the op count take their own copy of the A3 valid
  // flop, away from the fanout of link into the chains and the entry RAM. Both
  // flops are kept, as above.
  logic link_valid_copy_q;
  logic port_link;

  (* keep *)
  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      link_valid_copy_q <= 1'b0;
    end else begin
      link_valid_copy_q <= step;
    end
  end

  assign link = rst_ni && link_valid_q;
  assign port_link = rst_ni && link_valid_copy_q;
  assign link_slot = link_slot_q;
  assign link_pending = {ZAM_SLOTS{link_valid_q}} & link_slot_onehot_q;

  // CANDIDATE SETS FOR THE VICTIM SNAPSHOT
  // Both come from flops, so the fill engine can register them before the
  // grant of this cycle is known.
  assign victim.look_hold_valid = rst_ni && second_valid_q;
  assign victim.look_hold_set = zam_set_of(second_req_q.line_addr);
  assign victim.look_next_valid = rst_ni && chain.valid;
  assign victim.look_next_set = zam_set_of(chain.req.line_addr);
  assign victim.advance = port_advance;
  assign victim.append_valid = rst_ni && second_valid_q && second_hit_q;
  assign victim.append_slot = second_slot_q;

  // MERGE DECISION
  assign merge.append_valid = port_link;
  assign merge.append_req = link_req_q;
  assign merge.append_slot = link_slot;
  assign merge.append_first = !link_hit_q || !chain_valid[link_slot_q];

  // CHAINS
  zam_tracker_chain u_chain (
      .clk_i           (clk_i),
      .rst_ni          (rst_ni),
      .push_valid_i    (link && !merge.merge),
      .push_slot_i     (link_slot),
      .push_entry_i    (link_req_q.entry),
      .push_fp_i       (link_req_q.op_class == ZAM_CL_FP),
      .join_valid_i    (merge.merge),
      .join_group_i    (merge.merge_group),
      .join_entry_i    (link_req_q.entry),
      .join_index_i    (merge.merge_index),
      .look_slot_i     (look_slot),
      .look_group_i    (issue_group),
      .pop_valid_i     (issue_valid),
      .look_members_o  (look_members),
      .look_fp_o       (look_fp),
      .look_next_last_o(look_next_last),
      .chain_valid_o   (chain_valid),
      .chain_head_o    (chain_head),
      .chain_single_o  (chain_single)
  );

  // ISSUE CONDITIONS OF OTHER UNITS
  // The line-valid bit and the recall block are kept in tracker flops, so the
  // arbiter starts at the top of the cycle. The valid bit takes the residency
  // events and the allocation in the directory's order, and the checker holds
  // it equal to the directory state.
  logic [ZAM_SLOTS-1:0] slot_valid_q;
  logic [ZAM_SLOTS-1:0] recall_block_q;

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      slot_valid_q   <= '0;
      recall_block_q <= '0;
    end else begin
      recall_block_q <= recall_block_next_i;
      for (int slot = 0; slot < ZAM_SLOTS; slot++) begin
        zam_slot_t index;
        index = ZAM_SLOT_W'(slot);
        if ((residency.release_valid && (residency.release_slot == index)) ||
            (residency.drain_valid && (residency.drain_slot == index))) begin
          slot_valid_q[slot] <= 1'b0;
        end else if (residency.ready_valid && (residency.ready_slot == index)) begin
          slot_valid_q[slot] <= 1'b1;
        end else if ((residency.filling_valid && (residency.filling_slot == index)) ||
            (dir.alloc_valid && (dir.alloc_slot == index))) begin
          slot_valid_q[slot] <= 1'b0;
        end
      end
    end
  end

  // ISSUE
  zam_tracker_issue u_issue (
      .clk_i            (clk_i),
      .rst_ni           (rst_ni),
      .chain_valid_i    (chain_valid),
      .chain_single_i   (chain_single),
      .chain_head_i     (chain_head),
      .head_fp_i        (look_fp),
      .head_next_last_i (look_next_last),
      .link_valid_i     (link),
      .link_slot_i      (link_slot),
      .append_slot_i    (link_slot_onehot_q),
      .slot_valid_i     (slot_valid_q),
      .recall_block_i   (recall_block_q),
      .bubble_i         (pass.bubble),
      .hold_i           (refill_read),
      .held_valid_i     (residency.held_valid),
      .held_slot_i      (residency.held_slot),
      .retire_valid_i   (pass.retire_valid),
      .retire_slot_i    (pass.retire_slot),
      .issue_valid_o    (issue_valid),
      .issue_slot_o     (issue_slot),
      .issue_grant_o    (issue_grant),
      .issue_group_o    (issue_group),
      .issue_last_o     (issue_last),
      .append_ready_o   (append_ready),
      .slot_busy_o      (issue_busy),
      .inflight_zero_o  (inflight_zero_o),
      .first_pass_owed_o(first_pass_owed_o)
  );

  // An op in A3 counts as a chain of its slot, so a recall release in that
  // cycle refills the slot and a victim choice skips it.
  assign victim.slot_busy = issue_busy | link_pending;

  // The head group of the winner comes out of the arbiter's select tree. A
  // lookup through the encoded slot would follow the pick and not fit the cycle.
  assign look_slot = refill_read ? refill_slot : issue_slot;
  assign refill_group = chain_head[refill_slot];
  assign look_group = refill_read_copy ? refill_group : issue_group;

  // The combiner ports gate the grant again with the refill read copy, as the
  // issue valid net also loads every pop, pass and pointer flop.
  logic port_issue;

  assign port_issue = rst_ni && !pass.bubble && !refill_read_copy && |issue_grant;

  // The open group of a slot is its tail, so it closes when the issued head is the tail.
  assign merge.close_valid = port_issue;
  assign merge.close_slot = issue_slot;
  assign merge.close_last = issue_last;
  assign merge.close_append = append_ready;
  assign merge.close_group = look_group;
  assign merge.read_valid = port_issue;
  assign merge.read_group = look_group;

  // ENTRY RAM
  always_comb begin
    write_row.line_addr   = link_req_q.line_addr;
    write_row.word        = link_req_q.word;
    write_row.byte_offset = link_req_q.byte_offset;
    write_row.size        = link_req_q.size;
    write_row.op_class    = link_req_q.op_class;
    write_row.fp_op       = link_req_q.fp_op;
    write_row.fp_fmt      = link_req_q.fp_fmt;
    write_row.compare     = link_req_q.compare & zam_size_mask(link_req_q.size);
  end

  // The RAM address leaves look_group only in cycles without a read, which
  // keeps the macro pins off the net of the two group ports.
  assign entry_read_group = issue_valid ? issue_group : refill_group;

  zam_rf_1r1w #(
      .DEPTH(ZAM_ENTRIES),
      .WIDTH(ROW_W)
  ) u_entry_ram (
      .clk_i    (clk_i),
      .rd_en_i  (issue_valid || refill_read),
      .rd_addr_i(entry_read_group),
      .rd_data_o(read_row),
      .wr_en_i  (link),
      .wr_addr_i(link_req_q.entry),
      .wr_data_i(write_row),
      .wr_mask_i('1)
  );

  // PASS STAGE
  logic         pass_valid_q;
  zam_entry_t   pass_head_q;
  zam_slot_t    pass_slot_q;
  zam_members_t pass_members_q;
  zam_pass_t    pass_out;

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      pass_valid_q <= 1'b0;
    end else begin
      pass_valid_q <= issue_valid;
    end
  end

  always_ff @(posedge clk_i) begin
    if (issue_valid) begin
      pass_head_q    <= issue_group;
      pass_slot_q    <= issue_slot;
      pass_members_q <= look_members;
    end
  end

  always_comb begin
    pass_out.head        = pass_head_q;
    pass_out.members     = pass_members_q;
    pass_out.slot        = pass_slot_q;
    pass_out.word        = read_row.word;
    pass_out.byte_offset = read_row.byte_offset;
    pass_out.size        = read_row.size;
    pass_out.op_class    = read_row.op_class;
    pass_out.fp_op       = read_row.fp_op;
    pass_out.fp_fmt      = read_row.fp_fmt;
    pass_out.combined    = merge.read_combined;
    pass_out.compare     = read_row.compare;
  end

  assign pass.valid = rst_ni && pass_valid_q;
  assign pass.pass = pass_out;

  assign dir.touch_valid = pass.valid;
  assign dir.touch_slot = pass_slot_q;

  // LAST PASS OF A SLOT
  // A retire frees its slot only when no younger pass of the slot is behind
  // it. Every pass retires exactly ZAM_STAGE_WRITE cycles after P0, so the
  // passes at P0 to P4 are compared with the retiring slot.
  localparam int unsigned TRAIL = ZAM_STAGE_WRITE - 1;

  logic      [TRAIL-1:0] trail_valid_q;  // passes at P1 to P4
  zam_slot_t [TRAIL-1:0] trail_slot_q;
  logic                  younger_pass;

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      trail_valid_q <= '0;
    end else begin
      trail_valid_q <= {trail_valid_q[TRAIL-2:0], pass.valid};
    end
  end

  always_ff @(posedge clk_i) begin
    trail_slot_q <= {trail_slot_q[TRAIL-2:0], pass_slot_q};
  end

  always_comb begin
    younger_pass = pass.valid && (pass_slot_q == pass.retire_slot);
    for (int stage = 0; stage < TRAIL; stage++) begin
      younger_pass = younger_pass
          || (trail_valid_q[stage] && (trail_slot_q[stage] == pass.retire_slot));
    end
  end

  // The slot flags are combined before the late retire slot selects them
  // through its own decode of the two slot fields and an OR tree. The full
  // decode is shared with the issue counters and lies behind their buffers.
  // The tree levels are kept as wires, because abc sees no port delay and
  // otherwise maps the 128 terms to a chain.
  localparam int unsigned RETIRE_LEAVES = ZAM_SLOTS / 8;
  localparam int unsigned RETIRE_BRANCHES = RETIRE_LEAVES / 4;

  logic [      ZAM_SLOTS-1:0] slot_idle;  // no chain, owed first pass or op in A3
  logic [                7:0] retire_low;
  logic [  RETIRE_LEAVES-1:0] retire_high;
  (* keep *)
  logic [  RETIRE_LEAVES-1:0] retire_leaf;  // idle slot selected among 8
  (* keep *)
  logic [RETIRE_BRANCHES-1:0] retire_branch;  // idle slot selected among 32

  for (genvar slot = 0; slot < ZAM_SLOTS; slot++) begin : g_slot_idle
    assign slot_idle[slot] = !chain_valid[slot] && !first_pass_owed_o[slot] && !link_pending[slot];
  end

  for (genvar low = 0; low < 8; low++) begin : g_retire_low
    assign retire_low[low] = pass.retire_slot[2:0] == 3'(low);
  end

  for (genvar leaf = 0; leaf < RETIRE_LEAVES; leaf++) begin : g_retire_leaf
    assign retire_high[leaf] = pass.retire_slot[ZAM_SLOT_W-1:3] == (ZAM_SLOT_W - 3)'(leaf);
    assign retire_leaf[leaf] = retire_high[leaf] && |(retire_low & slot_idle[8*leaf+:8]);
  end

  for (genvar branch = 0; branch < RETIRE_BRANCHES; branch++) begin : g_retire_branch
    assign retire_branch[branch] = |retire_leaf[4*branch+:4];
  end

  assign victim.free_valid = pass.retire_valid && !younger_pass && |retire_branch;
  assign victim.free_slot = pass.retire_slot;

  // REFILL
  zam_tracker_refill u_refill (
      .clk_i           (clk_i),
      .rst_ni          (rst_ni),
      .release_valid_i (residency.release_valid),
      .release_slot_i  (residency.release_slot),
      .release_refill_i(residency.release_refill),
      .read_o          (refill_read),
      .read_copy_o     (refill_read_copy),
      .read_slot_o     (refill_slot),
      .read_line_addr_i(read_row.line_addr),
      .req_valid_o     (refill_req_valid_o),
      .req_slot_o      (refill_req_slot_o),
      .req_line_addr_o (refill_req_line_addr_o),
      .req_ready_i     (refill_req_ready_i)
  );

  // PERFORMANCE EVENTS
  assign perf_ops_o = port_link;
  assign perf_passes_o = pass.valid;
  assign perf_merged_o = merge.merge;
  assign perf_set_full_hold_o = victim.req_valid && !victim.grant;

endmodule
