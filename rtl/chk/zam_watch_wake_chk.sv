// One wake per armed watch, after its mark and its response, with its own fields.
module zam_watch_wake_chk
  import zam_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,

    input logic                               arm_taken,
    input logic             [ZAM_WATCH_W-1:0] arm_index,
    input zam_watch_arm_t                     arm,
    input logic                               wake_valid,
    input zam_slot_t                          wake_slot,
    input zam_wake_reason_e                   wake_reason,
    input logic                               free_valid,
    input zam_entry_t                         free_entry,
    input logic                               evt_valid,
    input logic                               evt_ready,
    input logic             [  ZAM_SRC_W-1:0] evt_src_id,
    input logic             [  ZAM_TXN_W-1:0] evt_txn_id,
    input zam_line_addr_t                     evt_line_addr,
    input zam_wake_reason_e                   evt_reason,
    input logic             [ZAM_WATCH_W-1:0] evt_index
);

  // WATCH RECORDS
  logic             [ZAM_WATCHES-1:0] live_q;
  logic             [ZAM_WATCHES-1:0] marked_q;
  logic             [ZAM_WATCHES-1:0] accepted_q;
  zam_watch_arm_t                     arm_q      [ZAM_WATCHES];
  zam_wake_reason_e                   reason_q   [ZAM_WATCHES];
  logic                               wake_taken;

  assign wake_taken = evt_valid && evt_ready;

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      live_q     <= '0;
      marked_q   <= '0;
      accepted_q <= '0;
    end else begin
      for (int index = 0; index < ZAM_WATCHES; index++) begin
        if (live_q[index] && wake_valid && (wake_slot == arm_q[index].slot)) begin
          marked_q[index] <= 1'b1;
        end
        if (live_q[index] && free_valid && (free_entry == arm_q[index].entry)) begin
          accepted_q[index] <= 1'b1;
        end
      end
      if (wake_taken) begin
        live_q[evt_index]     <= 1'b0;
        marked_q[evt_index]   <= 1'b0;
        accepted_q[evt_index] <= 1'b0;
      end
      if (arm_taken) begin
        live_q[arm_index]     <= 1'b1;
        marked_q[arm_index]   <= 1'b0;
        accepted_q[arm_index] <= 1'b0;
      end
    end
  end

  always_ff @(posedge clk_i) begin
    for (int index = 0; index < ZAM_WATCHES; index++) begin
      if (live_q[index] && !marked_q[index] && wake_valid && (wake_slot == arm_q[index].slot)) begin
        reason_q[index] <= wake_reason;
      end
    end
    if (arm_taken) begin
      arm_q[arm_index] <= arm;
    end
  end

  // RULES
  a_arm_free :
  assert property (@(posedge clk_i) disable iff (!rst_ni) arm_taken |-> !live_q[arm_index]);

  a_wake_owed :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      wake_taken |-> live_q[evt_index] && marked_q[evt_index] && accepted_q[evt_index]);

  a_wake_fields :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      wake_taken |-> evt_src_id == arm_q[evt_index].src_id && evt_txn_id == arm_q[evt_index].txn_id
          && evt_line_addr == arm_q[evt_index].line_addr && evt_reason == reason_q[evt_index]);

endmodule

bind zam_watch_table zam_watch_wake_chk u_zam_watch_wake_chk (
    .clk_i        (clk_i),
    .rst_ni       (rst_ni),
    .arm_taken    (u_row_ram.wr_en_i),
    .arm_index    (u_row_ram.wr_addr_i),
    .arm          (watch.arm),
    .wake_valid   (watch.wake_valid),
    .wake_slot    (watch.wake_slot),
    .wake_reason  (watch.wake_reason),
    .free_valid   (free.valid),
    .free_entry   (free.entry),
    .evt_valid    (wake.valid),
    .evt_ready    (wake.ready),
    .evt_src_id   (wake.evt.src_id),
    .evt_txn_id   (wake.evt.txn_id),
    .evt_line_addr(wake.evt.line_addr),
    .evt_reason   (wake.evt.reason),
    .evt_index    (out_head.index)
);
