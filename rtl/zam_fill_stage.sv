// Fill staging: accepted beats wait here until their words are written into the banks.
module zam_fill_stage
  import zam_pkg::*;
#(
    parameter int unsigned BUFFERS = 16,         // beat buffers
    parameter int unsigned WORD_W  = ZAM_WORD_W  // staged bits per word, fewer only for layout
) (
    input logic clk_i,
    input logic rst_ni,

    // ACCEPTED BEATS
    input  logic      [ZAM_FILL_LANES-1:0]                                beat_valid_i,
    input  zam_slot_t [ZAM_FILL_LANES-1:0]                                beat_slot_i,
    input  logic      [ZAM_FILL_LANES-1:0]                                beat_index_i,
    input  logic      [ZAM_FILL_LANES-1:0][ZAM_WORDS_PER_BEAT*WORD_W-1:0] beat_data_i,
    output logic                                                          room_o,

    // VICTIM READOUTS
    input logic      victim_valid_i,
    input zam_slot_t victim_slot_i,
    input logic      readout_done_valid_i,
    input zam_slot_t readout_done_slot_i,

    // BANK WRITE PORTS
    output logic      [ZAM_WORDS-1:0]             fill_valid_o,
    output zam_slot_t [ZAM_WORDS-1:0]             fill_slot_o,
    output logic      [ZAM_WORDS-1:0][WORD_W-1:0] fill_data_o,
    input  logic      [ZAM_WORDS-1:0]             fill_ready_i,

    // RECALL OF A STAGED SLOT
    input  logic      [ZAM_RECALLS-1:0] force_valid_i,
    input  zam_slot_t [ZAM_RECALLS-1:0] force_slot_i,
    output logic                        forced_wait_o,

    // LINE READY
    output logic                      ready_valid_o,
    output zam_slot_t                 ready_slot_o,
    output logic      [ZAM_SLOTS-1:0] readout_pending_o
);

  localparam int unsigned INDEX_W = $clog2(BUFFERS);
  localparam int unsigned COUNT_W = $clog2(BUFFERS + 1);
  localparam int unsigned TAKEN_W = $clog2(ZAM_FILL_LANES + 1);

  // BEAT BUFFERS
  logic [BUFFERS-1:0] valid_q;
  zam_slot_t [BUFFERS-1:0] slot_q;
  logic [BUFFERS-1:0] beat_q;
  logic [BUFFERS-1:0] go_q;  // victim readout of the slot done
  logic [BUFFERS-1:0][ZAM_WORDS_PER_BEAT-1:0] waiting_q;  // words not yet written
  logic [BUFFERS-1:0][ZAM_WORDS_PER_BEAT-1:0][WORD_W-1:0] data_q;

  // LANE REGISTERS
  logic [ZAM_FILL_LANES-1:0][ZAM_WORDS_PER_BEAT*WORD_W-1:0] lane_data_q;
  logic [ZAM_FILL_LANES-1:0] write_valid_q;
  logic [ZAM_FILL_LANES-1:0][INDEX_W-1:0] write_index_q;

  // WORD ON OFFER PER BANK
  logic [ZAM_WORDS-1:0] offer_valid_q;
  logic [ZAM_WORDS-1:0][INDEX_W-1:0] offer_index_q;

  // PER SLOT
  logic [ZAM_SLOTS-1:0] readout_pending_q;
  logic [ZAM_SLOTS-1:0][ZAM_BEATS-1:0] written_q;  // beat in the banks
  logic ready_valid_q;
  zam_slot_t ready_slot_q;

  logic [BUFFERS-1:0] free;
  logic [BUFFERS-1:0] free_rest;
  logic [INDEX_W-1:0] first_free;
  logic [INDEX_W-1:0] second_free;
  /* verilator lint_off UNUSEDSIGNAL */
  // The room flag keeps two buffers free whenever a lane can deliver.
  logic first_found;
  logic second_found;
  // The index output of the age matrix is used instead.
  logic [ZAM_WORDS-1:0][BUFFERS-1:0] bank_grant;
  /* verilator lint_on UNUSEDSIGNAL */
  logic [ZAM_FILL_LANES-1:0][INDEX_W-1:0] alloc_index;
  logic [ZAM_FILL_LANES-1:0] alloc_go;
  logic [BUFFERS-1:0] alloc;
  logic [ZAM_WORDS-1:0][BUFFERS-1:0] bank_request;
  logic [ZAM_WORDS-1:0][BUFFERS-1:0] forced_request;
  logic [ZAM_WORDS-1:0][BUFFERS-1:0] age_request;
  logic [ZAM_WORDS-1:0] forced_any;
  logic [ZAM_WORDS-1:0] offer_forced;
  logic [BUFFERS-1:0] forced;
  logic [ZAM_WORDS-1:0][INDEX_W-1:0] bank_index;
  logic [ZAM_WORDS-1:0] bank_write;
  logic [ZAM_WORDS-1:0] offer_load;
  logic [BUFFERS-1:0][ZAM_WORDS_PER_BEAT-1:0] written_now;
  logic [BUFFERS-1:0] complete;
  logic [COUNT_W-1:0] free_count;
  logic [ZAM_FILL_LANES:0] room_after;  // by the number of beats taken now
  logic [TAKEN_W-1:0] beats_taken;
  logic [ZAM_RECALLS-1:0] force_staged;
  logic [ZAM_SLOTS-1:0] line_done;
  zam_slot_t done_slot;
  logic done_found;

  // ALLOCATION
  // Lane 0 takes the lowest free buffer and lane 1 the next one.
  assign free = ~valid_q;

  zam_find_first #(
      .N(BUFFERS)
  ) u_first_free (
      .in_i   (free),
      .index_o(first_free),
      .found_o(first_found)
  );

  always_comb begin
    free_rest = free;
    free_rest[first_free] = 1'b0;
  end

  zam_find_first #(
      .N(BUFFERS)
  ) u_second_free (
      .in_i   (free_rest),
      .index_o(second_free),
      .found_o(second_found)
  );

  assign alloc_index[0] = first_free;
  assign alloc_index[1] = beat_valid_i[0] ? second_free : first_free;

  always_comb begin
    alloc = '0;
    for (int lane = 0; lane < ZAM_FILL_LANES; lane++) begin
      if (beat_valid_i[lane]) begin
        alloc[alloc_index[lane]] = 1'b1;
      end
    end
  end

  for (genvar lane = 0; lane < ZAM_FILL_LANES; lane++) begin : g_lane
    assign alloc_go[lane] = ~readout_pending_q[beat_slot_i[lane]]
        | (readout_done_valid_i & (readout_done_slot_i == beat_slot_i[lane]));
  end

  // ROOM FOR TWO BEATS IN THE NEXT CYCLE
  // The MSHR side registers this into the lane ready. Buffers that empty in
  // this cycle are counted one cycle late, which keeps the bank handshakes
  // off the ready path. Each beat taken now uses up one free buffer while
  // any is left, so the flag is chosen by the number of beats from
  // thresholds on the free count, which keeps beat_valid_i at the end.
  always_comb begin
    free_count = '0;
    for (int index = 0; index < BUFFERS; index++) begin
      free_count = free_count + COUNT_W'(!valid_q[index]);
    end
  end

  for (genvar taken = 0; taken <= ZAM_FILL_LANES; taken++) begin : g_room
    assign room_after[taken] = int'(free_count) >= int'(ZAM_FILL_LANES + taken);
  end

  always_comb begin
    beats_taken = '0;
    for (int lane = 0; lane < ZAM_FILL_LANES; lane++) begin
      beats_taken = beats_taken + TAKEN_W'(beat_valid_i[lane]);
    end
  end

  assign room_o = room_after[beats_taken];

  // FORCED SLOT
  // The bank scheduler asks for issue bubbles while any word of the forced
  // slot is still in staging, also before its victim readout is done, so the
  // first hole reaches the write stage as early as possible.
  for (genvar index = 0; index < BUFFERS; index++) begin : g_forced
    logic [ZAM_RECALLS-1:0] match;
    for (genvar entry = 0; entry < ZAM_RECALLS; entry++) begin : g_entry
      assign match[entry] = force_valid_i[entry] & (slot_q[index] == force_slot_i[entry]);
    end
    assign forced[index] = valid_q[index] & (|match);
  end

  // The wait flag has its own tree, ordered by recall entry, so that the
  // loads of the forced vector on the bank requests stay off the port.
  for (genvar entry = 0; entry < ZAM_RECALLS; entry++) begin : g_wait
    logic [BUFFERS-1:0] staged;
    for (genvar index = 0; index < BUFFERS; index++) begin : g_buffer
      assign staged[index] = valid_q[index] & (slot_q[index] == force_slot_i[entry]);
    end
    assign force_staged[entry] = force_valid_i[entry] & (|staged);
  end

  assign forced_wait_o = rst_ni & (|force_staged);

  // BANK WRITES
  // Each bank offers one word from a register, so the line buffer sees the
  // slot and the data straight from flops. The offer is refilled from the
  // oldest buffer that holds a word for the bank and whose slot has been read
  // out, leaving out the word already on offer. Words of the forced slot go
  // first and replace an unaccepted offer of another slot, which stays in
  // its buffer and is offered again later.
  for (genvar bank = 0; bank < ZAM_WORDS; bank++) begin : g_bank
    localparam int unsigned HALF = bank / ZAM_WORDS_PER_BEAT;
    localparam int unsigned WORD = bank % ZAM_WORDS_PER_BEAT;

    for (genvar index = 0; index < BUFFERS; index++) begin : g_request
      assign bank_request[bank][index] = valid_q[index] & go_q[index]
          & (beat_q[index] == 1'(HALF)) & waiting_q[index][WORD]
          & ~(offer_valid_q[bank] & (offer_index_q[bank] == INDEX_W'(index)));
      assign forced_request[bank][index] = bank_request[bank][index] & forced[index];
    end

    assign forced_any[bank] = |forced_request[bank];
    assign age_request[bank] = forced_any[bank] ? forced_request[bank] : bank_request[bank];
    assign offer_forced[bank] = forced[offer_index_q[bank]];

    assign fill_valid_o[bank] = rst_ni & offer_valid_q[bank];
    assign fill_slot_o[bank] = slot_q[offer_index_q[bank]];
    assign fill_data_o[bank] = data_q[offer_index_q[bank]][WORD];
    assign bank_write[bank] = fill_valid_o[bank] & fill_ready_i[bank];
    assign offer_load[bank]   = ~offer_valid_q[bank] | fill_ready_i[bank]
        | (forced_any[bank] & ~offer_forced[bank]);
  end

  zam_fill_age #(
      .N     (BUFFERS),
      .PORTS (ZAM_WORDS),
      .ALLOCS(ZAM_FILL_LANES)
  ) u_age (
      .clk_i        (clk_i),
      .rst_ni       (rst_ni),
      .alloc_valid_i(beat_valid_i),
      .alloc_index_i(alloc_index),
      .request_i    (age_request),
      .grant_o      (bank_grant),
      .grant_index_o(bank_index)
  );

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      offer_valid_q <= '0;
    end else begin
      for (int bank = 0; bank < ZAM_WORDS; bank++) begin
        if (offer_load[bank]) begin
          offer_valid_q[bank] <= |bank_request[bank];
        end
      end
    end
  end

  always_ff @(posedge clk_i) begin
    for (int bank = 0; bank < ZAM_WORDS; bank++) begin
      if (offer_load[bank]) begin
        offer_index_q[bank] <= bank_index[bank];
      end
    end
  end

  always_comb begin
    written_now = '0;
    for (int bank = 0; bank < ZAM_WORDS; bank++) begin
      if (bank_write[bank]) begin
        written_now[offer_index_q[bank]][bank%ZAM_WORDS_PER_BEAT] = 1'b1;
      end
    end
  end

  for (genvar index = 0; index < BUFFERS; index++) begin : g_complete
    assign complete[index] = valid_q[index] & ((waiting_q[index] & ~written_now[index]) == '0);
  end

  // BUFFER STATE
  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      valid_q <= '0;
    end else begin
      valid_q <= (valid_q & ~complete) | alloc;
    end
  end

  always_ff @(posedge clk_i) begin
    for (int index = 0; index < BUFFERS; index++) begin
      waiting_q[index] <= waiting_q[index] & ~written_now[index];
      if (readout_done_valid_i && (slot_q[index] == readout_done_slot_i)) begin
        go_q[index] <= 1'b1;
      end
    end
    for (int lane = 0; lane < ZAM_FILL_LANES; lane++) begin
      if (beat_valid_i[lane]) begin
        slot_q[alloc_index[lane]] <= beat_slot_i[lane];
        beat_q[alloc_index[lane]] <= beat_index_i[lane];
        go_q[alloc_index[lane]] <= alloc_go[lane];
        waiting_q[alloc_index[lane]] <= '1;
      end
    end
  end

  // BEAT DATA
  // The data is written one cycle after its buffer is picked, so the lane
  // pins end at one register each and not at every buffer. The offer of a
  // word is registered from the buffer state, so the word reaches a bank two
  // cycles after its beat at the earliest, after the write.
  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      write_valid_q <= '0;
    end else begin
      write_valid_q <= beat_valid_i;
    end
  end

  always_ff @(posedge clk_i) begin
    lane_data_q   <= beat_data_i;
    write_index_q <= alloc_index;
  end

  always_ff @(posedge clk_i) begin
    for (int lane = 0; lane < ZAM_FILL_LANES; lane++) begin
      if (write_valid_q[lane]) begin
        data_q[write_index_q[lane]] <= lane_data_q[lane];
      end
    end
  end

  // READOUT AND WRITE STATE PER SLOT
  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      readout_pending_q <= '0;
      written_q <= '0;
    end else begin
      if (readout_done_valid_i) begin
        readout_pending_q[readout_done_slot_i] <= 1'b0;
      end
      if (victim_valid_i) begin
        readout_pending_q[victim_slot_i] <= 1'b1;
      end
      if (done_found) begin
        written_q[done_slot] <= '0;
      end
      for (int index = 0; index < BUFFERS; index++) begin
        if (complete[index]) begin
          written_q[slot_q[index]][beat_q[index]] <= 1'b1;
        end
      end
    end
  end

  // LINE READY
  // The report is registered and the slot's flags are cleared as it is taken.
  for (genvar slot = 0; slot < ZAM_SLOTS; slot++) begin : g_slot
    assign line_done[slot] = &written_q[slot];
  end

  zam_find_first #(
      .N(ZAM_SLOTS)
  ) u_done (
      .in_i   (line_done),
      .index_o(done_slot),
      .found_o(done_found)
  );

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      ready_valid_q <= 1'b0;
    end else begin
      ready_valid_q <= done_found;
    end
  end

  always_ff @(posedge clk_i) begin
    if (done_found) begin
      ready_slot_q <= done_slot;
    end
  end

  assign ready_valid_o = rst_ni & ready_valid_q;
  assign ready_slot_o = ready_slot_q;
  assign readout_pending_o = readout_pending_q;

endmodule
