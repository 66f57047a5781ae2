// Proof harness for recall answers against recalls of one line.
module zam_recall_fv
  import zam_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,

    // RECALL CHANNEL
    input logic           rcq_valid,
    input zam_line_addr_t rcq_addr,
    input logic           rcs_ready,

    // LINE BUFFER AND TRACKER
    input zam_slot_state_e [ZAM_SLOTS-1:0]                 dir_state,
    input zam_tag_t        [ZAM_SLOTS-1:0]                 dir_tag,
    input logic            [ZAM_SLOTS-1:0][ ZAM_BEATS-1:0] dir_poison,
    input logic            [ ZAM_SETS-1:0][ZAM_PLRU_W-1:0] dir_plru,
    input logic                                            alloc_valid,
    input zam_slot_t                                       alloc_slot,
    input logic            [ZAM_SLOTS-1:0]                 inflight_zero,
    input logic            [ZAM_SLOTS-1:0]                 first_pass_owed,
    input logic            [ZAM_SLOTS-1:0]                 slot_busy,
    input logic            [ZAM_WORDS-1:0]                 bank_fill_ready,
    input logic            [ZAM_WORDS-1:0]                 bank_read_ready,
    input logic            [ZAM_WORDS-1:0]                 bank_data_valid,
    input zam_slot_t       [ZAM_WORDS-1:0]                 bank_data_slot,
    input logic            [ZAM_WORDS-1:0][ZAM_WORD_W-1:0] bank_data,
    input logic            [ZAM_WORDS-1:0]                 bank_data_poison,

    // FILL ENGINE
    input logic           recall_wb_ready,
    input logic           wb_table_hit,
    input logic           wb_ack_valid,
    input zam_line_addr_t wb_ack_addr,
    input logic           lrq_valid,
    input logic           lrq_ready,
    input zam_line_addr_t lrq_addr
);

  // DEVICE UNDER PROOF
  zam_dir_if dir ();
  zam_bank_if recall_bank ();
  zam_residency_if residency ();

  assign dir.state               = dir_state;
  assign dir.tag                 = dir_tag;
  assign dir.poison              = dir_poison;
  assign dir.plru                = dir_plru;
  assign recall_bank.fill_ready  = bank_fill_ready;
  assign recall_bank.read_ready  = bank_read_ready;
  assign recall_bank.data_valid  = bank_data_valid;
  assign recall_bank.data_slot   = bank_data_slot;
  assign recall_bank.data        = bank_data;
  assign recall_bank.data_poison = bank_data_poison;

  logic                                             rcq_ready;
  logic                                             rcs_valid;
  zam_line_addr_t                                   rcs_addr;
  logic                                             rcs_status;
  logic           [  ZAM_SLOTS-1:0]                 recall_block_next;
  logic           [ZAM_RECALLS-1:0]                 block_valid;
  zam_line_addr_t [ZAM_RECALLS-1:0]                 block_addr;
  logic                                             recall_wb_valid;
  zam_line_addr_t                                   recall_wb_line_addr;
  logic           [  ZAM_WORDS-1:0][ZAM_WORD_W-1:0] recall_wb_data;
  logic           [  ZAM_BEATS-1:0]                 recall_wb_poison;
  zam_line_addr_t                                   wb_lookup_addr;
  logic                                             perf_recall;

  zam_recall_engine u_dut (
      .clk_i                (clk_i),
      .rst_ni               (rst_ni),
      .rcq_valid_i          (rcq_valid),
      .rcq_ready_o          (rcq_ready),
      .rcq_addr_i           (rcq_addr),
      .rcs_valid_o          (rcs_valid),
      .rcs_ready_i          (rcs_ready),
      .rcs_addr_o           (rcs_addr),
      .rcs_status_o         (rcs_status),
      .dir                  (dir),
      .alloc_valid_i        (alloc_valid),
      .alloc_slot_i         (alloc_slot),
      .recall_block_next_o  (recall_block_next),
      .inflight_zero_i      (inflight_zero),
      .first_pass_owed_i    (first_pass_owed),
      .slot_busy_i          (slot_busy),
      .recall_bank          (recall_bank),
      .residency            (residency),
      .recall_block_valid_o (block_valid),
      .recall_block_addr_o  (block_addr),
      .recall_wb_valid_o    (recall_wb_valid),
      .recall_wb_ready_i    (recall_wb_ready),
      .recall_wb_line_addr_o(recall_wb_line_addr),
      .recall_wb_data_o     (recall_wb_data),
      .recall_wb_poison_o   (recall_wb_poison),
      .wb_lookup_addr_o     (wb_lookup_addr),
      .wb_table_hit_i       (wb_table_hit),
      .wb_ack_valid_i       (wb_ack_valid),
      .wb_ack_addr_i        (wb_ack_addr),
      .lrq_valid_i          (lrq_valid),
      .lrq_ready_i          (lrq_ready),
      .lrq_addr_i           (lrq_addr),
      .perf_recall_o        (perf_recall)
  );

  // TRACKED LINE
  // The register has no reset and keeps its first value, so the solver picks
  // the line once.
  zam_line_addr_t tracked;

  always_ff @(posedge clk_i) begin
    tracked <= tracked;
  end

  logic recall_taken;
  logic answer_taken;

  assign recall_taken = rcq_valid && rcq_ready && (rcq_addr == tracked);
  assign answer_taken = rcs_valid && rcs_ready && (rcs_addr == tracked);

  // ENVIRONMENT
  // The home node recalls a line again only after its answer.
  logic started_q = 1'b0;
  logic open_q;  // recall of the tracked line not yet answered

  always_ff @(posedge clk_i) begin
    started_q <= 1'b1;
  end

  always_comb begin
    assume (started_q || !rst_ni);
    assume (!(open_q && rcq_valid && (rcq_addr == tracked)));
  end

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      open_q <= 1'b0;
    end else if (recall_taken) begin
      open_q <= 1'b1;
    end else if (answer_taken) begin
      open_q <= 1'b0;
    end
  end

  // ENTRIES HOLDING THE LINE
  logic [ZAM_RECALLS-1:0] holding;

  for (genvar entry = 0; entry < ZAM_RECALLS; entry++) begin : g_holding
    assign holding[entry] = block_valid[entry] && (block_addr[entry] == tracked);
  end

  // PROPERTIES
  // An answer needs an open recall of its line, and an open recall keeps
  // exactly one entry, which shows as a fill block for the line.
  always_comb begin
    if (rst_ni) begin
      a_answer_owed : assert (!answer_taken || open_q);
      a_open_held : assert (!open_q || (holding != '0));
      a_single_entry : assert ((holding & (holding - 1'b1)) == '0);
    end
  end

  // RELEASE
  // The slot of a write-back handoff is released in the next cycle, with the
  // refill taken from the busy bit of that cycle.
  logic      handoff_q;
  zam_slot_t handoff_slot_q;

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      handoff_q <= 1'b0;
    end else begin
      handoff_q <= recall_wb_valid && recall_wb_ready;
    end
    handoff_slot_q <= u_dut.write_slot;
  end

  always_comb begin
    if (rst_ni) begin
      a_release_after_handoff :
      assert (residency.release_valid == handoff_q
          && (!residency.release_valid || (residency.release_slot == handoff_slot_q
          && residency.release_refill == slot_busy[residency.release_slot])));
    end
  end

  // INDUCTION HELPERS
  // An entry that holds the line belongs to the open recall, a queued
  // answer matches its entry, and ready tracks the free entries.
  // The engine's state names are not visible from here, so the last legal
  // encoding (ANSWER) is given as a number.
  localparam logic [2:0] LAST_STATE = 3'd6;

  logic [ZAM_RECALLS-1:0] state_legal;

  for (genvar entry = 0; entry < ZAM_RECALLS; entry++) begin : g_state_legal
    assign state_legal[entry] = u_dut.state_q[entry] <= LAST_STATE;
  end

  always_comb begin
    if (rst_ni) begin
      h_holding_open : assert ((holding == '0) || open_q || recall_taken);
      h_ready_free : assert (rcq_ready == (u_dut.entry_free != '0));
      h_answer_entry :
      assert (!u_dut.rcs_valid_q
          || (u_dut.state_q[u_dut.rcs_entry_q] == LAST_STATE
          && u_dut.rcs_addr_q == u_dut.addr_q[u_dut.rcs_entry_q]));
      h_state_legal : assert (state_legal == '1);
    end
  end

endmodule
