// Pipeline, bank port and residency invariants of the atomic line buffer.
module zam_line_buffer_chk
  import zam_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,

    // PASSES
    input logic             pass_valid_i,
    input zam_pass_t        pass_i,
    input logic             bubble_i,
    input logic             result_valid_i,
    /* verilator lint_off UNUSEDSIGNAL */
    // The result payload is checked by the testbench, only its tags here.
    input zam_pass_result_t result_i,
    /* verilator lint_on UNUSEDSIGNAL */
    input logic             retire_valid_i,
    input zam_slot_t        retire_slot_i,
    input logic             pass_write_i,
    input logic             fp_out_valid_i,

    // EXECUTE SOURCES
    input logic [1:0] exec_valid_i,  // pass at execute, by half used
    input logic [1:0] exec_near_low_i,
    input logic [1:0] exec_near_high_i,
    input logic [1:0] exec_far_i,

    // DIRECTORY
    input zam_slot_state_e [     ZAM_SLOTS-1:0] state_i,
    input zam_tag_t        [     ZAM_SLOTS-1:0] tag_i,
    input logic                                 alloc_valid_i,
    input zam_slot_t                            alloc_slot_i,
    input zam_line_addr_t                       alloc_line_addr_i,
    input logic            [      ZAM_WAYS-1:0] lookup_way_hit_i,
    input logic                                 lookup_valid_i,
    input zam_line_addr_t                       lookup_line_addr_i,
    input zam_line_addr_t                       lookup_copy_i,
    input logic                                 readout_done_valid_i,
    input zam_slot_t                            readout_done_slot_i,
    input logic                                 release_valid_i,
    input zam_slot_t                            release_slot_i,
    input logic            [ZAM_FILL_LANES-1:0] held_valid_i,
    input zam_slot_t       [ZAM_FILL_LANES-1:0] held_slot_i,
    input logic                                 ready_valid_i,
    input zam_slot_t                            ready_slot_i,

    // BANK PORTS
    input logic           [ZAM_WORDS-1:0] fill_valid_i,
    input zam_slot_t      [ZAM_WORDS-1:0] fill_slot_i,
    input logic           [ZAM_WORDS-1:0] fill_ready_i,
    input logic           [ZAM_WORDS-1:0] read_valid_i,
    input zam_slot_t      [ZAM_WORDS-1:0] read_slot_i,
    input logic           [ZAM_WORDS-1:0] read_ready_i,
    input logic           [ZAM_WORDS-1:0] data_valid_i,
    input logic           [ZAM_WORDS-1:0] recall_fill_valid_i,
    input logic           [ZAM_WORDS-1:0] recall_read_valid_i,
    input zam_slot_t      [ZAM_WORDS-1:0] recall_read_slot_i,
    input zam_line_addr_t [ZAM_WORDS-1:0] recall_read_line_addr_i,
    input logic           [ZAM_WORDS-1:0] recall_read_ready_i,
    input logic           [ZAM_WORDS-1:0] recall_data_valid_i,

    // WATCH
    input logic                             arm_valid_i,
    input logic                             armed_i,
    input zam_slot_t                        arm_slot_i,
    input logic                             wake_valid_i,
    input zam_slot_t                        wake_slot_i,
    input zam_wake_reason_e                 wake_reason_i,
    input logic             [ZAM_SLOTS-1:0] wake_pending_i,
    input logic             [ZAM_SLOTS-1:0] wake_recall_i,
    input logic                             wake_starve_i,

    // CONTROL AND REPORTS
    input logic inject_valid_i,
    input logic inject_done_i,

    // ECC ERRORS AND REPORTS
    input logic     [ZAM_WORDS-1:0]                bank_readout_i,
    input logic     [ZAM_WORDS-1:0]                bank_single_i,
    input logic     [ZAM_WORDS-1:0]                bank_double_i,
    input logic                                    decode_valid_i,
    input logic     [          1:0]                decode_single_i,     // bank words the pass used
    input logic     [          1:0]                decode_double_i,
    input logic     [ZAM_SLOTS-1:0][ZAM_BEATS-1:0] poison_i,
    input logic                                    ecc_poison_valid_i,
    input logic     [ZAM_WORDS-1:0]                err_valid_i,
    input zam_err_t [ZAM_WORDS-1:0]                err_i
);

  localparam int unsigned COUNT_W = $clog2(ZAM_STAGE_WRITE + 2);

  default clocking @(posedge clk_i);
  endclocking

  default disable iff (!rst_ni);

  // PASS HISTORY
  // Cleared by reset, because passes in flight at a reset are dropped.
  logic      [ZAM_STAGE_WRITE-1:0] valid_history_q;
  zam_pass_t                       pass_history_q  [ZAM_STAGE_WRITE];
  logic      [ZAM_STAGE_WRITE-1:0] fp_history_q;

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      valid_history_q <= '0;
      fp_history_q <= '0;
    end else begin
      valid_history_q <= {valid_history_q[ZAM_STAGE_WRITE-2:0], pass_valid_i};
      fp_history_q <= {
        fp_history_q[ZAM_STAGE_WRITE-2:0], pass_valid_i && pass_i.op_class == ZAM_CL_FP
      };
    end
  end

  always_ff @(posedge clk_i) begin
    pass_history_q[0] <= pass_i;
    for (int stage = 1; stage < ZAM_STAGE_WRITE; stage++) begin
      pass_history_q[stage] <= pass_history_q[stage-1];
    end
  end

  logic      write_stage_valid;
  /* verilator lint_off UNUSEDSIGNAL */
  // Only the tags of the delayed pass are compared.
  zam_pass_t write_stage_pass;
  /* verilator lint_on UNUSEDSIGNAL */

  assign write_stage_valid = valid_history_q[ZAM_STAGE_WRITE-1];
  assign write_stage_pass  = pass_history_q[ZAM_STAGE_WRITE-1];

  // PASSES IN FLIGHT PER SLOT
  // Counted from the pass handshake to its retire, independent of the RTL stages.
  logic [ZAM_SLOTS-1:0][COUNT_W-1:0] in_flight_q;
  logic [ZAM_SLOTS-1:0]              busy;

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      in_flight_q <= '0;
    end else begin
      for (int slot = 0; slot < ZAM_SLOTS; slot++) begin
        in_flight_q[slot] <= in_flight_q[slot]
            + COUNT_W'(pass_valid_i && int'(pass_i.slot) == slot)
            - COUNT_W'(retire_valid_i && int'(retire_slot_i) == slot);
      end
    end
  end

  always_comb begin
    for (int slot = 0; slot < ZAM_SLOTS; slot++) begin
      busy[slot] = in_flight_q[slot] != '0 || (pass_valid_i && int'(pass_i.slot) == slot);
    end
  end

  // VICTIM READOUT PENDING PER SLOT
  logic [ZAM_SLOTS-1:0] readout_pending_q;

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      readout_pending_q <= '0;
    end else begin
      if (alloc_valid_i) begin
        readout_pending_q[alloc_slot_i] <= state_i[alloc_slot_i] != ZAM_SLOT_INVALID;
      end
      if (readout_done_valid_i) begin
        readout_pending_q[readout_done_slot_i] <= 1'b0;
      end
      if (release_valid_i) begin
        readout_pending_q[release_slot_i] <= 1'b0;
      end
    end
  end

  // WRITE STAGE AT ONE DEPTH
  a_result_latency :
  assert property (result_valid_i == write_stage_valid);

  a_result_head :
  assert property (result_valid_i |-> result_i.head == write_stage_pass.head
                   && result_i.members == write_stage_pass.members);

  a_retire_with_result :
  assert property (retire_valid_i == result_valid_i
                   && (!retire_valid_i || retire_slot_i == write_stage_pass.slot));

  a_pass_write_at_write_stage :
  assert property (pass_write_i |-> write_stage_valid);

  a_fp_result_at_write_stage :
  assert property (fp_out_valid_i == fp_history_q[ZAM_STAGE_WRITE-1]);

  a_result_status :
  assert property (result_valid_i |-> result_i.status inside {ZAM_ST_OK, ZAM_ST_POISON,
                                                              ZAM_ST_ECC, ZAM_ST_NOT_ARMED});

  a_not_armed_only_wait :
  assert property (result_valid_i && result_i.status == ZAM_ST_NOT_ARMED
                   |-> write_stage_pass.op_class == ZAM_CL_WAIT);

  // BANK PORTS AND PASSES IN FLIGHT
  for (genvar bank = 0; bank < ZAM_WORDS; bank++) begin : g_bank
    a_no_fill_in_flight :
    assert property (fill_valid_i[bank] && fill_ready_i[bank] |-> !busy[fill_slot_i[bank]]);

    a_no_fill_before_readout :
    assert property (fill_valid_i[bank] && fill_ready_i[bank]
                     |-> !readout_pending_q[fill_slot_i[bank]]);

    a_no_readout_in_flight :
    assert property (read_valid_i[bank] && read_ready_i[bank] |-> !busy[read_slot_i[bank]]);

    a_no_recall_readout_in_flight :
    assert property (recall_read_valid_i[bank] && recall_read_ready_i[bank]
                     |-> !busy[recall_read_slot_i[bank]]);

    // A reset in the last two cycles drops reads that were in flight.
    a_readout_data_latency :
    assert property ($past(
        rst_ni
    ) && $past(
        rst_ni, 2
    ) |-> data_valid_i[bank] == $past(
        read_valid_i[bank] && read_ready_i[bank], 2
    ));

    a_recall_data_latency :
    assert property ($past(
        rst_ni
    ) && $past(
        rst_ni, 2
    ) |-> recall_data_valid_i[bank] == $past(
        recall_read_valid_i[bank] && recall_read_ready_i[bank], 2
    ));

    a_recall_first :
    assert property (recall_read_valid_i[bank] && recall_read_ready_i[bank]
                     |-> !read_ready_i[bank]);
  end

  a_recall_port_no_fill :
  assert property (recall_fill_valid_i == '0);

  // RESET
  a_ready_low_in_reset :
  assert property (@(posedge clk_i) disable iff (1'b0)
                   !rst_ni |-> fill_ready_i == '0 && read_ready_i == '0
                               && recall_read_ready_i == '0);

  a_outputs_known :
  assert property (!$isunknown(
      {
        result_valid_i,
        retire_valid_i,
        bubble_i,
        fill_ready_i,
        read_ready_i,
        recall_read_ready_i,
        data_valid_i,
        recall_data_valid_i,
        arm_valid_i,
        wake_valid_i,
        inject_done_i,
        err_valid_i
      }
  ));

  // INPUT RULES OF THE TRACKER AND ENGINES
  logic [ZAM_FP_ISSUE_GAP-1:1] fp_recent;

  for (genvar distance = 1; distance < ZAM_FP_ISSUE_GAP; distance++) begin : g_gap
    assign fp_recent[distance] = fp_history_q[distance-1]
        && pass_history_q[distance-1].slot == pass_i.slot;
  end

  a_fp_issue_gap :
  assert property (pass_valid_i |-> fp_recent == '0);

  // A recall may drain the slot in the cycle its last pass is issued.
  a_pass_on_valid_slot :
  assert property (pass_valid_i
                   |-> state_i[pass_i.slot] inside {ZAM_SLOT_VALID, ZAM_SLOT_DRAINING});

  a_pair_is_aligned_compare :
  assert property (pass_valid_i && pass_i.size == ZAM_SIZE_16
                   |-> pass_i.op_class == ZAM_CL_CMP && !pass_i.word[0]
                       && pass_i.byte_offset == '0);

  a_alloc_not_busy :
  assert property (alloc_valid_i |-> !busy[alloc_slot_i]
                   && state_i[alloc_slot_i] inside {ZAM_SLOT_INVALID, ZAM_SLOT_VALID});

  a_alloc_in_set :
  assert property (alloc_valid_i |-> alloc_slot_i[ZAM_SLOT_W-1:ZAM_WAY_W] == zam_set_of(
      alloc_line_addr_i
  ));

  // The slot keeps its tag until the recall releases it.
  for (genvar bank = 0; bank < ZAM_WORDS; bank++) begin : g_recall_line
    a_recall_read_line :
    assert property (recall_read_valid_i[bank]
                     |-> recall_read_line_addr_i[bank] == {
                       tag_i[recall_read_slot_i[bank]],
                       recall_read_slot_i[bank][ZAM_SLOT_W-1:ZAM_WAY_W]
                     });
  end

  a_lookup_unique :
  assert property ($onehot0(lookup_way_hit_i));

  a_lookup_copy :
  assert property (lookup_valid_i |-> lookup_copy_i == lookup_line_addr_i);

  // Both fill lanes may report a held line in one cycle, never the same slot.
  for (genvar lane = 0; lane < ZAM_FILL_LANES; lane++) begin : g_held
    a_held_while_filling :
    assert property (held_valid_i[lane] |-> state_i[held_slot_i[lane]] == ZAM_SLOT_FILLING);
  end

  a_held_slots_differ :
  assert property (&held_valid_i |-> held_slot_i[0] != held_slot_i[1]);

  // The poison bits of a held line reach the directory one cycle after the
  // report and are written then, so the line must not turn valid in the
  // cycle of its last beat or the next one.
  for (genvar lane = 0; lane < ZAM_FILL_LANES; lane++) begin : g_held_ready
    a_ready_after_held_poison :
    assert property (held_valid_i[lane]
                     |-> !(ready_valid_i && ready_slot_i == held_slot_i[lane])
                     ##1 !(ready_valid_i && ready_slot_i == $past(held_slot_i[lane])));
  end

  // WATCH
  a_arm_only_wait :
  assert property (arm_valid_i |-> write_stage_valid
                   && write_stage_pass.op_class == ZAM_CL_WAIT && arm_slot_i == write_stage_pass.slot);

  // Only a recall drain can leave passes in flight behind a pending leave wake.
  a_arm_after_eviction :
  assert property (arm_valid_i && armed_i && wake_pending_i[arm_slot_i]
                   |-> wake_recall_i[arm_slot_i]);

  a_leave_wake_after_passes :
  assert property (wake_valid_i && wake_reason_i != ZAM_WAKE_WRITE |-> !busy[wake_slot_i]);

  a_write_wake_at_write_stage :
  assert property (wake_valid_i && wake_reason_i == ZAM_WAKE_WRITE
                   |-> write_stage_valid && wake_slot_i == write_stage_pass.slot);

  // WAKE STARVATION
  // The bubble asked for at the limit leaves issue a cycle later, reaches the
  // write stage ZAM_STAGE_WRITE + 2 cycles after that, and the tracker may
  // take it one cycle late. The leave wake goes out in that hole.
  localparam int unsigned STARVE_SPAN = ZAM_STAGE_WRITE + 5;
  localparam int unsigned SPAN_W = $clog2(STARVE_SPAN + 1);

  logic [SPAN_W-1:0] starve_cycles_q;

  always_ff @(posedge clk_i) begin
    if (!rst_ni || !wake_starve_i) begin
      starve_cycles_q <= '0;
    end else if (starve_cycles_q != SPAN_W'(STARVE_SPAN)) begin
      starve_cycles_q <= starve_cycles_q + SPAN_W'(1);
    end
  end

  a_starved_wake_leaves :
  assert property (wake_starve_i |-> starve_cycles_q < SPAN_W'(STARVE_SPAN));

  // ECC REPORTS
  // Every error found in a cycle gets a report in the next, whatever read it,
  // except in a pass on a poisoned line, which is answered POISON and reports
  // nothing.
  localparam int unsigned ERR_COUNT_W = $clog2(ZAM_WORDS + 1);

  logic                   decode_poisoned;
  logic [ERR_COUNT_W-1:0] found;
  logic [ERR_COUNT_W-1:0] found_double;
  logic [ERR_COUNT_W-1:0] found_q;
  logic [ERR_COUNT_W-1:0] found_double_q;
  logic [ERR_COUNT_W-1:0] reported_double;

  always_comb begin
    found = '0;
    found_double = '0;
    reported_double = '0;
    for (int bank = 0; bank < ZAM_WORDS; bank++) begin
      if (bank_readout_i[bank]) begin
        found = found + ERR_COUNT_W'(bank_single_i[bank] | bank_double_i[bank]);
        found_double = found_double + ERR_COUNT_W'(bank_double_i[bank]);
      end
      if (err_valid_i[bank] && err_i[bank].kind == ZAM_ERR_ECC_DOUBLE) begin
        reported_double = reported_double + ERR_COUNT_W'(1);
      end
    end
    for (int half = 0; half < 2; half++) begin
      if (decode_valid_i && !decode_poisoned) begin
        found = found + ERR_COUNT_W'(decode_single_i[half] | decode_double_i[half]);
        found_double = found_double + ERR_COUNT_W'(decode_double_i[half]);
      end
    end
  end

  assign decode_poisoned = |poison_i[pass_history_q[0].slot];

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      found_q <= '0;
      found_double_q <= '0;
    end else begin
      found_q <= found;
      found_double_q <= found_double;
    end
  end

  a_every_error_reported :
  assert property (ERR_COUNT_W'($countones(err_valid_i)) == found_q);

  a_every_double_reported :
  assert property (reported_double == found_double_q);

  a_poisoned_pass_sets_nothing :
  assert property (decode_valid_i && decode_poisoned |-> !ecc_poison_valid_i);

  for (genvar bank = 0; bank < ZAM_WORDS; bank++) begin : g_report
    a_report_names_its_bank :
    assert property (err_valid_i[bank] |-> int'(err_i[bank].word) == bank);
  end

  // EXECUTE SOURCES
  // The ALU ORs its three candidate results, so every used half must take
  // exactly one old value source.
  for (genvar half = 0; half < 2; half++) begin : g_exec
    a_exec_one_source :
    assert property (exec_valid_i[half] |-> $onehot(
        {exec_near_low_i[half], exec_near_high_i[half], exec_far_i[half]}
    ));
  end

  // ERROR INJECTION
  a_inject_done_pulse :
  assert property (inject_done_i |=> !inject_done_i);

  a_inject_done_armed :
  assert property (inject_done_i |-> $past(inject_valid_i && pass_write_i));

endmodule

bind zam_line_buffer zam_line_buffer_chk u_zam_line_buffer_chk (
    .clk_i                  (clk_i),
    .rst_ni                 (&rst_ni),
    .pass_valid_i           (pass.valid),
    .pass_i                 (pass.pass),
    .bubble_i               (pass.bubble),
    .result_valid_i         (result.valid),
    .result_i               (result.result),
    .retire_valid_i         (pass.retire_valid),
    .retire_slot_i          (pass.retire_slot),
    .pass_write_i           (wr_valid),
    .fp_out_valid_i         (u_rmw.fp_out_valid),
    .exec_valid_i           ({2{u_rmw.valid_q[2]}} & {u_rmw.pair[2], 1'b1}),
    .exec_near_low_i        (u_rmw.near_low_q),
    .exec_near_high_i       (u_rmw.near_high_q),
    .exec_far_i             (u_rmw.fp_near_q | u_rmw.base_sel_q),
    .state_i                (dir.state),
    .tag_i                  (dir.tag),
    .alloc_valid_i          (dir.alloc_valid),
    .alloc_slot_i           (dir.alloc_slot),
    .alloc_line_addr_i      (dir.alloc_line_addr),
    .lookup_way_hit_i       (u_directory.u_lookup.way_hit),
    .lookup_valid_i         (dir.lookup_valid),
    .lookup_line_addr_i     (dir.lookup_line_addr),
    .lookup_copy_i          (u_directory.lookup_line_addr_q),
    .readout_done_valid_i   (residency.readout_done_valid),
    .readout_done_slot_i    (residency.readout_done_slot),
    .release_valid_i        (residency.release_valid),
    .release_slot_i         (residency.release_slot),
    .held_valid_i           (residency.held_valid),
    .held_slot_i            (residency.held_slot),
    .ready_valid_i          (residency.ready_valid),
    .ready_slot_i           (residency.ready_slot),
    .fill_valid_i           (bank.fill_valid),
    .fill_slot_i            (bank.fill_slot),
    .fill_ready_i           (bank.fill_ready),
    .read_valid_i           (bank.read_valid),
    .read_slot_i            (bank.read_slot),
    .read_ready_i           (bank.read_ready),
    .data_valid_i           (bank.data_valid),
    .recall_fill_valid_i    (recall_bank.fill_valid),
    .recall_read_valid_i    (recall_bank.read_valid),
    .recall_read_slot_i     (recall_bank.read_slot),
    .recall_read_line_addr_i(recall_bank.read_line_addr),
    .recall_read_ready_i    (recall_bank.read_ready),
    .recall_data_valid_i    (recall_bank.data_valid),
    .arm_valid_i            (watch.arm_valid),
    .armed_i                (watch.armed),
    .arm_slot_i             (watch.arm.slot),
    .wake_valid_i           (watch.wake_valid),
    .wake_slot_i            (watch.wake_slot),
    .wake_reason_i          (watch.wake_reason),
    .wake_pending_i         (u_wake.pending_q),
    .wake_recall_i          (u_wake.recall_q),
    .wake_starve_i          (wake_starve),
    .inject_valid_i         (ctrl_i.inject_valid),
    .inject_done_i          (inject_done_o),
    .bank_readout_i         (u_bank_sched.engine_rd_q | u_bank_sched.recall_rd_q),
    .bank_single_i          (rd_single),
    .bank_double_i          (rd_double),
    .decode_valid_i         (u_rmw.valid_q[1]),
    .decode_single_i        (u_rmw.single_used),
    .decode_double_i        (u_rmw.double_used),
    .poison_i               (poison),
    .ecc_poison_valid_i     (ecc_poison_valid),
    .err_valid_i            (err_valid_o),
    .err_i                  (err_o)
);
