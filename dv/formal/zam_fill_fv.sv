// Proof harness for ReadUniques of one line against the directory, the MSHRs and the write-back table.
module zam_fill_fv
  import zam_pkg::*;
#(
    parameter int unsigned STEP      = 6,  // proof step, see PROOF STEPS
    parameter int unsigned GROUP     = 0,  // helper asserted in a split step
    parameter int unsigned PART      = 0,  // slice of that helper
    parameter int unsigned PARTS     = 1,
    parameter bit          CHECK_ALL = 0   // assert every check, for bounded runs
) (
    input logic clk_i,
    input logic rst_ni,

    // VICTIM REQUEST
    input logic                           look_hold_valid,
    input logic           [ZAM_SET_W-1:0] look_hold_set,
    input logic                           look_next_valid,
    input logic           [ZAM_SET_W-1:0] look_next_set,
    input logic                           advance,
    input logic                           append_valid,
    input zam_slot_t                      append_slot,
    input logic                           free_valid,
    input zam_slot_t                      free_slot,
    input logic                           req_valid,
    input zam_line_addr_t                 req_line_addr,
    input logic           [ZAM_SLOTS-1:0] slot_busy,
    input logic           [ZAM_SLOTS-1:0] slot_watched,

    // LINE PORT
    input logic                                      lrq_ready,
    input logic [ZAM_FILL_LANES-1:0]                 lrd_valid,
    input logic [ZAM_FILL_LANES-1:0][ZAM_MSHR_W-1:0] lrd_tag,
    input logic [ZAM_FILL_LANES-1:0]                 lrd_beat,
    input logic [ZAM_FILL_LANES-1:0]                 lrd_poison,
    input logic                                      stage_room,
    input logic                                      lwa_valid,
    input logic [  ZAM_WB_TAG_W-1:0]                 lwa_tag,
    input logic                                      readout_ready,

    // FILL STAGING AND RECALL ENGINE
    input logic                             ready_valid,
    input zam_slot_t                        ready_slot,
    input logic                             readout_done_valid,
    input zam_slot_t                        readout_done_slot,
    input logic                             drain_valid,
    input zam_slot_t                        drain_slot,
    input logic                             release_valid,
    input zam_slot_t                        release_slot,
    input logic                             release_refill,
    input logic                             refill_valid,
    input zam_slot_t                        refill_slot,
    input zam_line_addr_t                   refill_line_addr,
    input logic                             recall_wb_valid,
    input zam_line_addr_t                   recall_wb_line_addr,
    input logic           [ZAM_RECALLS-1:0] recall_block_valid,
    input zam_line_addr_t [ZAM_RECALLS-1:0] recall_block_addr,

    // DIRECTORY OUTSIDE THE TRACKED SET
    input zam_slot_state_e [ZAM_SLOTS-1:0]                 other_state,
    input zam_tag_t        [ZAM_SLOTS-1:0]                 other_tag,
    input logic            [ZAM_SLOTS-1:0][ ZAM_BEATS-1:0] poison,
    input logic            [ ZAM_SETS-1:0][ZAM_PLRU_W-1:0] plru
);

  // DIRECTORY SEEN BY THE ENGINE
  zam_slot_state_e [     ZAM_SLOTS-1:0]                state;
  zam_tag_t        [     ZAM_SLOTS-1:0]                tag;

  // VICTIM CHOICE
  logic                                                grant;
  zam_slot_t                                           victim_slot;
  logic                                                victim_valid;
  zam_line_addr_t                                      victim_line_addr;
  logic            [     ZAM_BEATS-1:0]                victim_poison;
  logic                                                commit;
  logic                                                victim_alloc;

  // TABLE
  logic                                                table_room;
  logic                                                commit_blocked;
  logic                                                refill_blocked;
  logic                                                unblock_valid;
  zam_slot_t                                           unblock_slot;
  logic                                                recall_room;
  logic            [ZAM_WB_ENTRIES-1:0]                entry_valid;
  zam_line_addr_t  [ZAM_WB_ENTRIES-1:0]                entry_line_addr;
  logic                                                refill_accept;
  logic                                                recall_accept;
  logic                                                ack;

  // MSHRS
  logic                                                lrq_valid;
  zam_line_addr_t                                      lrq_addr;
  logic            [    ZAM_MSHR_W-1:0]                lrq_tag;
  logic            [ZAM_FILL_LANES-1:0]                lrd_ready;
  logic                                                filling_valid;
  zam_slot_t                                           filling_slot;
  logic            [ZAM_FILL_LANES-1:0]                held_valid;
  zam_slot_t       [ZAM_FILL_LANES-1:0]                held_slot;
  logic            [ZAM_FILL_LANES-1:0][ZAM_BEATS-1:0] held_poison;
  logic            [     ZAM_MSHRS-1:0]                mshr_valid;
  zam_slot_t       [     ZAM_MSHRS-1:0]                mshr_slot;
  /* verilator lint_off UNUSEDSIGNAL */
  logic            [ZAM_FILL_LANES-1:0]                beat_valid;
  zam_slot_t       [ZAM_FILL_LANES-1:0]                beat_slot;
  logic                                                fill_sent;
  logic            [     ZAM_MSHRS-1:0]                mshr_beat0;
  logic            [  ZAM_WB_TAG_W-1:0]                victim_tag;
  logic            [  ZAM_WB_TAG_W-1:0]                recall_tag;
  logic                                                readout_valid;
  logic            [  ZAM_WB_TAG_W-1:0]                readout_tag;
  zam_slot_t                                           readout_slot;
  logic            [     ZAM_BEATS-1:0]                readout_poison;
  logic                                                lookup_table_hit;
  logic                                                ack_valid;
  logic            [  ZAM_WB_TAG_W-1:0]                ack_tag;
  zam_line_addr_t                                      ack_line_addr;
  /* verilator lint_on UNUSEDSIGNAL */

  assign victim_alloc  = commit & victim_valid;
  assign refill_accept = refill_valid & rst_ni;
  assign recall_accept = recall_wb_valid & rst_ni & recall_room;
  assign ack           = lwa_valid & rst_ni;

  // DEVICES UNDER PROOF
  zam_fill_victim u_victim (
      .clk_i             (clk_i),
      .rst_ni            (rst_ni),
      .look_hold_valid_i (look_hold_valid),
      .look_hold_set_i   (look_hold_set),
      .look_next_valid_i (look_next_valid),
      .look_next_set_i   (look_next_set),
      .advance_i         (advance),
      .append_valid_i    (append_valid),
      .append_slot_i     (append_slot),
      .free_valid_i      (free_valid),
      .free_slot_i       (free_slot),
      .ready_valid_i     (ready_valid),
      .ready_slot_i      (ready_slot),
      .req_valid_i       (req_valid),
      .req_line_addr_i   (req_line_addr),
      .grant_o           (grant),
      .slot_o            (victim_slot),
      .victim_valid_o    (victim_valid),
      .victim_line_addr_o(victim_line_addr),
      .victim_poison_o   (victim_poison),
      .commit_o          (commit),
      .slot_busy_i       (slot_busy),
      .slot_watched_i    (slot_watched),
      .state_i           (state),
      .tag_i             (tag),
      .poison_i          (poison),
      .plru_i            (plru),
      .table_room_i      (table_room),
      .recall_valid_i    (recall_block_valid),
      .recall_line_addr_i(recall_block_addr)
  );

  zam_fill_table u_table (
      .clk_i             (clk_i),
      .rst_ni            (rst_ni),
      .victim_valid_i    (victim_alloc),
      .victim_line_addr_i(victim_line_addr),
      .victim_slot_i     (victim_slot),
      .victim_poison_i   (victim_poison),
      .room_o            (table_room),
      .victim_tag_o      (victim_tag),
      .commit_valid_i    (commit),
      .commit_line_addr_i(req_line_addr),
      .commit_slot_i     (victim_slot),
      .commit_blocked_o  (commit_blocked),
      .refill_valid_i    (refill_accept),
      .refill_line_addr_i(refill_line_addr),
      .refill_slot_i     (refill_slot),
      .refill_blocked_o  (refill_blocked),
      .unblock_valid_o   (unblock_valid),
      .unblock_slot_o    (unblock_slot),
      .recall_valid_i    (recall_accept),
      .recall_line_addr_i(recall_wb_line_addr),
      .recall_room_o     (recall_room),
      .recall_tag_o      (recall_tag),
      .readout_valid_o   (readout_valid),
      .readout_ready_i   (readout_ready),
      .readout_tag_o     (readout_tag),
      .readout_slot_o    (readout_slot),
      .readout_poison_o  (readout_poison),
      .ack_valid_i       (ack),
      .ack_tag_i         (lwa_tag),
      .lookup_line_addr_i(req_line_addr),
      .lookup_hit_o      (lookup_table_hit),
      .ack_valid_o       (ack_valid),
      .ack_tag_o         (ack_tag),
      .ack_line_addr_o   (ack_line_addr),
      .entry_valid_o     (entry_valid),
      .entry_line_addr_o (entry_line_addr)
  );

  zam_fill_mshr u_mshr (
      .clk_i                   (clk_i),
      .rst_ni                  (rst_ni),
      .commit_valid_i          (commit),
      .commit_slot_i           (victim_slot),
      .commit_blocked_i        (commit_blocked),
      .refill_valid_i          (refill_accept),
      .refill_slot_i           (refill_slot),
      .refill_blocked_i        (refill_blocked),
      .unblock_valid_i         (unblock_valid),
      .unblock_slot_i          (unblock_slot),
      .recall_block_valid_i    (recall_block_valid),
      .recall_block_line_addr_i(recall_block_addr),
      .tag_i                   (tag),
      .lrq_valid_o             (lrq_valid),
      .lrq_ready_i             (lrq_ready),
      .lrq_line_addr_o         (lrq_addr),
      .lrq_tag_o               (lrq_tag),
      .lrd_valid_i             (lrd_valid),
      .lrd_ready_o             (lrd_ready),
      .lrd_tag_i               (lrd_tag),
      .lrd_beat_i              (lrd_beat),
      .lrd_poison_i            (lrd_poison),
      .stage_room_i            (stage_room),
      .beat_valid_o            (beat_valid),
      .beat_slot_o             (beat_slot),
      .filling_valid_o         (filling_valid),
      .filling_slot_o          (filling_slot),
      .held_valid_o            (held_valid),
      .held_slot_o             (held_slot),
      .held_poison_o           (held_poison),
      .fill_sent_o             (fill_sent),
      .mshr_valid_o            (mshr_valid),
      .mshr_slot_o             (mshr_slot),
      .mshr_beat0_o            (mshr_beat0)
  );

  // TRACKED LINE
  // The register has no reset and keeps its first value, so the solver picks
  // the line once. Only the eight ways of its set can hold it.
  zam_line_addr_t tracked;

  always_ff @(posedge clk_i) begin
    tracked <= tracked;
  end

  logic     [ZAM_SET_W-1:0] tracked_set;
  zam_tag_t                 tracked_tag;
  logic     [ ZAM_WAYS-1:0] way_has_line;  // way holds the tracked line in any state
  logic     [ ZAM_WAYS-1:0] way_held;  // valid or draining
  logic     [ ZAM_WAYS-1:0] way_pending;
  logic     [ ZAM_WAYS-1:0] set_pending;
  logic     [ ZAM_WAYS-1:0] set_table_wait;
  logic     [ ZAM_WAYS-1:0] set_refill_owed;
  logic     [ZAM_SLOTS-1:0] refill_owed_q;  // released with a refill, request not yet taken
  logic                     set_unique;  // no two ways of the set hold one line

  assign tracked_set = zam_set_of(tracked);
  assign tracked_tag = zam_tag_of(tracked);

  // DIRECTORY OF THE TRACKED SET
  // The ways of the tracked set follow the slot state rules of the line
  // buffer directory. Every other set shows any state and tag in every
  // cycle, because it can never hold the tracked line.
  zam_slot_state_e [ZAM_WAYS-1:0] way_state_q;
  zam_slot_state_e [ZAM_WAYS-1:0] way_state_d;
  zam_tag_t        [ZAM_WAYS-1:0] way_tag_q;

  function automatic logic in_set(zam_slot_t slot);
    return slot[ZAM_SLOT_W-1-:ZAM_SET_W] == tracked_set;
  endfunction

  always_comb begin
    way_state_d = way_state_q;
    for (int way = 0; way < ZAM_WAYS; way++) begin
      zam_slot_t slot;
      slot = {tracked_set, ZAM_WAY_W'(way)};
      if (commit && victim_slot == slot) begin
        way_state_d[way] = ZAM_SLOT_NEED_FILL;
      end
      if (filling_valid && filling_slot == slot) begin
        way_state_d[way] = ZAM_SLOT_FILLING;
      end
      if (ready_valid && ready_slot == slot) begin
        way_state_d[way] = ZAM_SLOT_VALID;
      end
      if (drain_valid && drain_slot == slot) begin
        way_state_d[way] = ZAM_SLOT_DRAINING;
      end
      if (release_valid && release_slot == slot) begin
        way_state_d[way] = release_refill ? ZAM_SLOT_NEED_FILL : ZAM_SLOT_INVALID;
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      way_state_q <= {ZAM_WAYS{ZAM_SLOT_INVALID}};
    end else begin
      way_state_q <= way_state_d;
    end
  end

  always_ff @(posedge clk_i) begin
    for (int way = 0; way < ZAM_WAYS; way++) begin
      if (commit && victim_slot == {tracked_set, ZAM_WAY_W'(way)}) begin
        way_tag_q[way] <= zam_tag_of(req_line_addr);
      end
    end
  end

  for (genvar slot = 0; slot < ZAM_SLOTS; slot++) begin : g_directory
    assign state[slot] = in_set(zam_slot_t'(slot)) ? way_state_q[slot%ZAM_WAYS] : other_state[slot];
    assign tag[slot] = in_set(zam_slot_t'(slot)) ? way_tag_q[slot%ZAM_WAYS] : other_tag[slot];
  end

  // A miss of the tracked set finds no way with its line.
  logic lookup_hit;

  always_comb begin
    lookup_hit = 1'b0;
    for (int way = 0; way < ZAM_WAYS; way++) begin
      if (way_state_q[way] != ZAM_SLOT_INVALID && way_tag_q[way] == zam_tag_of(req_line_addr)) begin
        lookup_hit = 1'b1;
      end
    end
  end

  assign set_pending = u_mshr.pending_q[tracked_set*ZAM_WAYS+:ZAM_WAYS];
  assign set_table_wait = u_mshr.table_wait_q[tracked_set*ZAM_WAYS+:ZAM_WAYS];
  assign set_refill_owed = refill_owed_q[tracked_set*ZAM_WAYS+:ZAM_WAYS];

  for (genvar way = 0; way < ZAM_WAYS; way++) begin : g_way
    zam_slot_t slot;

    assign slot = {tracked_set, ZAM_WAY_W'(way)};
    assign way_has_line[way] = way_state_q[way] != ZAM_SLOT_INVALID && way_tag_q[way] == tracked_tag;
    assign way_held[way] = way_has_line[way]
        && (way_state_q[way] == ZAM_SLOT_VALID || way_state_q[way] == ZAM_SLOT_DRAINING);
    assign way_pending[way] = way_has_line[way] && set_pending[way];
  end

  always_comb begin
    set_unique = 1'b1;
    for (int first = 0; first < ZAM_WAYS; first++) begin
      for (int second = first + 1; second < ZAM_WAYS; second++) begin
        if (way_state_q[first] != ZAM_SLOT_INVALID && way_state_q[second] != ZAM_SLOT_INVALID
            && way_tag_q[first] == way_tag_q[second]) begin
          set_unique = 1'b0;
        end
      end
    end
  end

  logic [ZAM_WB_ENTRIES-1:0] entry_has_line;

  for (genvar entry = 0; entry < ZAM_WB_ENTRIES; entry++) begin : g_entry
    assign entry_has_line[entry] = entry_valid[entry] && (entry_line_addr[entry] == tracked);
  end

  logic request_sent;
  logic request_tracked;

  assign request_tracked = lrq_valid && (lrq_addr == tracked);
  assign request_sent = lrq_valid && lrq_ready;

  // LLC BOOKKEEPING
  logic [ZAM_MSHRS-1:0] outstanding_q;  // accepted ReadUnique, last beat not yet taken
  logic [ZAM_MSHRS-1:0] first_beat_q;  // beat 0 taken
  logic [ZAM_FILL_LANES-1:0] accept;
  logic [ZAM_FILL_LANES-1:0] last_beat;

  for (genvar lane = 0; lane < ZAM_FILL_LANES; lane++) begin : g_lane
    assign accept[lane] = lrd_valid[lane] && lrd_ready[lane];
    assign last_beat[lane] = accept[lane] && lrd_beat[lane];
  end

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      outstanding_q <= '0;
      first_beat_q  <= '0;
    end else begin
      for (int lane = 0; lane < ZAM_FILL_LANES; lane++) begin
        if (accept[lane] && !lrd_beat[lane]) begin
          first_beat_q[lrd_tag[lane]] <= 1'b1;
        end
        if (last_beat[lane]) begin
          outstanding_q[lrd_tag[lane]] <= 1'b0;
          first_beat_q[lrd_tag[lane]]  <= 1'b0;
        end
      end
      if (request_sent) begin
        outstanding_q[lrq_tag] <= 1'b1;
      end
    end
  end

  // TRACKED LINE BOOKKEEPING
  logic owed_q;  // a miss or refill of the line has not yet sent its ReadUnique
  logic open_q;  // the line's ReadUnique is accepted and its last beat not yet taken
  logic [ZAM_MSHR_W-1:0] open_tag_q;
  logic open_closed;

  assign open_closed = (last_beat[0] && lrd_tag[0] == open_tag_q)
      || (last_beat[1] && lrd_tag[1] == open_tag_q);

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      owed_q <= 1'b0;
      open_q <= 1'b0;
    end else begin
      if (request_tracked && lrq_ready) begin
        owed_q <= 1'b0;
      end
      if ((commit && req_line_addr == tracked) || (refill_accept && refill_line_addr == tracked)) begin
        owed_q <= 1'b1;
      end
      if (open_q && open_closed) begin
        open_q <= 1'b0;
      end
      if (request_tracked && lrq_ready) begin
        open_q <= 1'b1;
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (request_tracked && lrq_ready) begin
      open_tag_q <= lrq_tag;
    end
  end

  // Slots released with a refill owe the tracker's refill request.
  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      refill_owed_q <= '0;
    end else begin
      if (refill_accept) begin
        refill_owed_q[refill_slot] <= 1'b0;
      end
      if (release_valid && release_refill) begin
        refill_owed_q[release_slot] <= 1'b1;
      end
    end
  end

  // ENVIRONMENT
  logic started_q = 1'b0;

  always_ff @(posedge clk_i) begin
    started_q <= 1'b1;
  end

  // Set named for A2 and the last drain
  logic                 named_valid_q;
  logic [ZAM_SET_W-1:0] named_set_q;
  logic                 drain_valid_q;
  zam_slot_t            drain_slot_q;

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      named_valid_q <= 1'b0;
      drain_valid_q <= 1'b0;
    end else begin
      named_valid_q <= advance ? look_next_valid : look_hold_valid;
      drain_valid_q <= drain_valid;
    end
  end

  always_ff @(posedge clk_i) begin
    named_set_q  <= advance ? look_next_set : look_hold_set;
    drain_slot_q <= drain_slot;
  end

  logic recall_wb_held;
  logic recall_wb_in_table;
  logic ready_slot_in_mshr;

  always_comb begin
    recall_wb_held = zam_set_of(recall_wb_line_addr) != tracked_set;
    for (int way = 0; way < ZAM_WAYS; way++) begin
      if (way_state_q[way] == ZAM_SLOT_DRAINING && way_tag_q[way] == zam_tag_of(
              recall_wb_line_addr
          )) begin
        recall_wb_held = 1'b1;
      end
    end
    recall_wb_in_table = 1'b0;
    for (int entry = 0; entry < ZAM_WB_ENTRIES; entry++) begin
      if (entry_valid[entry] && entry_line_addr[entry] == recall_wb_line_addr) begin
        recall_wb_in_table = 1'b1;
      end
    end
    ready_slot_in_mshr = 1'b0;
    for (int mshr = 0; mshr < ZAM_MSHRS; mshr++) begin
      if (mshr_valid[mshr] && mshr_slot[mshr] == ready_slot) begin
        ready_slot_in_mshr = 1'b1;
      end
    end
  end

  always_comb begin
    assume (started_q || !rst_ni);

    // A miss finds no slot with the line, whatever its state.
    assume (!req_valid || zam_set_of(req_line_addr) != tracked_set || !lookup_hit);

    // The tracker names the set of the op in A2 in the cycle before, as the
    // held set or, when A2 advances, as the next set. A miss in A2 is the
    // held op and advances exactly when it is granted. Everything else about
    // the look-ahead, the appends and the frees is left free.
    assume (!req_valid || (named_valid_q && named_set_q == zam_set_of(req_line_addr)));
    assume (!req_valid || (look_hold_valid && look_hold_set == zam_set_of(
        req_line_addr
    ) && advance == commit));

    // The LLC sends beat 0 then beat 1 for each accepted ReadUnique.
    for (int lane = 0; lane < ZAM_FILL_LANES; lane++) begin
      assume (!lrd_valid[lane]
          || (outstanding_q[lrd_tag[lane]] && lrd_beat[lane] == first_beat_q[lrd_tag[lane]]));
    end
    assume (!(&lrd_valid) || lrd_tag[0] != lrd_tag[1]);
    assume (!lwa_valid || entry_valid[lwa_tag]);

    // Fill staging marks a slot ready after its last beat.
    assume (!ready_valid || (state[ready_slot] == ZAM_SLOT_FILLING && !ready_slot_in_mshr));

    // The recall engine drains a valid line, writes it back once and
    // releases the slot. The recall blocks the line before the drain, and
    // victim choice masks a recalled way from its snapshot on, so an
    // allocation never meets a drain of its slot in the snapshot cycle or in
    // the choice cycle.
    assume (!drain_valid || state[drain_slot] == ZAM_SLOT_VALID);
    assume (!(drain_valid && commit && drain_slot == victim_slot));
    assume (!(drain_valid_q && commit && drain_slot_q == victim_slot));
    assume (!release_valid || state[release_slot] == ZAM_SLOT_DRAINING);
    assume (!recall_wb_valid || (recall_wb_held && !recall_wb_in_table));
    assume (!refill_valid || (refill_owed_q[refill_slot] && zam_set_of(
        refill_line_addr
    ) == refill_slot[ZAM_SLOT_W-1-:ZAM_SET_W] && (!in_set(
        refill_slot
    ) || zam_tag_of(
        refill_line_addr
    ) == way_tag_q[refill_slot[ZAM_WAY_W-1:0]])));
  end

  // TABLE ENTRY OF THE TRACKED LINE
  logic                    line_in_table_q;
  logic [ZAM_WB_TAG_W-1:0] line_entry_q;
  logic                    line_victim;
  logic                    line_recall;

  assign line_victim = victim_alloc && victim_line_addr == tracked;
  assign line_recall = recall_accept && recall_wb_line_addr == tracked;

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      line_in_table_q <= 1'b0;
    end else begin
      if (ack && lwa_tag == line_entry_q) begin
        line_in_table_q <= 1'b0;
      end
      if (line_victim || line_recall) begin
        line_in_table_q <= 1'b1;
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (line_victim) begin
      line_entry_q <= victim_tag;
    end
    if (line_recall) begin
      line_entry_q <= recall_tag;
    end
  end

  // BLOCKING ENTRY OF EACH WAY
  // Only meaningful while the way waits for the table, so it has no reset.
  logic [ZAM_WAYS-1:0][ZAM_WB_TAG_W-1:0] blocker_q;

  always_ff @(posedge clk_i) begin
    for (int way = 0; way < ZAM_WAYS; way++) begin
      if (commit && commit_blocked && victim_slot == {tracked_set, ZAM_WAY_W'(way)}) begin
        blocker_q[way] <= u_table.commit_index;
      end
      if (refill_accept && refill_blocked && refill_slot == {tracked_set, ZAM_WAY_W'(way)}) begin
        blocker_q[way] <= u_table.refill_index;
      end
    end
  end

  // PROOF STEPS
  // The proof runs in seven steps: choices that land on a requester, MSHR
  // and table bookkeeping, the fill path of the tracked set, table waits,
  // the owed and open line, table entries of the line, and the properties.
  // Each step assumes what the earlier steps proved, except the choices, and
  // leaves the later ones out, so no step rests on its own result.
  `define ZAM_FV_CHECK(step, label, expr) \
  if (CHECK_ALL || STEP == step) begin \
    label : assert (expr); \
  end else if (STEP > step) begin \
    assume (expr); \
  end

  // PROPERTIES
  // A ReadUnique of the line needs a miss or refill that has not sent one,
  // and finds the line neither held, nor filling under another MSHR, nor
  // waiting for a write-back acknowledge.
  always_comb begin
    if (rst_ni) begin
      `ZAM_FV_CHECK(6, a_request_owed, !request_tracked || owed_q)
      `ZAM_FV_CHECK(6, a_request_not_held, !request_tracked || way_held == '0)
      `ZAM_FV_CHECK(6, a_request_not_open, !request_tracked || !open_q)
      `ZAM_FV_CHECK(6, a_request_not_in_table, !request_tracked || entry_has_line == '0)
    end
  end

  // INDUCTION HELPERS
  // Every way of the tracked set is in at most one step of the fill path:
  // waiting, candidate, request or MSHR, or owed a refill. A waiting way held
  // back by the table points at the entry that blocks it. They refer to
  // internal names of the MSHR file and the table.
  logic [ZAM_WAYS-1:0] way_candidate;
  logic [ZAM_WAYS-1:0] way_request;
  logic [ZAM_WAYS-1:0] way_filling;
  logic [ZAM_WAYS-1:0] way_in_mshr;
  logic [ZAM_WAYS-1:0] way_legal;
  logic [ZAM_WAYS-1:0] helper_pending;
  logic [ZAM_WAYS-1:0] helper_wait;
  logic [ZAM_WAYS-1:0] helper_wait_line;
  logic [ZAM_WAYS-1:0] helper_candidate;
  logic [ZAM_WAYS-1:0] helper_mshr;
  logic [ZAM_WAYS-1:0] helper_refill;
  logic [ZAM_WAYS-1:0] helper_table;
  logic [ZAM_WB_ENTRIES-1:0] helper_block;
  logic [ZAM_WB_ENTRIES-1:0] helper_line_entry;
  logic candidate_tracked;
  logic request_queued;
  logic request_set_matches;

  assign candidate_tracked = u_mshr.candidate_valid_q && u_mshr.candidate_line_addr_q == tracked;
  assign request_queued = u_mshr.lrq_valid_q && u_mshr.lrq_line_addr_q == tracked;

  for (genvar way = 0; way < ZAM_WAYS; way++) begin : g_helper_way
    zam_slot_t slot;
    logic [ZAM_MSHRS-1:0] mshr_match;

    assign slot = {tracked_set, ZAM_WAY_W'(way)};
    assign way_candidate[way] = u_mshr.candidate_valid_q && u_mshr.candidate_slot_q == slot;
    assign way_request[way] = u_mshr.lrq_valid_q && mshr_slot[u_mshr.lrq_tag_q] == slot;
    assign way_filling[way] = u_mshr.filling_valid_q && u_mshr.filling_slot_q == slot;

    for (genvar mshr = 0; mshr < ZAM_MSHRS; mshr++) begin : g_mshr
      assign mshr_match[mshr] = mshr_valid[mshr] && mshr_slot[mshr] == slot;
    end

    assign way_in_mshr[way] = mshr_match != '0;
    assign way_legal[way] = way_state_q[way] <= ZAM_SLOT_DRAINING;

    assign helper_pending[way] = way_legal[way]
        && (!set_pending[way] || (way_state_q[way] == ZAM_SLOT_NEED_FILL && !way_in_mshr[way]
            && !way_candidate[way] && !set_refill_owed[way]));
    assign helper_wait[way] = !set_table_wait[way] || (set_pending[way]
        && u_table.block_valid_q[blocker_q[way]] && u_table.block_slot_q[blocker_q[way]] == slot);
    assign helper_wait_line[way] = !set_table_wait[way] || (entry_valid[blocker_q[way]]
        && entry_line_addr[blocker_q[way]] == {way_tag_q[way], tracked_set});
    assign helper_candidate[way] = !way_candidate[way]
        || (way_state_q[way] == ZAM_SLOT_NEED_FILL && !way_in_mshr[way] && !set_refill_owed[way]
            && zam_tag_of(
        u_mshr.candidate_line_addr_q
    ) == way_tag_q[way]);
    assign helper_mshr[way] = (!way_in_mshr[way] || ((way_state_q[way] == ZAM_SLOT_FILLING
            || (way_state_q[way] == ZAM_SLOT_NEED_FILL && way_filling[way])) && !set_refill_owed[way]))
        && (!way_filling[way] || (way_state_q[way] == ZAM_SLOT_NEED_FILL && way_in_mshr[way]))
        && (!way_request[way] || zam_tag_of(
        u_mshr.lrq_line_addr_q
    ) == way_tag_q[way]);
    assign helper_refill[way] = !set_refill_owed[way] || way_state_q[way] == ZAM_SLOT_NEED_FILL;
    assign helper_table[way] = !way_has_line[way] || !line_in_table_q
        || way_state_q[way] == ZAM_SLOT_DRAINING || set_refill_owed[way] || set_table_wait[way];
  end

  // An entry blocks a way of the tracked set only as its recorded blocker,
  // and only the recorded entry holds the tracked line.
  for (genvar entry = 0; entry < ZAM_WB_ENTRIES; entry++) begin : g_helper_entry
    zam_slot_t slot;

    assign slot = u_table.block_slot_q[entry];
    assign helper_block[entry] = !u_table.block_valid_q[entry] || !in_set(slot)
        || (set_table_wait[slot[ZAM_WAY_W-1:0]]
            && blocker_q[slot[ZAM_WAY_W-1:0]] == ZAM_WB_TAG_W'(entry));
    assign helper_line_entry[entry] = entry_has_line[entry]
        == (line_in_table_q && line_entry_q == ZAM_WB_TAG_W'(entry));
  end

  assign request_set_matches = zam_set_of(
      u_mshr.lrq_line_addr_q
  ) == mshr_slot[u_mshr.lrq_tag_q][ZAM_SLOT_W-1-:ZAM_SET_W];

  logic candidate_set_matches;
  logic request_kept;
  logic open_kept;
  logic count_kept;
  logic owed_kept;
  logic owed_single;
  logic table_line_kept;

  assign candidate_set_matches = !u_mshr.candidate_valid_q || zam_set_of(
      u_mshr.candidate_line_addr_q
  ) == u_mshr.candidate_slot_q[ZAM_SLOT_W-1-:ZAM_SET_W];
  assign request_kept = !u_mshr.lrq_valid_q || (mshr_valid[u_mshr.lrq_tag_q]
      && !outstanding_q[u_mshr.lrq_tag_q] && request_set_matches);
  assign open_kept = !open_q || (outstanding_q[open_tag_q] && !owed_q
      && mshr_slot[open_tag_q][ZAM_SLOT_W-1-:ZAM_SET_W] == tracked_set
      && way_has_line[mshr_slot[open_tag_q][ZAM_WAY_W-1:0]]);
  assign count_kept = int'(u_table.count_q) == $countones(
      entry_valid
  ) && u_table.room_q == (int'(u_table.count_q) + int'(ZAM_RECALLS) < int'(ZAM_WB_ENTRIES)) &&
      u_table.recall_room_q == (int'(u_table.count_q) < int'(ZAM_WB_ENTRIES));
  assign owed_kept = owed_q == (|way_pending || candidate_tracked || request_queued);
  assign owed_single = int'(|way_pending) + int'(candidate_tracked) + int'(request_queued) <= 1;
  assign table_line_kept = !line_in_table_q || !(open_q || candidate_tracked || request_queued);

  // A snapshot of the tracked set shows every way that it leaves open as it
  // is now: invalid, or valid with the same tag. Only the way granted in the
  // snapshot cycle and a way drained in that cycle differ. The granted way is
  // blocked in the snapshot and the drained way is masked here.
  logic [1:0][ZAM_WAYS-1:0] helper_snapshot;

  for (genvar candidate = 0; candidate < 2; candidate++) begin : g_helper_snapshot
    for (genvar way = 0; way < ZAM_WAYS; way++) begin : g_way
      zam_slot_t slot;
      logic      open;

      assign slot = {tracked_set, ZAM_WAY_W'(way)};
      assign open = u_victim.snap_valid_q[candidate]
          && u_victim.snap_q[candidate].set == tracked_set
          && !u_victim.snap_q[candidate].blocked[way]
          && !(drain_valid_q && drain_slot_q == slot);
      assign helper_snapshot[candidate][way] = !open || (u_victim.snap_q[candidate].invalid[way]
          ? way_state_q[way] == ZAM_SLOT_INVALID
          : (way_state_q[way] == ZAM_SLOT_VALID
             && way_tag_q[way] == u_victim.snap_q[candidate].tag[way]));
    end
  end

  // SPLIT STEPS
  // The table-wait and table-entry steps run as several proofs. Each asserts
  // one slice of one helper and assumes every helper of its step in the
  // cycle before, so together they show that the whole step is inductive.
  logic [ZAM_WAYS-1:0] way_slice;
  logic [ZAM_WB_ENTRIES-1:0] entry_slice;
  logic wait_before_q;
  logic table_before_q;

  for (genvar way = 0; way < ZAM_WAYS; way++) begin : g_way_slice
    assign way_slice[way] = CHECK_ALL || way / (ZAM_WAYS / PARTS) == PART;
  end

  for (genvar entry = 0; entry < ZAM_WB_ENTRIES; entry++) begin : g_entry_slice
    assign entry_slice[entry] = CHECK_ALL || entry / (ZAM_WB_ENTRIES / PARTS) == PART;
  end

  always_ff @(posedge clk_i) begin
    wait_before_q  <= !rst_ni || (helper_wait == '1 && helper_wait_line == '1 && helper_block == '1);
    table_before_q <= !rst_ni || (helper_table == '1 && table_line_kept && helper_line_entry == '1);
  end

  always_comb begin
    if (rst_ni) begin
      // Choices land on a requester
      // No later step assumes them. None needs them, and with them assumed
      // the table-entry run took four times as long.
      if (CHECK_ALL || STEP == 0) begin
        c_pick : assert (!u_mshr.pick || u_mshr.eligible[u_mshr.pick_slot]);
        c_grant : assert (!grant
            || u_victim.free_any[u_victim.advance_q][u_victim.way[u_victim.advance_q]]);
        c_victim_entry : assert (!victim_alloc || !entry_valid[victim_tag]);
        c_recall_entry : assert (!recall_accept || !entry_valid[recall_tag]);
        c_commit_index : assert (!commit_blocked || u_table.commit_match[u_table.commit_index]);
        c_refill_index : assert (!refill_blocked || u_table.refill_match[u_table.refill_index]);
        c_mshr_free : assert (!u_mshr.free_found || !mshr_valid[u_mshr.free_tag]);
      end

      // MSHR and table bookkeeping
      `ZAM_FV_CHECK(1, h_count, count_kept)
      `ZAM_FV_CHECK(1, h_candidate_set, candidate_set_matches)
      `ZAM_FV_CHECK(1, h_request, request_kept)
      `ZAM_FV_CHECK(1, h_outstanding, (outstanding_q & ~mshr_valid) == '0)
      `ZAM_FV_CHECK(1, h_first_beat, (first_beat_q & ~outstanding_q) == '0)

      // Fill path of the tracked set
      `ZAM_FV_CHECK(2, h_set_unique, set_unique)
      `ZAM_FV_CHECK(2, h_snapshot, helper_snapshot == '1)
      `ZAM_FV_CHECK(2, h_pending, helper_pending == '1)
      `ZAM_FV_CHECK(2, h_candidate, helper_candidate == '1)
      `ZAM_FV_CHECK(2, h_mshr, helper_mshr == '1)
      `ZAM_FV_CHECK(2, h_refill, helper_refill == '1)

      // Table waits
      if (CHECK_ALL || (STEP == 3 && GROUP == 0)) begin
        h_wait : assert ((helper_wait | ~way_slice) == '1);
      end
      if (CHECK_ALL || (STEP == 3 && GROUP == 1)) begin
        h_block : assert ((helper_block | ~entry_slice) == '1);
      end
      if (CHECK_ALL || (STEP == 3 && GROUP == 2)) begin
        h_wait_line : assert ((helper_wait_line | ~way_slice) == '1);
      end
      if (!CHECK_ALL && STEP == 3) begin
        assume (wait_before_q);
      end else if (!CHECK_ALL && STEP > 3) begin
        assume (helper_wait == '1);
        assume (helper_wait_line == '1);
        assume (helper_block == '1);
      end

      // Owed and open line
      `ZAM_FV_CHECK(4, h_owed, owed_kept)
      `ZAM_FV_CHECK(4, h_owed_single, owed_single)
      `ZAM_FV_CHECK(4, h_open, open_kept)

      // Table entries of the line
      if (CHECK_ALL || (STEP == 5 && GROUP == 0)) begin
        h_table : assert ((helper_table | ~way_slice) == '1);
        h_table_line : assert (table_line_kept);
      end
      if (CHECK_ALL || (STEP == 5 && GROUP == 1)) begin
        h_line_entry : assert ((helper_line_entry | ~entry_slice) == '1);
      end
      if (!CHECK_ALL && STEP == 5) begin
        assume (table_before_q);
      end else if (!CHECK_ALL && STEP > 5) begin
        assume (helper_table == '1);
        assume (table_line_kept);
        assume (helper_line_entry == '1);
      end
    end
  end

  `undef ZAM_FV_CHECK

endmodule
