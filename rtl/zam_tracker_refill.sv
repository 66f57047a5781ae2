// New MSHR requests for recalled slots whose chain goes back to need-fill.
module zam_tracker_refill
  import zam_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,

    // RECALL RELEASE
    input logic      release_valid_i,
    input zam_slot_t release_slot_i,
    input logic      release_refill_i,

    // LINE ADDRESS READ FROM THE ENTRY RAM OF THE CHAIN HEAD
    output logic           read_o,
    output logic           read_copy_o,  // read_o from a flop of its own
    output zam_slot_t      read_slot_o,
    input  zam_line_addr_t read_line_addr_i,

    // REQUEST TO THE FILL ENGINE
    output logic           req_valid_o,
    output zam_slot_t      req_slot_o,
    output zam_line_addr_t req_line_addr_o,
    input  logic           req_ready_i
);

  typedef enum logic [1:0] {
    IDLE,
    READ,
    LOAD,
    REQUEST
  } state_e;

  state_e                         state_q;
  logic           [ZAM_SLOTS-1:0] pending_q;
  zam_slot_t                      slot_q;
  zam_line_addr_t                 line_addr_q;
  zam_slot_t                      first_slot;
  logic                           first_found;

  zam_find_first #(
      .N(ZAM_SLOTS)
  ) u_first (
      .in_i   (pending_q),
      .index_o(first_slot),
      .found_o(first_found)
  );

  // PENDING SLOTS
  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      pending_q <= '0;
    end else begin
      for (int slot = 0; slot < ZAM_SLOTS; slot++) begin
        if (release_valid_i && release_refill_i && (release_slot_i == ZAM_SLOT_W'(slot))) begin
          pending_q[slot] <= 1'b1;
        end else if ((state_q == IDLE) && first_found && (first_slot == ZAM_SLOT_W'(slot))) begin
          pending_q[slot] <= 1'b0;
        end
      end
    end
  end

  // SEQUENCE
  // The read takes the entry RAM port for one cycle, and issue yields it.
  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      state_q <= IDLE;
    end else begin
      unique case (state_q)
        IDLE:    if (first_found) state_q <= READ;
        READ:    state_q <= LOAD;
        LOAD:    state_q <= REQUEST;
        REQUEST: if (req_ready_i) state_q <= IDLE;
      endcase
    end
  end

  always_ff @(posedge clk_i) begin
    if ((state_q == IDLE) && first_found) begin
      slot_q <= first_slot;
    end
    if (state_q == LOAD) begin
      line_addr_q <= read_line_addr_i;
    end
  end

  // COPY OF THE READ STATE
  // The combiner ports of the tracker select with this copy, which stays off
  // the fanout of read_o into the chain lookup and the issue gate. Keep it,
  // or synthesis merges it with a one-hot state bit.
  logic read_copy_q;

  (* keep *)
  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      read_copy_q <= 1'b0;
    end else begin
      read_copy_q <= (state_q == IDLE) && first_found;
    end
  end

  assign read_o = rst_ni && (state_q == READ);
  assign read_copy_o = rst_ni && read_copy_q;
  assign read_slot_o = slot_q;
  assign req_valid_o = rst_ni && (state_q == REQUEST);
  assign req_slot_o = slot_q;
  assign req_line_addr_o = line_addr_q;

endmodule
