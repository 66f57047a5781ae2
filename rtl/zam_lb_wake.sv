// Wake marking for stores at the write stage and for lines that leave the buffer.
module zam_lb_wake
  import zam_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,

    // WRITE STAGE
    input logic      arm_valid_i,    // a watch was armed
    input zam_slot_t arm_slot_i,
    input logic      store_valid_i,  // the pass stored
    input zam_slot_t store_slot_i,

    // LINES LEAVING
    input logic      evict_valid_i,
    input zam_slot_t evict_slot_i,
    input logic      drain_valid_i,
    input zam_slot_t drain_slot_i,

    // PASSES FROM BANK READ TO WRITE STAGE
    input logic      [ZAM_SLOTS-1:0] in_flight_i,
    input logic                      pass_valid_i,  // pass at the read stage
    input zam_slot_t                 pass_slot_i,

    // WAKE PORT
    output logic             wake_valid_o,
    output zam_slot_t        wake_slot_o,
    output zam_wake_reason_e wake_reason_o,
    output logic             starve_o
);

  localparam int unsigned AGE_W = $clog2(ZAM_STARVE_LIMIT + 1);

  // The watch table frees its entries only when a wake marks their slot, so
  // this copy of its slot bits stays exact and keeps wakes for unwatched
  // slots off the port.
  logic [ZAM_SLOTS-1:0] watched_q;
  logic [ZAM_SLOTS-1:0] pending_q;
  logic [ZAM_SLOTS-1:0] recall_q;  // pending wake is for a recall, else an eviction
  logic [    AGE_W-1:0] age_q;

  // STORE WAKE
  logic                 store_wake;

  assign store_wake = store_valid_i & watched_q[store_slot_i];

  // LEAVE WAKES
  // A recall drain can still have passes in flight, and a WAIT among them may
  // arm after the drain, so a leave wake waits for the slot to empty.
  // The slot is chosen one cycle ahead to keep the 128-slot search off the
  // wake port. Passes in flight then are already counted, and a pass issued
  // in the wake cycle is checked against the chosen slot.
  logic      [ZAM_SLOTS-1:0] eligible;
  logic      [ZAM_SLOTS-1:0] dropped;
  logic      [ZAM_SLOTS-1:0] candidate;
  logic      [ZAM_SLOTS-1:0] leaving;
  zam_slot_t                 first_slot;
  logic                      any_candidate;
  logic                      leave_valid_q;
  zam_slot_t                 leave_slot_q;
  logic                      leave_wake;

  assign leave_wake = leave_valid_q & ~store_wake & ~(pass_valid_i && pass_slot_i == leave_slot_q);

  always_comb begin
    leaving = '0;
    leaving[leave_slot_q] = leave_wake;
  end

  assign eligible  = pending_q & ~in_flight_i & ~leaving;
  assign dropped   = eligible & ~watched_q;
  assign candidate = eligible & watched_q;

  zam_find_first #(
      .N(ZAM_SLOTS)
  ) u_first (
      .in_i   (candidate),
      .index_o(first_slot),
      .found_o(any_candidate)
  );

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      leave_valid_q <= 1'b0;
    end else begin
      leave_valid_q <= any_candidate;
    end
  end

  always_ff @(posedge clk_i) begin
    leave_slot_q <= first_slot;
  end

  // PORT
  assign wake_valid_o = store_wake | leave_wake;
  assign wake_slot_o  = store_wake ? store_slot_i : leave_slot_q;

  always_comb begin
    if (store_wake) begin
      wake_reason_o = ZAM_WAKE_WRITE;
    end else if (recall_q[leave_slot_q]) begin
      wake_reason_o = ZAM_WAKE_RECALL;
    end else begin
      wake_reason_o = ZAM_WAKE_EVICT;
    end
  end

  // STATE
  logic [ZAM_SLOTS-1:0] watched_d;
  logic [ZAM_SLOTS-1:0] pending_d;
  logic [ZAM_SLOTS-1:0] recall_d;

  always_comb begin
    watched_d = watched_q;
    pending_d = pending_q & ~dropped & ~leaving;
    recall_d  = recall_q;

    if (wake_valid_o) begin
      watched_d[wake_slot_o] = 1'b0;
    end
    if (arm_valid_i) begin
      watched_d[arm_slot_i] = 1'b1;
    end

    if (evict_valid_i) begin
      pending_d[evict_slot_i] = 1'b1;
      recall_d[evict_slot_i]  = 1'b0;
    end
    if (drain_valid_i) begin
      pending_d[drain_slot_i] = 1'b1;
      recall_d[drain_slot_i]  = 1'b1;
    end
  end

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      watched_q <= '0;
      pending_q <= '0;
      recall_q  <= '0;
    end else begin
      watched_q <= watched_d;
      pending_q <= pending_d;
      recall_q  <= recall_d;
    end
  end

  // STARVATION
  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      age_q <= '0;
    end else if (!leave_valid_q || leave_wake) begin
      age_q <= '0;
    end else if (age_q != AGE_W'(ZAM_STARVE_LIMIT)) begin
      age_q <= age_q + AGE_W'(1);
    end
  end

  assign starve_o = age_q == AGE_W'(ZAM_STARVE_LIMIT);

endmodule
