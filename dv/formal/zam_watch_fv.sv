// Proof harness for the wake of one watch entry.
module zam_watch_fv
  import zam_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,

    input logic             arm_valid,
    input zam_watch_arm_t   arm,
    input logic             wake_valid,
    input zam_slot_t        wake_slot,
    input zam_wake_reason_e wake_reason,
    input logic             free_valid,
    input zam_entry_t       free_entry,
    input logic             wake_ready,
    input logic             port_ready
);

  // DEVICE UNDER PROOF
  zam_watch_if watch ();
  zam_free_if free ();
  zam_evt_if wake ();
  logic     err_valid;
  zam_err_t err;
  logic     wake_pulse;

  assign watch.arm_valid   = arm_valid;
  assign watch.arm         = arm;
  assign watch.wake_valid  = wake_valid;
  assign watch.wake_slot   = wake_slot;
  assign watch.wake_reason = wake_reason;
  assign free.valid        = free_valid;
  assign free.entry        = free_entry;

  // The queue helpers below are written for three rows.
  localparam int unsigned QUEUE_DEPTH = 3;

  logic wake_accepted;

  zam_watch_table #(
      .OUT_DEPTH(QUEUE_DEPTH)
  ) u_dut (
      .clk_i          (clk_i),
      .rst_ni         (rst_ni),
      .watch          (watch),
      .free           (free),
      .wake           (wake),
      .wake_accepted_i(wake_accepted),
      .err_valid_o    (err_valid),
      .err_o          (err),
      .wake_o         (wake_pulse)
  );

  // EVENT PORT
  // The arbiter's port register holds one wake. It takes a wake only when it
  // is empty or taken in the same cycle, and a release can keep it from the
  // wake (wake_ready low). Every wake accepted at the port is reported one
  // cycle later.
  logic port_valid_q;
  logic port_take;
  logic accept_pulse_q;

  assign port_take = port_ready && port_valid_q;
  assign wake.ready = wake_ready && (!port_valid_q || port_take);
  assign wake_accepted = accept_pulse_q;

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      port_valid_q   <= 1'b0;
      accept_pulse_q <= 1'b0;
    end else begin
      if (!port_valid_q || port_take) begin
        port_valid_q <= wake.valid && wake.ready;
      end
      accept_pulse_q <= port_take;
    end
  end

  // TRACKED ENTRY
  // The entry is the row the RAM model keeps. An arm writes the row of the
  // entry it takes, and a wake is matched by the entry it leaves.
  logic [ZAM_WATCH_W-1:0] tracked;
  logic                   tracked_arm;
  logic                   tracked_wake;
  logic                   tracked_free;

  assign tracked = u_dut.u_row_ram.g_column[0].g_128.u_macro.kept_address;
  assign tracked_arm = u_dut.u_row_ram.wr_en_i && (u_dut.u_row_ram.wr_addr_i == tracked);
  assign tracked_wake = wake.valid && wake.ready && (u_dut.out_head.index == tracked);

  // WATCH RECORD
  // A sent watch has its wake past the table. Ahead counts the wakes sent
  // before it that are not yet accepted, so it is freed by the acceptance
  // that finds none ahead.
  logic                   live_q;
  logic                   marked_q;
  logic                   accepted_q;
  logic                   sent_q;
  logic             [1:0] ahead_q;
  zam_watch_arm_t         arm_q;
  zam_wake_reason_e       reason_q;

  assign tracked_free = sent_q && wake_accepted && (ahead_q == '0);

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      live_q     <= 1'b0;
      marked_q   <= 1'b0;
      accepted_q <= 1'b0;
      sent_q     <= 1'b0;
    end else if (tracked_arm) begin
      live_q     <= 1'b1;
      marked_q   <= 1'b0;
      accepted_q <= 1'b0;
      sent_q     <= 1'b0;
    end else if (tracked_free) begin
      live_q     <= 1'b0;
      marked_q   <= 1'b0;
      accepted_q <= 1'b0;
      sent_q     <= 1'b0;
    end else if (tracked_wake) begin
      sent_q <= 1'b1;
    end else if (live_q) begin
      marked_q   <= marked_q || (wake_valid && (wake_slot == arm_q.slot));
      accepted_q <= accepted_q || (free_valid && (free_entry == arm_q.entry));
    end
  end

  always_ff @(posedge clk_i) begin
    if (tracked_wake) begin
      ahead_q <= 2'(port_valid_q);
    end else if (sent_q && wake_accepted && (ahead_q != '0)) begin
      ahead_q <= ahead_q - 2'd1;
    end
  end

  always_ff @(posedge clk_i) begin
    if (tracked_arm) begin
      arm_q <= arm;
    end
    if (live_q && !marked_q && wake_valid && (wake_slot == arm_q.slot)) begin
      reason_q <= wake_reason;
    end
  end

  // ENVIRONMENT
  // The entry of a WAIT is released once, after its arm.
  logic started_q = 1'b0;

  always_ff @(posedge clk_i) begin
    started_q <= 1'b1;
  end

  always_comb begin
    assume (started_q || !rst_ni);
    assume (!(live_q && arm_valid && (arm.entry == arm_q.entry) && !accepted_q));
  end

  // PROPERTIES
  // A wake leaves only for a live watch that was marked and whose response
  // was taken, once, with the fields of its arm and the reason of its mark.
  // The entry is not armed again before its wake is accepted at the port.
  always_comb begin
    if (rst_ni) begin
      a_wake_owed : assert (!tracked_wake || (live_q && !sent_q && marked_q && accepted_q));
      a_arm_free : assert (!tracked_arm || !live_q);
      a_wake_fields :
      assert (!tracked_wake || (wake.evt.src_id == arm_q.src_id
          && wake.evt.txn_id == arm_q.txn_id && wake.evt.line_addr == arm_q.line_addr));
      a_wake_reason : assert (!tracked_wake || wake.evt.reason == reason_q);
    end
  end

  // INDUCTION HELPERS
  // The tracked entry's flops, its RAM row and its copies in the read stage
  // and the output queue agree with the record, and at most one copy is on
  // its way. A queue row holds the entry index, the reason and the RAM row,
  // from the top bit down.
  localparam int unsigned ROW_W = $bits(zam_line_addr_t) + ZAM_SRC_W + ZAM_TXN_W;
  localparam int unsigned ITEM_W = ZAM_WATCH_W + $bits(zam_wake_reason_e) + ROW_W;
  logic [      ROW_W-1:0] tracked_row;
  logic [     ITEM_W-1:0] tracked_item;
  logic                   read_copy;
  logic                   read_good;
  logic [QUEUE_DEPTH-1:0] queue_copy;
  logic [QUEUE_DEPTH-1:0] queue_good;
  logic [            2:0] copies;
  logic [            1:0] read_pointer;
  logic [            1:0] write_pointer;
  logic [            1:0] count;

  assign tracked_row = {arm_q.line_addr, arm_q.src_id, arm_q.txn_id};
  assign tracked_item = {tracked, reason_q, tracked_row};
  assign read_pointer = u_dut.u_out_queue.read_pointer_q;
  assign write_pointer = u_dut.u_out_queue.write_pointer_q;
  assign count = u_dut.u_out_queue.count_q;

  assign read_copy = u_dut.read_valid_q && (u_dut.read_index_q == tracked);
  assign read_good = u_dut.read_reason_q == reason_q && u_dut.u_row_ram.rd_data_o == tracked_row;

  for (genvar row = 0; row < QUEUE_DEPTH; row++) begin : g_queue
    logic [1:0] offset;
    assign offset = (2'(row) >= read_pointer) ? 2'(row) - read_pointer
        : 2'(row) + 2'(QUEUE_DEPTH) - read_pointer;
    assign queue_copy[row] = (offset < count)
        && (u_dut.u_out_queue.storage_q[row][ITEM_W-1-:ZAM_WATCH_W] == tracked);
    assign queue_good[row] = u_dut.u_out_queue.storage_q[row] == tracked_item;
  end

  assign copies = 3'(read_copy) + 3'(queue_copy[0]) + 3'(queue_copy[1]) + 3'(queue_copy[2]);

  // A sent entry has one copy in the sent queue, at its place in the order
  // of acceptance, and no other row in use names it.
  localparam int unsigned SENT_DEPTH = 3;
  logic [           1:0] sent_read_pointer;
  logic [           1:0] sent_write_pointer;
  logic [           1:0] sent_count;
  logic [SENT_DEPTH-1:0] sent_copy;
  logic [SENT_DEPTH-1:0] sent_place;

  assign sent_read_pointer = u_dut.u_sent_queue.read_pointer_q;
  assign sent_write_pointer = u_dut.u_sent_queue.write_pointer_q;
  assign sent_count = u_dut.u_sent_queue.count_q;

  for (genvar row = 0; row < SENT_DEPTH; row++) begin : g_sent
    logic [1:0] offset;
    assign offset = (2'(row) >= sent_read_pointer) ? 2'(row) - sent_read_pointer
        : 2'(row) + 2'(SENT_DEPTH) - sent_read_pointer;
    assign sent_copy[row] = (offset < sent_count) && (u_dut.u_sent_queue.storage_q[row] == tracked);
    assign sent_place[row] = sent_q && (offset == ahead_q);
  end

  always_comb begin
    if (rst_ni) begin
      h_queue_shape :
      assert (count <= 2'(QUEUE_DEPTH) && read_pointer < 2'(QUEUE_DEPTH)
          && write_pointer < 2'(QUEUE_DEPTH)
          && u_dut.u_out_queue.full_q == (count == 2'(QUEUE_DEPTH))
          && u_dut.u_out_queue.empty_q == (count == '0)
          && 32'(write_pointer) == (32'(read_pointer) + 32'(count)) % QUEUE_DEPTH);
      h_credit : assert (32'(u_dut.credit_q) + 32'(u_dut.read_valid_q) + 32'(count) == QUEUE_DEPTH);
      h_live_valid : assert (live_q == u_dut.valid_q[tracked]);
      h_live_flags :
      assert (!live_q || (u_dut.pending_q[tracked] == marked_q
          && u_dut.accepted_q[tracked] == accepted_q
          && u_dut.slot_q[tracked] == arm_q.slot && u_dut.entry_q[tracked] == arm_q.entry
          && u_dut.u_row_ram.g_column[0].g_128.u_macro.kept_row == 64'(tracked_row)));
      h_live_reason : assert (!live_q || !marked_q || u_dut.reason_q[tracked] == reason_q);
      h_queued : assert (!u_dut.queued_q[tracked] || (live_q && marked_q && accepted_q));
      h_copies : assert (copies == 3'(live_q && u_dut.queued_q[tracked] && !sent_q));
      h_read_copy : assert (!read_copy || read_good);
      h_queue_copy : assert ((queue_copy & ~queue_good) == '0);
      h_sent_shape :
      assert (sent_count <= 2'(SENT_DEPTH) && sent_read_pointer < 2'(SENT_DEPTH)
          && sent_write_pointer < 2'(SENT_DEPTH)
          && u_dut.u_sent_queue.full_q == (sent_count == 2'(SENT_DEPTH))
          && u_dut.u_sent_queue.empty_q == (sent_count == '0)
          && 32'(sent_write_pointer) == (32'(sent_read_pointer) + 32'(sent_count)) % SENT_DEPTH);
      h_sent_count : assert (32'(sent_count) == 32'(port_valid_q) + 32'(accept_pulse_q));
      h_sent_flags :
      assert (!sent_q || (live_q && u_dut.queued_q[tracked] && ahead_q < sent_count));
      h_sent_copy : assert (sent_copy == sent_place);
    end
  end

endmodule
