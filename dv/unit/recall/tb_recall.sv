`timescale 1ns / 1ps

// Recall engine against behavioural tracker, line buffer, fill engine and directory models.
module tb_recall;
  import zam_pkg::*;

  localparam int SLOTS = ZAM_SLOTS;
  localparam int PASS_DELAY = 6;  // issue to retire
  localparam int VICTIM_LIMIT = ZAM_WB_ENTRIES - ZAM_RECALLS;

  typedef logic [ZAM_LINE_ADDR_W-1:0] line_t;
  typedef logic [ZAM_WORDS-1:0][ZAM_WORD_W-1:0] data_t;

  typedef enum int {
    T_INVALID,
    T_NEED,
    T_FILLING,
    T_VALID,
    T_DRAINING
  } tstate_e;

  // CLOCK AND DUT SIGNALS
  logic clk = 1'b0;
  always #5 clk = ~clk;

  logic                        rst_n;
  logic                        rcq_valid;
  logic                        rcq_ready;
  line_t                       rcq_addr;
  logic                        rcs_valid;
  logic                        rcs_ready;
  line_t                       rcs_addr;
  logic                        rcs_status;
  logic                        alloc_valid;
  zam_slot_t                   alloc_slot;
  logic      [      SLOTS-1:0] recall_block_next;
  logic      [      SLOTS-1:0] recall_block;  // the tracker's register of the block
  logic      [      SLOTS-1:0] inflight_zero;
  logic      [      SLOTS-1:0] owed_bits;
  logic      [      SLOTS-1:0] slot_busy;
  logic      [ZAM_RECALLS-1:0] block_valid;
  line_t     [ZAM_RECALLS-1:0] block_addr;
  logic                        wb_valid;
  logic                        wb_ready;
  line_t                       wb_line;
  data_t                       wb_data;
  logic      [  ZAM_BEATS-1:0] wb_poison;
  line_t                       lookup_addr;
  logic                        table_hit;
  logic                        ack_valid;
  line_t                       ack_addr;
  logic                        lrq_valid;
  logic                        lrq_ready;
  line_t                       lrq_addr;
  logic                        perf_recall;

  zam_dir_if dir ();
  zam_bank_if bank ();
  zam_residency_if residency ();

  assign dir.lookup_line_addr = '0;
  assign dir.alloc_valid = 1'b0;
  assign dir.alloc_slot = '0;
  assign dir.alloc_line_addr = '0;
  assign dir.touch_valid = 1'b0;
  assign dir.touch_slot = '0;
  assign dir.plru = '0;
  assign bank.fill_ready = '0;

  always_ff @(posedge clk) begin
    recall_block <= rst_n ? recall_block_next : '0;
  end

  zam_recall_engine u_dut (
      .clk_i                (clk),
      .rst_ni               (rst_n),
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
      .first_pass_owed_i    (owed_bits),
      .slot_busy_i          (slot_busy),
      .recall_bank          (bank),
      .residency            (residency),
      .recall_block_valid_o (block_valid),
      .recall_block_addr_o  (block_addr),
      .recall_wb_valid_o    (wb_valid),
      .recall_wb_ready_i    (wb_ready),
      .recall_wb_line_addr_o(wb_line),
      .recall_wb_data_o     (wb_data),
      .recall_wb_poison_o   (wb_poison),
      .wb_lookup_addr_o     (lookup_addr),
      .wb_table_hit_i       (table_hit),
      .wb_ack_valid_i       (ack_valid),
      .wb_ack_addr_i        (ack_addr),
      .lrq_valid_i          (lrq_valid),
      .lrq_ready_i          (lrq_ready),
      .lrq_addr_i           (lrq_addr),
      .perf_recall_o        (perf_recall)
  );

  // RANDOM NUMBERS
  longint unsigned rng_state;

  function automatic int unsigned next32();
    rng_state = rng_state ^ (rng_state << 13);
    rng_state = rng_state ^ (rng_state >> 7);
    rng_state = rng_state ^ (rng_state << 17);
    return rng_state[31:0];
  endfunction

  function automatic bit chance(int percent);
    return int'(next32() % 100) < percent;
  endfunction

  function automatic int below(int limit);
    return int'(next32() % limit);
  endfunction

  function automatic data_t random_line();
    data_t value;
    for (int word = 0; word < ZAM_WORDS; word++) value[word] = {next32(), next32()};
    return value;
  endfunction

  // KNOBS
  int p_append = 30;  // new op per cycle
  int p_handoff_append = 0;  // new op on the handed off line in the handoff cycle
  int p_alloc = 40;  // a miss tries victim choice
  int p_issue = 90;
  int p_read_ready = 60;
  int p_wb_ready = 80;
  int p_rcs_ready = 80;
  int p_recall = 15;
  int p_absent = 10;  // recall of a line the unit never saw
  int p_poison = 5;  // double-bit error on a readout word
  int p_fill_poison = 3;
  int p_reset = 0;  // per mille per cycle
  int fill_min = 4;
  int fill_span = 16;
  int ack_min = 3;
  int ack_span = 30;
  int sets_used = 3;
  int tags_used = 12;
  bit recall_after_beat = 1'b0;  // recall each line in the cycle after its last beat
  bit near_ack = 1'b0;  // prefer lines whose acknowledge is imminent
  int wb_busy_cycles = 2;
  int stage_hold = 0;  // extra cycles a staged fill waits unless its slot is forced

  // MODEL STATE
  tstate_e st[SLOTS];
  logic [ZAM_TAG_W-1:0] tg[SLOTS];
  logic [ZAM_BEATS-1:0] pz[SLOTS];
  bit last_beat[SLOTS];
  longint beat_at[SLOTS];  // cycle of the last beat, or its schedule while filling
  longint owed_at[SLOTS];
  longint valid_at[SLOTS];
  int chain[SLOTS];
  bit owed[SLOTS];
  int inflight[SLOTS];
  bit passed[SLOTS];
  data_t mem[SLOTS];
  data_t staged[SLOTS];
  logic [ZAM_WORDS-1:0] injected[SLOTS];

  data_t cur[line_t];  // line contents while the unit holds the line
  data_t llc[line_t];

  typedef struct {
    zam_slot_t slot;
    int word;
    logic [63:0] value;
    longint at;
  } pass_t;
  pass_t passes[$];

  bit tvalid[ZAM_WB_ENTRIES];
  line_t taddr[ZAM_WB_ENTRIES];
  longint tack[ZAM_WB_ENTRIES];
  bit tvictim[ZAM_WB_ENTRIES];

  typedef struct {
    longint accepted;
    bit expect_wb;
    bit either;  // a last fill beat near acceptance allows both answers
    bit held;
    int wbs;  // write-backs of the line while the recall is open
    int recall_wbs;  // of them, through the recall engine
    bit acked;
  } recall_t;
  recall_t rec[line_t];

  typedef struct {
    longint at;
    int bank;
    zam_slot_t slot;
    logic [63:0] data;
    bit poison;
  } ret_t;
  ret_t returns[$];

  int read_wait[ZAM_WORDS];
  int wb_busy;
  bit ack_report_next;
  line_t ack_report_addr;
  bit lrq_next;
  line_t lrq_next_addr;
  line_t alloc_line;
  int fills_out;
  longint cyc;
  bit first_after_reset;
  bit trace;
  bit offer;  // recall offered on rcq, applied at the next drive
  line_t offer_addr;
  bit release_due;  // handoff in the last cycle, its release due now
  int release_due_slot;
  bit release_due_empty;  // the slot had no chain at the handoff

  // STATISTICS AND RESULT
  int errors;
  int answered_np;
  int answered_wb;
  int held_recalls;
  int drains;
  int refills;
  int late_refills;  // chain empty at the handoff, refilled by an op of that cycle
  int release_handoffs;  // handoff in the cycle of the previous handoff's release
  int races;
  int either_cases;
  int ack_at_accept;
  int after_beat;
  int forced_slots;
  int rcq_stalls;
  int poisoned_wbs;
  int resets;
  longint latency_max;
  longint latency_sum;
  int latency_count;

  function automatic void fail(string text);
    if (errors < 20) $display("ERROR cycle %0d: %s", cyc, text);
    errors++;
  endfunction

  function automatic line_t line_of(int slot);
    return {tg[slot], 4'(slot >> ZAM_WAY_W)};
  endfunction

  function automatic int slot_of(line_t line);
    for (int way = 0; way < ZAM_WAYS; way++) begin
      int slot = (int'(line[ZAM_SET_W-1:0]) << ZAM_WAY_W) + way;
      if (st[slot] != T_INVALID && tg[slot] == line[ZAM_LINE_ADDR_W-1:ZAM_SET_W]) return slot;
    end
    return -1;
  endfunction

  function automatic bit tabled(line_t line);
    for (int index = 0; index < ZAM_WB_ENTRIES; index++) begin
      if (tvalid[index] && taddr[index] == line) return 1'b1;
    end
    return 1'b0;
  endfunction

  function automatic int table_count(bit victims_only);
    int count = 0;
    for (int index = 0; index < ZAM_WB_ENTRIES; index++) begin
      if (tvalid[index] && (!victims_only || tvictim[index])) count++;
    end
    return count;
  endfunction

  function automatic void table_add(line_t line, bit victim, longint ack_at);
    for (int index = 0; index < ZAM_WB_ENTRIES; index++) begin
      if (!tvalid[index]) begin
        tvalid[index] = 1'b1;
        taddr[index] = line;
        tack[index] = ack_at;
        tvictim[index] = victim;
        return;
      end
    end
    fail("pending-write-back table overflow");
  endfunction

  function automatic bit held_line(line_t line);
    int slot = slot_of(line);
    if (slot < 0) return 1'b0;
    return st[slot] == T_VALID || st[slot] == T_DRAINING || (st[slot] == T_FILLING && last_beat[slot]);
  endfunction

  function automatic bit blocked_by_dut(line_t line);
    for (int entry = 0; entry < ZAM_RECALLS; entry++) begin
      if (block_valid[entry] && block_addr[entry] == line) return 1'b1;
    end
    return 1'b0;
  endfunction

  function automatic line_t pool_line();
    logic [ZAM_TAG_W-1:0] tag = ZAM_TAG_W'(1 + below(tags_used));
    return {tag, 4'(below(sets_used))};
  endfunction

  function automatic bit busy(int slot);
    return chain[slot] > 0 || inflight[slot] > 0 || owed[slot];
  endfunction

  function automatic zam_slot_state_e dir_state(int slot);
    case (st[slot])
      T_NEED: return ZAM_SLOT_NEED_FILL;
      T_FILLING: return ZAM_SLOT_FILLING;
      T_VALID: return ZAM_SLOT_VALID;
      T_DRAINING: return ZAM_SLOT_DRAINING;
      default: return ZAM_SLOT_INVALID;
    endcase
  endfunction

  // MODEL RESET
  task automatic clear_model();
    for (int slot = 0; slot < SLOTS; slot++) begin
      st[slot] = T_INVALID;
      tg[slot] = '0;
      pz[slot] = '0;
      last_beat[slot] = 1'b0;
      chain[slot] = 0;
      owed[slot] = 1'b0;
      inflight[slot] = 0;
      passed[slot] = 1'b0;
      injected[slot] = '0;
      owed_at[slot] = -1;
      valid_at[slot] = -1;
      beat_at[slot] = -1;
    end
    for (int index = 0; index < ZAM_WB_ENTRIES; index++) tvalid[index] = 1'b0;
    passes.delete();
    returns.delete();
    rec.delete();
    cur.delete();
    for (int bank_index = 0; bank_index < ZAM_WORDS; bank_index++) read_wait[bank_index] = 0;
    wb_busy = 0;
    ack_report_next = 1'b0;
    lrq_next = 1'b0;
    fills_out = 0;
    offer = 1'b0;
    alloc_valid = 1'b0;
    release_due = 1'b0;
  endtask

  // INPUTS OF ONE CYCLE
  task automatic drive();
    // directory and tracker status
    for (int slot = 0; slot < SLOTS; slot++) begin
      dir.state[slot] = dir_state(slot);
      dir.tag[slot] = tg[slot];
      dir.poison[slot] = pz[slot];
      inflight_zero[slot] = inflight[slot] == 0;
      owed_bits[slot] = owed[slot];
      slot_busy[slot] = busy(slot);
    end

    // victim choice for a miss, as the fill engine would grant it, leaving
    // out a way whose line has an accepted recall, also one accepted now
    alloc_valid = 1'b0;
    if (rst_n && chance(p_alloc)) begin
      line_t line = pool_line();
      if (slot_of(line) < 0) begin
        int candidates[$];
        int set = int'(line[ZAM_SET_W-1:0]);
        for (int way = 0; way < ZAM_WAYS; way++) begin
          int slot = (set << ZAM_WAY_W) + way;
          if ((st[slot] == T_INVALID || (st[slot] == T_VALID && table_count(
                  1'b1
              ) < VICTIM_LIMIT)) && !busy(
                  slot
              )) begin
            if (st[slot] != T_INVALID && (rec.exists(line_of(slot))
                || (offer && rcq_ready && offer_addr == line_of(slot)))) begin
              races++;
            end else begin
              candidates.push_back(slot);
            end
          end
        end
        if (candidates.size() > 0) begin
          alloc_valid = 1'b1;
          alloc_slot  = zam_slot_t'(candidates[below(candidates.size())]);
          alloc_line  = line;
        end
      end
    end

    // readout port: other passes hold a bank for at most two cycles
    for (int bank_index = 0; bank_index < ZAM_WORDS; bank_index++) begin
      bank.read_ready[bank_index]  = rst_n && (chance(p_read_ready) || read_wait[bank_index] >= 2);
      bank.data_valid[bank_index]  = 1'b0;
      bank.data_poison[bank_index] = 1'b0;
    end
    foreach (returns[index]) begin
      if (returns[index].at == cyc) begin
        bank.data_valid[returns[index].bank] = 1'b1;
        bank.data_slot[returns[index].bank] = returns[index].slot;
        bank.data[returns[index].bank] = returns[index].data;
        bank.data_poison[returns[index].bank] = returns[index].poison;
      end
    end

    wb_ready  = rst_n && wb_busy == 0 && table_count(1'b0) < ZAM_WB_ENTRIES && chance(p_wb_ready);
    table_hit = tabled(lookup_addr);
    ack_valid = rst_n && ack_report_next;
    ack_addr  = ack_report_addr;
    rcs_ready = rst_n && chance(p_rcs_ready);
    lrq_valid = rst_n && lrq_next;
    lrq_addr  = lrq_next_addr;
    lrq_ready = 1'b1;
    rcq_valid = rst_n && offer;
    rcq_addr  = offer_addr;
  endtask

  // HOME NODE
  task automatic offer_recall();
    line_t line;
    int slot;
    bit found = 1'b0;
    if (offer || !chance(p_recall)) return;
    for (int attempt = 0; attempt < 8 && !found; attempt++) begin
      if (near_ack && chance(50)) begin
        for (int index = 0; index < ZAM_WB_ENTRIES; index++) begin
          if (tvalid[index] && tack[index] - cyc <= 2) begin
            line = taddr[index];
            break;
          end
        end
      end else if (chance(p_absent)) begin
        line = {ZAM_TAG_W'(1000 + below(50)), 4'(below(16))};
      end else begin
        line = pool_line();
      end
      if (rec.exists(line) || line === 'x) continue;
      slot = slot_of(line);
      // A fill in flight that ends soon could land around acceptance.
      if (slot >= 0 && st[slot] == T_FILLING && !last_beat[slot] && beat_at[slot] - cyc < 6)
        continue;
      found = 1'b1;
    end
    if (!found) return;
    offer = 1'b1;
    offer_addr = line;
  endtask

  // EFFECTS OF ONE CYCLE
  task automatic update();
    bit drain = residency.drain_valid;
    int drain_slot = int'(residency.drain_slot);
    bit handoff = wb_valid && wb_ready;
    bit release_now = residency.release_valid;
    int release_slot = int'(residency.release_slot);
    bit issued_read;

    if (!rst_n) return;

    if (first_after_reset && !rcq_ready) fail("rcq_ready low in the first cycle after reset");
    first_after_reset = 1'b0;

    // ready follows the entries in use
    if (rcq_ready != (rec.size() < ZAM_RECALLS))
      fail($sformatf("rcq_ready %0d with %0d recalls open", rcq_ready, rec.size()));

    // recall acceptance, against the state of this cycle
    if (rcq_valid && rcq_ready) begin
      recall_t r;
      int slot = slot_of(rcq_addr);
      r.accepted = cyc;
      r.held = held_line(rcq_addr);
      r.expect_wb = r.held || tabled(rcq_addr);
      r.either = !r.expect_wb && slot >= 0 && st[slot] == T_FILLING && beat_at[slot] <= cyc + 1;
      r.wbs = 0;
      r.recall_wbs = 0;
      r.acked = 1'b0;
      if (r.either) either_cases++;
      for (int index = 0; index < ZAM_WB_ENTRIES; index++) begin
        if (tvalid[index] && taddr[index] == rcq_addr && tack[index] <= cyc) ack_at_accept++;
      end
      if (slot >= 0 && st[slot] == T_FILLING && last_beat[slot] && beat_at[slot] == cyc - 1)
        after_beat++;
      if (r.held) held_recalls++;
      rec[rcq_addr] = r;
      if (trace)
        $display(
            "%0d: accept %h held %0d wb %0d either %0d",
            cyc,
            rcq_addr,
            r.held,
            r.expect_wb,
            r.either
        );
      offer = 1'b0;
      if (!perf_recall) fail("recall accepted without the counter event");
    end else if (perf_recall) begin
      fail("counter event without an accepted recall");
    end else if (rcq_valid) begin
      rcq_stalls++;
    end

    // readunique for need-fill slots, held back by the table and the recall block
    issued_read = 1'b0;
    lrq_next = 1'b0;
    for (int slot = 0; slot < SLOTS && !issued_read; slot++) begin
      if (st[slot] == T_NEED && fills_out < ZAM_MSHRS && !tabled(
              line_of(slot)
          ) && !blocked_by_dut(
              line_of(slot)
          )) begin
        line_t line = line_of(slot);
        if (rec.exists(line)) fail($sformatf("ReadUnique of line %h under its recall", line));
        st[slot] = T_FILLING;
        last_beat[slot] = 1'b0;
        beat_at[slot] = cyc + fill_min + below(fill_span);
        fills_out++;
        issued_read = 1'b1;
        lrq_next = 1'b1;
        lrq_next_addr = line;
      end
    end

    // drain
    if (drain) begin
      line_t line = line_of(drain_slot);
      drains++;
      if (st[drain_slot] != T_VALID)
        fail($sformatf("drain of slot %0d in state %0d", drain_slot, st[drain_slot]));
      if (inflight[drain_slot] != 0 || owed[drain_slot])
        fail($sformatf("drain of slot %0d with passes or first pass owed", drain_slot));
      if (!rec.exists(line))
        fail($sformatf("drain of slot %0d without a recall of its line", drain_slot));
      if (!passed[drain_slot])
        fail($sformatf("drain of slot %0d before any pass of the acquisition", drain_slot));
      if (alloc_valid && int'(alloc_slot) == drain_slot)
        fail("drain of a slot taken by victim choice");
      if (!recall_block[drain_slot]) fail("drain of a slot whose issue is not blocked");
      st[drain_slot] = T_DRAINING;
      injected[drain_slot] = '0;
    end

    // release, one cycle after the handoff
    if (release_now != release_due) fail("release not in the cycle after a write-back handoff");
    if (release_now && release_due) begin
      int slot = release_due_slot;
      if (release_slot != slot) fail("release of another slot than the one handed off");
      else if (st[slot] != T_DRAINING) fail($sformatf("release of slot %0d that is not drained", slot));
      else begin
        if (residency.release_refill != busy(slot))
          fail("release refill does not follow the busy slot in the release cycle");
        if (busy(slot)) begin
          st[slot] = T_NEED;
          refills++;
          if (release_due_empty) late_refills++;
        end else begin
          st[slot] = T_INVALID;
        end
        pz[slot] = '0;
        passed[slot] = 1'b0;
        owed[slot] = 1'b0;
      end
    end
    release_due = 1'b0;

    // write-back handoff
    if (handoff && release_now) release_handoffs++;
    if (handoff) begin
      int slot = slot_of(wb_line);
      data_t expected;
      logic [ZAM_BEATS-1:0] poison;
      if (slot < 0 || st[slot] != T_DRAINING) begin
        fail($sformatf("write-back of line %h that is not drained", wb_line));
      end else begin
        expected = cur[wb_line];
        poison   = pz[slot] | {|injected[slot][7:4], |injected[slot][3:0]};
        if (wb_data != expected) fail($sformatf("write-back data of line %h differs", wb_line));
        if (poison != '0) poisoned_wbs++;
        if (wb_poison != poison)
          fail($sformatf(
               "poison %b on the write-back of line %h, expected %b", wb_poison, wb_line, poison));
        if (recall_block[slot] == 1'b0) fail("handed off slot was not blocked");
        if (!rec.exists(wb_line)) fail("write-back of a line without a recall");
        else begin
          rec[wb_line].wbs++;
          rec[wb_line].recall_wbs++;
        end
        latency_max = (cyc - rec[wb_line].accepted > latency_max) ? cyc - rec[wb_line].accepted : latency_max;
        latency_sum += cyc - rec[wb_line].accepted;
        latency_count++;
        llc[wb_line] = wb_data;
        table_add(wb_line, 1'b0, cyc + ack_min + below(ack_span));
        cur.delete(wb_line);
        release_due = 1'b1;
        release_due_slot = slot;
        release_due_empty = !busy(slot);
        if (p_handoff_append > 0 && chance(p_handoff_append)) chain[slot]++;
        wb_busy = wb_busy_cycles;
      end
    end else if (wb_busy > 0) begin
      wb_busy--;
    end

    // readout reads
    for (int bank_index = 0; bank_index < ZAM_WORDS; bank_index++) begin
      if (bank.read_valid[bank_index]) begin
        int slot = int'(bank.read_slot[bank_index]);
        if (bank.read_ready[bank_index]) begin
          ret_t r;
          r.at = cyc + 2;
          r.bank = bank_index;
          r.slot = zam_slot_t'(slot);
          r.data = mem[slot][bank_index];
          r.poison = chance(p_poison);
          if (r.poison) injected[slot][bank_index] = 1'b1;
          returns.push_back(r);
          read_wait[bank_index] = 0;
          if (st[slot] != T_DRAINING)
            fail($sformatf("readout of slot %0d that is not drained", slot));
        end else begin
          read_wait[bank_index]++;
        end
      end else begin
        read_wait[bank_index] = 0;
      end
    end
    while (returns.size() > 0 && returns[0].at <= cyc) void'(returns.pop_front());

    // victim choice
    if (alloc_valid) begin
      int slot = int'(alloc_slot);
      if (st[slot] == T_VALID) begin
        line_t victim = line_of(slot);
        table_add(victim, 1'b1, cyc + 6 + ack_min + below(ack_span));
        llc[victim] = mem[slot];
        cur.delete(victim);
        if (rec.exists(victim)) begin
          rec[victim].wbs++;
          fail($sformatf("victim choice took line %h under recall", victim));
        end
      end
      st[slot] = T_NEED;
      tg[slot] = alloc_line[ZAM_LINE_ADDR_W-1:ZAM_SET_W];
      chain[slot] = 1;
      owed[slot] = 1'b0;
      passed[slot] = 1'b0;
      pz[slot] = '0;
      last_beat[slot] = 1'b0;
    end

    // issue, one group per cycle; a blocked slot issues only its owed pass
    if (chance(p_issue)) begin
      int candidates[$];
      int owed_candidates[$];
      for (int slot = 0; slot < SLOTS; slot++) begin
        if (st[slot] == T_VALID && chain[slot] > 0 && (!recall_block[slot] || owed[slot])) begin
          candidates.push_back(slot);
          if (owed[slot]) owed_candidates.push_back(slot);
        end
      end
      if (owed_candidates.size() > 0) candidates = owed_candidates;
      if (candidates.size() > 0) begin
        pass_t p;
        int slot = candidates[below(candidates.size())];
        chain[slot]--;
        owed[slot] = 1'b0;
        inflight[slot]++;
        passed[slot] = 1'b1;
        p.slot = zam_slot_t'(slot);
        p.word = below(ZAM_WORDS);
        p.value = {next32(), next32()};
        p.at = cyc + PASS_DELAY;
        passes.push_back(p);
      end
    end

    // retire
    while (passes.size() > 0 && passes[0].at <= cyc) begin
      pass_t p = passes.pop_front();
      int slot = int'(p.slot);
      line_t line = line_of(slot);
      mem[slot][p.word] = p.value;
      cur[line][p.word] = p.value;
      inflight[slot]--;
    end

    // forced slot: the fill engine stand-in writes it through within the
    // forced write-through budget of 10 cycles
    for (int entry = 0; entry < ZAM_RECALLS; entry++) begin
      int slot = int'(residency.force_slot[entry]);
      if (!residency.force_valid[entry]) continue;
      if (!((st[slot] == T_FILLING && last_beat[slot]) || st[slot] == T_VALID)
          || !rec.exists(line_of(slot))) begin
        fail($sformatf("slot %0d forced without a recall of its staged line", slot));
      end else if (st[slot] == T_FILLING && valid_at[slot] > cyc + 9) begin
        valid_at[slot] = cyc + 9;
        forced_slots++;
      end
    end

    // fills
    for (int slot = 0; slot < SLOTS; slot++) begin
      if (st[slot] == T_FILLING) begin
        line_t line = line_of(slot);
        if (!last_beat[slot] && beat_at[slot] == cyc) begin
          last_beat[slot] = 1'b1;
          fills_out--;
          owed_at[slot]  = cyc + below(3);
          valid_at[slot] = cyc + 4 + below(6) + stage_hold;
          if (!llc.exists(line)) llc[line] = random_line();
          staged[slot] = llc[line];
          pz[slot] = chance(p_fill_poison) ? 2'(1 + below(3)) : 2'b00;
        end
        if (last_beat[slot] && owed_at[slot] == cyc) owed[slot] = 1'b1;
        if (last_beat[slot] && valid_at[slot] == cyc) begin
          st[slot]  = T_VALID;
          mem[slot] = staged[slot];
          cur[line] = staged[slot];
        end
      end
    end

    // acknowledges, reported to the engine in the next cycle
    ack_report_next = 1'b0;
    for (int index = 0; index < ZAM_WB_ENTRIES; index++) begin
      if (tvalid[index] && tack[index] <= cyc && !ack_report_next) begin
        tvalid[index]   = 1'b0;
        ack_report_next = 1'b1;
        ack_report_addr = taddr[index];
        if (rec.exists(taddr[index])) rec[taddr[index]].acked = 1'b1;
      end
    end

    // new ops on lines that have a slot
    if (chance(p_append)) begin
      line_t line = pool_line();
      int slot = slot_of(line);
      if (slot >= 0 && !(release_now && release_slot == slot && !residency.release_refill)
          && !(alloc_valid && int'(alloc_slot) == slot)) begin
        chain[slot]++;
      end
    end

    // responses
    if (rcs_valid && rcs_ready) begin
      if (!rec.exists(rcs_addr)) begin
        fail($sformatf("response for line %h without an open recall", rcs_addr));
      end else begin
        recall_t r;
        bit ok_status;
        r = rec[rcs_addr];
        ok_status = r.either ? 1'b1 : (rcs_status == r.expect_wb);
        if (trace) $display("%0d: answer %h status %0d", cyc, rcs_addr, rcs_status);
        if (!ok_status)
          fail($sformatf(
               "recall of line %h answered %0d, expected %0d", rcs_addr, rcs_status, r.expect_wb));
        if (rcs_status && !r.acked)
          fail($sformatf("recall of line %h answered written back before an acknowledge", rcs_addr
               ));
        if (r.held && r.wbs != 1)
          fail($sformatf("recall of held line %h saw %0d write-backs", rcs_addr, r.wbs));
        // A fill served during the recall is a new acquisition and may
        // already have been evicted when "not present" is accepted.
        if (!rcs_status && r.recall_wbs != 0)
          fail($sformatf("recall of line %h answered not present after its readout", rcs_addr));
        if (rcs_status) answered_wb++;
        else answered_np++;
        rec.delete(rcs_addr);
      end
    end

    // the next recall offer
    if (recall_after_beat && !offer) begin
      for (int slot = 0; slot < SLOTS; slot++) begin
        if (st[slot] == T_FILLING && last_beat[slot] && beat_at[slot] == cyc && !rec.exists(
                line_of(slot)
            )) begin
          offer = 1'b1;
          offer_addr = line_of(slot);
          break;
        end
      end
    end
    offer_recall();
  endtask

  // CYCLE LOOP
  // A caller hands the cycle to one process and waits for it. Verilator then
  // inlines the cycle body once rather than at every call, which keeps its
  // C++ several times smaller and quicker to compile.
  bit cycle_wanted;

  task automatic cycle();
    cycle_wanted = 1'b1;
    wait (!cycle_wanted);
  endtask

  always begin
    wait (cycle_wanted);
    cycle_body();
    cycle_wanted = 1'b0;
  end

  task automatic cycle_body();
    @(negedge clk);
    update();
    @(posedge clk);
    #1;
    cyc++;
    if (p_reset > 0 && rst_n && below(1000) < p_reset) begin
      do_reset(1 + below(4));
    end else begin
      drive();
    end
  endtask

  task automatic do_reset(int length);
    resets++;
    rst_n = 1'b0;
    clear_model();
    drive();
    repeat (length) begin
      @(negedge clk);
      if (rcq_ready || rcs_valid || wb_valid || residency.drain_valid || residency.release_valid
          || bank.read_valid != '0 || block_valid != '0)
        fail("output active during reset");
      @(posedge clk);
      #1;
      cyc++;
    end
    rst_n = 1'b1;
    first_after_reset = 1'b1;
    drive();
  endtask

  task automatic run(int cycles);
    repeat (cycles) cycle();
  endtask

  // Stop new traffic and let every recall finish.
  task automatic settle();
    int saved_recall = p_recall;
    int saved_reset = p_reset;
    bit saved_after = recall_after_beat;
    p_recall = 0;
    p_reset = 0;
    recall_after_beat = 1'b0;
    for (int count = 0; count < 3000 && (rec.size() > 0 || offer); count++) cycle();
    if (rec.size() > 0 || offer)
      fail($sformatf("%0d recalls still open after settling", rec.size()));
    p_recall = saved_recall;
    p_reset = saved_reset;
    recall_after_beat = saved_after;
  endtask

  // TESTS
  // Each test names the cases it must reach.
  function automatic void require(bit reached, string what);
    if (!reached) fail($sformatf("case not reached: %s", what));
  endfunction

  task automatic test_basic();
    p_alloc  = 30;
    p_recall = 10;
    p_absent = 20;
    p_handoff_append = 20;
    run(4000);
    require(answered_np > 0 && held_recalls > 0 && refills > 0, "held, absent and refilled lines");
    require(late_refills > 0, "refill by an op that arrived in the handoff cycle");
    require(poisoned_wbs > 0, "poisoned write-back");
  endtask

  task automatic test_owed();
    recall_after_beat = 1'b1;
    p_recall = 0;
    p_append = 50;
    fill_min = 3;
    fill_span = 8;
    run(4000);
    require(after_beat > 0, "recall in the cycle after the last fill beat");
  endtask

  // Staged fills that wait long unless a recall forces them through.
  task automatic test_forced();
    recall_after_beat = 1'b1;
    stage_hold = 40;
    p_recall = 0;
    p_append = 50;
    fill_min = 3;
    fill_span = 8;
    run(4000);
    require(forced_slots > 20, $sformatf("only %0d staged slots forced", forced_slots));
    if (latency_max + 3 > 48) fail($sformatf("forced recall handoff took %0d cycles", latency_max));
  endtask

  task automatic test_table();
    p_alloc  = 80;
    p_append = 20;
    p_recall = 25;
    near_ack = 1'b1;
    ack_min  = 1;
    ack_span = 12;
    run(4000);
    require(ack_at_accept > 0, "acknowledge in the cycle of acceptance");
  endtask

  task automatic test_race();
    p_alloc   = 95;
    p_append  = 10;
    p_recall  = 30;
    sets_used = 2;
    tags_used = 16;
    run(4000);
    require(races > 0, "victim choice passing over a way under recall");
  endtask

  task automatic test_full();
    p_recall = 60;
    p_rcs_ready = 5;
    p_wb_ready = 30;
    wb_busy_cycles = 0;
    run(4000);
    require(release_handoffs > 0, "handoff in the release cycle of the one before");
    require(rcq_stalls > 0, "recall held back with every entry in use");
  endtask

  // A line with a long chain is recalled while other slots keep the pipeline
  // and the readout port busy. The write lanes are always ready.
  task automatic test_latency();
    p_recall = 0;
    p_alloc = 0;
    p_append = 0;
    p_issue = 100;
    p_wb_ready = 100;
    p_rcs_ready = 100;
    p_read_ready = 30;
    p_poison = 0;
    for (int round = 0; round < 40; round++) begin
      int slot = (round % ZAM_SETS) * ZAM_WAYS + (round % ZAM_WAYS);
      line_t line;
      // background slots with chains
      for (int other = 0; other < 24; other++) begin
        int background = (other * 5 + 1) % SLOTS;
        if (background != slot && st[background] == T_VALID) chain[background] += 4;
      end
      if (st[slot] != T_INVALID) begin
        run(1);
        continue;
      end
      tg[slot] = ZAM_TAG_W'(500 + round);
      line = line_of(slot);
      st[slot] = T_VALID;
      mem[slot] = random_line();
      cur[line] = mem[slot];
      passed[slot] = 1'b1;
      chain[slot] = 20;
      drive();
      run(3 + below(6));
      offer = 1'b1;
      offer_addr = line;
      drive();
      settle();
    end
  endtask

  task automatic test_random();
    p_reset  = 2;
    p_recall = 20;
    near_ack = 1'b1;
    run(8000);
    require(resets > 1, "reset in mid-traffic");
  endtask

  // Background lines filled before the tests start.
  task automatic warm();
    for (int slot = 0; slot < SLOTS; slot++) begin
      if (below(100) < 50 && (slot >> ZAM_WAY_W) >= sets_used) begin
        tg[slot] = ZAM_TAG_W'(2000 + slot);
        st[slot] = T_VALID;
        mem[slot] = random_line();
        cur[line_of(slot)] = mem[slot];
        passed[slot] = 1'b1;
      end
    end
    drive();
  endtask

  initial begin
    string name;
    int seed;
    if (!$value$plusargs("TEST=%s", name)) name = "basic";
    if (!$value$plusargs("SEED=%d", seed)) seed = 1;
    trace = $test$plusargs("TRACE");
    rng_state = 64'h9E3779B97F4A7C15 ^ longint'(seed) * 64'd1000003;
    cyc = 0;
    errors = 0;
    answered_np = 0;
    answered_wb = 0;
    held_recalls = 0;
    drains = 0;
    refills = 0;
    late_refills = 0;
    release_handoffs = 0;
    races = 0;
    either_cases = 0;
    ack_at_accept = 0;
    after_beat = 0;
    forced_slots = 0;
    rcq_stalls = 0;
    poisoned_wbs = 0;
    resets = 0;
    latency_max = 0;
    latency_sum = 0;
    latency_count = 0;
    rst_n = 1'b0;
    offer = 1'b0;
    do_reset(3);
    warm();

    case (name)
      "basic": test_basic();
      "owed": test_owed();
      "table": test_table();
      "race": test_race();
      "full": test_full();
      "latency": test_latency();
      "forced": test_forced();
      "random": test_random();
      default: fail($sformatf("unknown test %s", name));
    endcase
    settle();

    $display(
        "recalls: %0d written back, %0d not present, %0d held, %0d drains, %0d refills, %0d ways passed over for a recall, %0d near fills",
        answered_wb, answered_np, held_recalls, drains, refills, races, either_cases);
    $display("cases: %0d acknowledges at acceptance, %0d after the last beat, %0d stalled cycles,",
             ack_at_accept, after_beat, rcq_stalls, " %0d forced slots", forced_slots);
    $display("cases: %0d poisoned write-backs, %0d resets, %0d refills by an op of the handoff cycle,",
             poisoned_wbs, resets, late_refills, " %0d handoffs in a release cycle",
             release_handoffs);
    if (latency_count > 0)
      $display(
          "handoff latency: max %0d, mean %0d over %0d held recalls",
          latency_max,
          latency_sum / latency_count,
          latency_count
      );
    if (answered_wb + answered_np == 0) fail("no recall answered");
    if (name == "latency" && latency_max + 3 > 48)
      fail($sformatf("recall to last write-back beat about %0d cycles, target 48", latency_max + 3
           ));
    if (errors == 0) $display("PASS %s seed %0d", name, seed);
    else $display("FAIL %s seed %0d: %0d errors", name, seed, errors);
    $finish;
  end

endmodule
