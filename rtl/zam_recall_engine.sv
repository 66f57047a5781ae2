// Recall engine that drains, reads out and writes back recalled lines and answers each recall once.
module zam_recall_engine
  import zam_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,

    // RECALL CHANNEL
    input  logic           rcq_valid_i,
    output logic           rcq_ready_o,
    input  zam_line_addr_t rcq_addr_i,
    output logic           rcs_valid_o,
    input  logic           rcs_ready_i,
    output zam_line_addr_t rcs_addr_o,
    output logic           rcs_status_o,

    // DIRECTORY
    /* verilator lint_off UNUSEDSIGNAL */
    // The pLRU state belongs to victim choice.
          zam_dir_if.observer dir,
    /* verilator lint_on UNUSEDSIGNAL */
    /* verilator lint_off UNUSEDSIGNAL */
    // Victim choice never takes a recalled way, the checker holds it to that.
    input logic               alloc_valid_i,
    input zam_slot_t          alloc_slot_i,
    /* verilator lint_on UNUSEDSIGNAL */

    // TRACKER
    output logic [ZAM_SLOTS-1:0] recall_block_next_o,  // block of the next cycle
    input  logic [ZAM_SLOTS-1:0] inflight_zero_i,
    input  logic [ZAM_SLOTS-1:0] first_pass_owed_i,
    input  logic [ZAM_SLOTS-1:0] slot_busy_i,

    // LINE BUFFER
    /* verilator lint_off UNUSEDSIGNAL */
    // The port never writes, so its write ready has no reader.
    zam_bank_if.engine      recall_bank,
    /* verilator lint_on UNUSEDSIGNAL */
    zam_residency_if.recall residency,

    // FILL ENGINE
    output logic           [ZAM_RECALLS-1:0]                 recall_block_valid_o,
    output zam_line_addr_t [ZAM_RECALLS-1:0]                 recall_block_addr_o,
    output logic                                             recall_wb_valid_o,
    input  logic                                             recall_wb_ready_i,
    output zam_line_addr_t                                   recall_wb_line_addr_o,
    output logic           [  ZAM_WORDS-1:0][ZAM_WORD_W-1:0] recall_wb_data_o,
    output logic           [  ZAM_BEATS-1:0]                 recall_wb_poison_o,
    output zam_line_addr_t                                   wb_lookup_addr_o,
    input  logic                                             wb_table_hit_i,
    input  logic                                             wb_ack_valid_i,
    input  zam_line_addr_t                                   wb_ack_addr_i,

    // LINE PORT READ REQUESTS
    /* verilator lint_off UNUSEDSIGNAL */
    // Observed by the bound checker only.
    input logic           lrq_valid_i,
    input logic           lrq_ready_i,
    input zam_line_addr_t lrq_addr_i,
    /* verilator lint_on UNUSEDSIGNAL */

    output logic perf_recall_o
);

  localparam int unsigned ENTRY_W = ZAM_RECALL_W;

  typedef logic [ENTRY_W-1:0] entry_t;

  typedef enum logic [2:0] {
    FREE,
    LOOKUP,    // waiting for the directory and table lookup
    BLOCK,     // issue blocked, waiting for the slot to go quiet
    READ,      // drained, banks being read
    WRITE,     // line staged, waiting for the write-back port
    WAIT_ACK,  // write-back on its way
    ANSWER     // response waiting for the rcs port
  } state_e;

  // ENTRIES
  state_e         [ZAM_RECALLS-1:0]                                state_q;
  state_e         [ZAM_RECALLS-1:0]                                state_d;
  zam_line_addr_t [ZAM_RECALLS-1:0]                                addr_q;
  zam_slot_t      [ZAM_RECALLS-1:0]                                slot_q;
  zam_slot_t      [ZAM_RECALLS-1:0]                                slot_d;
  logic           [ZAM_RECALLS-1:0]                                status_q;
  logic           [ZAM_RECALLS-1:0]                                status_d;
  logic           [ZAM_RECALLS-1:0]                                ack_seen_q;
  logic           [ZAM_RECALLS-1:0][ZAM_WORDS-1:0]                 requested_q;
  logic           [ZAM_RECALLS-1:0][ZAM_WORDS-1:0]                 requested_d;
  logic           [ZAM_RECALLS-1:0][ZAM_WORDS-1:0]                 got_q;
  logic           [ZAM_RECALLS-1:0][ZAM_WORDS-1:0]                 got_d;
  logic           [ZAM_RECALLS-1:0][ZAM_WORDS-1:0]                 word_poison_q;
  logic           [ZAM_RECALLS-1:0][ZAM_WORDS-1:0][ZAM_WORD_W-1:0] data_q;

  logic           [ZAM_RECALLS-1:0]                                entry_free;
  /* verilator lint_off UNUSEDSIGNAL */
  // Observed by the bound checker.
  logic           [ZAM_RECALLS-1:0]                                entry_blocking;
  /* verilator lint_on UNUSEDSIGNAL */
  logic           [ZAM_RECALLS-1:0]                                ack_now;

  for (genvar entry = 0; entry < ZAM_RECALLS; entry++) begin : g_entry_status
    assign entry_free[entry] = state_q[entry] == FREE;
    assign entry_blocking[entry] = state_q[entry] inside {BLOCK, READ, WRITE};
    assign ack_now[entry] = wb_ack_valid_i && (wb_ack_addr_i == addr_q[entry]);
  end

  // ACCEPT
  logic   full_q;
  logic   accept;
  entry_t free_index;
  /* verilator lint_off UNUSEDSIGNAL */
  // The registered ready already stands for a free entry, the checker compares them.
  logic   free_found;
  /* verilator lint_on UNUSEDSIGNAL */

  zam_find_first #(
      .N(ZAM_RECALLS)
  ) u_free (
      .in_i   (entry_free),
      .index_o(free_index),
      .found_o(free_found)
  );

  assign rcq_ready_o = rst_ni && !full_q;
  assign accept = rcq_valid_i && rcq_ready_o;
  assign perf_recall_o = accept;

  // A ReadUnique chosen in the cycle of the handshake must already see the
  // block, so the accepting entry shows the address on the request port.
  for (genvar entry = 0; entry < ZAM_RECALLS; entry++) begin : g_block
    assign recall_block_valid_o[entry] = rst_ni && (!entry_free[entry]
        || (accept && (free_index == ENTRY_W'(entry))));
    assign recall_block_addr_o[entry] = entry_free[entry] ? rcq_addr_i : addr_q[entry];
  end

  // LOOKUP PIPELINE
  // The lookup runs two cycles after the handshake. The owed bit of a last
  // beat accepted in the cycle before the handshake is visible by then, with
  // a cycle to spare for a late held report.
  logic           lookup1_valid_q;
  entry_t         lookup1_entry_q;
  zam_line_addr_t lookup1_addr_q;
  logic           lookup2_valid_q;
  entry_t         lookup2_entry_q;
  zam_line_addr_t lookup2_addr_q;

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      lookup1_valid_q <= 1'b0;
      lookup2_valid_q <= 1'b0;
    end else begin
      lookup1_valid_q <= accept;
      lookup2_valid_q <= lookup1_valid_q;
    end
  end

  always_ff @(posedge clk_i) begin
    lookup1_entry_q <= free_index;
    lookup1_addr_q  <= rcq_addr_i;
    lookup2_entry_q <= lookup1_entry_q;
    lookup2_addr_q  <= lookup1_addr_q;
  end

  assign wb_lookup_addr_o = lookup2_addr_q;

  // HELD SLOT OF THE LINE
  // Every slot compares its own tag, so the directory reaches
  // recall_block_next_o without passing a set mux.
  logic      [ZAM_SET_W-1:0] lookup_set;
  zam_tag_t                  lookup_tag;
  logic      [ ZAM_SETS-1:0] lookup_set_hot;
  logic      [ZAM_SLOTS-1:0] slot_holds_line;
  logic      [ZAM_SLOTS-1:0] slot_first_held;  // lowest held way of each set
  logic      [ ZAM_WAYS-1:0] held_way;
  logic      [ZAM_WAY_W-1:0] held_index;
  logic                      held_found;
  zam_slot_t                 held_slot;
  logic                      lookup_ack;

  assign lookup_set = zam_set_of(lookup2_addr_q);
  assign lookup_tag = zam_tag_of(lookup2_addr_q);
  assign lookup_set_hot = ZAM_SETS'(1) << lookup_set;

  for (genvar slot = 0; slot < ZAM_SLOTS; slot++) begin : g_slot_tag
    zam_slot_state_e state;
    assign state = dir.state[slot];
    assign slot_holds_line[slot] = (dir.tag[slot] == lookup_tag) && ((state == ZAM_SLOT_VALID)
        || (state == ZAM_SLOT_DRAINING) || ((state == ZAM_SLOT_FILLING) && first_pass_owed_i[slot]));
  end

  for (genvar set = 0; set < ZAM_SETS; set++) begin : g_set_first
    zam_prio_arb #(
        .N(ZAM_WAYS)
    ) u_held_first (
        .req_i  (slot_holds_line[set*ZAM_WAYS+:ZAM_WAYS]),
        .grant_o(slot_first_held[set*ZAM_WAYS+:ZAM_WAYS])
    );
  end

  for (genvar way = 0; way < ZAM_WAYS; way++) begin : g_way
    assign held_way[way] = slot_holds_line[{lookup_set, ZAM_WAY_W'(way)}];
  end

  zam_find_first #(
      .N(ZAM_WAYS)
  ) u_held (
      .in_i   (held_way),
      .index_o(held_index),
      .found_o(held_found)
  );

  assign held_slot  = {lookup_set, held_index};
  assign lookup_ack = ack_seen_q[lookup2_entry_q] || ack_now[lookup2_entry_q];

  // DRAIN
  // The pick is a kept submodule, so abc maps it for its own delay from the
  // directory state and the tracker counts rather than for area.
  logic [ZAM_RECALLS-1:0][ZAM_SLOTS-1:0] drain_pick;
  logic [ZAM_RECALLS-1:0]                drain_grant;
  logic                                  drain_found;

  for (genvar entry = 0; entry < ZAM_RECALLS; entry++) begin : g_drain
    assign drain_pick[entry] = (state_q[entry] == BLOCK) ? ZAM_SLOTS'(1) << slot_q[entry] : '0;
  end

  zam_recall_drain u_drain (
      .slot_state_i     (dir.state),
      .first_pass_owed_i(first_pass_owed_i),
      .inflight_zero_i  (inflight_zero_i),
      .pick_i           (drain_pick),
      .slot_i           (slot_q),
      .grant_o          (drain_grant),
      .found_o          (drain_found),
      .slot_o           (residency.drain_slot)
  );

  assign residency.drain_valid = rst_ni && drain_found;

  // FORCED WRITE-THROUGH
  // A blocked slot that is not yet valid still has its fill words or its
  // victim readout in the fill engine. The recall must not wait behind other
  // fills, so the slot is named to the fill engine, which writes it through
  // first and asks for issue bubbles.
  logic      [ZAM_RECALLS-1:0] staged;
  logic      [ZAM_RECALLS-1:0] force_valid_q;
  zam_slot_t [ZAM_RECALLS-1:0] force_slot_q;

  for (genvar entry = 0; entry < ZAM_RECALLS; entry++) begin : g_staged
    assign staged[entry] = (state_q[entry] == BLOCK)
        && (dir.state[slot_q[entry]] == ZAM_SLOT_FILLING);
  end

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      force_valid_q <= '0;
    end else begin
      force_valid_q <= staged;
    end
  end

  always_ff @(posedge clk_i) begin
    force_slot_q <= slot_q;
  end

  assign residency.force_valid = rst_ni ? force_valid_q : '0;
  assign residency.force_slot  = force_slot_q;

  // READOUT
  // One entry owns the read port until every bank has taken its read.
  logic   [ZAM_RECALLS-1:0] read_pending;
  logic                     owner_lock_q;
  entry_t                   owner_q;
  entry_t                   owner_first;
  logic                     owner_first_found;
  entry_t                   owner;
  logic                     owner_valid;
  logic   [  ZAM_WORDS-1:0] read_accept;
  logic   [  ZAM_WORDS-1:0] read_left;

  for (genvar entry = 0; entry < ZAM_RECALLS; entry++) begin : g_pending
    assign read_pending[entry] = (state_q[entry] == READ) && (requested_q[entry] != '1);
  end

  zam_find_first #(
      .N(ZAM_RECALLS)
  ) u_owner (
      .in_i   (read_pending),
      .index_o(owner_first),
      .found_o(owner_first_found)
  );

  assign owner = owner_lock_q ? owner_q : owner_first;
  assign owner_valid = rst_ni && (owner_lock_q || owner_first_found);

  for (genvar bank = 0; bank < ZAM_WORDS; bank++) begin : g_read
    assign recall_bank.read_valid[bank] = owner_valid && !requested_q[owner][bank];
    assign recall_bank.read_slot[bank] = slot_q[owner];
    assign recall_bank.read_line_addr[bank] = addr_q[owner];
  end

  assign read_accept = recall_bank.read_valid & recall_bank.read_ready;
  assign read_left   = ~(requested_q[owner] | read_accept);

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      owner_lock_q <= 1'b0;
    end else begin
      owner_lock_q <= owner_valid && (read_left != '0);
    end
  end

  always_ff @(posedge clk_i) begin
    owner_q <= owner;
  end

  assign recall_bank.fill_valid = '0;
  assign recall_bank.fill_slot = '0;
  assign recall_bank.fill_data = '0;
  assign recall_bank.forced_read_wait = 1'b0;
  assign recall_bank.forced_fill_wait = 1'b0;

  // READOUT RETURN
  // Each drained slot belongs to one entry, so returned words find their entry by slot.
  logic [ZAM_RECALLS-1:0][ZAM_WORDS-1:0] returned;

  for (genvar entry = 0; entry < ZAM_RECALLS; entry++) begin : g_return
    for (genvar bank = 0; bank < ZAM_WORDS; bank++) begin : g_bank
      assign returned[entry][bank] = recall_bank.data_valid[bank] && (state_q[entry] == READ)
          && (recall_bank.data_slot[bank] == slot_q[entry]);
    end
  end

  always_ff @(posedge clk_i) begin
    for (int entry = 0; entry < ZAM_RECALLS; entry++) begin
      for (int bank = 0; bank < ZAM_WORDS; bank++) begin
        if (returned[entry][bank]) begin
          data_q[entry][bank] <= recall_bank.data[bank];
          word_poison_q[entry][bank] <= recall_bank.data_poison[bank];
        end
      end
    end
  end

  // WRITE-BACK
  // The offered entry stays selected until the fill engine takes it.
  logic      [ZAM_RECALLS-1:0] write_pending;
  logic                        write_lock_q;
  entry_t                      write_q;
  entry_t                      write_first;
  logic                        write_first_found;
  entry_t                      write_entry;
  zam_slot_t                   write_slot;
  logic                        handoff;

  for (genvar entry = 0; entry < ZAM_RECALLS; entry++) begin : g_write
    assign write_pending[entry] = state_q[entry] == WRITE;
  end

  zam_find_first #(
      .N(ZAM_RECALLS)
  ) u_write (
      .in_i   (write_pending),
      .index_o(write_first),
      .found_o(write_first_found)
  );

  assign write_entry = write_lock_q ? write_q : write_first;
  assign write_slot = slot_q[write_entry];
  assign recall_wb_valid_o = rst_ni && (write_lock_q || write_first_found);
  assign recall_wb_line_addr_o = addr_q[write_entry];
  assign recall_wb_data_o = data_q[write_entry];
  assign recall_wb_poison_o = dir.poison[write_slot] | {
    |word_poison_q[write_entry][ZAM_WORDS-1:ZAM_WORDS_PER_BEAT],
    |word_poison_q[write_entry][ZAM_WORDS_PER_BEAT-1:0]
  };
  assign handoff = recall_wb_valid_o && recall_wb_ready_i;

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      write_lock_q <= 1'b0;
    end else begin
      write_lock_q <= recall_wb_valid_o && !recall_wb_ready_i;
    end
  end

  always_ff @(posedge clk_i) begin
    write_q <= write_entry;
  end

  // RELEASE
  // The slot is released in the cycle after the handoff, from flops, so the
  // write pick stays off the tracker's lookup correction and release clash.
  // The refill is decided in that cycle, when an op that hit the slot in the
  // handoff cycle has reached A3 and counts in slot_busy_i.
  logic      release_valid_q;
  zam_slot_t release_slot_q;

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      release_valid_q <= 1'b0;
    end else begin
      release_valid_q <= handoff;
    end
  end

  always_ff @(posedge clk_i) begin
    release_slot_q <= write_slot;
  end

  assign residency.release_valid  = rst_ni && release_valid_q;
  assign residency.release_slot   = release_slot_q;
  assign residency.release_refill = slot_busy_i[release_slot_q];

  // RESPONSE
  logic                             rcs_valid_q;
  entry_t                           rcs_entry_q;
  logic                             rcs_status_q;
  zam_line_addr_t                   rcs_addr_q;
  logic           [ZAM_RECALLS-1:0] answer_pending;
  entry_t                           answer_index;
  logic                             answer_found;
  logic                             rcs_open;
  logic                             rcs_done;

  for (genvar entry = 0; entry < ZAM_RECALLS; entry++) begin : g_answer
    assign answer_pending[entry] = (state_q[entry] == ANSWER)
        && !(rcs_valid_q && (rcs_entry_q == ENTRY_W'(entry)));
  end

  zam_find_first #(
      .N(ZAM_RECALLS)
  ) u_answer (
      .in_i   (answer_pending),
      .index_o(answer_index),
      .found_o(answer_found)
  );

  assign rcs_open = !rcs_valid_q || rcs_ready_i;
  assign rcs_done = rcs_valid_q && rcs_ready_i;

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      rcs_valid_q <= 1'b0;
    end else if (rcs_open) begin
      rcs_valid_q <= answer_found;
    end
  end

  always_ff @(posedge clk_i) begin
    if (rcs_open && answer_found) begin
      rcs_entry_q  <= answer_index;
      rcs_status_q <= status_q[answer_index];
      rcs_addr_q   <= addr_q[answer_index];
    end
  end

  assign rcs_valid_o  = rst_ni && rcs_valid_q;
  assign rcs_addr_o   = rcs_addr_q;
  assign rcs_status_o = rcs_status_q;

  // NEXT STATE
  always_comb begin
    state_d = state_q;
    slot_d = slot_q;
    status_d = status_q;
    requested_d = requested_q;
    got_d = got_q;

    for (int entry = 0; entry < ZAM_RECALLS; entry++) begin
      case (state_q[entry])
        FREE: begin
          if (accept && (free_index == ENTRY_W'(entry))) begin
            state_d[entry] = LOOKUP;
          end
        end

        // The table is checked first.
        LOOKUP: begin
          if (lookup2_valid_q && (lookup2_entry_q == ENTRY_W'(entry))) begin
            if (wb_table_hit_i) begin
              state_d[entry] = WAIT_ACK;
            end else if (held_found) begin
              state_d[entry] = BLOCK;
              slot_d[entry]  = held_slot;
            end else begin
              state_d[entry]  = ANSWER;
              status_d[entry] = lookup_ack ? ZAM_RCS_WRITTEN_BACK : ZAM_RCS_NOT_PRESENT;
            end
          end
        end

        BLOCK: begin
          if (drain_grant[entry]) begin
            state_d[entry] = READ;
            requested_d[entry] = '0;
            got_d[entry] = '0;
          end
        end

        READ: begin
          if (owner_valid && (owner == ENTRY_W'(entry))) begin
            requested_d[entry] = requested_q[entry] | read_accept;
          end
          got_d[entry] = got_q[entry] | returned[entry];
          if (got_d[entry] == '1) begin
            state_d[entry] = WRITE;
          end
        end

        WRITE: begin
          if (handoff && (write_entry == ENTRY_W'(entry))) begin
            state_d[entry] = WAIT_ACK;
          end
        end

        WAIT_ACK: begin
          if (ack_now[entry]) begin
            state_d[entry]  = ANSWER;
            status_d[entry] = ZAM_RCS_WRITTEN_BACK;
          end
        end

        ANSWER: begin
          if (rcs_done && (rcs_entry_q == ENTRY_W'(entry))) begin
            state_d[entry] = FREE;
          end
        end

        default: state_d[entry] = FREE;
      endcase
    end
  end

  // ENTRY REGISTERS
  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      state_q <= {ZAM_RECALLS{FREE}};
      slot_q <= '0;
      status_q <= '0;
      ack_seen_q <= '0;
      requested_q <= '0;
      got_q <= '0;
      full_q <= 1'b0;
    end else begin
      state_q <= state_d;
      slot_q <= slot_d;
      status_q <= status_d;
      requested_q <= requested_d;
      got_q <= got_d;
      for (int entry = 0; entry < ZAM_RECALLS; entry++) begin
        if (state_q[entry] == FREE) begin
          ack_seen_q[entry] <= 1'b0;
        end else if (ack_now[entry]) begin
          ack_seen_q[entry] <= 1'b1;
        end
      end
      full_q <= 1'b1;
      for (int entry = 0; entry < ZAM_RECALLS; entry++) begin
        if (state_d[entry] == FREE) begin
          full_q <= 1'b0;
        end
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (accept) begin
      addr_q[free_index] <= rcq_addr_i;
    end
  end

  // ISSUE BLOCK PER SLOT
  // The tracker registers the block of the next cycle. The entry terms are
  // gathered per slot from flops, and the table hit, the write-back ready and
  // the held slot of the lookup join them at the last gate.
  logic [ZAM_RECALLS-1:0]                block_stays;  // whatever the write-back port does
  logic [ZAM_RECALLS-1:0]                block_offered;  // kept unless handed off now
  logic [ZAM_RECALLS-1:0][ZAM_SLOTS-1:0] slot_hot;
  logic [  ZAM_SLOTS-1:0]                slot_kept;
  logic [  ZAM_SLOTS-1:0]                slot_offered;
  logic                                  lookup_live;
  logic [   ZAM_SETS-1:0]                set_taken;

  for (genvar entry = 0; entry < ZAM_RECALLS; entry++) begin : g_block_stays
    assign block_stays[entry] = (state_q[entry] inside {BLOCK, READ})
        || ((state_q[entry] == WRITE) && (write_entry != ENTRY_W'(entry)));
    assign block_offered[entry] = (state_q[entry] == WRITE) && (write_entry == ENTRY_W'(entry));
  end

  for (genvar entry = 0; entry < ZAM_RECALLS; entry++) begin : g_slot_hot
    assign slot_hot[entry] = ZAM_SLOTS'(1) << slot_q[entry];
  end

  always_comb begin
    slot_kept = '0;
    slot_offered = '0;
    for (int entry = 0; entry < ZAM_RECALLS; entry++) begin
      slot_kept |= block_stays[entry] ? slot_hot[entry] : '0;
      slot_offered |= block_offered[entry] ? slot_hot[entry] : '0;
    end
  end

  assign lookup_live = lookup2_valid_q && (state_q[lookup2_entry_q] == LOOKUP);
  assign set_taken   = (lookup_live && !wb_table_hit_i) ? lookup_set_hot : '0;

  for (genvar slot = 0; slot < ZAM_SLOTS; slot++) begin : g_block_next
    assign recall_block_next_o[slot] = slot_kept[slot] || (slot_offered[slot] && !handoff)
        || (set_taken[slot/ZAM_WAYS] && slot_first_held[slot]);
  end

endmodule
