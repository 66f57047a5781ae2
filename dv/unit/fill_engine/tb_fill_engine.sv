module tb_fill_engine #(
    parameter int FILL_BUFFERS = 16,
    parameter int WB_BUFFERS   = 8
);
  import zam_pkg::*;

  localparam int FillLatency = 40;
  localparam int AckLatency = 20;
  localparam int TableReserve = ZAM_RECALLS;  // entries the engine keeps for recall write-backs
  localparam int MeasurePeriod = 41;  // one MSHR round trip at full rate

  typedef logic [ZAM_WORDS*ZAM_WORD_W-1:0] line_data_t;

  // KNOBS OF A PHASE
  typedef struct {
    int request_percent;
    int outstanding_limit;
    int set_count;            // sets new lines fall into, 0 for all
    bit sequential_sets;      // new lines take the sets in turn
    int pool_size;            // lines drawn from a small pool, 0 for fresh random lines
    int lrq_ready_percent;
    int lane_gap_percent;
    int fill_extra_delay;
    int beat_gap;
    int lwr_ready_percent;
    int fill_port_percent;
    int read_port_percent;
    int poison_percent;
    int double_percent;
    int recall_percent;
    int busy_max;
    int random_busy_percent;
    bit exact_timing;         // 40-cycle fills, lane by cycle parity
    bit paired_last_beats;    // with exact timing, last beats of eight fills meet on both lanes
    bit check_reuse;
    int wrong_set_percent;    // the tracker stand-in names a wrong set for the snapshot
    int force_percent;        // chance per cycle to force a staged slot
  } knobs_t;

  // LLC REQUEST RECORD
  typedef struct {
    bit                   valid;
    zam_slot_t            slot;
    zam_line_addr_t       line;
    line_data_t           data;
    logic [ZAM_BEATS-1:0] poison;
    int                   lane;
    bit                   first_taken;
  } request_t;

  typedef struct {
    int due;
    int tag;
    bit beat;
  } beat_item_t;

  // EXPECTED WRITE-BACK
  typedef struct {
    line_data_t data;
    logic [ZAM_BEATS-1:0] poison;
    int tag;  // known at once for recalls, learned at the first beat otherwise
    bit received;
  } write_back_t;

  typedef struct {
    int due;
    int tag;
  } ack_item_t;

  typedef enum int {
    RC_IDLE,
    RC_PRESENT,
    RC_WAIT_ACK,
    RC_RELEASE_WAIT,
    RC_REFILL,
    RC_HOLD,
    RC_BLOCK_ONLY,
    RC_ACCEPTED
  } recall_state_e;

  typedef struct {
    recall_state_e        state;
    zam_slot_t            slot;
    zam_line_addr_t       line;
    int                   tag;
    int                   countdown;
    int                   start;
    line_data_t           data;
    logic [ZAM_BEATS-1:0] poison;
  } recall_t;

  logic clk = 1'b0;
  logic rst_n;

  always #5 clk = ~clk;

  // DUT SIGNALS
  zam_victim_if victim_if ();
  zam_dir_if dir_if ();
  zam_bank_if bank_if ();
  zam_residency_if res_if ();

  logic [ZAM_SLOTS-1:0] slot_watched;
  logic lrq_valid;
  logic lrq_ready;
  logic [ZAM_LINE_ADDR_W-1:0] lrq_addr;
  logic [ZAM_MSHR_W-1:0] lrq_tag;
  logic [1:0] lrd_valid;
  logic [1:0] lrd_ready;
  logic [1:0][ZAM_MSHR_W-1:0] lrd_tag;
  logic [1:0] lrd_beat;
  logic [1:0][ZAM_BEAT_W-1:0] lrd_data;
  logic [1:0] lrd_poison;
  logic [1:0] lwr_valid;
  logic [1:0] lwr_ready;
  logic [1:0][ZAM_LINE_ADDR_W-1:0] lwr_addr;
  logic [1:0][ZAM_WB_TAG_W-1:0] lwr_tag;
  logic [1:0] lwr_beat;
  logic [1:0][ZAM_BEAT_W-1:0] lwr_data;
  logic [1:0] lwr_poison;
  logic lwa_valid;
  logic lwa_ready;
  logic [ZAM_WB_TAG_W-1:0] lwa_tag;
  logic refill_valid;
  logic refill_ready;
  zam_slot_t refill_slot;
  logic [ZAM_LINE_ADDR_W-1:0] refill_line;
  logic [ZAM_RECALLS-1:0] block_valid;
  logic [ZAM_RECALLS-1:0][ZAM_LINE_ADDR_W-1:0] block_addr;
  logic [ZAM_RECALLS-1:0] block_valid_last;
  logic [ZAM_RECALLS-1:0][ZAM_LINE_ADDR_W-1:0] block_addr_last;
  logic recall_wb_valid;
  logic recall_wb_ready;
  logic [ZAM_LINE_ADDR_W-1:0] recall_wb_line;
  logic [ZAM_WORDS-1:0][ZAM_WORD_W-1:0] recall_wb_data;
  logic [ZAM_BEATS-1:0] recall_wb_poison;
  logic [ZAM_WB_TAG_W-1:0] recall_wb_tag;
  logic [ZAM_LINE_ADDR_W-1:0] lookup_addr;
  logic lookup_hit;
  logic ack_valid;
  logic [ZAM_WB_TAG_W-1:0] ack_tag;
  logic [ZAM_LINE_ADDR_W-1:0] ack_addr;
  logic err_valid;
  zam_err_t err;
  logic perf_fill;
  logic perf_write_back;

  zam_fill_engine #(
      .FILL_BUFFERS(FILL_BUFFERS),
      .WB_BUFFERS  (WB_BUFFERS)
  ) u_dut (
      .clk_i                 (clk),
      .rst_ni                ({ZAM_FILL_RESETS{rst_n}}),
      .victim                (victim_if),
      .dir                   (dir_if),
      .slot_watched_i        (slot_watched),
      .bank                  (bank_if),
      .residency             (res_if),
      .lrq_valid_o           (lrq_valid),
      .lrq_ready_i           (lrq_ready),
      .lrq_addr_o            (lrq_addr),
      .lrq_tag_o             (lrq_tag),
      .lrd0_valid_i          (lrd_valid[0]),
      .lrd0_ready_o          (lrd_ready[0]),
      .lrd0_tag_i            (lrd_tag[0]),
      .lrd0_beat_i           (lrd_beat[0]),
      .lrd0_data_i           (lrd_data[0]),
      .lrd0_poison_i         (lrd_poison[0]),
      .lrd1_valid_i          (lrd_valid[1]),
      .lrd1_ready_o          (lrd_ready[1]),
      .lrd1_tag_i            (lrd_tag[1]),
      .lrd1_beat_i           (lrd_beat[1]),
      .lrd1_data_i           (lrd_data[1]),
      .lrd1_poison_i         (lrd_poison[1]),
      .lwr0_valid_o          (lwr_valid[0]),
      .lwr0_ready_i          (lwr_ready[0]),
      .lwr0_addr_o           (lwr_addr[0]),
      .lwr0_tag_o            (lwr_tag[0]),
      .lwr0_beat_o           (lwr_beat[0]),
      .lwr0_data_o           (lwr_data[0]),
      .lwr0_poison_o         (lwr_poison[0]),
      .lwr1_valid_o          (lwr_valid[1]),
      .lwr1_ready_i          (lwr_ready[1]),
      .lwr1_addr_o           (lwr_addr[1]),
      .lwr1_tag_o            (lwr_tag[1]),
      .lwr1_beat_o           (lwr_beat[1]),
      .lwr1_data_o           (lwr_data[1]),
      .lwr1_poison_o         (lwr_poison[1]),
      .lwa_valid_i           (lwa_valid),
      .lwa_ready_o           (lwa_ready),
      .lwa_tag_i             (lwa_tag),
      .refill_req_valid_i    (refill_valid),
      .refill_req_ready_o    (refill_ready),
      .refill_req_slot_i     (refill_slot),
      .refill_req_line_addr_i(refill_line),
      .recall_block_valid_i  (block_valid),
      .recall_block_addr_i   (block_addr),
      .recall_wb_valid_i     (recall_wb_valid),
      .recall_wb_ready_o     (recall_wb_ready),
      .recall_wb_line_addr_i (recall_wb_line),
      .recall_wb_data_i      (recall_wb_data),
      .recall_wb_poison_i    (recall_wb_poison),
      .recall_wb_tag_o       (recall_wb_tag),
      .wb_lookup_addr_i      (lookup_addr),
      .wb_table_hit_o        (lookup_hit),
      .wb_ack_valid_o        (ack_valid),
      .wb_ack_tag_o          (ack_tag),
      .wb_ack_addr_o         (ack_addr),
      .err_valid_o           (err_valid),
      .err_o                 (err),
      .perf_fill_o           (perf_fill),
      .perf_write_back_o     (perf_write_back)
  );

  // RESULTS
  int passed;
  int failed;
  int cycle;
  knobs_t knobs;
  int reset_left;

  // DIRECTORY AND TRACKER STAND-IN
  zam_slot_state_e slot_state[ZAM_SLOTS];
  zam_tag_t slot_tag[ZAM_SLOTS];
  logic [ZAM_BEATS-1:0] slot_poison[ZAM_SLOTS];
  logic [ZAM_PLRU_W-1:0] set_plru[ZAM_SETS];
  bit watched[ZAM_SLOTS];
  int busy_until[ZAM_SLOTS];
  bit busy[ZAM_SLOTS];
  int resident[zam_line_addr_t];
  bit request_valid;
  zam_line_addr_t request_line;
  bit next_valid;  // op already in the first append cycle
  zam_line_addr_t next_line;

  // WHAT THE VICTIM STAGE SAW IN THE PREVIOUS CYCLE
  bit stage_valid;  // op in A2 of this cycle, before its grant
  zam_line_addr_t stage_line;
  bit named_advance;
  bit named_hold_valid;
  int named_hold_set;
  bit named_next_valid;
  int named_next_set;
  zam_slot_state_e snap_state[ZAM_SLOTS];
  zam_tag_t snap_tag[ZAM_SLOTS];
  bit snap_watched[ZAM_SLOTS];
  bit snap_busy[ZAM_SLOTS];
  logic [ZAM_PLRU_W-1:0] snap_plru[ZAM_SETS];
  bit granted_last;
  int granted_slot;
  int held_run;
  int hold_grants;  // from the snapshot of the held op
  int next_grants;  // from the snapshot of the op that entered A2
  int missing_holds;  // requests held because the set named was wrong
  int long_holds_granted;
  int same_set_grants;
  int candidate_same_sets;
  int candidate_other_sets;
  int appends_masked;  // grants in a set with a way appended in the snapshot cycle
  int recalls_in_snapshot;  // grants in a set with a recall accepted in the snapshot cycle
  bit appended_last;
  int appended_last_slot;
  bit ready_last;  // fill completed in the previous cycle
  int ready_last_slot;
  int free_marks;
  int recall_skips;
  int recalls_behind_victim;

  // FORCED SLOT
  bit forcing;
  int forced_slot;
  int force_start;
  int forced_count;
  int forced_latency_max;
  int beat_cycle[ZAM_SLOTS][ZAM_BEATS];
  int readout_done_cycle[ZAM_SLOTS];
  bit forced_read_seen;
  bit forced_fill_seen;
  zam_line_addr_t line_pool[$];

  // ENGINE OWNERSHIP AS SEEN FROM OUTSIDE
  bit in_fill[ZAM_SLOTS];
  bit waiting_read[ZAM_SLOTS];  // ReadUnique not yet accepted
  int waiting_since[ZAM_SLOTS];
  bit victim_pending[ZAM_SLOTS];
  zam_line_addr_t victim_line[ZAM_SLOTS];
  logic [ZAM_WORDS-1:0] banks_read[ZAM_SLOTS];
  logic [ZAM_WORDS-1:0] words_written[ZAM_SLOTS];
  logic [ZAM_BEATS-1:0] beats_taken[ZAM_SLOTS];
  line_data_t fill_data[ZAM_SLOTS];
  logic [ZAM_BEATS-1:0] fill_poison[ZAM_SLOTS];
  bit held_seen[ZAM_SLOTS];
  bit held_poison_due[2];  // the poison of last cycle's held report comes now
  logic [ZAM_BEATS-1:0] held_poison_expected[2];

  // LLC MODEL
  line_data_t llc_data[zam_line_addr_t];
  logic [ZAM_BEATS-1:0] llc_poison[zam_line_addr_t];
  request_t requests[ZAM_MSHRS];
  beat_item_t lane_queue[2][$];
  bit lane_busy[2];
  beat_item_t lane_item[2];
  bit lrq_waiting;
  int reuse_due;
  int reuse_tag[$];
  bit receiving[2];
  int receive_tag[2];
  zam_line_addr_t receive_line[2];
  logic [ZAM_BEAT_W-1:0] receive_data[2];
  logic receive_poison[2];
  bit second_due[2];
  write_back_t write_backs[zam_line_addr_t];
  bit tag_in_use[ZAM_WB_ENTRIES];
  zam_line_addr_t tag_line[ZAM_WB_ENTRIES];
  ack_item_t ack_queue[$];
  bit ack_presenting;
  bit report_due;
  int report_tag;
  zam_line_addr_t report_line;

  // POISONED FILLS, IN THE ORDER THEY ARE LOGGED
  zam_line_addr_t poison_line_queue[$];
  int poison_word_queue[$];

  // BANK MODEL
  logic [ZAM_WORD_W-1:0] bank_mem[ZAM_WORDS][ZAM_SLOTS];
  bit return_valid[2][ZAM_WORDS];
  zam_slot_t return_slot[2][ZAM_WORDS];
  logic [ZAM_WORD_W-1:0] return_data[2][ZAM_WORDS];
  bit return_double[2][ZAM_WORDS];
  bit read_stall;

  // RECALL STAND-IN
  recall_t recalls[ZAM_RECALLS];

  // MEASUREMENT
  bit measuring;
  int measured_cycles;
  int measured_requests;
  int measured_fills;
  int measured_write_backs;
  int stalled_beats;
  int first_cycle_grant;
  int grants;
  int victims;
  int table_waits;
  int recall_write_backs;
  int refills;
  int poisoned_write_backs;
  int poison_reports;
  int paired_poison;  // cycles with a poisoned last beat on both lanes
  int poison_backlog_max;
  int hold_cycles;
  int table_holds;  // of the hold cycles, those with a way free but the table full
  int reuse_checks;
  int beats_before_readout;
  int paired_held;  // cycles with a last beat on both lanes
  int paired_one_poison;  // of those, cycles with exactly one poisoned fill
  int back_to_back;  // last beats whose beat 0 came on the lane in the cycle before
  int back_to_back_poison;  // of those, fills with beat 0 poisoned
  int forces_after_last_beat;  // forces that start in the cycle after the last beat
  int ready_gap_min;  // fewest cycles from a last beat to its ready report
  int burst_count;  // ReadUniques of the current group of paired fills
  int burst_release;  // cycle the group's last beats are due

  task automatic check(bit condition, string what);
    if (condition) begin
      passed++;
    end else begin
      failed++;
      if (failed <= 30) begin
        $display("FAIL cycle %0d: %s", cycle, what);
        $fflush;
      end
    end
  endtask

  function automatic bit chance(int percent);
    return $urandom_range(99) < percent;
  endfunction

  function automatic zam_slot_t slot_of(int set, int way);
    return zam_slot_t'(set * ZAM_WAYS + way);
  endfunction

  function automatic zam_line_addr_t line_of_slot(int slot);
    return {slot_tag[slot], ZAM_SET_W'(slot / ZAM_WAYS)};
  endfunction

  function automatic line_data_t random_line();
    line_data_t data;
    for (int word = 0; word < ZAM_WORDS * 2; word++) begin
      data[word*32+:32] = $urandom();
    end
    return data;
  endfunction

  function automatic int table_count();
    return write_backs.num();
  endfunction

  function automatic bit blocked(zam_line_addr_t line);
    for (int index = 0; index < ZAM_RECALLS; index++) begin
      if (recalls[index].state != RC_IDLE && recalls[index].line == line) return 1'b1;
    end
    return 1'b0;
  endfunction

  // A ReadUnique offered in the cycle a recall starts was chosen before it.
  function automatic bit blocked_earlier(zam_line_addr_t line);
    for (int index = 0; index < ZAM_RECALLS; index++) begin
      if (recalls[index].state != RC_IDLE && recalls[index].line == line
          && recalls[index].start < cycle) begin
        return 1'b1;
      end
    end
    return 1'b0;
  endfunction

  // VICTIM CHOICE REFERENCE
  // Ways that are not busy, invalid ones first, then unwatched ones, then by
  // the tree pLRU of the set, turning away from a half with no candidate.
  // Recalls count from the cycle after their acceptance.
  function automatic bit line_recalled(zam_line_addr_t line);
    for (int index = 0; index < ZAM_RECALLS; index++) begin
      if (block_valid_last[index] && block_addr_last[index] == line) return 1'b1;
    end
    return 1'b0;
  endfunction

  // Every input is as it was in the previous cycle. The way granted then is
  // taken, and a slot marked as appended then counts as busy.
  function automatic void reference_victim(zam_line_addr_t line, output bit found, output int way,
                                           output bit victim);
    int set;
    logic [ZAM_PLRU_W-1:0] plru;
    bit free_way[ZAM_WAYS];
    bit invalid[ZAM_WAYS];
    bit candidate[ZAM_WAYS];
    bit any_invalid;
    bit any_unwatched;
    int low;
    int high;
    int node;

    bit way_watched[ZAM_WAYS];

    set = int'(line[ZAM_SET_W-1:0]);
    plru = snap_plru[set];
    any_invalid = 1'b0;
    any_unwatched = 1'b0;
    found = 1'b0;
    for (int index = 0; index < ZAM_WAYS; index++) begin
      int slot = set * ZAM_WAYS + index;
      zam_slot_state_e state = snap_state[slot];
      zam_tag_t tag = snap_tag[slot];
      invalid[index] = state == ZAM_SLOT_INVALID;
      way_watched[index] = snap_watched[slot];
      free_way[index] = !snap_busy[slot]
          && (state == ZAM_SLOT_INVALID || state == ZAM_SLOT_VALID)
          && !(granted_last && granted_slot == slot)
          && (invalid[index] || !line_recalled({tag, ZAM_SET_W'(set)}));
      if (free_way[index] && invalid[index]) any_invalid = 1'b1;
      if (free_way[index] && !invalid[index] && !way_watched[index]) any_unwatched = 1'b1;
    end
    for (int index = 0; index < ZAM_WAYS; index++) begin
      if (any_invalid) candidate[index] = free_way[index] && invalid[index];
      else if (any_unwatched) candidate[index] = free_way[index] && !way_watched[index];
      else candidate[index] = free_way[index];
      if (candidate[index]) found = 1'b1;
    end
    low  = 0;
    high = ZAM_WAYS;
    node = 0;
    while (high - low > 1) begin
      int middle = (low + high) / 2;
      bit lower_has = 1'b0;
      bit upper_has = 1'b0;
      bit go_upper;
      for (int index = low; index < middle; index++) if (candidate[index]) lower_has = 1'b1;
      for (int index = middle; index < high; index++) if (candidate[index]) upper_has = 1'b1;
      go_upper = plru[node] ? (upper_has || !lower_has) : !lower_has;
      if (go_upper) begin
        low  = middle;
        node = 2 * node + 2;
      end else begin
        high = middle;
        node = 2 * node + 1;
      end
    end
    way = low;
    victim = !invalid[low];
  endfunction

  // MODEL RESET
  task automatic model_reset();
    for (int slot = 0; slot < ZAM_SLOTS; slot++) begin
      slot_state[slot] = ZAM_SLOT_INVALID;
      slot_tag[slot] = '0;
      slot_poison[slot] = '0;
      busy_until[slot] = 0;
      busy[slot] = 1'b0;
      in_fill[slot] = 1'b0;
      waiting_read[slot] = 1'b0;
      victim_pending[slot] = 1'b0;
      banks_read[slot] = '0;
      words_written[slot] = '0;
      beats_taken[slot] = '0;
      held_seen[slot] = 1'b0;
    end
    resident.delete();
    request_valid = 1'b0;
    next_valid = 1'b0;
    stage_valid = 1'b0;
    named_advance = 1'b0;
    named_hold_valid = 1'b0;
    named_next_valid = 1'b0;
    held_run = 0;
    granted_last = 1'b0;
    forcing = 1'b0;
    for (int tag = 0; tag < ZAM_MSHRS; tag++) requests[tag].valid = 1'b0;
    for (int lane = 0; lane < 2; lane++) begin
      lane_queue[lane].delete();
      lane_busy[lane]  = 1'b0;
      receiving[lane]  = 1'b0;
      second_due[lane] = 1'b0;
    end
    held_poison_due = '{default: 1'b0};
    lrq_waiting = 1'b0;
    reuse_due   = -1;
    reuse_tag.delete();
    write_backs.delete();
    for (int tag = 0; tag < ZAM_WB_ENTRIES; tag++) tag_in_use[tag] = 1'b0;
    ack_queue.delete();
    ack_presenting = 1'b0;
    report_due = 1'b0;
    poison_line_queue.delete();
    poison_word_queue.delete();
    for (int stage = 0; stage < 2; stage++) begin
      for (int bank = 0; bank < ZAM_WORDS; bank++) return_valid[stage][bank] = 1'b0;
    end
    for (int index = 0; index < ZAM_RECALLS; index++) recalls[index].state = RC_IDLE;
  endtask

  // QUIET INPUTS DURING RESET
  task automatic drive_quiet();
    victim_if.look_hold_valid = 1'b0;
    victim_if.look_hold_set = '0;
    victim_if.look_next_valid = 1'b0;
    victim_if.look_next_set = '0;
    victim_if.advance = 1'b0;
    victim_if.append_valid = 1'b0;
    victim_if.append_slot = '0;
    victim_if.free_valid = 1'b0;
    victim_if.free_slot = '0;
    res_if.force_valid = '0;
    res_if.force_slot = '0;
    victim_if.req_valid = 1'b0;
    victim_if.req_line_addr = '0;
    victim_if.slot_busy = '0;
    for (int slot = 0; slot < ZAM_SLOTS; slot++) begin
      dir_if.state[slot] = ZAM_SLOT_INVALID;
      dir_if.tag[slot] = '0;
      dir_if.poison[slot] = '0;
    end
    dir_if.plru = '0;
    slot_watched = '0;
    bank_if.fill_ready = '0;
    bank_if.read_ready = '0;
    bank_if.data_valid = '0;
    bank_if.data_slot = '0;
    bank_if.data = '0;
    bank_if.data_poison = '0;
    lrq_ready = 1'b0;
    lrd_valid = '0;
    lrd_tag = '0;
    lrd_beat = '0;
    lrd_data = '0;
    lrd_poison = '0;
    lwr_ready = '0;
    lwa_valid = 1'b0;
    lwa_tag = '0;
    refill_valid = 1'b0;
    refill_slot = '0;
    refill_line = '0;
    block_valid = '0;
    block_addr = '0;
    recall_wb_valid = 1'b0;
    recall_wb_line = '0;
    recall_wb_data = '0;
    recall_wb_poison = '0;
    lookup_addr = '0;
  endtask

  // NEW LINE FOR THE TRACKER
  function automatic bit new_line(output zam_line_addr_t line);
    for (int attempt = 0; attempt < 8; attempt++) begin
      if (knobs.pool_size != 0) begin
        line = line_pool[$urandom_range(line_pool.size()-1)];
      end else begin
        line[ZAM_LINE_ADDR_W-1:ZAM_SET_W] = {$urandom(), 6'($urandom())};
        if (knobs.set_count != 0) begin
          line[ZAM_SET_W-1:0] = ZAM_SET_W'(3 + 5 * $urandom_range(knobs.set_count - 1));
        end else if (knobs.sequential_sets) begin
          line[ZAM_SET_W-1:0] = ZAM_SET_W'(cycle);
        end else begin
          line[ZAM_SET_W-1:0] = ZAM_SET_W'($urandom());
        end
      end
      if (!resident.exists(line)) return 1'b1;
    end
    return 1'b0;
  endfunction

  function automatic int fills_open();
    int count = 0;
    for (int slot = 0; slot < ZAM_SLOTS; slot++) count += int'(in_fill[slot]);
    return count;
  endfunction

  // RECALL STAND-IN, START
  task automatic start_recall();
    int index = -1;
    bit presenting = 1'b0;
    for (int slot = 0; slot < ZAM_RECALLS; slot++) begin
      if (recalls[slot].state == RC_IDLE && index < 0) index = slot;
      if (recalls[slot].state == RC_PRESENT || recalls[slot].state == RC_REFILL) presenting = 1'b1;
    end
    if (index < 0) return;
    recalls[index].start = cycle;
    if (chance(60)) begin
      // recall of a held line
      int start = $urandom_range(ZAM_SLOTS - 1);
      for (int offset = 0; offset < ZAM_SLOTS; offset++) begin
        int slot = (start + offset) % ZAM_SLOTS;
        if (slot_state[slot] == ZAM_SLOT_VALID && !in_fill[slot] && !blocked(
                line_of_slot(slot)
            ) && chance(50)) begin
          // accepted now, drained once the slot is quiet
          recalls[index].state = RC_ACCEPTED;
          recalls[index].slot = zam_slot_t'(slot);
          recalls[index].line = line_of_slot(slot);
          recalls[index].tag = -1;
          recalls[index].countdown = $urandom_range(12, 1);
          return;
        end
        if (!presenting && slot_state[slot] == ZAM_SLOT_VALID && !busy[slot] && !in_fill[slot]
            && !blocked(
            line_of_slot(slot)
        )) begin
          // idle line, drained from the next cycle
          recalls[index].state = RC_ACCEPTED;
          recalls[index].slot = zam_slot_t'(slot);
          recalls[index].line = line_of_slot(slot);
          recalls[index].tag = -1;
          recalls[index].countdown = 1;
          return;
        end
      end
    end else begin
      // recall of a line that is not held: a waiting fill or the line being requested
      int start = $urandom_range(ZAM_SLOTS - 1);
      for (int offset = 0; offset < ZAM_SLOTS; offset++) begin
        int slot = (start + offset) % ZAM_SLOTS;
        if (waiting_read[slot] && !blocked(line_of_slot(slot))) begin
          recalls[index].state = RC_BLOCK_ONLY;
          recalls[index].line = line_of_slot(slot);
          recalls[index].countdown = $urandom_range(60, 5);
          return;
        end
      end
      if (request_valid && !blocked(request_line)) begin
        recalls[index].state = RC_BLOCK_ONLY;
        recalls[index].line = request_line;
        recalls[index].countdown = $urandom_range(60, 5);
      end
    end
  endtask

  // DRIVE, AT THE FALLING EDGE
  task automatic drive();
    if (reset_left > 0) begin
      rst_n = 1'b0;
      reset_left--;
      model_reset();
      drive_quiet();
      return;
    end
    rst_n = 1'b1;

    // what the snapshot registers took at the last edge
    appended_last = victim_if.append_valid;
    appended_last_slot = int'(victim_if.append_slot);
    for (int slot = 0; slot < ZAM_SLOTS; slot++) begin
      snap_state[slot] = dir_if.state[slot];
      if (ready_last && ready_last_slot == slot) snap_state[slot] = ZAM_SLOT_VALID;
      snap_tag[slot] = dir_if.tag[slot];
      snap_watched[slot] = slot_watched[slot];
      snap_busy[slot] = (victim_if.slot_busy[slot]
          && !(victim_if.free_valid && int'(victim_if.free_slot) == slot))
          || (victim_if.append_valid && int'(victim_if.append_slot) == slot);
    end
    for (int set = 0; set < ZAM_SETS; set++) snap_plru[set] = dir_if.plru[set];

    // tracker chains and watchers
    // A slot holds the chain of its missing op while it fills. An idle line
    // gets a chain only through a hit in A2, which the tracker marks as
    // appended one cycle before the slot reads busy.
    victim_if.append_valid = 1'b0;
    victim_if.append_slot = zam_slot_t'($urandom());
    for (int slot = 0; slot < ZAM_SLOTS; slot++) begin
      busy[slot] = cycle < busy_until[slot] || in_fill[slot];
      if (slot_state[slot] == ZAM_SLOT_VALID && !busy[slot] && !victim_if.append_valid && chance(
              knobs.random_busy_percent
          )) begin
        busy_until[slot] = cycle + 1 + $urandom_range(knobs.busy_max + 1);
        victim_if.append_valid = 1'b1;
        victim_if.append_slot = zam_slot_t'(slot);
      end
      if (chance(1)) watched[slot] = chance(30);
    end
    if (chance(20)) set_plru[$urandom_range(ZAM_SETS-1)] = ZAM_PLRU_W'($urandom());

    // recall stand-in
    for (int index = 0; index < ZAM_RECALLS; index++) begin
      case (recalls[index].state)
        RC_RELEASE_WAIT: begin
          bit refilling = 1'b0;
          for (int other = 0; other < ZAM_RECALLS; other++) begin
            if (recalls[other].state == RC_REFILL) refilling = 1'b1;
          end
          // one refill request at a time
          if (--recalls[index].countdown <= 0 && !refilling) begin
            if (chance(50)) begin
              slot_state[recalls[index].slot] = ZAM_SLOT_NEED_FILL;
              recalls[index].state = RC_REFILL;
            end else begin
              slot_state[recalls[index].slot] = ZAM_SLOT_INVALID;
              resident.delete(recalls[index].line);
              recalls[index].state = RC_HOLD;
              recalls[index].countdown = $urandom_range(8);
            end
          end
        end
        RC_HOLD, RC_BLOCK_ONLY: begin
          if (--recalls[index].countdown <= 0) recalls[index].state = RC_IDLE;
        end
        RC_ACCEPTED: begin
          int slot = int'(recalls[index].slot);
          bit presenting = 1'b0;
          check(slot_state[slot] == ZAM_SLOT_VALID && !in_fill[slot]
                && line_of_slot(slot) == recalls[index].line,
                $sformatf("recalled slot %0d taken before its drain", slot));
          for (int other = 0; other < ZAM_RECALLS; other++) begin
            if (recalls[other].state inside {RC_PRESENT, RC_REFILL}) presenting = 1'b1;
          end
          if (--recalls[index].countdown <= 0 && !busy[slot] && !presenting) begin
            recalls[index].state = RC_PRESENT;
            for (int bank = 0; bank < ZAM_WORDS; bank++) begin
              recalls[index].data[bank*ZAM_WORD_W+:ZAM_WORD_W] = bank_mem[bank][slot];
            end
            recalls[index].poison = slot_poison[slot];
            slot_state[slot] = ZAM_SLOT_DRAINING;
          end
        end
        default: ;
      endcase
    end
    if (chance(knobs.recall_percent)) start_recall();

    // forced slot, as a recall of a staged line would name it
    // Every other force looks first for a slot whose last beat was taken in
    // the previous cycle, while its data is still on the way into staging.
    if (!forcing && chance(knobs.force_percent)) begin
      int start = $urandom_range(ZAM_SLOTS - 1);
      for (int pass = forced_count % 2; pass < 2 && !forcing; pass++) begin
        for (int offset = 0; offset < ZAM_SLOTS; offset++) begin
          int slot = (start + offset) % ZAM_SLOTS;
          bit just_held = beat_cycle[slot][1] == cycle - 1;
          if (in_fill[slot] && held_seen[slot] && (pass == 1 || just_held)) begin
            forcing = 1'b1;
            forced_slot = slot;
            force_start = cycle;
            if (just_held) forces_after_last_beat++;
            break;
          end
        end
      end
    end
    // entry 0 carries the forced slot, the others point at random slots
    for (int entry = 0; entry < ZAM_RECALLS; entry++) begin
      res_if.force_valid[entry] = 1'b0;
      res_if.force_slot[entry] = zam_slot_t'($urandom());
    end
    res_if.force_valid[0] = forcing;
    if (forcing) res_if.force_slot[0] = zam_slot_t'(forced_slot);

    // the held op stays in A2, otherwise the op named from A1 moves in
    if (!request_valid && next_valid) begin
      request_valid = !resident.exists(next_line);
      request_line = next_line;
      next_valid = 1'b0;
    end
    stage_valid = request_valid;
    stage_line  = request_line;

    // DUT-facing copies
    victim_if.req_valid = request_valid;
    victim_if.req_line_addr = request_valid ? request_line : zam_line_addr_t'($urandom());
    for (int slot = 0; slot < ZAM_SLOTS; slot++) begin
      victim_if.slot_busy[slot] = busy[slot];
      dir_if.state[slot] = slot_state[slot];
      dir_if.tag[slot] = slot_tag[slot];
      dir_if.poison[slot] = slot_poison[slot];
      slot_watched[slot] = watched[slot];
    end
    for (int set = 0; set < ZAM_SETS; set++) dir_if.plru[set] = set_plru[set];

    // banks
    for (int bank = 0; bank < ZAM_WORDS; bank++) begin
      bank_if.fill_ready[bank] = chance(knobs.fill_port_percent);
      bank_if.read_ready[bank] = !read_stall && chance(knobs.read_port_percent);
      bank_if.data_valid[bank] = return_valid[1][bank];
      bank_if.data_slot[bank] = return_slot[1][bank];
      bank_if.data[bank] = return_valid[1][bank] ? return_data[1][bank] : ZAM_WORD_W'($urandom());
      bank_if.data_poison[bank] = return_valid[1][bank] && return_double[1][bank];
    end

    // read requests and fill lanes
    lrq_ready = chance(knobs.lrq_ready_percent);
    for (int lane = 0; lane < 2; lane++) begin
      if (!lane_busy[lane] && lane_queue[lane].size() != 0 && lane_queue[lane][0].due <= cycle
          && !chance(
              knobs.lane_gap_percent
          )) begin
        lane_busy[lane] = 1'b1;
        lane_item[lane] = lane_queue[lane].pop_front();
      end
      lrd_valid[lane] = lane_busy[lane];
      if (lane_busy[lane]) begin
        int tag = lane_item[lane].tag;
        lrd_tag[lane] = ZAM_MSHR_W'(tag);
        lrd_beat[lane] = lane_item[lane].beat;
        lrd_data[lane] = requests[tag].data[lane_item[lane].beat*ZAM_BEAT_W+:ZAM_BEAT_W];
        lrd_poison[lane] = requests[tag].poison[lane_item[lane].beat];
      end else begin
        lrd_tag[lane] = ZAM_MSHR_W'($urandom());
        lrd_beat[lane] = 1'($urandom());
        // a pattern that changes every cycle, drawn without the random stream
        lrd_data[lane] = {(ZAM_BEAT_W / 32) {32'(cycle) * 32'h9e37_79b9 + 32'(lane)}};
        lrd_poison[lane] = 1'($urandom());
      end
      lwr_ready[lane] = chance(knobs.lwr_ready_percent);
    end

    // acknowledges
    if (!ack_presenting && ack_queue.size() != 0 && ack_queue[0].due <= cycle) begin
      ack_presenting = 1'b1;
    end
    lwa_valid = ack_presenting;
    lwa_tag = ack_presenting ? ZAM_WB_TAG_W'(ack_queue[0].tag) : ZAM_WB_TAG_W'($urandom());

    // recall hooks
    recall_wb_valid = 1'b0;
    refill_valid = 1'b0;
    for (int index = 0; index < ZAM_RECALLS; index++) begin
      block_valid[index] = recalls[index].state != RC_IDLE;
      block_addr[index]  = recalls[index].line;
      if (recalls[index].state == RC_PRESENT) begin
        recall_wb_valid  = 1'b1;
        recall_wb_line   = recalls[index].line;
        recall_wb_data   = recalls[index].data;
        recall_wb_poison = recalls[index].poison;
      end
      if (recalls[index].state == RC_REFILL) begin
        refill_valid = 1'b1;
        refill_slot  = recalls[index].slot;
        refill_line  = recalls[index].line;
      end
    end

    // table lookups
    if (write_backs.num() != 0 && chance(50)) begin
      zam_line_addr_t line;
      int pick = $urandom_range(write_backs.num() - 1);
      void'(write_backs.first(line));
      repeat (pick) void'(write_backs.next(line));
      lookup_addr = line;
    end else begin
      lookup_addr = request_valid && chance(50) ? request_line :
          zam_line_addr_t'({$urandom(), 10'($urandom())});
    end
  endtask

  // OBSERVE, BEFORE THE RISING EDGE
  task automatic observe_reset();
    check(
        !lrq_valid && lrd_ready == '0 && lwr_valid == '0 && !lwa_ready && !refill_ready
          && !recall_wb_ready && !victim_if.grant && bank_if.fill_valid == '0
          && bank_if.read_valid == '0 && !res_if.filling_valid && res_if.held_valid == '0
          && !res_if.ready_valid && !res_if.readout_done_valid && !ack_valid && !err_valid
          && !perf_fill && !perf_write_back,
        "valid or ready output during reset");
  endtask

  task automatic observe_table();
    // lookups see the table as it stood at the start of the cycle
    check(lookup_hit == write_backs.exists(lookup_addr), $sformatf(
          "table lookup %h hit %0d", lookup_addr, lookup_hit));
    if (report_due) begin
      check(ack_valid && ack_tag == ZAM_WB_TAG_W'(report_tag) && ack_addr == report_line,
            "acknowledge report");
    end else begin
      check(!ack_valid, "acknowledge report without acknowledge");
    end
    report_due = 1'b0;
    check(lwa_ready, "lwa ready low out of reset");
    check(refill_ready, "refill ready low out of reset");
  endtask

  task automatic observe_victim();
    bit found;
    int way;
    bit victim;
    bit expect_grant;
    int set;
    int slot;

    bit named;
    bit was_granted;
    int was_slot;

    was_granted = granted_last;
    was_slot = granted_slot;
    if (!request_valid) begin
      granted_last = 1'b0;
      held_run = 0;
      return;
    end
    set = int'(request_line[ZAM_SET_W-1:0]);

    // A request whose set was not named in the previous cycle has no
    // snapshot and gets no grant.
    if (named_advance) named = named_next_valid && named_next_set == set;
    else named = named_hold_valid && named_hold_set == set;
    if (!named) begin
      granted_last = 1'b0;
      check(!victim_if.grant, $sformatf("grant for set %0d without its snapshot", set));
      missing_holds++;
      held_run++;
      return;
    end

    reference_victim(request_line, found, way, victim);
    granted_last = 1'b0;
    expect_grant = found && (!victim || table_count() + TableReserve < ZAM_WB_ENTRIES);
    slot = set * ZAM_WAYS + way;
    check(victim_if.grant == expect_grant, $sformatf(
          "grant %0d expected %0d for set %0d", victim_if.grant, expect_grant, set));
    if (!victim_if.grant || !expect_grant) begin
      hold_cycles++;
      if (found) table_holds++;
      held_run++;
      return;
    end
    check(victim_if.slot == zam_slot_t'(slot), $sformatf(
          "victim slot %0d expected %0d", victim_if.slot, slot));
    check(victim_if.victim_valid == victim, "victim valid");
    if (victim) check(victim_if.victim_line_addr == line_of_slot(slot), "victim line address");
    check(!busy[slot] && !in_fill[slot] && (slot_state[slot] == ZAM_SLOT_INVALID
          || slot_state[slot] == ZAM_SLOT_VALID), $sformatf(
          "grant of slot %0d, which is busy in the grant cycle", slot));

    // commit
    if (cycle == first_cycle_grant) first_cycle_grant = -1;
    grants++;
    if (named_advance) next_grants++;
    else hold_grants++;
    if (held_run >= 3) long_holds_granted++;
    if (was_granted && was_slot / ZAM_WAYS == set) same_set_grants++;
    if (appended_last && appended_last_slot / ZAM_WAYS == set) appends_masked++;
    for (int index = 0; index < ZAM_RECALLS; index++) begin
      if (recalls[index].state != RC_IDLE && recalls[index].start == cycle - 1
          && int'(recalls[index].slot) / ZAM_WAYS == set && int'(recalls[index].slot) != slot) begin
        recalls_in_snapshot++;
      end
    end
    held_run = 0;
    granted_last = 1'b1;
    granted_slot = slot;

    // A recall accepted in the grant cycle comes after the eviction, so it
    // only blocks the line until the write-back is through.
    for (int index = 0; index < ZAM_RECALLS; index++) begin
      if (recalls[index].state == RC_ACCEPTED && int'(recalls[index].slot) == slot
          && recalls[index].start == cycle) begin
        recalls[index].state = RC_BLOCK_ONLY;
        recalls[index].countdown = $urandom_range(60, 5);
        recalls_behind_victim++;
      end
    end
    for (int index = 0; index < ZAM_WAYS; index++) begin
      int other = set * ZAM_WAYS + index;
      if (slot_state[other] == ZAM_SLOT_VALID && !busy[other] && !in_fill[other]
          && line_recalled(line_of_slot(other))) begin
        recall_skips++;
      end
    end
    if (victim) begin
      zam_line_addr_t old_line = line_of_slot(slot);
      write_back_t record;
      for (int bank = 0; bank < ZAM_WORDS; bank++) begin
        record.data[bank*ZAM_WORD_W+:ZAM_WORD_W] = bank_mem[bank][slot];
      end
      record.poison = slot_poison[slot];
      record.tag = -1;
      record.received = 1'b0;
      check(!write_backs.exists(old_line), "victim line already in the table");
      write_backs[old_line] = record;
      resident.delete(old_line);
      victim_pending[slot] = 1'b1;
      victim_line[slot] = old_line;
      banks_read[slot] = '0;
      victims++;
    end
    if (write_backs.exists(request_line)) table_waits++;
    slot_state[slot] = ZAM_SLOT_NEED_FILL;
    slot_tag[slot] = zam_tag_of(request_line);
    slot_poison[slot] = '0;
    readout_done_cycle[slot] = victim ? 1 << 30 : -1000;
    resident[request_line] = slot;
    in_fill[slot] = 1'b1;
    waiting_read[slot] = 1'b1;
    waiting_since[slot] = cycle;
    words_written[slot] = '0;
    beats_taken[slot] = '0;
    held_seen[slot] = 1'b0;
    request_valid = 1'b0;
  endtask

  task automatic observe_read_request();
    int slot;
    zam_line_addr_t line;

    // a new request, or the one expected after a freed MSHR
    if (reuse_due == cycle) begin
      reuse_checks++;
      check(lrq_valid, "no ReadUnique in the cycle after an MSHR was freed");
      if (lrq_valid) begin
        bit found = 1'b0;
        foreach (reuse_tag[index]) if (lrq_tag == ZAM_MSHR_W'(reuse_tag[index])) found = 1'b1;
        check(found, "ReadUnique after a freed MSHR does not reuse it");
      end
    end
    if (lrq_valid && !lrq_waiting) begin
      check(!write_backs.exists(lrq_addr), $sformatf("ReadUnique for %h in the table", lrq_addr));
      check(!blocked_earlier(lrq_addr), $sformatf("ReadUnique for %h under recall", lrq_addr));
      check(resident.exists(lrq_addr), "ReadUnique for a line not allocated");
      if (resident.exists(lrq_addr)) begin
        check(waiting_read[resident[lrq_addr]], "second ReadUnique for a slot");
      end
    end
    lrq_waiting = lrq_valid && !lrq_ready;
    check(perf_fill == (lrq_valid && lrq_ready), "fill counter pulse");
    if (!(lrq_valid && lrq_ready)) return;

    line = lrq_addr;
    check(!requests[lrq_tag].valid, $sformatf("ReadUnique with tag %0d in use", lrq_tag));
    if (!resident.exists(line)) return;
    slot = resident[line];
    waiting_read[slot] = 1'b0;
    if (!llc_data.exists(line)) begin
      llc_data[line]   = random_line();
      llc_poison[line] = '0;
    end
    requests[lrq_tag].valid  = 1'b1;
    requests[lrq_tag].slot   = zam_slot_t'(slot);
    requests[lrq_tag].line   = line;
    requests[lrq_tag].data   = llc_data[line];
    requests[lrq_tag].poison = llc_poison[line];
    for (int beat = 0; beat < ZAM_BEATS; beat++) begin
      if (chance(knobs.poison_percent)) requests[lrq_tag].poison[beat] = 1'b1;
    end
    requests[lrq_tag].first_taken = 1'b0;
    fill_data[slot] = requests[lrq_tag].data;
    fill_poison[slot] = requests[lrq_tag].poison;

    // beats on one lane, beat 0 first
    begin
      int lane = knobs.exact_timing ? (cycle % 2) : $urandom_range(1);
      int first = cycle + FillLatency - 1;
      int second;
      beat_item_t item;
      if (!knobs.exact_timing) first += $urandom_range(knobs.fill_extra_delay);
      second = first + 1 + (knobs.exact_timing ? 0 : $urandom_range(knobs.beat_gap));
      // Groups of eight fills, four per lane, whose last beats come together,
      // so both lanes carry a last beat for several cycles in a row.
      if (knobs.paired_last_beats) begin
        if (burst_count % 8 == 0) burst_release = cycle + FillLatency + 8;
        lane   = burst_count % 2;
        second = (burst_release > first) ? burst_release : first + 1;
        burst_count++;
      end
      requests[lrq_tag].lane = lane;
      item.tag = int'(lrq_tag);
      item.due = first;
      item.beat = 1'b0;
      insert_beat(lane, item);
      item.due  = second;
      item.beat = 1'b1;
      insert_beat(lane, item);
    end
    if (measuring) measured_requests++;
  endtask

  task automatic insert_beat(int lane, beat_item_t item);
    int position = lane_queue[lane].size();
    while (position > 0 && lane_queue[lane][position-1].due > item.due) position--;
    lane_queue[lane].insert(position, item);
  endtask

  // One log entry per poisoned fill, a cycle after its last beat at the
  // earliest, lane 0 ahead of lane 1 within a cycle. The word is the first
  // word of the first poisoned beat.
  task automatic observe_poison_log();
    if (!err_valid) return;
    poison_reports++;
    if (poison_line_queue.size() == 0) begin
      check(1'b0, $sformatf("poison report for line %h without a poisoned fill", err.line_addr));
      return;
    end
    check(err.kind == ZAM_ERR_POISON && err.syndrome == '0, "poison report kind or syndrome");
    check(err.line_addr == poison_line_queue[0] && int'(err.word) == poison_word_queue[0],
          $sformatf("poison report for line %h word %0d, expected line %h word %0d",
                    err.line_addr, err.word, poison_line_queue[0], poison_word_queue[0]));
    void'(poison_line_queue.pop_front());
    void'(poison_word_queue.pop_front());
  endtask

  task automatic observe_fill_lanes();
    int busy_tags = 0;
    int freed = 0;
    int poisoned = 0;

    for (int tag = 0; tag < ZAM_MSHRS; tag++) busy_tags += int'(requests[tag].valid);
    if (knobs.exact_timing) begin
      for (int lane = 0; lane < 2; lane++) begin
        if (lrd_valid[lane] && !lrd_ready[lane]) stalled_beats++;
      end
    end
    // the poison bits of a held report follow one cycle after it
    for (int lane = 0; lane < 2; lane++) begin
      if (held_poison_due[lane]) begin
        check(res_if.held_poison[lane] == held_poison_expected[lane], $sformatf(
              "held poison %b on lane %0d, expected %b", res_if.held_poison[lane], lane,
              held_poison_expected[lane]));
      end
      held_poison_due[lane] = 1'b0;
    end

    reuse_tag.delete();
    if (lrd_valid == 2'b11 && lrd_ready == 2'b11 && lrd_beat == 2'b11) begin
      paired_held++;
      if ((requests[lrd_tag[0]].poison != '0) != (requests[lrd_tag[1]].poison != '0)) begin
        paired_one_poison++;
      end
    end
    for (int lane = 0; lane < 2; lane++) begin
      int tag;
      int slot;
      if (!(lrd_valid[lane] && lrd_ready[lane] && lrd_beat[lane])) begin
        check(!res_if.held_valid[lane], $sformatf(
              "held report on lane %0d without a last beat", lane));
      end
      if (!(lrd_valid[lane] && lrd_ready[lane])) continue;
      tag = int'(lrd_tag[lane]);
      lane_busy[lane] = 1'b0;
      check(requests[tag].valid && requests[tag].lane == lane, "beat for a tag not on this lane");
      slot = int'(requests[tag].slot);
      if (victim_pending[slot]) beats_before_readout++;
      beat_cycle[slot][lrd_beat[lane]] = cycle;
      if (lrd_beat[lane] == 1'b0) begin
        requests[tag].first_taken = 1'b1;
        beats_taken[slot][0] = 1'b1;
      end else begin
        check(requests[tag].first_taken, "beat 1 before beat 0");
        beats_taken[slot][1] = 1'b1;
        requests[tag].valid  = 1'b0;

        // the line is held from this cycle, reported on the lane of its last beat
        check(res_if.held_valid[lane] && res_if.held_slot[lane] == zam_slot_t'(slot), $sformatf(
              "no held report for slot %0d on lane %0d", slot, lane));
        held_poison_due[lane] = 1'b1;
        held_poison_expected[lane] = fill_poison[slot];
        if (beat_cycle[slot][0] == cycle - 1) begin
          back_to_back++;
          if (fill_poison[slot][0]) back_to_back_poison++;
        end
        check(in_fill[slot] && !held_seen[slot], "held twice");
        held_seen[slot]   = 1'b1;
        slot_poison[slot] = fill_poison[slot];
        reuse_tag.push_back(tag);
        freed++;
        if (fill_poison[slot] != '0) begin
          poison_line_queue.push_back(requests[tag].line);
          poison_word_queue.push_back(fill_poison[slot][0] ? 0 : ZAM_WORDS_PER_BEAT);
          poisoned++;
        end
      end
    end
    if (poisoned == 2) paired_poison++;
    if (poison_line_queue.size() > poison_backlog_max) begin
      poison_backlog_max = poison_line_queue.size();
    end

    // with every MSHR busy, a freed one carries the next waiting ReadUnique
    if (knobs.check_reuse && freed != 0 && busy_tags == ZAM_MSHRS && !lrq_valid) begin
      bit waiting = 1'b0;
      for (int slot = 0; slot < ZAM_SLOTS; slot++) begin
        if (waiting_read[slot] && waiting_since[slot] <= cycle - 3) waiting = 1'b1;
      end
      if (waiting) reuse_due = cycle + 1;
    end
  endtask

  task automatic observe_banks();
    // reads see the words as they stood before this cycle's writes
    for (int bank = 0; bank < ZAM_WORDS; bank++) begin
      return_valid[1][bank]  = return_valid[0][bank];
      return_slot[1][bank]   = return_slot[0][bank];
      return_data[1][bank]   = return_data[0][bank];
      return_double[1][bank] = return_double[0][bank];
      return_valid[0][bank]  = 1'b0;
      if (bank_if.read_valid[bank] && bank_if.read_ready[bank]) begin
        int slot = int'(bank_if.read_slot[bank]);
        check(victim_pending[slot] && !banks_read[slot][bank], "bank read without a readout");
        banks_read[slot][bank] = 1'b1;
        return_valid[0][bank]  = 1'b1;
        return_slot[0][bank]   = zam_slot_t'(slot);
        return_data[0][bank]   = bank_mem[bank][slot];
        return_double[0][bank] = chance(knobs.double_percent);
        if (return_double[0][bank] && write_backs.exists(victim_line[slot])) begin
          write_backs[victim_line[slot]].poison[bank/ZAM_WORDS_PER_BEAT] = 1'b1;
        end
      end
    end
    for (int bank = 0; bank < ZAM_WORDS; bank++) begin
      if (bank_if.fill_valid[bank] && bank_if.fill_ready[bank]) begin
        int slot = int'(bank_if.fill_slot[bank]);
        check(in_fill[slot], "fill word for a slot not being filled");
        check(!victim_pending[slot], $sformatf("fill word for slot %0d before its readout", slot));
        check(!words_written[slot][bank], "fill word written twice");
        check(beats_taken[slot][bank/ZAM_WORDS_PER_BEAT], "fill word before its beat");
        check(bank_if.fill_data[bank] == fill_data[slot][bank*ZAM_WORD_W+:ZAM_WORD_W], $sformatf(
              "fill word %0d of slot %0d", bank, slot));
        bank_mem[bank][slot] = bank_if.fill_data[bank];
        words_written[slot][bank] = 1'b1;
      end
    end
  endtask

  task automatic observe_residency();
    if (res_if.filling_valid) begin
      int slot = int'(res_if.filling_slot);
      check(in_fill[slot] && slot_state[slot] == ZAM_SLOT_NEED_FILL,
            "filling for a slot not waiting");
      slot_state[slot] = ZAM_SLOT_FILLING;
    end
    if (res_if.readout_done_valid) begin
      int slot = int'(res_if.readout_done_slot);
      check(victim_pending[slot] && banks_read[slot] == '1, "readout done early");
      victim_pending[slot] = 1'b0;
      readout_done_cycle[slot] = cycle;
    end
    if (res_if.ready_valid) begin
      int slot = int'(res_if.ready_slot);
      bit same = 1'b1;
      check(in_fill[slot] && words_written[slot] == '1 && held_seen[slot],
            "ready before all words");
      // the directory writes the fill's poison in the cycle after the last beat
      check(cycle - beat_cycle[slot][1] >= 3, $sformatf(
            "slot %0d ready %0d cycles after its last beat", slot, cycle - beat_cycle[slot][1]));
      if (cycle - beat_cycle[slot][1] < ready_gap_min) ready_gap_min = cycle - beat_cycle[slot][1];
      for (int bank = 0; bank < ZAM_WORDS; bank++) begin
        if (bank_mem[bank][slot] != fill_data[slot][bank*ZAM_WORD_W+:ZAM_WORD_W]) same = 1'b0;
      end
      check(same, $sformatf("slot %0d words differ from the fill", slot));
      in_fill[slot] = 1'b0;
      slot_state[slot] = ZAM_SLOT_VALID;
      if (forcing && forced_slot == slot) begin
        forcing = 1'b0;
        forced_count++;
        if (cycle - force_start > forced_latency_max) forced_latency_max = cycle - force_start;
      end
      busy_until[slot] = cycle + 1 + $urandom_range(knobs.busy_max);
      if (measuring) measured_fills++;
    end
  endtask

  task automatic observe_write_lanes();
    for (int lane = 0; lane < 2; lane++) begin
      if (second_due[lane]) begin
        check(lwr_valid[lane], "write-back beat 1 not back to back");
        second_due[lane] = 1'b0;
      end
      if (!lwr_valid[lane]) continue;
      if (receiving[lane]) begin
        check(
            lwr_beat[lane] && lwr_tag[lane] == ZAM_WB_TAG_W'(receive_tag[lane])
              && lwr_addr[lane] == receive_line[lane],
            "write-back beat 1 does not follow beat 0");
      end else begin
        check(!lwr_beat[lane], "write-back starts with beat 1");
      end
      if (!lwr_ready[lane]) continue;
      if (!lwr_beat[lane]) begin
        int tag = int'(lwr_tag[lane]);
        zam_line_addr_t line = lwr_addr[lane];
        check(write_backs.exists(line), $sformatf("write-back of %h not expected", line));
        if (write_backs.exists(line)) begin
          check(!write_backs[line].received, "line written back twice");
          if (write_backs[line].tag >= 0) begin
            check(write_backs[line].tag == tag, "recall write-back tag");
          end else begin
            check(!tag_in_use[tag], $sformatf("write-back tag %0d in use", tag));
            tag_in_use[tag] = 1'b1;
            tag_line[tag] = line;
            write_backs[line].tag = tag;
          end
        end
        receiving[lane] = 1'b1;
        receive_tag[lane] = tag;
        receive_line[lane] = line;
        receive_data[lane] = lwr_data[lane];
        receive_poison[lane] = lwr_poison[lane];
        second_due[lane] = 1'b1;
      end else if (receiving[lane]) begin
        zam_line_addr_t line = receive_line[lane];
        line_data_t data = {lwr_data[lane], receive_data[lane]};
        logic [ZAM_BEATS-1:0] poison = {lwr_poison[lane], receive_poison[lane]};
        ack_item_t item;
        receiving[lane] = 1'b0;
        if (write_backs.exists(line)) begin
          check(data == write_backs[line].data, $sformatf("write-back data of %h", line));
          check(poison == write_backs[line].poison, $sformatf("write-back poison of %h", line));
          write_backs[line].received = 1'b1;
          if (poison != '0) poisoned_write_backs++;
        end
        llc_data[line] = data;
        llc_poison[line] = poison;
        item.due = cycle + AckLatency;
        item.tag = receive_tag[lane];
        ack_queue.push_back(item);
        if (measuring) measured_write_backs++;
      end
    end
  endtask

  task automatic observe_acknowledge();
    check(perf_write_back == (lwa_valid && lwa_ready), "write-back counter pulse");
    if (!(lwa_valid && lwa_ready)) return;
    begin
      int tag = ack_queue[0].tag;
      zam_line_addr_t line = tag_line[tag];
      void'(ack_queue.pop_front());
      ack_presenting = 1'b0;
      check(tag_in_use[tag] && write_backs.exists(line) && write_backs[line].received,
            "acknowledge of a line not received");
      tag_in_use[tag] = 1'b0;
      write_backs.delete(line);
      report_due  = 1'b1;
      report_tag  = tag;
      report_line = line;
      for (int index = 0; index < ZAM_RECALLS; index++) begin
        if (recalls[index].state == RC_WAIT_ACK && recalls[index].tag == tag) begin
          recalls[index].state = RC_RELEASE_WAIT;
          recalls[index].countdown = $urandom_range(6);
        end
      end
    end
  endtask

  task automatic observe_recall();
    for (int index = 0; index < ZAM_RECALLS; index++) begin
      if (recalls[index].state == RC_PRESENT && recall_wb_ready) begin
        int tag = int'(recall_wb_tag);
        write_back_t record;
        check(!tag_in_use[tag], "recall write-back tag in use");
        check(!write_backs.exists(recalls[index].line), "recall of a line in the table");
        tag_in_use[tag] = 1'b1;
        tag_line[tag] = recalls[index].line;
        record.data = recalls[index].data;
        record.poison = recalls[index].poison;
        record.tag = tag;
        record.received = 1'b0;
        write_backs[recalls[index].line] = record;
        recalls[index].state = RC_WAIT_ACK;
        recalls[index].tag = tag;
        recall_write_backs++;
      end
      if (recalls[index].state == RC_REFILL && refill_ready) begin
        int slot = int'(recalls[index].slot);
        in_fill[slot] = 1'b1;
        waiting_read[slot] = 1'b1;
        waiting_since[slot] = cycle;
        victim_pending[slot] = 1'b0;
        readout_done_cycle[slot] = -1000;
        words_written[slot] = '0;
        beats_taken[slot] = '0;
        held_seen[slot] = 1'b0;
        slot_poison[slot] = '0;
        recalls[index].state = RC_HOLD;
        recalls[index].countdown = $urandom_range(12);
        refills++;
      end
    end
  endtask

  // SETS FOR THE SNAPSHOT
  // The op in A2 and the op in A1 are both named, and A2 advances when it
  // was empty or its op was granted. A new op is drawn into A1 whenever A1 is
  // free. Now and then a wrong set is named, which must hold the request.
  task automatic look_ahead();
    if (!next_valid && chance(knobs.request_percent) && fills_open() < knobs.outstanding_limit)
      begin
      next_valid = new_line(next_line);
    end
    named_advance = !request_valid;
    named_hold_valid = stage_valid;
    named_hold_set = int'(stage_line[ZAM_SET_W-1:0]);
    named_next_valid = next_valid;
    named_next_set = int'(next_line[ZAM_SET_W-1:0]);
    if (named_hold_valid && named_next_valid) begin
      if (named_hold_set == named_next_set) candidate_same_sets++;
      else candidate_other_sets++;
    end
    if (chance(knobs.wrong_set_percent)) named_hold_set = $urandom_range(ZAM_SETS - 1);
    if (chance(knobs.wrong_set_percent)) named_next_set = $urandom_range(ZAM_SETS - 1);
    victim_if.advance = named_advance;
    victim_if.look_hold_valid = named_hold_valid;
    victim_if.look_hold_set = ZAM_SET_W'(named_hold_set);
    victim_if.look_next_valid = named_next_valid;
    victim_if.look_next_set = ZAM_SET_W'(named_next_set);
  endtask

  // FORCED SLOT
  // Bubble requests follow the forced slot's words, and no other slot's word
  // is written to a bank that has a forced word ready since the last cycle.
  task automatic observe_forced();
    bit fill_left;
    if (!forcing) begin
      check(!bank_if.forced_fill_wait && !bank_if.forced_read_wait, "forced wait without force");
      return;
    end
    fill_left = words_written[forced_slot] != '1;
    check(bank_if.forced_fill_wait == fill_left, $sformatf(
          "forced fill wait %0d for slot %0d with words left %0d", bank_if.forced_fill_wait,
          forced_slot, fill_left));
    if (bank_if.forced_read_wait) begin
      check(victim_pending[forced_slot] && banks_read[forced_slot] != '1,
            "forced read wait without a readout left");
      forced_read_seen = 1'b1;
    end
    if (bank_if.forced_fill_wait) forced_fill_seen = 1'b1;
    for (int bank = 0; bank < ZAM_WORDS; bank++) begin
      int beat = bank / ZAM_WORDS_PER_BEAT;
      int eligible;
      if (!(bank_if.fill_valid[bank] && bank_if.fill_ready[bank])) continue;
      if (int'(bank_if.fill_slot[bank]) == forced_slot) continue;
      if (words_written[forced_slot][bank] || !beats_taken[forced_slot][beat]) continue;
      eligible = beat_cycle[forced_slot][beat] + 1;
      if (readout_done_cycle[forced_slot] + 1 > eligible) begin
        eligible = readout_done_cycle[forced_slot] + 1;
      end
      if (force_start > eligible) eligible = force_start;
      check(cycle < eligible + 1, $sformatf(
            "bank %0d wrote slot %0d ahead of forced slot %0d", bank, bank_if.fill_slot[bank],
            forced_slot));
    end
  endtask

  // The tracker marks the slot whose last pass retires, one a cycle, so the
  // snapshot can offer it in the cycle its busy bit falls.
  task automatic mark_free();
    int start = $urandom_range(ZAM_SLOTS - 1);
    victim_if.free_valid = 1'b0;
    victim_if.free_slot = zam_slot_t'($urandom());
    for (int offset = 0; offset < ZAM_SLOTS; offset++) begin
      int slot = (start + offset) % ZAM_SLOTS;
      if (victim_if.slot_busy[slot] && !(cycle + 1 < busy_until[slot]) && !in_fill[slot]) begin
        victim_if.free_valid = 1'b1;
        victim_if.free_slot = zam_slot_t'(slot);
        free_marks++;
        break;
      end
    end
  endtask

  task automatic observe();
    if (!rst_n) begin
      observe_reset();
      ready_last = 1'b0;
      return;
    end
    ready_last = res_if.ready_valid;
    ready_last_slot = int'(res_if.ready_slot);
    observe_table();
    observe_victim();
    look_ahead();
    observe_forced();
    observe_read_request();
    observe_poison_log();
    observe_fill_lanes();
    observe_banks();
    observe_residency();
    observe_write_lanes();
    observe_acknowledge();
    observe_recall();
    mark_free();
    if (measuring) measured_cycles++;
  endtask

  task automatic step();
    @(negedge clk);
    drive();
    #1;
    observe();
    block_valid_last = rst_n ? block_valid : '0;
    block_addr_last = block_addr;
    cycle++;
  endtask

  // Every task call is expanded in place by Verilator, so the cycles of run()
  // are all stepped by this one process, which keeps drive() and observe() in
  // one place.
  int cycles_left = 0;

  initial begin
    forever begin
      wait (cycles_left > 0);
      step();
      cycles_left--;
    end
  end

  task automatic run(int cycles);
    cycles_left = cycles;
    wait (cycles_left <= 0);
  endtask

  task automatic apply_reset(int cycles);
    reset_left = cycles;
    run(cycles);
  endtask

  // PHASES
  function automatic knobs_t random_knobs();
    knobs_t value;
    value.request_percent = 70;
    value.outstanding_limit = 60;
    value.set_count = 0;
    value.sequential_sets = 1'b0;
    value.pool_size = 0;
    value.lrq_ready_percent = 70;
    value.lane_gap_percent = 20;
    value.fill_extra_delay = 24;
    value.beat_gap = 6;
    value.lwr_ready_percent = 60;
    value.fill_port_percent = 80;
    value.read_port_percent = 80;
    value.poison_percent = 5;
    value.double_percent = 1;
    value.recall_percent = 3;
    value.busy_max = 20;
    value.random_busy_percent = 1;
    value.exact_timing = 1'b0;
    value.paired_last_beats = 1'b0;
    value.check_reuse = 1'b0;
    value.wrong_set_percent = 3;
    value.force_percent = 5;
    return value;
  endfunction

  function automatic knobs_t stream_knobs(int port_percent, bit sequential_sets);
    knobs_t value = random_knobs();
    value.request_percent = 100;
    value.outstanding_limit = 56;
    value.sequential_sets = sequential_sets;
    value.lrq_ready_percent = 100;
    value.lane_gap_percent = 0;
    value.lwr_ready_percent = 100;
    value.fill_port_percent = port_percent;
    value.read_port_percent = port_percent;
    value.poison_percent = 0;
    value.double_percent = 0;
    value.recall_percent = 0;
    value.busy_max = 6;
    value.random_busy_percent = 0;
    value.exact_timing = 1'b1;
    value.check_reuse = 1'b1;
    value.wrong_set_percent = 0;
    value.force_percent = 0;
    return value;
  endfunction

  task automatic drain(int cycles);
    knobs.request_percent = 0;
    knobs.recall_percent = 0;
    knobs.lrq_ready_percent = 100;
    knobs.lwr_ready_percent = 100;
    knobs.fill_port_percent = 100;
    knobs.read_port_percent = 100;
    read_stall = 1'b0;
    run(cycles);
  endtask

  task automatic measure(string name, int warm_up, int periods, bit require);
    real fill_rate;
    real write_back_rate;
    real request_rate;
    run(warm_up);
    measuring = 1'b1;
    measured_cycles = 0;
    measured_requests = 0;
    measured_fills = 0;
    measured_write_backs = 0;
    stalled_beats = 0;
    hold_cycles = 0;
    table_holds = 0;
    run(periods * MeasurePeriod);
    measuring = 1'b0;
    request_rate = real'(measured_requests) / real'(measured_cycles);
    fill_rate = real'(measured_fills) / real'(measured_cycles);
    write_back_rate = real'(measured_write_backs) / real'(measured_cycles);
    $display("%s: %0d cycles, ReadUniques %0.4f, fills %0.4f, write-backs %0.4f per cycle,", name,
             measured_cycles, request_rate, fill_rate, write_back_rate,
             " %0d hold cycles (%0d for the table), %0d stalled beats", hold_cycles, table_holds,
             stalled_beats);
    if (require) begin
      check(fill_rate >= 0.78, $sformatf("%s fill rate %0.4f", name, fill_rate));
      check(write_back_rate >= 0.78, $sformatf("%s write-back rate %0.4f", name, write_back_rate));
      check(request_rate >= 0.78, $sformatf("%s ReadUnique rate %0.4f", name, request_rate));
      if (knobs.fill_port_percent == 100) begin
        check(stalled_beats == 0, $sformatf("%s fill staging stalled %0d beats", name, stalled_beats
              ));
      end
    end
  endtask

  task automatic final_checks(string name);
    int open_fills = fills_open();
    check(open_fills == 0, $sformatf("%s: %0d fills never completed", name, open_fills));
    check(poison_line_queue.size() == 0, $sformatf(
          "%s: %0d poisoned fills never logged", name, poison_line_queue.size()));
  endtask

  `include "write_back_cases.svh"

  // VICTIM STAGE CASES
  // Fills every way of a random set with an idle line and leaves the
  // stand-in quiet, with no requests, recalls, forces or random chains.
  task automatic fill_quiet_set(output int set);
    knobs = random_knobs();
    knobs.request_percent = 0;
    knobs.recall_percent = 0;
    knobs.force_percent = 0;
    knobs.random_busy_percent = 0;
    knobs.wrong_set_percent = 0;
    set = $urandom_range(ZAM_SETS - 1);
    for (int way = 0; way < ZAM_WAYS; way++) begin
      request_line  = fresh_line(set);
      request_valid = 1'b1;
      for (int waited = 0; waited < 50 && request_valid; waited++) run(1);
      check(!request_valid, $sformatf("line %0d of set %0d not granted", way, set));
    end
    drain(300);
  endtask

  function automatic zam_line_addr_t fresh_line(int set);
    zam_line_addr_t line;
    do begin
      line = {zam_tag_t'({$urandom(), $urandom()}), ZAM_SET_W'(set)};
    end while (resident.exists(line) || blocked(line));
    return line;
  endfunction

  // Every way of the set but one keeps a chain until the given cycle.
  task automatic busy_other_ways(int set, int way, int last_cycle);
    for (int index = 0; index < ZAM_WAYS; index++) begin
      if (index != way) busy_until[set*ZAM_WAYS+index] = last_cycle;
    end
  endtask

  // Runs cycles in which the victim stage must grant nothing.
  task automatic expect_no_grant(int cycles, string name);
    repeat (cycles) begin
      run(1);
      check(!victim_if.grant, $sformatf(
            "%s: grant of slot %0d in cycle %0d", name, victim_if.slot, cycle - 1));
    end
  endtask

  // APPEND AND FREE ON ONE SLOT
  // The last pass of way X retires in cycle c while an op that hit X sits in
  // A2, so the tracker marks X both appended and free in c. A miss on the set
  // is in A1 in c and every other way is busy. The append wins, so the miss
  // gets no way in c + 1 and takes X only once the new chain is done. Without
  // the append the same miss must take X in c + 1, which shows that the case
  // reaches the choice.
  task automatic append_meets_free_case(bit appended);
    localparam int ChainCycles = 12;
    int set;
    int way;
    int slot;
    int mark;
    int granted_at;
    string name;

    name = appended ? "append and free on one slot" : "free alone";
    apply_reset(2);
    fill_quiet_set(set);
    way  = $urandom_range(ZAM_WAYS - 1);
    slot = set * ZAM_WAYS + way;
    busy_other_ways(set, way, cycle + 1000);

    // last pass of X in flight
    busy_until[slot] = cycle + 100;
    run(3);
    mark = cycle;
    busy_until[slot] = appended ? mark + ChainCycles : mark + 1;

    // marking cycle, with the miss named from A1
    @(negedge clk);
    drive();
    check(victim_if.slot_busy[slot] && !request_valid, $sformatf(
          "%s: slot %0d idle or A2 taken in the marking cycle", name, slot));
    if (appended) begin
      victim_if.append_valid = 1'b1;
      victim_if.append_slot  = zam_slot_t'(slot);
    end
    next_valid = 1'b1;
    next_line  = fresh_line(set);
    #1;
    observe();
    victim_if.free_valid = 1'b1;
    victim_if.free_slot  = zam_slot_t'(slot);
    block_valid_last = block_valid;
    block_addr_last = block_addr;
    cycle++;

    // choice cycle
    run(1);
    if (appended) begin
      check(!victim_if.grant, $sformatf(
            "%s: grant of slot %0d with every way of set %0d busy", name, victim_if.slot, set));
      check(request_valid, $sformatf(
            "%s: appended slot %0d granted in the next cycle", name, slot));
    end else begin
      check(victim_if.grant && victim_if.slot == zam_slot_t'(slot) && !request_valid, $sformatf(
            "%s: freed slot %0d not granted in the next cycle", name, slot));
    end

    // with the append, X is offered in the cycle after its chain is marked done
    if (appended) begin
      granted_at = -1;
      for (int waited = 0; waited < 2 * ChainCycles && granted_at < 0; waited++) begin
        run(1);
        if (victim_if.grant) granted_at = cycle - 1;
      end
      check(granted_at == mark + ChainCycles && victim_if.slot == zam_slot_t'(slot), $sformatf(
            "%s: miss granted slot %0d in cycle %0d, expected slot %0d in cycle %0d", name,
            victim_if.slot, granted_at, slot, mark + ChainCycles));
    end

    busy_other_ways(set, way, cycle);
    drain(300);
    final_checks(name);
  endtask

  // DRAIN RELEASE WITHOUT REFILL
  // Way X of a full set is recalled while a miss on the set holds in A2 and
  // every other way is busy. The recall drains X and hands its write-back
  // over in cycle r with no chain left. It releases X in r + 1, so the
  // directory shows X invalid from r + 2. The recall entry stays valid until
  // well after the offer. X must be granted in r + 3 and in no cycle before.
  task automatic drain_release_case();
    int set;
    int way;
    int slot;
    int release_cycle;
    zam_line_addr_t recalled_line;

    apply_reset(2);
    fill_quiet_set(set);
    way = $urandom_range(ZAM_WAYS - 1);
    slot = set * ZAM_WAYS + way;
    recalled_line = line_of_slot(slot);
    busy_other_ways(set, way, cycle + 1000);

    // recall accepted, miss on the full set
    recalls[0].state = RC_BLOCK_ONLY;
    recalls[0].slot = zam_slot_t'(slot);
    recalls[0].line = recalled_line;
    recalls[0].tag = -1;
    recalls[0].countdown = 1000;
    recalls[0].start = cycle;
    request_line = fresh_line(set);
    request_valid = 1'b1;
    expect_no_grant(4, "drain release, recalled");

    // drain, then the write-back handoff
    slot_state[slot] = ZAM_SLOT_DRAINING;
    expect_no_grant(3, "drain release, draining");
    for (int bank = 0; bank < ZAM_WORDS; bank++) begin
      recalls[0].data[bank*ZAM_WORD_W+:ZAM_WORD_W] = bank_mem[bank][slot];
    end
    recalls[0].poison = slot_poison[slot];
    recalls[0].state = RC_PRESENT;
    release_cycle = -1;
    for (int waited = 0; waited < 20 && release_cycle < 0; waited++) begin
      expect_no_grant(1, "drain release, before the handoff");
      if (recalls[0].state == RC_WAIT_ACK) release_cycle = cycle - 1;
    end
    check(release_cycle >= 0, "drain release: recall write-back not taken");

    // release without refill in r + 1, the entry waits for its acknowledge
    recalls[0].state = RC_BLOCK_ONLY;
    recalls[0].countdown = 100;
    run(1);
    check(request_valid && !victim_if.grant, $sformatf(
          "drain release: grant in r + 1 after a handoff in cycle %0d", release_cycle));
    slot_state[slot] = ZAM_SLOT_INVALID;
    resident.delete(recalled_line);
    run(1);
    check(request_valid && !victim_if.grant, $sformatf(
          "drain release: grant in r + 2 after a handoff in cycle %0d", release_cycle));
    run(1);
    check(!request_valid && victim_if.grant && victim_if.slot == zam_slot_t'(slot)
          && !victim_if.victim_valid, $sformatf(
          "drain release: slot %0d not granted as invalid in r + 3 after a handoff in cycle %0d",
          slot, release_cycle));
    check(block_valid[0] && block_addr[0] == recalled_line,
          "drain release: recall entry gone before the offer");

    busy_other_ways(set, way, cycle);
    drain(300);
    final_checks("drain release");
  endtask

  initial begin
    int seed;
    int length;  // random phases are this many times their CI length
    int wrong_sets;
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    if (!$value$plusargs("length=%d", length)) length = 1;
    void'($urandom(seed));
    passed = 0;
    failed = 0;
    cycle = 0;
    grants = 0;
    victims = 0;
    table_waits = 0;
    recall_write_backs = 0;
    refills = 0;
    poisoned_write_backs = 0;
    poison_reports = 0;
    paired_poison = 0;
    poison_backlog_max = 0;
    reuse_checks = 0;
    beats_before_readout = 0;
    hold_grants = 0;
    next_grants = 0;
    missing_holds = 0;
    long_holds_granted = 0;
    same_set_grants = 0;
    candidate_same_sets = 0;
    candidate_other_sets = 0;
    appends_masked = 0;
    recalls_in_snapshot = 0;
    free_marks = 0;
    recall_skips = 0;
    recalls_behind_victim = 0;
    forced_count = 0;
    forced_latency_max = 0;
    forced_read_seen = 1'b0;
    forced_fill_seen = 1'b0;
    paired_held = 0;
    paired_one_poison = 0;
    back_to_back = 0;
    back_to_back_poison = 0;
    forces_after_last_beat = 0;
    ready_gap_min = 1000;
    burst_count = 0;
    burst_release = 0;
    measuring = 1'b0;
    read_stall = 1'b0;
    for (int set = 0; set < ZAM_SETS; set++) set_plru[set] = ZAM_PLRU_W'($urandom());
    for (int slot = 0; slot < ZAM_SLOTS; slot++) watched[slot] = chance(30);
    knobs = random_knobs();
    model_reset();

    // Reset, then an op in A1 in the first cycle after it, granted in the second
    // The stand-in names the right set here, because an op whose set is not
    // named gets no grant and the check would then fail on the stimulus.
    rst_n = 1'b0;
    drive_quiet();
    wrong_sets = knobs.wrong_set_percent;
    knobs.wrong_set_percent = 0;
    apply_reset(3);
    first_cycle_grant = cycle + 1;
    knobs.request_percent = 100;
    run(2);
    check(first_cycle_grant == -1, "no grant in the second cycle after reset");
    knobs = random_knobs();

    // Random traffic with backpressure, poison and recalls
    run(6000 * length);

    // Repeated sets and a small line pool, so evicted lines come back at once
    knobs.set_count = 2;
    run(2000 * length);
    knobs.set_count = 0;
    line_pool.delete();
    for (int index = 0; index < 40; index++) begin
      line_pool.push_back({zam_tag_t'($urandom_range(12)), ZAM_SET_W'(index % 3 == 0 ? 6 : 11)});
    end
    knobs.pool_size = line_pool.size();
    knobs.busy_max  = 4;
    run(4000 * length);
    knobs = random_knobs();

    // Reset in mid-traffic
    run(500);
    knobs.wrong_set_percent = 0;
    apply_reset(2);
    first_cycle_grant = cycle + 1;
    knobs.request_percent = 100;
    run(2);
    check(first_cycle_grant == -1, "no grant in the second cycle after a mid-traffic reset");
    knobs.wrong_set_percent = wrong_sets;
    knobs.request_percent = 70;
    run(3000 * length);

    // Reset while an op is held in A2, with all of its set busy
    knobs.set_count = 1;
    knobs.busy_max = 30;
    knobs.random_busy_percent = 20;
    begin
      int waited;
      waited = 0;
      while (!(request_valid && held_run >= 2) && waited < 2000) begin
        run(1);
        waited++;
      end
      check(request_valid && held_run >= 2, "no op held in A2 before the reset");
    end
    knobs.wrong_set_percent = 0;
    apply_reset(2);
    knobs = random_knobs();
    knobs.wrong_set_percent = 0;
    first_cycle_grant = cycle + 1;
    knobs.request_percent = 100;
    run(2);
    check(first_cycle_grant == -1, "no grant in the second cycle after a reset with an op in A2");
    knobs.wrong_set_percent = wrong_sets;
    knobs.request_percent = 70;
    run(2000 * length);

    // Victim readouts held back by bank traffic while fills return
    read_stall = 1'b1;
    run(150);
    read_stall = 1'b0;
    run(1000);
    drain(400);
    final_checks("random");
    check(paired_held > 20, $sformatf(
          "random traffic had last beats on both lanes in only %0d cycles", paired_held));

    // Miss stream without backpressure, lines spread over the sets
    apply_reset(2);
    knobs = stream_knobs(100, 1'b1);
    measure("miss stream, ports free", 3000, 250, 1'b1);
    drain(300);
    final_checks("miss stream");

    // Miss stream with the RMW pipeline taking a tenth of the bank ports
    apply_reset(2);
    knobs = stream_knobs(90, 1'b1);
    measure("miss stream, 90% ports", 3000, 250, 1'b1);
    drain(300);
    final_checks("miss stream, 90% ports");

    // Miss stream on random sets with 64 lines in flight, where set-full
    // holds of the stand-in tracker cost throughput
    apply_reset(2);
    knobs = stream_knobs(100, 1'b0);
    knobs.outstanding_limit = 64;
    measure("miss stream, random sets", 3000, 250, 1'b0);
    check(real'(measured_fills) >= 0.75 * real'(measured_cycles),
          "random-set miss stream below 0.75");
    drain(300);
    final_checks("miss stream, random sets");

    // Last beats on both lanes in one cycle, several cycles in a row, with
    // the ports free: no beat may wait
    apply_reset(2);
    knobs = stream_knobs(100, 1'b1);
    knobs.paired_last_beats = 1'b1;
    burst_count = 0;
    begin
      int paired_before;
      paired_before = paired_held;
      measure("paired last beats", 3000, 100, 1'b0);
      check(stalled_beats == 0, $sformatf("paired last beats stalled %0d beats", stalled_beats));
      check(paired_held - paired_before > 1000, $sformatf(
            "only %0d cycles with a last beat on both lanes", paired_held - paired_before));
    end
    drain(300);
    final_checks("paired last beats");

    // The same bursts with most fills poisoned, so reports wait for the log
    apply_reset(2);
    knobs = stream_knobs(100, 1'b1);
    knobs.paired_last_beats = 1'b1;
    knobs.poison_percent = 50;
    burst_count = 0;
    begin
      int paired_before;
      paired_before = paired_poison;
      run(3000);
      check(paired_poison - paired_before > 100, $sformatf(
            "only %0d cycles with poisoned last beats on both lanes", paired_poison - paired_before));
      check(poison_backlog_max >= 4, $sformatf(
            "at most %0d poison reports waited for the log", poison_backlog_max));
    end
    drain(300);
    final_checks("poisoned bursts");

    // Write-backs with nothing staged behind them
    write_backs_after_traffic_case();
    lone_write_back_case();

    // Victim stage corners
    append_meets_free_case(1'b0);
    append_meets_free_case(1'b1);
    drain_release_case();

    check(grants > 1000 && victims > 500, "too few victims");
    check(table_waits > 10, "no ReadUnique held back by the table");
    check(recall_write_backs > 10 && refills > 3, "too few recall write-backs or refills");
    check(poisoned_write_backs > 10, "too few poisoned write-backs");
    check(poison_reports > 10 && paired_poison > 0, $sformatf(
          "%0d poison reports, %0d cycles with poisoned last beats on both lanes", poison_reports,
          paired_poison));
    check(paired_one_poison > 10, $sformatf(
          "only %0d cycles with last beats on both lanes and one of them poisoned",
          paired_one_poison));
    check(back_to_back > 1000 && back_to_back_poison > 10, $sformatf(
          "%0d fills with both beats in consecutive cycles, %0d with beat 0 poisoned",
          back_to_back, back_to_back_poison));
    check(forces_after_last_beat > 5, $sformatf(
          "only %0d forces in the cycle after the last beat", forces_after_last_beat));
    check(reuse_checks > 100, "MSHR reuse never checked");
    check(beats_before_readout > 10, "no fill beat arrived before its victim readout");
    check(hold_grants > 100 && next_grants > 1000, $sformatf(
          "%0d grants from the held op's snapshot and %0d from the entering op's", hold_grants,
          next_grants));
    check(missing_holds > 20, $sformatf("only %0d requests without a snapshot", missing_holds));
    check(long_holds_granted > 10 && same_set_grants > 100 && appends_masked > 10, $sformatf(
          "%0d grants after long holds, %0d in the set just granted, %0d past an appended way",
          long_holds_granted, same_set_grants, appends_masked));
    check(free_marks > 1000, $sformatf("only %0d slots marked free", free_marks));
    check(candidate_same_sets > 100 && candidate_other_sets > 100, $sformatf(
          "A1 and A2 in one set %0d times and apart %0d times", candidate_same_sets,
          candidate_other_sets));
    check(recall_skips > 10 && recalls_in_snapshot > 0, $sformatf(
          "%0d grants past a recalled way, %0d with the recall from the snapshot cycle",
          recall_skips, recalls_in_snapshot));
    check(forced_count > 20 && forced_read_seen && forced_fill_seen, $sformatf(
          "%0d forced slots, read wait seen %0d, fill wait seen %0d", forced_count,
          forced_read_seen, forced_fill_seen));
    $display("%0d grants from the held op, %0d from the entering op, %0d held without a snapshot,",
             hold_grants, next_grants, missing_holds,
             " %0d after three or more held cycles, %0d in the set just granted,",
             long_holds_granted, same_set_grants,
             " %0d past an appended way, A1 and A2 in one set %0d and apart %0d,", appends_masked,
             candidate_same_sets, candidate_other_sets);
    $display("%0d slots marked free a cycle ahead", free_marks);
    $display("%0d grants past a recalled way, %0d with the recall from the snapshot cycle,",
             recall_skips, recalls_in_snapshot,
             " %0d recalls behind a victim in their acceptance cycle,", recalls_behind_victim,
             " %0d forced slots, longest force %0d cycles", forced_count, forced_latency_max);
    $display("%0d grants, %0d victims, %0d table waits, %0d recall write-backs, %0d refills,",
             grants, victims, table_waits, recall_write_backs, refills,
             " %0d poisoned write-backs, %0d reuse checks, %0d beats before readout,",
             poisoned_write_backs, reuse_checks, beats_before_readout,
             " %0d cycles with a last beat on both lanes", paired_held);
    $display("%0d poison reports, %0d cycles with two, at most %0d waiting", poison_reports,
             paired_poison, poison_backlog_max);
    $display("%0d cycles with last beats on both lanes and one poisoned,", paired_one_poison,
             " %0d fills with back-to-back beats, %0d of them with beat 0 poisoned,",
             back_to_back, back_to_back_poison,
             " %0d forces in the cycle after the last beat,", forces_after_last_beat,
             " ready at the earliest %0d cycles after the last beat", ready_gap_min);
    $display("%0d passed, %0d failed", passed, failed);
    if (failed != 0) $fatal(1, "tb_fill_engine failed");
    $finish;
  end

endmodule
