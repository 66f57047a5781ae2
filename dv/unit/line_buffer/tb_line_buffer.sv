module tb_line_buffer;
  import zam_pkg::*;

  localparam int LATENCY = 5;  // pass to write stage
  localparam int FILL_WAIT_LIMIT = 20;
  localparam int READ_WAIT_LIMIT = 20;
  localparam int RECALL_WAIT_LIMIT = 5;
  localparam int WAKE_WAIT_LIMIT = 30;
  // Registered slot choice, starvation limit, bubble request, bubble to the
  // write stage, and one cycle for a tracker that takes the bubble late.
  localparam int WAKE_STARVE_BOUND = 1 + ZAM_STARVE_LIMIT + 1 + (ZAM_STAGE_WRITE + 2) + 1;

  // CLOCK, RESET AND DUT
  logic clk = 1'b0;
  logic rst_n = 1'b0;

  always #5 clk = ~clk;

  zam_ctrl_t                 ctrl;
  logic                      inject_done;
  logic      [ZAM_WORDS-1:0] err_valid;
  zam_err_t  [ZAM_WORDS-1:0] err;
  zam_perf_t                 perf;
  logic                      armed_bit;

  zam_pass_if pass_if ();
  zam_result_if result_if ();
  zam_dir_if dir_if ();
  zam_bank_if bank_if ();
  zam_bank_if recall_if ();
  zam_residency_if res_if ();
  zam_watch_if watch_if ();

  // The watch table model answers in the same cycle.
  assign watch_if.armed = watch_if.arm_valid & armed_bit;
  assign watch_if.slot_watched = '0;

  zam_line_buffer u_dut (
      .clk_i        (clk),
      .rst_ni       ({ZAM_LB_RESETS{rst_n}}),
      .ctrl_i       (ctrl),
      .inject_done_o(inject_done),
      .pass         (pass_if.line_buffer),
      .result       (result_if.source),
      .dir          (dir_if.directory),
      .bank         (bank_if.line_buffer),
      .recall_bank  (recall_if.line_buffer),
      .residency    (res_if.sink),
      .watch        (watch_if.line_buffer),
      .err_valid_o  (err_valid),
      .err_o        (err),
      .perf_o       (perf)
  );

  // BOOKKEEPING
  int now;
  int perf_count;
  int trace_slot;
  int errors;
  int passed;
  int failed;
  int phase_errors;
  int multi_report_cycles;  // cycles with two or more error reports
  int readout_doubles;  // uncorrectable words found by readouts
  int poisoned_bad_reads;  // corrupted bank words read by passes on poisoned lines
  string phase_name;

  task automatic fail(string message);
    errors++;
    if (errors <= 40) $display("ERROR %0d [%s] %s", now, phase_name, message);
  endtask

  task automatic begin_phase(string name);
    phase_name   = name;
    phase_errors = errors;
  endtask

  task automatic end_phase();
    if (errors == phase_errors) begin
      passed++;
      $display("PASS %s", phase_name);
    end else begin
      failed++;
      $display("FAIL %s (%0d errors)", phase_name, errors - phase_errors);
    end
  endtask

  // SLOT MODEL
  zam_slot_state_e m_state[ZAM_SLOTS];
  zam_line_addr_t m_line[ZAM_SLOTS];
  logic [63:0] m_mem[ZAM_SLOTS][ZAM_WORDS];
  logic [71:0] m_flip[ZAM_SLOTS][ZAM_WORDS];  // corruption of the stored code word
  int m_last_issue[ZAM_SLOTS][ZAM_WORDS];
  logic [1:0] m_poison[ZAM_SLOTS];
  bit m_stop[ZAM_SLOTS];  // no new passes
  bit m_job[ZAM_SLOTS];  // a fill or recall owns the slot
  int m_in_flight[ZAM_SLOTS];
  bit m_readout_wait[ZAM_SLOTS];
  int m_fp_issue[ZAM_SLOTS];
  bit m_watched[ZAM_SLOTS];
  bit m_pending[ZAM_SLOTS];
  bit m_pending_recall[ZAM_SLOTS];
  int m_pending_age[ZAM_SLOTS];
  logic [6:0] m_plru[ZAM_SETS];

  function automatic int set_of_slot(int slot);
    return slot / ZAM_WAYS;
  endfunction

  function automatic logic [6:0] plru_touch(logic [6:0] tree, int way);
    // Every node on the path points away from the touched way.
    int node;
    node = 0;
    for (int level = 2; level >= 0; level--) begin
      bit upper;
      upper = ((way >> level) & 1) != 0;
      tree[node] = !upper;
      node = 2 * node + 1 + int'(upper);
    end
    return tree;
  endfunction

  task automatic reset_model();
    for (int slot = 0; slot < ZAM_SLOTS; slot++) begin
      m_state[slot] = ZAM_SLOT_INVALID;
      m_poison[slot] = '0;
      m_stop[slot] = 1'b0;
      m_job[slot] = 1'b0;
      m_in_flight[slot] = 0;
      m_readout_wait[slot] = 1'b0;
      m_fp_issue[slot] = -100;
      m_watched[slot] = 1'b0;
      m_pending[slot] = 1'b0;
      m_pending_recall[slot] = 1'b0;
      m_pending_age[slot] = 0;
      for (int word = 0; word < ZAM_WORDS; word++) begin
        m_flip[slot][word] = '0;
        m_last_issue[slot][word] = -100;
      end
    end
    for (int set = 0; set < ZAM_SETS; set++) m_plru[set] = '0;
  endtask

  // ECC VIEW OF A STORED WORD
  function automatic int flip_weight(logic [71:0] flip);
    return $countones(flip);
  endfunction

  // Data read back from the bank: corrected for one flipped bit, raw for two.
  function automatic logic [63:0] stored_view(int slot, int word);
    if (flip_weight(m_flip[slot][word]) >= 2) return m_mem[slot][word] ^ m_flip[slot][word][63:0];
    return m_mem[slot][word];
  endfunction

  // REFERENCE OPERATIONS
  function automatic logic [63:0] size_mask(int bytes);
    return (bytes >= 8) ? '1 : (64'd1 << (8 * bytes)) - 1;
  endfunction

  function automatic longint sign_extend(logic [63:0] value, int bytes);
    if (bytes >= 8) return longint'(value);
    return longint'(value << (64 - 8 * bytes)) >>> (64 - 8 * bytes);
  endfunction

  function automatic int bytes_of(zam_size_e size);
    return 1 << int'(size);
  endfunction

  typedef struct {
    logic [63:0] lane;
    bit          stores;
    bit          equal;
  } op_result_t;

  // One combined op on a right-aligned lane, from the class table.
  function automatic op_result_t apply_lane(zam_pass_t op, logic [63:0] old_lane);
    op_result_t result;
    int bytes;
    logic [63:0] mask;
    logic [63:0] operand;
    bytes = bytes_of(op.size);
    mask = size_mask(bytes);
    operand = op.combined[63:0] & mask;
    result.lane = old_lane;
    result.stores = 1'b1;
    result.equal = 1'b0;
    unique case (op.op_class)
      ZAM_CL_ADD: result.lane = (old_lane + operand) & mask;
      ZAM_CL_LOGIC: result.lane = ((old_lane & operand) ^ op.combined[127:64]) & mask;
      ZAM_CL_SMAX:
      result.lane = sign_extend(operand, bytes) > sign_extend(old_lane, bytes) ? operand : old_lane;
      ZAM_CL_SMIN:
      result.lane = sign_extend(operand, bytes) < sign_extend(old_lane, bytes) ? operand : old_lane;
      ZAM_CL_UMAX: result.lane = operand > old_lane ? operand : old_lane;
      ZAM_CL_UMIN: result.lane = operand < old_lane ? operand : old_lane;
      ZAM_CL_SWAP: result.lane = operand;
      ZAM_CL_CMP: begin
        result.equal  = old_lane == (op.compare[63:0] & mask);
        result.stores = result.equal;
        if (result.equal) result.lane = operand;
      end
      ZAM_CL_WAIT: begin
        result.equal  = old_lane == (op.compare[63:0] & mask);
        result.stores = 1'b0;
      end
      ZAM_CL_FP:
      result.lane = tb_lb_fp_ref::compute(op.fp_op, op.fp_fmt, old_lane, op.combined[63:0]) & mask;
      default: result.stores = 1'b0;
    endcase
    return result;
  endfunction

  // EXPECTED RESULTS
  typedef struct {
    int             due;
    zam_pass_t      op;
    zam_status_e    status;     // before the watch answer
    zam_value_t     old_value;
    bit             equal;
    bit             stores;
    zam_line_addr_t line;
  } expect_t;

  expect_t expect_q[$];

  typedef struct {
    int             due;
    zam_err_kind_e  kind;
    int             word;
    zam_line_addr_t line;
  } err_expect_t;

  err_expect_t        pass_err_q     [$];
  err_expect_t        readout_err_q  [$];

  // INJECTION MODEL
  bit                 inject_pending;
  logic        [71:0] inject_mask;
  int                 inject_due;

  // Execute a pass on the model in issue order, which is what forwarding must achieve.
  task automatic execute(zam_pass_t op);
    int slot;
    int words;
    bit pair;
    bit poisoned;
    bit ecc;
    expect_t entry;
    logic [63:0] old_word;
    logic [63:0] old_lane;
    op_result_t result;
    int bytes;
    int shift;

    slot = int'(op.slot);
    pair = op.size == ZAM_SIZE_16;
    words = pair ? 2 : 1;
    poisoned = m_poison[slot] != '0;
    ecc = 1'b0;

    // A word read from the bank shows its corruption; a word still in flight
    // is forwarded and does not. A pass on a poisoned line is answered POISON
    // and neither reports nor poisons anything.
    for (int half = 0; half < words; half++) begin
      int word;
      bit forwarded;
      word = int'(op.word) + half;
      forwarded = m_last_issue[slot][word] >= now - LATENCY;
      if (poisoned) begin
        if (!forwarded && flip_weight(m_flip[slot][word]) != 0) poisoned_bad_reads++;
      end else if (!forwarded && flip_weight(m_flip[slot][word]) >= 2) begin
        ecc = 1'b1;
        m_poison[slot][word/4] = 1'b1;
        pass_err_q.push_back('{now + 2, ZAM_ERR_ECC_DOUBLE, word, m_line[slot]});
      end else if (!forwarded && flip_weight(m_flip[slot][word]) == 1) begin
        pass_err_q.push_back('{now + 2, ZAM_ERR_ECC_SINGLE, word, m_line[slot]});
      end
    end

    entry.due = now + LATENCY;
    entry.op = op;
    entry.line = m_line[slot];
    entry.status = poisoned ? ZAM_ST_POISON : ecc ? ZAM_ST_ECC : ZAM_ST_OK;
    entry.old_value = '0;
    entry.equal = 1'b0;
    entry.stores = 1'b0;

    if (entry.status == ZAM_ST_OK) begin
      if (pair) begin
        logic [127:0] old_pair;
        old_pair = {m_mem[slot][op.word+1], m_mem[slot][op.word]};
        entry.old_value = old_pair;
        entry.equal = old_pair == op.compare;
        entry.stores = entry.equal && op.op_class == ZAM_CL_CMP;
        if (entry.stores) begin
          m_mem[slot][op.word]   = op.combined[63:0];
          m_mem[slot][op.word+1] = op.combined[127:64];
        end
      end else begin
        bytes = bytes_of(op.size);
        shift = 8 * int'(op.byte_offset);
        old_word = m_mem[slot][op.word];
        old_lane = (old_word >> shift) & size_mask(bytes);
        result = apply_lane(op, old_lane);
        entry.old_value = {64'd0, old_lane};
        entry.equal = result.equal;
        entry.stores = result.stores;
        m_mem[slot][op.word] = (old_word & ~(size_mask(bytes) << shift)) | (result.lane << shift);
      end

      // Every pass with OK status writes its words back.
      for (int half = 0; half < words; half++) m_flip[slot][int'(op.word)+half] = '0;
      if (inject_pending) begin
        m_flip[slot][op.word] = inject_mask;
        inject_pending = 1'b0;
        inject_due = now + LATENCY + 1;
      end
    end

    if (slot == trace_slot) begin
      $display(
          "TRACE %0d slot %0d word %0d %s size %0d offset %0d operand %h status %s old %h new %h",
          now, slot, op.word, op.op_class.name(), bytes_of(op.size), op.byte_offset, op.combined,
          entry.status.name(), entry.old_value, m_mem[slot][op.word]);
    end
    for (int half = 0; half < words; half++) m_last_issue[slot][int'(op.word)+half] = now;
    if (op.op_class == ZAM_CL_FP) m_fp_issue[slot] = now;
    m_in_flight[slot]++;
    expect_q.push_back(entry);
  endtask

  // PASS GENERATION
  int issue_mode;  // 0 none, 1 random, 2 hot word, 3 store stream
  int issue_percent;
  int hot_slot;
  int hot_word;
  int hot_add_percent;
  int local_percent;
  int local_slots[$];
  int stream_slots[$];
  int stream_next;
  int max_leave_wait;
  bit scripted_valid;
  zam_pass_t scripted;
  bit bubble_history[3];
  int bubble_delay;  // cycles from a bubble to the pass it removes

  function automatic logic [63:0] random_word();
    return {$urandom(), $urandom()};
  endfunction

  function automatic logic [63:0] random_fp(zam_fp_fmt_e fmt);
    logic [63:0] value;
    int ebits;
    int fbits;
    int bias;
    longint exponent;
    ebits = tb_lb_fp_ref::exp_bits(fmt);
    fbits = tb_lb_fp_ref::frac_bits(fmt);
    bias  = (1 << (ebits - 1)) - 1;
    unique case ($urandom_range(
        15
    ))
      0: exponent = 0;
      1: exponent = (1 << ebits) - 1;
      2: exponent = 1;
      default: exponent = longint'(bias - 4 + $urandom_range(8));
    endcase
    value = (64'($urandom_range(1)) << (ebits + fbits)) | (64'(exponent) << fbits) |
        (random_word() & ((64'd1 << fbits) - 1));
    if ($urandom_range(15) == 0) value = value & ~((64'd1 << fbits) - 1);
    return value;
  endfunction

  function automatic zam_class_e random_class(bit allow_fp);
    int pick;
    pick = $urandom_range(allow_fp ? 10 : 9);
    unique case (pick)
      0, 1: return ZAM_CL_ADD;
      2: return ZAM_CL_LOGIC;
      3: return ZAM_CL_SMAX;
      4: return ZAM_CL_SMIN;
      5: return ZAM_CL_UMAX;
      6: return ZAM_CL_UMIN;
      7: return ZAM_CL_SWAP;
      8: return ZAM_CL_CMP;
      9: return ZAM_CL_WAIT;
      default: return ZAM_CL_FP;
    endcase
  endfunction

  // Operands follow the tracker's encoding for each class, right-aligned.
  function automatic zam_pass_t make_pass(int slot, int word, zam_class_e op_class, int bytes);
    zam_pass_t op;
    logic [63:0] mask;
    int offset;
    op = '0;
    op.head = zam_entry_t'($urandom());
    op.members = zam_members_t'({$urandom(), $urandom()});
    op.slot = zam_slot_t'(slot);
    op.op_class = op_class;
    if (op_class == ZAM_CL_FP) begin
      op.fp_fmt = zam_fp_fmt_e'($urandom_range(3));
      op.fp_op = zam_fp_op_e'($urandom_range(2));
      bytes = (op.fp_fmt == ZAM_FP64) ? 8 : (op.fp_fmt == ZAM_FP32) ? 4 : 2;
    end
    if (bytes == 16) begin
      op.op_class = ZAM_CL_CMP;
      word = word & ~1;
    end
    unique case (bytes)
      1: op.size = ZAM_SIZE_1;
      2: op.size = ZAM_SIZE_2;
      4: op.size = ZAM_SIZE_4;
      8: op.size = ZAM_SIZE_8;
      default: op.size = ZAM_SIZE_16;
    endcase
    op.word = 3'(word);
    offset = (bytes >= 8) ? 0 : bytes * $urandom_range(8 / bytes - 1);
    op.byte_offset = 3'(offset);
    mask = size_mask(bytes);

    unique case (op.op_class)
      ZAM_CL_ADD, ZAM_CL_SMAX, ZAM_CL_SMIN, ZAM_CL_UMAX, ZAM_CL_UMIN, ZAM_CL_SWAP: begin
        // A quarter of the operands sit on carry and sign boundaries.
        unique case ($urandom_range(
            7
        ))
          0: op.combined = {64'd0, mask};
          1: op.combined = 128'd1;
          2: op.combined = {64'd0, mask >> 1};
          3: op.combined = {64'd0, (mask >> 1) + 64'd1};
          default: op.combined = {64'd0, random_word() & mask};
        endcase
      end
      ZAM_CL_LOGIC: op.combined = {64'd0, random_word() & mask, random_word() & mask};
      ZAM_CL_FP: op.combined = {64'd0, random_fp(op.fp_fmt)};
      ZAM_CL_WAIT: op.combined = {106'd0, 22'($urandom())};
      default: op.combined = {64'd0, random_word() & mask};
    endcase
    if (bytes == 16) op.combined = {random_word(), random_word()};

    // Half of the compares and waits expect the current value.
    if (op.op_class inside {ZAM_CL_CMP, ZAM_CL_WAIT}) begin
      if (bytes == 16) begin
        op.compare = {random_word(), random_word()};
        if ($urandom_range(1) == 0) op.compare = {m_mem[slot][word+1], m_mem[slot][word]};
      end else begin
        op.compare = {64'd0, random_word() & mask};
        if ($urandom_range(1) == 0) begin
          op.compare = {64'd0, (m_mem[slot][word] >> (8 * offset)) & mask};
        end
      end
    end
    return op;
  endfunction

  function automatic int random_bytes();
    unique case ($urandom_range(
        4
    ))
      0: return 1;
      1: return 2;
      2: return 4;
      default: return 8;
    endcase
  endfunction

  function automatic bit issuable(int slot);
    return m_state[slot] == ZAM_SLOT_VALID && !m_stop[slot]
        && m_fp_issue[slot] < now - (int'(ZAM_FP_ISSUE_GAP) - 1);
  endfunction

  function automatic int pick_random_slot();
    int candidates[$];
    if (local_slots.size() != 0 && $urandom_range(99) < local_percent) begin
      int slot;
      slot = local_slots[$urandom_range(local_slots.size()-1)];
      if (issuable(slot)) return slot;
    end
    for (int slot = 0; slot < ZAM_SLOTS; slot++) if (issuable(slot)) candidates.push_back(slot);
    if (candidates.size() == 0) return -1;
    return candidates[$urandom_range(candidates.size()-1)];
  endfunction

  // Issue follows the tracker rule: no pass arrives bubble_delay cycles after a
  // bubble. The tracker may sample the bubble in the cycle it issues (1) or
  // one cycle later (2); both are run.
  task automatic drive_pass();
    zam_pass_t op;
    bit issue;
    bit blocked;
    issue = 1'b0;
    blocked = bubble_history[bubble_delay-1];
    pass_if.valid = 1'b0;
    pass_if.pass = '0;
    pass_if.pass.slot = zam_slot_t'($urandom());
    pass_if.pass.word = 3'($urandom());
    dir_if.touch_valid = 1'b0;
    dir_if.touch_slot = zam_slot_t'($urandom());

    if (scripted_valid) begin
      scripted_valid = 1'b0;
      if (blocked) begin
        fail("scripted pass blocked by a bubble");
      end else if (!issuable(int'(scripted.slot))) begin
        fail($sformatf(
             "scripted pass on slot %0d not issuable (%s, stop %0b, FP at %0d)",
             scripted.slot,
             m_state[scripted.slot].name(),
             m_stop[scripted.slot],
             m_fp_issue[scripted.slot]
             ));
      end else begin
        op = scripted;
        issue = 1'b1;
      end
    end else if (!blocked && issue_mode != 0 && $urandom_range(99) < issue_percent) begin
      if (issue_mode == 2 && issuable(hot_slot)) begin
        if ($urandom_range(99) < hot_add_percent) begin
          op = make_pass(hot_slot, hot_word, ZAM_CL_ADD, 8);
        end else begin
          op = make_pass(hot_slot, hot_word, random_class(1'b0), random_bytes());
        end
        issue = 1'b1;
      end else if (issue_mode == 3 && stream_next < stream_slots.size()
                 && issuable(stream_slots[stream_next])) begin
        op = make_pass(stream_slots[stream_next], stream_next % ZAM_WORDS, ZAM_CL_ADD, 8);
        issue = 1'b1;
        stream_next++;
      end else if (issue_mode == 1) begin
        int slot;
        slot = pick_random_slot();
        if (slot >= 0) begin
          zam_class_e op_class;
          int bytes;
          op_class = random_class(1'b1);
          bytes = ($urandom_range(9) == 0) ? 16 : random_bytes();
          op = make_pass(slot, $urandom_range(ZAM_WORDS - 1), op_class, bytes);
          issue = 1'b1;
        end
      end
    end

    if (issue) begin
      pass_if.valid = 1'b1;
      pass_if.pass = op;
      dir_if.touch_valid = 1'b1;
      dir_if.touch_slot = op.slot;
      execute(op);
    end
  endtask

  task automatic run_scripted(zam_pass_t op);
    scripted = op;
    scripted_valid = 1'b1;
    cycle();
  endtask

  // FILL ENGINE MODEL
  typedef struct {
    int             slot;
    zam_line_addr_t line;
    bit             refill_only;        // after a recall, the directory already holds the line
    int             phase;              // 0 alloc, 1 readout, 2 words, 3 ready, 4 done
    bit             victim;
    int             readouts_left;
    bit             readout_done_sent;
    bit             filling_sent;
    int             filling_at;
    int             words_pushed;
    int             words_written;
    bit             held_sent;
    int             held_at;
    logic [1:0]     poison;
    int             wait_until;
    logic [63:0]    data[ZAM_WORDS];
  } fill_job_t;

  fill_job_t fill_jobs[$];

  typedef struct {
    int          job_slot;
    zam_slot_t   slot;
    logic [63:0] data;
  } fill_word_t;

  typedef struct {
    int          due;
    zam_slot_t   slot;
    logic [63:0] data;
    bit          poison;
  } readout_expect_t;

  fill_word_t            fill_q               [     ZAM_WORDS] [$];
  zam_slot_t             readout_q            [     ZAM_WORDS] [$];
  zam_line_addr_t        readout_line_q       [     ZAM_WORDS] [$];
  readout_expect_t       readout_exp_q        [     ZAM_WORDS] [$];
  readout_expect_t       recall_exp_q         [     ZAM_WORDS] [$];
  int                    fill_wait            [     ZAM_WORDS];
  int                    read_wait            [     ZAM_WORDS];
  int                    recall_wait          [     ZAM_WORDS];
  int                    max_fill_wait;
  int                    max_read_wait;
  int                    max_recall_wait;
  int                    fill_percent;
  int                    poison_percent;
  bit                    held_in_pairs;
  int                    held_pairs;

  // Residency events of this cycle, applied to the model after the checks.
  bit                    ev_alloc;
  int                    ev_alloc_slot;
  zam_line_addr_t        ev_alloc_line;
  bit                    ev_filling;
  int                    ev_filling_slot;
  bit                    ev_held              [ZAM_FILL_LANES];
  int                    ev_held_slot         [ZAM_FILL_LANES];
  logic            [1:0] ev_held_poison       [ZAM_FILL_LANES];
  bit                    held_last            [ZAM_FILL_LANES];  // written a cycle late
  int                    held_last_slot       [ZAM_FILL_LANES];
  logic            [1:0] held_last_poison     [ZAM_FILL_LANES];
  bit                    ev_ready;
  int                    ev_ready_slot;
  bit                    ev_readout_done;
  int                    ev_readout_done_slot;
  bit                    ev_drain;
  int                    ev_drain_slot;
  bit                    ev_release;
  int                    ev_release_slot;
  bit                    ev_release_refill;

  function automatic bit line_present(zam_line_addr_t line);
    for (int slot = 0; slot < ZAM_SLOTS; slot++) begin
      if (m_state[slot] != ZAM_SLOT_INVALID && m_line[slot] == line) return 1'b1;
    end
    foreach (fill_jobs[index]) if (fill_jobs[index].line == line) return 1'b1;
    return 1'b0;
  endfunction

  function automatic zam_line_addr_t new_line_for(int slot);
    zam_line_addr_t line;
    do begin
      line = zam_line_addr_t'({$urandom(), $urandom()});
      line[ZAM_SET_W-1:0] = ZAM_SET_W'(set_of_slot(slot));
    end while (line_present(
        line
    ));
    return line;
  endfunction

  task automatic start_fill(int slot, bit refill_only);
    fill_job_t job;
    if (slot < 0) begin
      fail("no slot left for a fill");
      return;
    end
    job.slot = slot;
    job.line = refill_only ? m_line[slot] : new_line_for(slot);
    job.refill_only = refill_only;
    job.phase = refill_only ? 2 : 0;
    job.victim = 1'b0;
    job.readouts_left = 0;
    job.readout_done_sent = 1'b1;
    job.filling_sent = 1'b0;
    job.filling_at = 0;
    job.words_pushed = 0;
    job.words_written = 0;
    job.held_sent = 1'b0;
    job.held_at = 0;
    job.poison = ($urandom_range(99) < poison_percent) ? 2'($urandom_range(1, 3)) : 2'b00;
    job.wait_until = now + $urandom_range(3);
    for (int word = 0; word < ZAM_WORDS; word++) job.data[word] = random_word();
    m_stop[slot] = 1'b1;
    m_job[slot]  = 1'b1;
    fill_jobs.push_back(job);
  endtask

  // One event of each kind per cycle, as on the residency port, except held
  // reports, which come one per fill lane.
  task automatic step_fill_jobs();
    bit alloc_taken;
    bit filling_taken;
    bit ready_taken;
    bit done_taken;
    int held_candidates [$];
    int held_lane_first;
    alloc_taken = 1'b0;
    filling_taken = 1'b0;
    ready_taken = 1'b0;
    done_taken = 1'b0;

    foreach (fill_jobs[index]) begin
      int slot;
      slot = fill_jobs[index].slot;
      if (now < fill_jobs[index].wait_until) continue;

      unique case (fill_jobs[index].phase)
        0: begin
          if (!alloc_taken && m_in_flight[slot] == 0) begin
            alloc_taken = 1'b1;
            ev_alloc = 1'b1;
            ev_alloc_slot = slot;
            ev_alloc_line = fill_jobs[index].line;
            fill_jobs[index].victim = m_state[slot] != ZAM_SLOT_INVALID;
            fill_jobs[index].phase = 1;
            fill_jobs[index].wait_until = now + 1 + $urandom_range(2);
            if (fill_jobs[index].victim) begin
              fill_jobs[index].readouts_left = ZAM_WORDS;
              fill_jobs[index].readout_done_sent = 1'b0;
              for (int word = 0; word < ZAM_WORDS; word++) begin
                readout_q[word].push_back(zam_slot_t'(slot));
                readout_line_q[word].push_back(m_line[slot]);
              end
            end
          end
        end
        default: begin
          // Readout completion
          if (!fill_jobs[index].readout_done_sent && fill_jobs[index].readouts_left == 0
              && !done_taken && $urandom_range(
                  3
              ) == 0) begin
            done_taken = 1'b1;
            ev_readout_done = 1'b1;
            ev_readout_done_slot = slot;
            fill_jobs[index].readout_done_sent = 1'b1;
          end
          // MSHR takes the slot
          if (!fill_jobs[index].filling_sent && !filling_taken && $urandom_range(1) == 0) begin
            filling_taken = 1'b1;
            ev_filling = 1'b1;
            ev_filling_slot = slot;
            fill_jobs[index].filling_sent = 1'b1;
            fill_jobs[index].filling_at = now;
          end
          // Fill words, possibly ahead of the readout
          if (fill_jobs[index].filling_sent && fill_jobs[index].words_pushed < ZAM_WORDS
              && $urandom_range(
                  99
              ) < fill_percent) begin
            int word;
            word = fill_jobs[index].words_pushed;
            fill_q[word].push_back('{slot, zam_slot_t'(slot), fill_jobs[index].data[word]});
            fill_jobs[index].words_pushed++;
          end
          // Last beat accepted, at the earliest in the cycle after the MSHR took the slot
          if (fill_jobs[index].filling_sent && fill_jobs[index].filling_at < now
              && !fill_jobs[index].held_sent && (held_in_pairs || $urandom_range(
                  3
              ) == 0)) begin
            held_candidates.push_back(index);
          end
          // All words in the banks, at the earliest two cycles after the held report
          if (fill_jobs[index].held_sent && now - fill_jobs[index].held_at >= 2
              && fill_jobs[index].words_written == ZAM_WORDS
              && fill_jobs[index].readout_done_sent && !ready_taken) begin
            ready_taken = 1'b1;
            ev_ready = 1'b1;
            ev_ready_slot = slot;
            fill_jobs[index].phase = 4;
          end
        end
      endcase
    end

    // Two fills can complete in one cycle, on the two lanes in either order.
    held_candidates.shuffle();
    if (held_in_pairs && held_candidates.size() < 2) held_candidates.delete();
    for (int rank = 0; rank < held_candidates.size() && rank < ZAM_FILL_LANES; rank++) begin
      int index;
      int lane;
      index = held_candidates[rank];
      lane  = (rank == 0) ? $urandom_range(1) : 1 - held_lane_first;
      if (rank == 0) held_lane_first = lane;
      ev_held[lane] = 1'b1;
      ev_held_slot[lane] = fill_jobs[index].slot;
      ev_held_poison[lane] = fill_jobs[index].poison;
      fill_jobs[index].held_sent = 1'b1;
      fill_jobs[index].held_at = now;
    end
    if (held_candidates.size() >= 2) held_pairs++;
  endtask

  // RECALL ENGINE MODEL
  typedef struct {
    int slot;
    int phase;  // 0 drain, 1 wait passes, 2 readout, 3 release, 4 done
    logic [ZAM_WORDS-1:0] read_left;
    int data_left;
    bit refill;
    int wait_until;
  } recall_job_t;

  recall_job_t recall_jobs[$];
  zam_slot_t recall_slot_now;
  bit recall_reading;

  task automatic start_recall(int slot, bit refill);
    recall_job_t job;
    job.slot = slot;
    job.phase = 0;
    job.read_left = '1;
    job.data_left = ZAM_WORDS;
    job.refill = refill;
    job.wait_until = now;
    m_stop[slot] = 1'b1;
    m_job[slot] = 1'b1;
    recall_jobs.push_back(job);
  endtask

  task automatic step_recall_jobs();
    bit drain_taken;
    bit release_taken;
    drain_taken = 1'b0;
    release_taken = 1'b0;
    recall_if.read_valid = '0;
    recall_if.read_slot = '0;
    recall_if.read_line_addr = '0;
    foreach (recall_jobs[index]) begin
      int slot;
      slot = recall_jobs[index].slot;
      if (now < recall_jobs[index].wait_until) continue;
      unique case (recall_jobs[index].phase)
        0: begin
          if (!drain_taken) begin
            drain_taken = 1'b1;
            ev_drain = 1'b1;
            ev_drain_slot = slot;
            recall_jobs[index].phase = 1;
          end
        end
        1: begin
          if (m_in_flight[slot] == 0 && !recall_reading) recall_jobs[index].phase = 2;
        end
        2: begin
          // One readout at a time on the recall port, all banks together.
          if (!recall_reading || recall_slot_now == zam_slot_t'(slot)) begin
            recall_reading = 1'b1;
            recall_slot_now = zam_slot_t'(slot);
            recall_if.read_valid = recall_jobs[index].read_left;
            for (int word = 0; word < ZAM_WORDS; word++) begin
              recall_if.read_slot[word] = zam_slot_t'(slot);
              recall_if.read_line_addr[word] = m_line[slot];
            end
          end
          if (recall_jobs[index].data_left == 0) begin
            recall_reading = 1'b0;
            recall_jobs[index].phase = 3;
            recall_jobs[index].wait_until = now + $urandom_range(4);
          end
        end
        3: begin
          if (!release_taken) begin
            release_taken = 1'b1;
            ev_release = 1'b1;
            ev_release_slot = slot;
            ev_release_refill = recall_jobs[index].refill;
            recall_jobs[index].phase = 4;
          end
        end
        default: ;
      endcase
    end
  endtask

  // BANK PORT DRIVERS
  task automatic drive_banks();
    for (int word = 0; word < ZAM_WORDS; word++) begin
      bank_if.fill_valid[word] = fill_q[word].size() != 0;
      bank_if.fill_slot[word] = (fill_q[word].size() != 0) ? fill_q[word][0].slot
                                                           : zam_slot_t'($urandom());
      bank_if.fill_data[word] = (fill_q[word].size() != 0) ? fill_q[word][0].data : random_word();
      bank_if.read_valid[word] = readout_q[word].size() != 0;
      bank_if.read_slot[word] = (readout_q[word].size() != 0) ? readout_q[word][0]
                                                              : zam_slot_t'($urandom());
      bank_if.read_line_addr[word] = (readout_line_q[word].size() != 0) ? readout_line_q[word][0]
          : zam_line_addr_t'({$urandom(), $urandom()});
    end
    recall_if.fill_valid = '0;
    recall_if.fill_slot  = '0;
    recall_if.fill_data  = '0;

    // No recall forces a slot in this testbench, so no forced word asks for a bubble.
    bank_if.forced_read_wait = 1'b0;
    bank_if.forced_fill_wait = 1'b0;
    recall_if.forced_read_wait = 1'b0;
    recall_if.forced_fill_wait = 1'b0;
  endtask

  // LOOKUP
  // The directory looks up the address it registered from the next-head
  // port at the last edge, which the port still holds, and the head valid
  // bit only enables the copy check.
  task automatic drive_lookup();
    zam_line_addr_t line;
    int slot;
    slot = $urandom_range(ZAM_SLOTS - 1);
    if ($urandom_range(3) != 0 && m_state[slot] != ZAM_SLOT_INVALID) begin
      line = m_line[slot];
    end else begin
      line = zam_line_addr_t'({$urandom(), $urandom()});
    end
    dir_if.lookup_line_addr = dir_if.lookup_line_addr_next;
    dir_if.lookup_valid = $urandom_range(7) != 0;
    dir_if.lookup_line_addr_next = line;
  endtask

  task automatic check_lookup();
    bit hit;
    int hit_slot;
    zam_line_addr_t line;
    line = dir_if.lookup_line_addr;
    hit = 1'b0;
    hit_slot = 0;
    for (int way = 0; way < ZAM_WAYS; way++) begin
      int slot;
      slot = int'(zam_set_of(line)) * ZAM_WAYS + way;
      if (m_state[slot] != ZAM_SLOT_INVALID && m_line[slot] == line) begin
        hit = 1'b1;
        hit_slot = slot;
      end
    end
    if (dir_if.lookup_hit !== hit || (hit && int'(dir_if.lookup_slot) != hit_slot)) begin
      fail($sformatf(
           "lookup %h hit %b slot %0d, model %b slot %0d",
           line,
           dir_if.lookup_hit,
           dir_if.lookup_slot,
           hit,
           hit_slot
           ));
    end
  endtask

  // CYCLE
  // Inputs change after the falling edge, outputs are checked 1 ns later and
  // the model takes this cycle's events after the checks.
  task automatic clear_events();
    ev_alloc = 1'b0;
    ev_filling = 1'b0;
    ev_held = '{default: 1'b0};
    ev_ready = 1'b0;
    ev_readout_done = 1'b0;
    ev_drain = 1'b0;
    ev_release = 1'b0;
  endtask

  task automatic drive_residency();
    dir_if.alloc_valid = ev_alloc;
    dir_if.alloc_slot = zam_slot_t'(ev_alloc_slot);
    dir_if.alloc_line_addr = ev_alloc_line;
    res_if.filling_valid = ev_filling;
    res_if.filling_slot = zam_slot_t'(ev_filling_slot);
    for (int lane = 0; lane < ZAM_FILL_LANES; lane++) begin
      res_if.held_valid[lane]  = ev_held[lane];
      res_if.held_slot[lane]   = zam_slot_t'(ev_held_slot[lane]);
      // poison of last cycle's report, changing bits when there was none
      res_if.held_poison[lane] = held_last[lane] ? held_last_poison[lane] : 2'(now + lane);
    end
    res_if.ready_valid = ev_ready;
    res_if.ready_slot = zam_slot_t'(ev_ready_slot);
    res_if.readout_done_valid = ev_readout_done;
    res_if.readout_done_slot = zam_slot_t'(ev_readout_done_slot);
    res_if.drain_valid = ev_drain;
    res_if.drain_slot = zam_slot_t'(ev_drain_slot);
    res_if.release_valid = ev_release;
    res_if.release_slot = zam_slot_t'(ev_release_slot);
    res_if.release_refill = ev_release_refill;
  endtask

  task automatic check_state();
    for (int slot = 0; slot < ZAM_SLOTS; slot++) begin
      if (dir_if.state[slot] !== m_state[slot]) begin
        fail($sformatf(
             "slot %0d state %s, model %s", slot, dir_if.state[slot].name(), m_state[slot].name()));
      end
      if (m_in_flight[slot] == 0 && dir_if.poison[slot] !== m_poison[slot]
          && m_state[slot] != ZAM_SLOT_INVALID) begin
        fail($sformatf("slot %0d poison %b, model %b", slot, dir_if.poison[slot], m_poison[slot]));
      end
      if (m_state[slot] != ZAM_SLOT_INVALID && dir_if.tag[slot] !== zam_tag_of(m_line[slot])) begin
        fail($sformatf("slot %0d tag", slot));
      end
    end
    for (int set = 0; set < ZAM_SETS; set++) begin
      if (dir_if.plru[set] !== m_plru[set]) begin
        fail($sformatf("set %0d plru %b, model %b", set, dir_if.plru[set], m_plru[set]));
      end
    end
  endtask

  task automatic check_result();
    expect_t entry;
    zam_status_e status;
    bit want_write_wake;
    bit want_arm;

    want_write_wake = 1'b0;
    want_arm = 1'b0;
    if (expect_q.size() != 0 && expect_q[0].due < now) begin
      fail("result missing");
      void'(expect_q.pop_front());
    end

    if (!result_if.valid) begin
      if (watch_if.arm_valid) fail("arm without a pass");
      return;
    end
    if (expect_q.size() == 0 || expect_q[0].due != now) begin
      fail("unexpected result");
      return;
    end
    entry = expect_q.pop_front();
    m_in_flight[entry.op.slot]--;
    status = entry.status;

    if (status == ZAM_ST_OK && entry.op.op_class == ZAM_CL_WAIT) begin
      want_arm = entry.equal;
      if (!(entry.equal && armed_bit)) status = ZAM_ST_NOT_ARMED;
    end
    if (status == ZAM_ST_OK && entry.stores && m_watched[entry.op.slot]) want_write_wake = 1'b1;

    if (result_if.result.status !== status) begin
      fail($sformatf(
           "slot %0d word %0d %s status %s, model %s",
           entry.op.slot,
           entry.op.word,
           entry.op.op_class.name(),
           result_if.result.status.name(),
           status.name()
           ));
    end
    if (result_if.result.head !== entry.op.head || result_if.result.members !== entry.op.members)
    begin
      fail("result head or members");
    end
    if (status inside {ZAM_ST_OK, ZAM_ST_NOT_ARMED}) begin
      if (result_if.result.old_value !== entry.old_value) begin
        fail($sformatf(
             "slot %0d word %0d %s size %0d offset %0d old %h, model %h",
             entry.op.slot,
             entry.op.word,
             entry.op.op_class.name(),
             bytes_of(
                 entry.op.size
             ),
             entry.op.byte_offset,
             result_if.result.old_value,
             entry.old_value
             ));
      end
      if (entry.op.op_class inside {ZAM_CL_CMP, ZAM_CL_WAIT}
          && result_if.result.compare_equal !== entry.equal) begin
        fail("compare equal");
      end
    end

    // Watch arm
    if (watch_if.arm_valid !== want_arm) begin
      fail($sformatf("arm %b, model %b", watch_if.arm_valid, want_arm));
    end else if (want_arm) begin
      if (watch_if.arm.entry !== entry.op.head || watch_if.arm.slot !== entry.op.slot
          || watch_if.arm.line_addr !== entry.line
          || {watch_if.arm.src_id, watch_if.arm.txn_id} !== entry.op.combined[21:0]) begin
        fail("arm payload");
      end
      if (armed_bit) m_watched[entry.op.slot] = 1'b1;
    end

    // Write wake
    if (want_write_wake) begin
      if (!(watch_if.wake_valid && watch_if.wake_reason == ZAM_WAKE_WRITE
            && watch_if.wake_slot == entry.op.slot)) begin
        fail($sformatf("missing write wake on slot %0d", entry.op.slot));
      end
      m_watched[entry.op.slot] = 1'b0;
    end else if (watch_if.wake_valid && watch_if.wake_reason == ZAM_WAKE_WRITE) begin
      fail("write wake without a watcher");
    end

  endtask

  task automatic check_leave_wake();
    if (result_if.valid === 1'b0 && watch_if.wake_valid === 1'b1
        && watch_if.wake_reason == ZAM_WAKE_WRITE) begin
      fail("write wake without a pass");
    end
    if (watch_if.wake_valid && watch_if.wake_reason != ZAM_WAKE_WRITE) begin
      int slot;
      slot = int'(watch_if.wake_slot);
      if (!m_pending[slot] || !m_watched[slot]) begin
        fail($sformatf("leave wake on slot %0d not owed", slot));
      end else if ((watch_if.wake_reason == ZAM_WAKE_RECALL) != m_pending_recall[slot]) begin
        fail($sformatf("leave wake reason %s on slot %0d", watch_if.wake_reason.name(), slot));
      end else if (m_in_flight[slot] != 0) begin
        fail($sformatf("leave wake on slot %0d with passes in flight", slot));
      end
      if (m_pending_age[slot] > max_leave_wait) max_leave_wait = m_pending_age[slot];
      m_pending[slot] = 1'b0;
      m_watched[slot] = 1'b0;
    end
    for (int slot = 0; slot < ZAM_SLOTS; slot++) begin
      if (m_pending[slot] && m_in_flight[slot] == 0) begin
        if (!m_watched[slot]) begin
          m_pending[slot] = 1'b0;
        end else if (++m_pending_age[slot] > WAKE_WAIT_LIMIT) begin
          fail($sformatf("leave wake on slot %0d overdue", slot));
          m_pending_age[slot] = -1000;
        end
      end else begin
        m_pending_age[slot] = 0;
      end
    end
  endtask

  // Every corrupted word read out is reported with the line it held.
  task automatic expect_readout_error(int slot, int word, zam_line_addr_t line);
    if (flip_weight(m_flip[slot][word]) >= 2) begin
      readout_err_q.push_back('{now + 2, ZAM_ERR_ECC_DOUBLE, word, line});
    end else if (flip_weight(m_flip[slot][word]) == 1) begin
      readout_err_q.push_back('{now + 2, ZAM_ERR_ECC_SINGLE, word, line});
    end
  endtask

  task automatic check_errors();
    err_expect_t want[ZAM_WORDS];
    bit have[ZAM_WORDS];
    bit readout_double[ZAM_WORDS];
    int reports;
    have = '{default: 1'b0};
    readout_double = '{default: 1'b0};
    while (pass_err_q.size() != 0 && pass_err_q[0].due < now) begin
      fail("pass error report missing");
      void'(pass_err_q.pop_front());
    end
    while (readout_err_q.size() != 0 && readout_err_q[0].due < now) begin
      fail("readout error report missing");
      void'(readout_err_q.pop_front());
    end
    while (pass_err_q.size() != 0 && pass_err_q[0].due == now) begin
      err_expect_t item;
      item = pass_err_q.pop_front();
      if (have[item.word]) fail($sformatf("model reads bank %0d twice", item.word));
      want[item.word] = item;
      have[item.word] = 1'b1;
    end
    while (readout_err_q.size() != 0 && readout_err_q[0].due == now) begin
      err_expect_t item;
      item = readout_err_q.pop_front();
      if (have[item.word]) fail($sformatf("model reads bank %0d twice", item.word));
      want[item.word] = item;
      have[item.word] = 1'b1;
      readout_double[item.word] = item.kind == ZAM_ERR_ECC_DOUBLE;
    end

    reports = 0;
    for (int bank = 0; bank < ZAM_WORDS; bank++) begin
      if (err_valid[bank] !== have[bank]) begin
        fail($sformatf("error report on bank %0d %b, model %b", bank, err_valid[bank], have[bank]));
      end else if (have[bank]) begin
        reports++;
        if (err[bank].kind !== want[bank].kind || int'(err[bank].word) != bank) begin
          fail($sformatf(
               "error report %s word %0d, model %s word %0d",
               err[bank].kind.name(),
               err[bank].word,
               want[bank].kind.name(),
               bank
               ));
        end
        if (err[bank].line_addr !== want[bank].line) begin
          fail($sformatf(
               "error line %h on bank %0d, model %h", err[bank].line_addr, bank, want[bank].line));
        end
        if (readout_double[bank]) readout_doubles++;
      end
    end
    if (reports >= 2) multi_report_cycles++;
  endtask

  task automatic check_banks();
    for (int word = 0; word < ZAM_WORDS; word++) begin
      // Fill words
      if (bank_if.fill_valid[word]) begin
        int slot;
        slot = int'(bank_if.fill_slot[word]);
        if (bank_if.fill_ready[word]) begin
          if (m_readout_wait[slot])
            fail($sformatf("fill word %0d before readout of %0d", word, slot));
          m_mem[slot][word]  = bank_if.fill_data[word];
          m_flip[slot][word] = '0;
          foreach (fill_jobs[index]) begin
            if (fill_jobs[index].slot == slot && fill_jobs[index].phase != 4) begin
              fill_jobs[index].words_written++;
            end
          end
          void'(fill_q[word].pop_front());
          fill_wait[word] = 0;
        end else if (!m_readout_wait[slot]) begin
          fill_wait[word]++;
          if (fill_wait[word] > max_fill_wait) max_fill_wait = fill_wait[word];
          if (fill_wait[word] == FILL_WAIT_LIMIT) fail($sformatf("fill word %0d starved", word));
        end
      end

      // Recall readouts come first
      if (recall_if.read_valid[word]) begin
        if (recall_if.read_ready[word]) begin
          int slot;
          slot = int'(recall_if.read_slot[word]);
          recall_exp_q[word].push_back('{now + 2, zam_slot_t'(slot), stored_view(slot, word),
                                       flip_weight(m_flip[slot][word]) >= 2});
          expect_readout_error(slot, word, m_line[slot]);
          foreach (recall_jobs[index]) begin
            if (recall_jobs[index].slot == slot && recall_jobs[index].phase == 2) begin
              recall_jobs[index].read_left[word] = 1'b0;
            end
          end
          recall_wait[word] = 0;
          if (bank_if.read_ready[word]) fail("fill engine readout granted with a recall readout");
        end else begin
          recall_wait[word]++;
          if (recall_wait[word] > max_recall_wait) max_recall_wait = recall_wait[word];
          if (recall_wait[word] == RECALL_WAIT_LIMIT)
            fail($sformatf("recall read %0d starved", word));
        end
      end

      // Victim readouts
      if (bank_if.read_valid[word]) begin
        if (bank_if.read_ready[word]) begin
          int slot;
          slot = int'(bank_if.read_slot[word]);
          readout_exp_q[word].push_back('{now + 2, zam_slot_t'(slot), stored_view(slot, word),
                                        flip_weight(m_flip[slot][word]) >= 2});
          expect_readout_error(slot, word, readout_line_q[word][0]);
          void'(readout_q[word].pop_front());
          void'(readout_line_q[word].pop_front());
          read_wait[word] = 0;
        end else begin
          read_wait[word]++;
          if (read_wait[word] > max_read_wait) max_read_wait = read_wait[word];
          if (read_wait[word] == READ_WAIT_LIMIT) fail($sformatf("readout %0d starved", word));
        end
      end

      // Readout data
      if (bank_if.data_valid[word]) begin
        if (readout_exp_q[word].size() == 0 || readout_exp_q[word][0].due != now) begin
          fail($sformatf("unexpected readout data on bank %0d", word));
        end else begin
          readout_expect_t want;
          want = readout_exp_q[word].pop_front();
          if (bank_if.data_slot[word] !== want.slot || bank_if.data[word] !== want.data
              || bank_if.data_poison[word] !== want.poison) begin
            fail($sformatf(
                 "readout bank %0d slot %0d data %h poison %b, model slot %0d %h %b",
                 word,
                 bank_if.data_slot[word],
                 bank_if.data[word],
                 bank_if.data_poison[word],
                 want.slot,
                 want.data,
                 want.poison
                 ));
          end
          foreach (fill_jobs[index]) begin
            if (fill_jobs[index].slot == int'(want.slot) && fill_jobs[index].phase == 1) begin
              fill_jobs[index].readouts_left--;
            end
          end
        end
      end else if (readout_exp_q[word].size() != 0 && readout_exp_q[word][0].due <= now) begin
        fail($sformatf("readout data missing on bank %0d", word));
        void'(readout_exp_q[word].pop_front());
      end

      if (recall_if.data_valid[word]) begin
        if (recall_exp_q[word].size() == 0 || recall_exp_q[word][0].due != now) begin
          fail($sformatf("unexpected recall data on bank %0d", word));
        end else begin
          readout_expect_t want;
          want = recall_exp_q[word].pop_front();
          if (recall_if.data_slot[word] !== want.slot || recall_if.data[word] !== want.data
              || recall_if.data_poison[word] !== want.poison) begin
            fail($sformatf(
                 "recall bank %0d data %h poison %b, model %h %b",
                 word,
                 recall_if.data[word],
                 recall_if.data_poison[word],
                 want.data,
                 want.poison
                 ));
          end
          foreach (recall_jobs[index]) begin
            if (recall_jobs[index].slot == int'(want.slot) && recall_jobs[index].phase == 2) begin
              recall_jobs[index].data_left--;
            end
          end
        end
      end else if (recall_exp_q[word].size() != 0 && recall_exp_q[word][0].due <= now) begin
        fail($sformatf("recall data missing on bank %0d", word));
        void'(recall_exp_q[word].pop_front());
      end

      if (recall_if.fill_ready[word] !== 1'b0) fail("recall port offers a fill");
    end
  endtask

  task automatic check_inject();
    if (inject_done !== (inject_due == now)) begin
      fail($sformatf("inject done %b, model due %0d", inject_done, inject_due));
    end
    // The CSR drops the request a little after the done pulse.
    if (now == inject_due + 2) ctrl.inject_valid = 1'b0;
  endtask

  // Apply this cycle's residency events to the model.
  task automatic apply_events();
    if (ev_alloc) begin
      int slot;
      slot = ev_alloc_slot;
      if (m_state[slot] != ZAM_SLOT_INVALID) begin
        m_pending[slot] = 1'b1;
        m_pending_recall[slot] = 1'b0;
      end
      m_readout_wait[slot] = m_state[slot] != ZAM_SLOT_INVALID;
      m_state[slot] = ZAM_SLOT_NEED_FILL;
      m_line[slot] = ev_alloc_line;
      m_poison[slot] = '0;
      m_plru[set_of_slot(slot)] = plru_touch(m_plru[set_of_slot(slot)], slot % ZAM_WAYS);
    end
    if (pass_if.valid) begin
      int slot;
      slot = int'(pass_if.pass.slot);
      m_plru[set_of_slot(slot)] = plru_touch(m_plru[set_of_slot(slot)], slot % ZAM_WAYS);
    end
    if (ev_readout_done) m_readout_wait[ev_readout_done_slot] = 1'b0;
    if (ev_filling) m_state[ev_filling_slot] = ZAM_SLOT_FILLING;
    for (int lane = 0; lane < ZAM_FILL_LANES; lane++) begin
      if (held_last[lane]) m_poison[held_last_slot[lane]] = held_last_poison[lane];
      held_last[lane] = ev_held[lane];
      held_last_slot[lane] = ev_held_slot[lane];
      held_last_poison[lane] = ev_held_poison[lane];
    end
    if (ev_ready) begin
      m_state[ev_ready_slot] = ZAM_SLOT_VALID;
      m_stop[ev_ready_slot]  = 1'b0;
      m_job[ev_ready_slot]   = 1'b0;
    end
    if (ev_drain) begin
      m_state[ev_drain_slot] = ZAM_SLOT_DRAINING;
      m_pending[ev_drain_slot] = 1'b1;
      m_pending_recall[ev_drain_slot] = 1'b1;
    end
    if (ev_release) begin
      int slot;
      slot = ev_release_slot;
      m_state[slot] = ev_release_refill ? ZAM_SLOT_NEED_FILL : ZAM_SLOT_INVALID;
      m_poison[slot] = '0;
      m_readout_wait[slot] = 1'b0;
      m_job[slot] = 1'b0;
      if (ev_release_refill) begin
        start_fill(slot, 1'b1);
      end else begin
        m_stop[slot] = 1'b0;
      end
    end
  endtask

  task automatic retire_jobs();
    for (int index = fill_jobs.size() - 1; index >= 0; index--) begin
      if (fill_jobs[index].phase == 4) fill_jobs.delete(index);
    end
    for (int index = recall_jobs.size() - 1; index >= 0; index--) begin
      if (recall_jobs[index].phase == 4) recall_jobs.delete(index);
    end
  endtask

  task automatic do_cycle();
    clear_events();
    armed_bit = $urandom_range(9) != 0;
    step_fill_jobs();
    step_recall_jobs();
    drive_residency();
    drive_banks();
    drive_lookup();
    drive_pass();
    #1;
    check_state();
    check_lookup();
    check_leave_wake();
    check_result();
    check_banks();
    check_errors();
    check_inject();
    apply_events();
    retire_jobs();
    bubble_history[2] = bubble_history[1];
    bubble_history[1] = bubble_history[0];
    bubble_history[0] = pass_if.bubble;
    now++;
  endtask

  // One process runs every cycle, and the test sequences wait on its tick.
  // A reset requested by a sequence is applied here too, so that the cycle
  // in which reset ends already carries traffic.
  event tick;
  int   reset_left;
  bit   reset_first;
  bit   fill_after_reset;

  always @(negedge clk) begin
    if (reset_left > 0) hold_reset();
    if (reset_left == 0) do_cycle();
    ->tick;
  end

  task automatic cycle();
    @(tick);
  endtask

  task automatic apply_reset(int cycles);
    reset_left  = cycles;
    reset_first = 1'b1;
    do @(tick); while (reset_left != 0);
  endtask

  task automatic idle(int cycles);
    repeat (cycles) cycle();
  endtask

  function automatic bit quiet();
    if (fill_jobs.size() != 0 || recall_jobs.size() != 0 || expect_q.size() != 0) return 1'b0;
    for (int word = 0; word < ZAM_WORDS; word++) begin
      if (fill_q[word].size() != 0 || readout_q[word].size() != 0) return 1'b0;
    end
    return 1'b1;
  endfunction

  // Stop issue and let every job and pass finish.
  task automatic drain(int limit);
    int saved_mode;
    saved_mode = issue_mode;
    issue_mode = 0;
    for (int step = 0; step < limit && !quiet(); step++) cycle();
    if (!quiet()) fail("traffic did not drain");
    idle(WAKE_WAIT_LIMIT + 4);
    for (int slot = 0; slot < ZAM_SLOTS; slot++) begin
      if (m_pending[slot] && m_watched[slot]) fail($sformatf("leave wake on slot %0d lost", slot));
    end
    issue_mode = saved_mode;
  endtask

  // RESET
  // Outputs are checked low while reset is held, and the model starts empty.
  task automatic hold_reset();
    rst_n = 1'b0;
    clear_events();
    drive_residency();
    pass_if.valid = 1'b0;
    dir_if.touch_valid = 1'b0;
    bank_if.fill_valid = '0;
    bank_if.read_valid = '0;
    recall_if.read_valid = '0;
    ctrl = '0;
    #1;
    if (bank_if.fill_ready !== '0 || bank_if.read_ready !== '0 || recall_if.read_ready !== '0) begin
      fail("ready during reset");
    end
    if (!reset_first && (result_if.valid !== 1'b0 || pass_if.bubble !== 1'b0
                         || bank_if.data_valid !== '0 || watch_if.wake_valid !== 1'b0
                         || inject_done !== 1'b0 || err_valid !== '0)) begin
      fail("valid output during reset");
    end
    reset_first = 1'b0;
    reset_left--;
    now++;
    if (reset_left == 0) begin
      rst_n = 1'b1;
      reset_model();
      held_last = '{default: 1'b0};
      expect_q.delete();
      pass_err_q.delete();
      readout_err_q.delete();
      fill_jobs.delete();
      recall_jobs.delete();
      recall_reading = 1'b0;
      inject_pending = 1'b0;
      inject_due = -1;
      for (int word = 0; word < ZAM_WORDS; word++) begin
        fill_q[word].delete();
        readout_q[word].delete();
        readout_line_q[word].delete();
        readout_exp_q[word].delete();
        recall_exp_q[word].delete();
        fill_wait[word]   = 0;
        read_wait[word]   = 0;
        recall_wait[word] = 0;
      end
      bubble_history = '{default: 1'b0};
      // An allocation in the first cycle after reset.
      if (fill_after_reset) begin
        start_fill($urandom_range(ZAM_SLOTS - 1), 1'b0);
        fill_jobs[0].wait_until = now;
      end
    end
  endtask

  // Fill a number of invalid slots spread over every set and wait for them.
  task automatic fill_slots(int count);
    int started;
    started = 0;
    for (int slot = 0; slot < ZAM_SLOTS && started < count; slot += 3) begin
      if (m_state[slot] == ZAM_SLOT_INVALID && !m_job[slot]) begin
        start_fill(slot, 1'b0);
        started++;
      end
    end
    drain(2000);
  endtask

  function automatic int find_valid_slot(int avoid);
    int candidates[$];
    for (int slot = 0; slot < ZAM_SLOTS; slot++) begin
      if (slot != avoid && m_state[slot] == ZAM_SLOT_VALID && !m_job[slot]
          && m_poison[slot] == '0) begin
        candidates.push_back(slot);
      end
    end
    if (candidates.size() == 0) return -1;
    return candidates[$urandom_range(candidates.size()-1)];
  endfunction

  // DIRECTED SEQUENCES
  task automatic distance_sweep();
    for (int distance = 1; distance <= 8; distance++) begin
      for (int rep = 0; rep < 40; rep++) begin
        int slot;
        int word;
        int other;
        zam_pass_t first;
        zam_pass_t second;
        slot  = find_valid_slot(-1);
        other = find_valid_slot(slot);
        word  = $urandom_range(ZAM_WORDS - 1);
        first = make_pass(slot, word, random_class(1'b0), random_bytes());
        run_scripted(first);
        for (int gap = 1; gap < distance; gap++) begin
          // Fill the gap with passes to another line half of the time.
          if ($urandom_range(1) == 0) begin
            run_scripted(make_pass(
                         other, $urandom_range(ZAM_WORDS - 1), random_class(1'b0), random_bytes()));
          end else begin
            cycle();
          end
        end
        second = make_pass(slot, word, random_class(1'b0), random_bytes());
        run_scripted(second);
      end
    end
    drain(100);
  endtask

  task automatic pair_sweep();
    for (int distance = 1; distance <= 7; distance++) begin
      for (int rep = 0; rep < 40; rep++) begin
        int slot;
        int base;
        int variant;
        zam_pass_t first;
        zam_pass_t second;
        slot = find_valid_slot(-1);
        base = 2 * $urandom_range(3);
        variant = rep % 4;
        // Pair then single on either word, single then pair, pair then pair.
        unique case (variant)
          0: begin
            first  = make_pass(slot, base, ZAM_CL_CMP, 16);
            second = make_pass(slot, base + $urandom_range(1), random_class(1'b0), random_bytes());
          end
          1: begin
            first  = make_pass(slot, base + $urandom_range(1), random_class(1'b0), random_bytes());
            second = make_pass(slot, base, ZAM_CL_CMP, 16);
          end
          2: begin
            first  = make_pass(slot, base, ZAM_CL_CMP, 16);
            second = make_pass(slot, base, ZAM_CL_CMP, 16);
          end
          default: begin
            first = make_pass(slot, base + 1, ZAM_CL_ADD, 8);
            second = make_pass(slot, base, ZAM_CL_CMP, 16);
            second.compare = {m_mem[slot][base+1] + first.combined[63:0], m_mem[slot][base]};
          end
        endcase
        run_scripted(first);
        if (variant == 1 || variant == 3) begin
          // The compare value is chosen after the first op so that it can match.
          if (variant == 1 && $urandom_range(1) == 0) begin
            second.compare = {m_mem[slot][base+1], m_mem[slot][base]};
          end
        end
        idle(distance - 1);
        run_scripted(second);
      end
    end
    drain(100);
  endtask

  task automatic fp_sweep();
    for (int distance = 1; distance <= 7; distance++) begin
      for (int rep = 0; rep < 30; rep++) begin
        int slot;
        int word;
        zam_pass_t first;
        zam_pass_t second;
        slot = find_valid_slot(-1);
        word = $urandom_range(ZAM_WORDS - 1);
        // FP first needs the issue gap; an integer op first can be followed at once.
        if (distance >= ZAM_FP_ISSUE_GAP && rep % 3 != 2) begin
          first = make_pass(slot, word, ZAM_CL_FP, 8);
          second = make_pass(slot, word, (rep % 3 == 0) ? ZAM_CL_FP : random_class(1'b0),
                             random_bytes());
        end else begin
          first  = make_pass(slot, word, random_class(1'b0), random_bytes());
          second = make_pass(slot, word, ZAM_CL_FP, 8);
        end
        // Same lane half of the time.
        if (rep % 2 == 0 && second.op_class != ZAM_CL_FP && first.op_class == ZAM_CL_FP) begin
          second.size = first.size;
          second.byte_offset = first.byte_offset;
        end
        run_scripted(first);
        idle(distance - 1);
        run_scripted(second);
        idle(ZAM_FP_ISSUE_GAP);
      end
    end
    drain(100);
  endtask

  // Arm an injection on an idle pipeline and run passes on one word until it lands.
  task automatic inject_on(int slot, int word, int bit_index, bit double_flip);
    zam_pass_t op;
    ctrl.inject_valid = 1'b1;
    ctrl.inject_double = double_flip;
    ctrl.inject_bit = 7'(bit_index);
    inject_pending = 1'b1;
    inject_mask = 72'd1 << bit_index;
    if (double_flip) inject_mask |= 72'd1 << ((bit_index + 1) % 72);
    op = make_pass(slot, word, ZAM_CL_ADD, 8);
    run_scripted(op);
    // A second write right behind must not take the injection again.
    run_scripted(make_pass(find_valid_slot(slot), $urandom_range(ZAM_WORDS - 1), ZAM_CL_SWAP, 8));
    idle(LATENCY + 4);
    if (ctrl.inject_valid) fail("injection not done");
  endtask

  task automatic ecc_tests();
    int slot;
    // Single-bit errors: corrected by the next pass, then written back clean.
    for (int trial = 0; trial < 24; trial++) begin
      int word;
      int bit_index;
      slot = find_valid_slot(-1);
      word = $urandom_range(ZAM_WORDS - 1);
      bit_index = (trial < 8) ? 64 + trial : $urandom_range(63);
      inject_on(slot, word, bit_index, 1'b0);
      run_scripted(make_pass(slot, word, random_class(1'b0), random_bytes()));
      // A pass right behind forwards and must not see the bank word.
      idle($urandom_range(2));
      run_scripted(make_pass(slot, word, random_class(1'b0), random_bytes()));
      idle(LATENCY + 2);
      run_scripted(make_pass(slot, word, ZAM_CL_ADD, 8));
      idle(LATENCY + 2);
    end

    // Single-bit error found by a victim readout.
    slot = find_valid_slot(-1);
    inject_on(slot, 5, 17, 1'b0);
    start_fill(slot, 1'b0);
    drain(500);

    // Double-bit errors: ECC for the pass, poison for the line after it.
    for (int trial = 0; trial < 8; trial++) begin
      int word;
      word = $urandom_range(ZAM_WORDS - 1);
      slot = find_valid_slot(-1);
      inject_on(slot, word, (trial == 0) ? 71 : $urandom_range(70), 1'b1);
      run_scripted(make_pass(slot, word, random_class(1'b0), random_bytes()));
      idle($urandom_range(2));
      run_scripted(make_pass(slot, word, random_class(1'b0), random_bytes()));
      idle(1);
      run_scripted(make_pass(slot, (word + 1) % ZAM_WORDS, ZAM_CL_ADD, 8));
      idle(LATENCY + 2);
      // The poisoned line goes out through a readout with the bad word flagged.
      if (trial % 2 == 0) start_fill(slot, 1'b0);
      else start_recall(slot, 1'b0);
      drain(500);
    end

    // Double-bit error forwarded over: the next pass follows within the
    // forwarding window and writes the word back clean.
    slot = find_valid_slot(-1);
    ctrl.inject_valid = 1'b1;
    ctrl.inject_double = 1'b1;
    ctrl.inject_bit = 7'd5;
    inject_pending = 1'b1;
    inject_mask = 72'h60;
    run_scripted(make_pass(slot, 2, ZAM_CL_ADD, 8));
    idle($urandom_range(LATENCY - 1));
    run_scripted(make_pass(slot, 2, ZAM_CL_ADD, 8));
    idle(LATENCY + 4);
    run_scripted(make_pass(slot, 2, ZAM_CL_ADD, 8));
    drain(100);
  endtask

  // Stored single- and double-bit errors, in the beat of the first poisoned
  // word and in the other beat, read by passes after the line is poisoned.
  task automatic poisoned_line_tests();
    int earlier;
    earlier = poisoned_bad_reads;
    for (int trial = 0; trial < 8; trial++) begin
      int slot;
      int word;
      int other_beat;
      int same_beat;
      slot = find_valid_slot(-1);
      word = $urandom_range(ZAM_WORDS - 1);
      other_beat = (word + ZAM_WORDS / 2) % ZAM_WORDS;
      same_beat = word ^ 1;
      inject_on(slot, other_beat, $urandom_range(70), 1'b1);
      inject_on(slot, same_beat, $urandom_range(71), 1'b0);
      inject_on(slot, word, $urandom_range(70), 1'b1);
      run_scripted(make_pass(slot, word, random_class(1'b0), random_bytes()));
      idle(LATENCY + 2);

      run_scripted(make_pass(slot, word, ZAM_CL_ADD, 8));
      run_scripted(make_pass(slot, other_beat, random_class(1'b0), random_bytes()));
      run_scripted(make_pass(slot, same_beat, random_class(1'b0), random_bytes()));
      idle(LATENCY + 2);
      run_scripted(make_pass(slot, word & ~1, ZAM_CL_CMP, 16));
      idle(LATENCY + 2);

      // The readout still reports every bad word and poisons both beats.
      if (trial % 2 == 0) start_fill(slot, 1'b0);
      else start_recall(slot, $urandom_range(1) == 1);
      drain(500);
    end
    if (poisoned_bad_reads < earlier + 8 * 5) begin
      fail($sformatf(
           "%0d bad words read on poisoned lines, expected %0d", poisoned_bad_reads - earlier, 8 * 5
           ));
    end
  endtask

  // Several errors in one cycle, each in its own bank, and uncorrectable
  // words found by victim and recall readouts.
  task automatic multi_error_tests();
    int slot;
    int earlier;
    zam_pass_t op;

    // A 16-byte compare reading two corrupted words.
    for (int trial = 0; trial < 4; trial++) begin
      int word;
      word = 2 * $urandom_range(ZAM_WORDS / 2 - 1);
      slot = find_valid_slot(-1);
      inject_on(slot, word, $urandom_range(71), trial == 3);
      inject_on(slot, word + 1, $urandom_range(71), trial == 2);
      earlier = multi_report_cycles;
      op = make_pass(slot, word, ZAM_CL_CMP, 16);
      run_scripted(op);
      idle(LATENCY + 2);
      if (multi_report_cycles == earlier) fail("pair pass with two bad words gave one report");
      if (trial >= 2) begin
        start_recall(slot, 1'b0);
        drain(500);
      end
    end

    // Victim readout with a corrected and an uncorrectable word.
    slot = find_valid_slot(-1);
    inject_on(slot, 1, $urandom_range(71), 1'b0);
    inject_on(slot, 6, $urandom_range(70), 1'b1);
    earlier = readout_doubles;
    start_fill(slot, 1'b0);
    drain(500);
    if (readout_doubles != earlier + 1) fail("victim readout double-bit error not reported");

    // Recall readout with an uncorrectable word.
    slot = find_valid_slot(-1);
    inject_on(slot, 0, $urandom_range(71), 1'b0);
    inject_on(slot, 3, $urandom_range(70), 1'b1);
    earlier = readout_doubles;
    start_recall(slot, $urandom_range(1) == 1);
    drain(500);
    if (readout_doubles != earlier + 1) fail("recall readout double-bit error not reported");
  endtask

  task automatic watch_tests();
    for (int trial = 0; trial < 40; trial++) begin
      int slot;
      int word;
      zam_pass_t op;
      slot = find_valid_slot(-1);
      word = $urandom_range(ZAM_WORDS - 1);
      op = make_pass(slot, word, ZAM_CL_WAIT, 8);
      op.compare = {64'd0, m_mem[slot][word]};
      run_scripted(op);
      idle($urandom_range(LATENCY + 1));
      unique case (trial % 4)
        0: run_scripted(make_pass(slot, $urandom_range(ZAM_WORDS - 1), ZAM_CL_ADD, 8));
        1: begin
          idle(LATENCY + 1);
          start_fill(slot, 1'b0);
        end
        2: start_recall(slot, $urandom_range(1) == 1);
        default: begin
          // A second WAIT in flight when the recall drains the slot.
          op = make_pass(slot, word, ZAM_CL_WAIT, 8);
          op.compare = {64'd0, m_mem[slot][word]};
          run_scripted(op);
          start_recall(slot, 1'b1);
        end
      endcase
      drain(500);
    end
  endtask

  // A watched slot is evicted or recalled while 40 other watched slots take a
  // store each in consecutive cycles. The stores rotate over the banks so that
  // the victim readout finds free ports. An eviction then gets no write-stage
  // hole until its wake reaches the starvation limit. A recall reads out in a
  // bubble of its own, which usually lets its wake out earlier.
  task automatic wake_starvation_test();
    for (int trial = 0; trial < 4; trial++) begin
      int target;
      zam_pass_t op;
      target = find_valid_slot(-1);
      stream_slots.delete();
      stream_next = 0;
      for (int slot = 0; slot < ZAM_SLOTS && stream_slots.size() < 40; slot++) begin
        if (slot != target && m_state[slot] == ZAM_SLOT_VALID && !m_job[slot]
            && m_poison[slot] == '0 && issuable(slot)) begin
          stream_slots.push_back(slot);
        end
      end
      if (stream_slots.size() < 2 * ZAM_STARVE_LIMIT) begin
        fail($sformatf("only %0d valid slots for the store stream", stream_slots.size()));
      end

      // The watch table model refuses an arm now and then, so refused ones
      // are sent again.
      for (int attempt = 0; attempt < 8; attempt++) begin
        int unarmed[$];
        unarmed = stream_slots.find(slot) with (!m_watched[slot]);
        if (!m_watched[target]) unarmed.push_back(target);
        foreach (unarmed[index]) begin
          op = make_pass(unarmed[index], 0, ZAM_CL_WAIT, 8);
          op.compare = {64'd0, m_mem[unarmed[index]][0]};
          run_scripted(op);
        end
        idle(LATENCY + 2);
      end
      foreach (stream_slots[index]) begin
        if (!m_watched[stream_slots[index]]) fail("stream slot not armed");
      end
      if (!m_watched[target]) fail("target slot not armed");

      // Stores and the competing leave wake
      issue_mode = 3;
      issue_percent = 100;
      if (trial % 2 == 0) begin
        idle(2);
        start_fill(target, 1'b0);
      end else begin
        idle(LATENCY + 1);
        start_recall(target, 1'b1);
      end
      idle(80);
      issue_mode = 0;
      drain(500);
    end
  endtask

  // One hot word at full rate while fills and readouts wait for its bank.
  task automatic competition_test(int cycles);
    hot_slot = find_valid_slot(-1);
    hot_word = $urandom_range(ZAM_WORDS - 1);
    issue_mode = 2;
    issue_percent = 100;
    hot_add_percent = 100;
    for (int step = 0; step < cycles; step++) begin
      if (step % 40 == 0) begin
        int slot;
        slot = find_valid_slot(hot_slot);
        if (slot >= 0) start_fill(slot, 1'b0);
      end
      if (step % 97 == 50) begin
        int slot;
        slot = find_valid_slot(hot_slot);
        if (slot >= 0) start_recall(slot, $urandom_range(1) == 1);
      end
      cycle();
    end
    issue_mode = 0;
    drain(1000);
  endtask

  task automatic random_traffic(int cycles, int fill_rate, int recall_rate, int reset_at);
    issue_mode = 1;
    issue_percent = 85;
    for (int step = 0; step < cycles; step++) begin
      if (step == reset_at) begin
        fill_after_reset = 1'b1;
        apply_reset(3);
        fill_after_reset = 1'b0;
        fill_slots(40);
        local_slots.delete();
        for (int index = 0; index < 4; index++) local_slots.push_back(find_valid_slot(-1));
        issue_mode = 1;
      end
      if ($urandom_range(999) < fill_rate && fill_jobs.size() < 12) begin
        int slot;
        slot = $urandom_range(ZAM_SLOTS - 1);
        if (!m_job[slot] && m_state[slot] inside {ZAM_SLOT_VALID, ZAM_SLOT_INVALID}) begin
          start_fill(slot, 1'b0);
        end
      end
      if ($urandom_range(999) < recall_rate && recall_jobs.size() < 4) begin
        int slot;
        slot = find_valid_slot(-1);
        if (slot >= 0) start_recall(slot, $urandom_range(1) == 1);
      end
      cycle();
    end
    issue_mode = 0;
    drain(2000);
  endtask

  initial begin
    passed = 0;
    failed = 0;
    errors = 0;
    multi_report_cycles = 0;
    readout_doubles = 0;
    poisoned_bad_reads = 0;
    now = 0;
    ctrl = '0;
    issue_mode = 0;
    issue_percent = 0;
    local_percent = 50;
    fill_percent = 60;
    poison_percent = 0;
    held_in_pairs = 1'b0;
    held_pairs = 0;
    scripted_valid = 1'b0;
    max_fill_wait = 0;
    max_read_wait = 0;
    max_recall_wait = 0;
    armed_bit = 1'b1;
    if (!$value$plusargs("bubble_delay=%d", bubble_delay)) bubble_delay = 1;
    if (!$value$plusargs("trace_slot=%d", trace_slot)) trace_slot = -1;
    clear_events();
    drive_residency();
    drive_banks();
    pass_if.valid = 1'b0;
    dir_if.touch_valid = 1'b0;
    dir_if.lookup_line_addr_next = '0;
    dir_if.lookup_line_addr = '0;
    dir_if.lookup_valid = 1'b0;

    fill_after_reset = 1'b0;
    apply_reset(4);

    begin_phase("fill lines");
    fill_slots(48);
    end_phase();

    begin_phase("hot word adds");
    hot_slot = find_valid_slot(-1);
    hot_word = 3;
    // Count through zero both ways so that carries cross every adder block.
    begin
      zam_pass_t op;
      op = make_pass(hot_slot, hot_word, ZAM_CL_SWAP, 8);
      op.combined = 128'd3;
      run_scripted(op);
      for (int step = 0; step < 12; step++) begin
        op = make_pass(hot_slot, hot_word, ZAM_CL_ADD, 8);
        op.combined = {64'd0, (step < 6) ? 64'hffff_ffff_ffff_ffff : 64'd1};
        run_scripted(op);
      end
    end
    issue_mode = 2;
    issue_percent = 100;
    hot_add_percent = 100;
    idle(400);
    hot_add_percent = 60;
    idle(400);
    drain(100);
    end_phase();

    begin_phase("distances 1 to 8");
    distance_sweep();
    end_phase();

    begin_phase("16-byte compares next to words");
    pair_sweep();
    end_phase();

    begin_phase("FP next to integer ops");
    fp_sweep();
    end_phase();

    begin_phase("fill and readout against a hot bank");
    max_fill_wait   = 0;
    max_read_wait   = 0;
    max_recall_wait = 0;
    competition_test(1500);
    $display("  longest wait: fill %0d, readout %0d, recall readout %0d cycles", max_fill_wait,
             max_read_wait, max_recall_wait);
    if (max_fill_wait < ZAM_STARVE_LIMIT) fail("fill words were never starved");
    end_phase();

    begin_phase("watch arm and wakes");
    watch_tests();
    end_phase();

    begin_phase("leave wake behind store wakes");
    max_leave_wait = 0;
    wake_starvation_test();
    $display("  longest leave wake wait: %0d cycles", max_leave_wait);
    if (max_leave_wait <= ZAM_STARVE_LIMIT) fail("leave wake never reached the starvation limit");
    if (max_leave_wait > WAKE_STARVE_BOUND) begin
      fail($sformatf("leave wake waited %0d cycles, bound %0d", max_leave_wait, WAKE_STARVE_BOUND));
    end
    end_phase();

    begin_phase("ECC single and double errors");
    ecc_tests();
    end_phase();

    begin_phase("passes on poisoned lines over bad words");
    poisoned_line_tests();
    end_phase();

    begin_phase("several ECC errors in one cycle");
    multi_report_cycles = 0;
    multi_error_tests();
    $display("  %0d cycles with two or more error reports", multi_report_cycles);
    if (multi_report_cycles < 6) fail("too few cycles with several error reports");
    end_phase();

    begin_phase("poisoned fills");
    poison_percent = 100;
    for (int trial = 0; trial < 6; trial++) start_fill(find_valid_slot(-1), 1'b0);
    drain(1000);
    poison_percent = 10;
    issue_mode = 1;
    issue_percent = 80;
    local_slots.delete();
    idle(600);
    drain(500);
    end_phase();

    begin_phase("two fills held in one cycle");
    fill_slots(24);
    held_pairs = 0;
    held_in_pairs = 1'b1;
    poison_percent = 50;
    for (int trial = 0; trial < 16; trial++) start_fill(find_valid_slot(-1), 1'b0);
    drain(2000);
    held_in_pairs = 1'b0;
    if (held_pairs != 8)
      fail($sformatf("%0d cycles with two held reports, expected 8", held_pairs));
    poison_percent = 10;
    issue_mode = 1;
    issue_percent = 80;
    local_slots.delete();
    idle(600);
    drain(500);
    end_phase();

    begin_phase("random mix with fills and recalls");
    poison_percent = 5;
    held_pairs = 0;
    for (int index = 0; index < 4; index++) local_slots.push_back(find_valid_slot(-1));
    random_traffic(12000, 60, 10, -1);
    $display("  %0d cycles with two held reports", held_pairs);
    if (held_pairs < 5) fail($sformatf("only %0d cycles with two held reports", held_pairs));
    end_phase();

    begin_phase("reset in mid-traffic");
    random_traffic(6000, 80, 15, 2500);
    end_phase();

    $display("%0d passes checked in %0d cycles", perf_count, now);
    $display("%0d passed, %0d failed", passed, failed);
    if (failed != 0) $fatal(1, "tb_line_buffer failed");
    $finish;
  end

  always @(posedge clk) begin
    if (rst_n && perf.passes) perf_count++;
  end

endmodule
