// Unit testbench of the tracker and the combiner with stand-ins for their neighbours.
module tb_tracker;
  import zam_pkg::*;

  localparam int MAX_LINES = 128;
  localparam int RETIRE_DELAY = ZAM_STAGE_WRITE;  // the line buffer retires at its write stage
  localparam int RING = 8;
  localparam int DRAIN_LIMIT = 20000;

  // OP RECORD, AS THE HOME NODE SENT IT
  typedef struct {
    int unsigned    seq;
    zam_entry_t     entry;
    zam_line_addr_t line;
    logic [2:0]     word;
    logic [2:0]     offset;
    zam_size_e      size;
    zam_class_e     op_class;
    zam_func_e      func;
    zam_fp_op_e     fp_op;
    zam_fp_fmt_e    fp_fmt;
    logic           store;
    logic [127:0]   operand;
    logic [127:0]   compare;
    bit             merge_enable;
    bit             starts_group;  // directed tests: expected first member of a group
    bit             directed;
    bit             keep_compare;  // compare value chosen by the test
    bit             take_victim;  // line of the way the next victim choice takes
  } op_t;

  typedef struct {
    zam_entry_t   members[ZAM_MAX_MEMBERS];
    int           count;
    logic [127:0] old_value;
    logic         equal;
  } result_t;

  typedef struct {
    zam_entry_t entry;
    longint     due;
  } split_wait_t;

  // CLOCK AND RESET
  logic clk = 1'b0;
  always #5 clk = ~clk;
  logic rst_n = 1'b0;

  // UNIT CONNECTIONS
  zam_chain_if chain ();
  zam_dir_if dir ();
  zam_victim_if victim ();
  zam_merge_if merge ();
  zam_pass_if pass ();
  zam_residency_if residency ();
  zam_free_if free ();
  zam_split_if split ();
  zam_ctrl_t ctrl;

  logic [ZAM_SLOTS-1:0] recall_block_next;  // as the recall engine drives it
  logic [ZAM_SLOTS-1:0] recall_block_q;  // the tracker's register of it
  logic [ZAM_SLOTS-1:0] inflight_zero;
  logic [ZAM_SLOTS-1:0] first_pass_owed;
  logic refill_valid;
  zam_slot_t refill_slot;
  zam_line_addr_t refill_line_addr;
  logic refill_ready_q;
  logic perf_ops;
  logic perf_passes;
  logic perf_merged;
  logic perf_set_full_hold;

  zam_tracker u_tracker (
      .clk_i                 (clk),
      .rst_ni                (rst_n),
      .chain                 (chain),
      .dir                   (dir),
      .victim                (victim),
      .merge                 (merge),
      .pass                  (pass),
      .residency             (residency),
      .free                  (free),
      .recall_block_next_i   (recall_block_next),
      .inflight_zero_o       (inflight_zero),
      .first_pass_owed_o     (first_pass_owed),
      .refill_req_valid_o    (refill_valid),
      .refill_req_slot_o     (refill_slot),
      .refill_req_line_addr_o(refill_line_addr),
      .refill_req_ready_i    (refill_ready_q),
      .perf_ops_o            (perf_ops),
      .perf_passes_o         (perf_passes),
      .perf_merged_o         (perf_merged),
      .perf_set_full_hold_o  (perf_set_full_hold)
  );

  always @(posedge clk) begin
    recall_block_q <= rst_n ? recall_block_next : '0;
  end

  zam_combiner u_combiner (
      .clk_i (clk),
      .rst_ni(rst_n),
      .ctrl_i(ctrl),
      .merge (merge),
      .split (split),
      .free  (free)
  );

  // KNOBS
  string test_name;
  int p_req = 100;  // percent of cycles that offer a new op
  int p_same = 0;  // percent of ops that repeat the previous op's word, size and class
  int p_deny = 0;  // percent of cycles the fill engine refuses a victim
  int p_bubble = 0;  // percent of cycles with a bubble request
  int p_recall = 0;  // per mille of cycles that start a recall
  int p_split_stall = 0;
  int p_free_stall = 0;
  int p_refill_stall = 0;
  int fill_min = 3;
  int fill_max = 20;
  int class_weight[10] = '{25, 10, 4, 4, 4, 4, 10, 15, 12, 12};
  bit hot_mode = 1'b0;  // every random op is a 64-bit ADD on word 0 of the first line
  bit recall_on_held = 1'b0;
  bit traffic_on = 1'b0;
  bit merge_enable_q = 1'b1;
  bit rotate_fixed = 1'b0;  // victim choice starts at way 0

  // SCOREBOARD STATE
  longint cycle = 0;
  int errors = 0;
  int checks = 0;
  op_t ops[ZAM_ENTRIES];
  bit live[ZAM_ENTRIES];
  logic [127:0] expect_ret[ZAM_ENTRIES];
  zam_entry_t pool[$];
  zam_entry_t line_queue[MAX_LINES][$];
  int line_index[zam_line_addr_t];
  zam_line_addr_t lines[$];
  int unsigned seq_next = 0;

  // DIRECTORY, FILL AND RECALL STAND-INS
  zam_slot_state_e [ZAM_SLOTS-1:0] dir_state_q;
  zam_line_addr_t dir_line_q[ZAM_SLOTS];
  int fill_phase[ZAM_SLOTS];  // 0 idle, 1 need-fill, 2 filling, 3 held
  int fill_timer[ZAM_SLOTS];
  bit expect_refill[ZAM_SLOTS];
  int recall_phase[ZAM_SLOTS];  // 0 idle, 1 blocked, 2 draining
  int recall_timer[ZAM_SLOTS];
  int acquisition_passes[ZAM_SLOTS];
  logic [ZAM_SLOTS-1:0] recall_busy_q = '0;  // mirror of recall_phase for the victim choice
  int line_serial = 0;
  logic deny_q = 1'b0;
  logic [2:0] rotate_q = '0;

  // PASS-SIDE MODEL
  int model_inflight[ZAM_SLOTS];
  bit model_owed[ZAM_SLOTS];
  bit owed_prev[ZAM_SLOTS];
  bit owed_select[ZAM_SLOTS];  // owed bits of the cycle before, when the pass was selected
  longint last_fp_pass[ZAM_SLOTS];
  logic [ZAM_ENTRIES-1:0] busy_prev;
  logic [ZAM_SLOTS-1:0] block_prev;
  zam_slot_state_e [ZAM_SLOTS-1:0] state_prev;
  logic bubble_prev;
  bit ring_valid[RING];
  zam_slot_t ring_slot[RING];
  result_t ring_result[RING];
  result_t retiring[$];

  // RESPONSE STAND-IN
  result_t groups[$];
  int group_next = 0;  // members of groups[0] already sent
  split_wait_t split_waits[$];
  zam_entry_t free_queue[$];

  // INGRESS STAND-IN
  bit presenting = 1'b0;
  op_t presented;
  bit staged = 1'b0;  // op taken by the tracker and not yet linked
  op_t staged_op;
  op_t script[$];
  bit have_last = 1'b0;
  op_t last_op;
  int reset_cycles_left = 4;
  bit first_cycle_check = 1'b0;

  // COUNTERS SINCE RESET
  int appends = 0;
  int passes = 0;
  int merged_members = 0;
  int hold_cycles = 0;
  int perf_ops_count = 0;
  int perf_passes_count = 0;
  int perf_merged_count = 0;
  int perf_hold_count = 0;
  int recalls_done = 0;
  int refills_done = 0;
  int held_pairs = 0;  // cycles with a held report on both fill lanes
  int same_line_pairs = 0;  // links on one line in consecutive cycles
  int snapshot_requests = 0;  // victim requests whose set was named a cycle earlier
  int long_holds_granted = 0;  // grants after three or more held cycles
  int same_set_misses = 0;  // grants in the set granted in the previous cycle
  int candidate_same_sets = 0;  // A1 and A2 named with one set
  int candidate_other_sets = 0;
  int resets_with_staged = 0;
  int free_marks = 0;  // slots marked idle from the next cycle
  int allocations_over_valid = 0;
  longint link_cycles[$];
  int max_group = 0;

  // DIRECTED OBSERVATIONS
  longint pass_cycles[$];
  zam_slot_t pass_slots[$];
  int pass_sizes[$];

  // CHECK REPORTING
  function automatic void fail(string what);
    errors++;
    if (errors <= 20) begin
      $display("ERROR %0t cycle %0d: %s", $time, cycle, what);
    end
  endfunction

  function automatic void expect_true(bit condition, string what);
    checks++;
    if (!condition) fail(what);
  endfunction

  // VALUE HELPERS
  function automatic logic [127:0] size_mask(zam_size_e size);
    int bytes;
    bytes = 1 << int'(size);
    if (bytes >= 16) return '1;
    return (128'(1) << (8 * bytes)) - 128'(1);
  endfunction

  function automatic logic signed [63:0] signed_at(logic [127:0] value, zam_size_e size);
    case (size)
      ZAM_SIZE_1: return 64'(signed'(value[7:0]));
      ZAM_SIZE_2: return 64'(signed'(value[15:0]));
      ZAM_SIZE_4: return 64'(signed'(value[31:0]));
      default: return signed'(value[63:0]);
    endcase
  endfunction

  function automatic logic [127:0] random_wide();
    return {$urandom(), $urandom(), $urandom(), $urandom()};
  endfunction

  function automatic logic [127:0] pick_value(zam_size_e size);
    logic [127:0] value;
    case ($urandom_range(
        0, 9
    ))
      0: value = '0;
      1: value = 128'd1;
      2: value = '1;
      3: value = 128'(1) << (8 * (1 << int'(size)) - 1);
      4: value = 128'd2;
      5: value = (128'(1) << (8 * (1 << int'(size)) - 1)) - 128'd1;
      default: value = random_wide();
    endcase
    return value & size_mask(size);
  endfunction

  // Bits above the size are ignored, so they are sent as noise.
  function automatic logic [127:0] with_noise(logic [127:0] value, zam_size_e size);
    return (value & size_mask(size)) | (random_wide() & ~size_mask(size));
  endfunction

  // SERIAL REFERENCE
  function automatic logic [127:0] serial_step(op_t op, logic [127:0] current);
    logic [127:0] mask;
    logic [127:0] x;
    logic [127:0] v;
    logic [127:0] c;
    logic [127:0] y;
    mask = size_mask(op.size);
    x = current & mask;
    v = op.operand & mask;
    c = op.compare & mask;
    case (op.op_class)
      ZAM_CL_ADD: y = x + v;
      ZAM_CL_LOGIC: begin
        case (op.func)
          ZAM_FN_CLR: y = x & ~v;
          ZAM_FN_SET: y = x | v;
          default: y = x ^ v;
        endcase
      end
      ZAM_CL_SMAX: y = (signed_at(v, op.size) > signed_at(x, op.size)) ? v : x;
      ZAM_CL_SMIN: y = (signed_at(v, op.size) < signed_at(x, op.size)) ? v : x;
      ZAM_CL_UMAX: y = (v > x) ? v : x;
      ZAM_CL_UMIN: y = (v < x) ? v : x;
      ZAM_CL_SWAP: y = v;
      ZAM_CL_CMP: y = (x == c) ? v : x;
      ZAM_CL_FP: y = x ^ v;  // stand-in arithmetic, FP ops never merge
      default: y = x;
    endcase
    return y & mask;
  endfunction

  // PASS AS THE LINE BUFFER APPLIES IT
  function automatic logic [127:0] pass_apply(zam_pass_t p, logic [127:0] old_value,
                                              output logic equal);
    logic [127:0] mask;
    logic [127:0] x;
    logic [127:0] y;
    logic [127:0] c;
    mask = size_mask(p.size);
    x = old_value & mask;
    c = p.compare & mask;
    equal = 1'b0;
    case (p.op_class)
      ZAM_CL_ADD: y = x + p.combined;
      ZAM_CL_LOGIC: y = {64'd0, (x[63:0] & p.combined[63:0]) ^ p.combined[127:64]};
      ZAM_CL_SMAX: y = (signed_at(p.combined, p.size) > signed_at(x, p.size)) ? p.combined : x;
      ZAM_CL_SMIN: y = (signed_at(p.combined, p.size) < signed_at(x, p.size)) ? p.combined : x;
      ZAM_CL_UMAX: y = ((p.combined & mask) > x) ? p.combined : x;
      ZAM_CL_UMIN: y = ((p.combined & mask) < x) ? p.combined : x;
      ZAM_CL_SWAP: y = p.combined;
      ZAM_CL_CMP: begin
        equal = x == c;
        y = equal ? p.combined : x;
      end
      ZAM_CL_FP: y = x ^ p.combined;
      default: begin
        equal = x == c;
        y = x;
      end
    endcase
    return y & mask;
  endfunction

  function automatic bit mergeable(zam_class_e op_class);
    return (op_class != ZAM_CL_FP) && (op_class != ZAM_CL_WAIT);
  endfunction

  // LOGIC functions reach the tracker as a mask and toggle pair.
  function automatic logic [127:0] chain_operand(op_t op);
    logic [63:0] v;
    v = op.operand[63:0];
    if (op.op_class != ZAM_CL_LOGIC) return op.operand;
    case (op.func)
      ZAM_FN_CLR: return {64'd0, ~v};
      ZAM_FN_SET: return {v, ~v};
      default: return {v, 64'hffff_ffff_ffff_ffff};
    endcase
  endfunction

  // OP GENERATION
  function automatic op_t shape_op(zam_line_addr_t line, zam_class_e op_class, zam_size_e size,
                                   int word, int offset);
    op_t op;
    op.seq = 0;
    op.entry = '0;
    op.merge_enable = 1'b0;
    op.starts_group = 1'b0;
    op.directed = 1'b0;
    op.fp_op = ZAM_FADD;
    op.fp_fmt = ZAM_FP64;
    op.line = line;
    op.op_class = op_class;
    op.size = size;
    op.word = 3'(word);
    op.offset = 3'(offset);
    op.store = 1'b0;
    op.operand = '0;
    op.compare = '0;
    op.keep_compare = 1'b0;
    op.take_victim = 1'b0;
    op.func = ZAM_FN_ADD;
    return op;
  endfunction

  // Values are drawn when the op is offered, in one place.
  function automatic op_t finish_op(op_t shape);
    op_t op;
    op = shape;
    op.store = $urandom_range(0, 1);
    op.operand = with_noise(pick_value(op.size), op.size);
    if (!op.keep_compare) op.compare = with_noise(128'($urandom_range(0, 2)), op.size);
    case (op.op_class)
      ZAM_CL_LOGIC: op.func = zam_func_e'($urandom_range(1, 3));
      ZAM_CL_SMAX: op.func = ZAM_FN_SMAX;
      ZAM_CL_SMIN: op.func = ZAM_FN_SMIN;
      ZAM_CL_UMAX: op.func = ZAM_FN_UMAX;
      ZAM_CL_UMIN: op.func = ZAM_FN_UMIN;
      ZAM_CL_FP: op.func = zam_func_e'(8 + $urandom_range(0, 2));
      ZAM_CL_WAIT: op.operand = 128'($urandom_range(0, (1 << 22) - 1));
      default: ;
    endcase
    if (op.op_class == ZAM_CL_FP) begin
      op.fp_op = zam_fp_op_e'(int'(op.func) - 8);
      op.fp_fmt = (op.size == ZAM_SIZE_8) ? ZAM_FP64 : (op.size == ZAM_SIZE_4) ? ZAM_FP32 :
          zam_fp_fmt_e'($urandom_range(2, 3));
    end
    return op;
  endfunction

  function automatic zam_class_e random_class();
    int total;
    int pick;
    total = 0;
    foreach (class_weight[index]) total += class_weight[index];
    pick = $urandom_range(0, total - 1);
    foreach (class_weight[index]) begin
      if (pick < class_weight[index]) return zam_class_e'(index);
      pick -= class_weight[index];
    end
    return ZAM_CL_ADD;
  endfunction

  function automatic op_t random_op();
    op_t op;
    zam_class_e op_class;
    zam_size_e size;
    int word;
    int offset;
    if (hot_mode) begin
      op = shape_op(lines[0], ZAM_CL_ADD, ZAM_SIZE_8, 0, 0);
      return op;
    end
    if (have_last && ($urandom_range(0, 99) < p_same)) begin
      op = shape_op(last_op.line, last_op.op_class, last_op.size, last_op.word, last_op.offset);
      op.compare = last_op.compare;
      op.keep_compare = $urandom_range(0, 3) != 0;
      return op;
    end
    op_class = random_class();
    case (op_class)
      ZAM_CL_CMP: size = zam_size_e'($urandom_range(0, 4));
      ZAM_CL_FP: size = zam_size_e'($urandom_range(1, 3));
      default: size = zam_size_e'($urandom_range(0, 3));
    endcase
    if (size == ZAM_SIZE_16) begin
      word   = 2 * $urandom_range(0, 3);
      offset = 0;
    end else begin
      word   = $urandom_range(0, 7);
      offset = $urandom_range(0, (8 >> int'(size)) - 1) << int'(size);
    end
    if ($urandom_range(0, 1) == 0) word = word & 2;  // keep some words hot
    return shape_op(lines[$urandom_range(0, lines.size()-1)], op_class, size, word, offset);
  endfunction

  // DIRECTORY LOOKUP AND VICTIM CHOICE
  function automatic bit lookup(zam_line_addr_t line, output zam_slot_t slot);
    slot = '0;
    for (int way = 0; way < ZAM_WAYS; way++) begin
      zam_slot_t candidate;
      candidate = {zam_set_of(line), ZAM_WAY_W'(way)};
      if ((dir_state_q[candidate] != ZAM_SLOT_INVALID) && (dir_line_q[candidate] == line)) begin
        slot = candidate;
        return 1'b1;
      end
    end
    return 1'b0;
  endfunction

  // The tracker only passes the next head address on to the directory, so
  // the ingress stand-in drives a random one and the step checks it.
  always @(posedge clk) begin
    chain.line_addr_next <= zam_line_addr_t'({$urandom(), $urandom()});
  end

  always_comb begin
    zam_slot_t slot;
    dir.lookup_hit  = lookup(dir.lookup_line_addr, slot);
    dir.lookup_slot = slot;
  end

  assign dir.state = dir_state_q;

  always_comb begin
    victim.grant = 1'b0;
    victim.slot = '0;
    victim.victim_valid = 1'b0;
    victim.victim_line_addr = '0;
    if (victim.req_valid && !deny_q) begin
      for (int pass_kind = 0; pass_kind < 2; pass_kind++) begin
        for (int step = 0; step < ZAM_WAYS; step++) begin
          zam_slot_t candidate;
          candidate = {zam_set_of(victim.req_line_addr), 3'(int'(rotate_q) + step)};
          if (!victim.grant && !victim.slot_busy[candidate] && !recall_busy_q[candidate] &&
              (dir_state_q[candidate] == ((pass_kind == 0) ? ZAM_SLOT_INVALID : ZAM_SLOT_VALID)))
              begin
            victim.grant = 1'b1;
            victim.slot = candidate;
            victim.victim_valid = pass_kind == 1;
            victim.victim_line_addr = dir_line_q[candidate];
          end
        end
      end
    end
  end

  // MODEL RESET
  task automatic model_reset();
    pool.delete();
    for (int entry = 0; entry < ZAM_ENTRIES; entry++) begin
      pool.push_back(ZAM_ENTRY_W'(entry));
      live[entry] = 1'b0;
    end
    for (int index = 0; index < MAX_LINES; index++) line_queue[index].delete();
    for (int slot = 0; slot < ZAM_SLOTS; slot++) begin
      dir_state_q[slot] <= ZAM_SLOT_INVALID;
      fill_phase[slot] = 0;
      fill_timer[slot] = 0;
      expect_refill[slot] = 1'b0;
      recall_phase[slot] = 0;
      recall_timer[slot] = 0;
      acquisition_passes[slot] = 0;
      model_inflight[slot] = 0;
      model_owed[slot] = 1'b0;
      owed_prev[slot] = 1'b0;
      owed_select[slot] = 1'b0;
      last_fp_pass[slot] = -100;
    end
    recall_block_next <= '0;
    recall_busy_q  <= '0;
    for (int index = 0; index < RING; index++) ring_valid[index] = 1'b0;
    retiring.delete();
    groups.delete();
    group_next = 0;
    split_waits.delete();
    free_queue.delete();
    presenting = 1'b0;
    staged = 1'b0;
    have_last = 1'b0;
    last_link_valid = 1'b0;
    link_due = 1'b0;
    look_prev_advance = 1'b0;
    look_prev_hold_valid = 1'b0;
    look_prev_next_valid = 1'b0;
    hold_run = 0;
    grant_prev = 1'b0;
    appends = 0;
    passes = 0;
    merged_members = 0;
    hold_cycles = 0;
    perf_ops_count = 0;
    perf_passes_count = 0;
    perf_merged_count = 0;
    perf_hold_count = 0;
    busy_prev = '0;
    block_prev = '0;
    bubble_prev = 1'b0;
    chain.valid <= 1'b0;
    residency.filling_valid <= 1'b0;
    residency.held_valid <= '0;
    residency.ready_valid <= 1'b0;
    residency.readout_done_valid <= 1'b0;
    residency.drain_valid <= 1'b0;
    residency.release_valid <= 1'b0;
    residency.release_refill <= 1'b0;
    pass.retire_valid <= 1'b0;
    pass.bubble <= 1'b0;
    split.req_valid <= 1'b0;
    free.valid <= 1'b0;
    refill_ready_q <= 1'b0;
  endtask

  // CYCLE STEP
  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (!rst_n) begin
      expect_true(
          !chain.ready && !pass.valid && !victim.req_valid && !dir.alloc_valid &&
                  !refill_valid && !split.rsp_valid && !merge.merge,
          "a valid or ready output is high in reset");
      expect_true(!victim.look_hold_valid && !victim.look_next_valid && !victim.append_valid,
                  "a set named for the victim snapshot in reset");
      resets_with_staged += int'(staged);
      model_reset();
      if (reset_cycles_left == 0 && traffic_on && !hot_mode) begin
        first_cycle_check <= 1'b1;
        present(random_op());
        deny_q <= 1'b0;
      end
    end else begin
      step();
    end

    // reset sequencing
    if (reset_cycles_left > 0) begin
      reset_cycles_left <= reset_cycles_left - 1;
      rst_n <= 1'b0;
    end else begin
      rst_n <= 1'b1;
    end
  end

  task automatic present(op_t op);
    zam_chain_req_t request;
    int pick;
    pick = $urandom_range(0, pool.size() - 1);
    op = finish_op(op);
    // With a fixed rotation the stand-in takes the first idle valid way.
    if (op.take_victim) begin
      for (int way = ZAM_WAYS - 1; way >= 0; way--) begin
        zam_slot_t candidate;
        candidate = {zam_set_of(op.line), ZAM_WAY_W'(way)};
        if (dir_state_q[candidate] == ZAM_SLOT_VALID && !victim.slot_busy[candidate]) begin
          op.line = dir_line_q[candidate];
        end
      end
    end
    op.entry = pool[pick];
    pool.delete(pick);
    presented = op;
    presenting = 1'b1;
    request.entry = op.entry;
    request.line_addr = op.line;
    request.word = op.word;
    request.byte_offset = op.offset;
    request.size = op.size;
    request.op_class = op.op_class;
    request.fp_op = op.fp_op;
    request.fp_fmt = op.fp_fmt;
    request.store = op.store;
    request.operand = chain_operand(op);
    request.compare = op.compare;
    chain.valid <= 1'b1;
    chain.req   <= request;
  endtask

  int trace_slot = -1;
  task automatic step();
    logic pass_now;
    zam_slot_t pass_slot;
    int pass_count;
    logic release_now;

    pass_now   = pass.valid;
    pass_slot  = pass.pass.slot;
    pass_count = int'(pass.pass.members.count_minus_one) + 1;

    // SLOT STATUS AGAINST THE MODEL
    for (int slot = 0; slot < ZAM_SLOTS; slot++) begin
      bit here;
      bit owed;
      int inflight;
      int queued;
      here = pass_now && (pass_slot == ZAM_SLOT_W'(slot));
      owed = model_owed[slot] && !here;
      inflight = model_inflight[slot] + int'(here);
      queued = 0;
      if (dir_state_q[slot] != ZAM_SLOT_INVALID) begin
        queued = line_queue[line_index[dir_line_q[slot]]].size() - (here ? pass_count : 0);
      end
      if (first_pass_owed[slot] != owed)
        fail($sformatf("slot %0d first-pass-owed is %0d", slot, first_pass_owed[slot]));
      if (inflight_zero[slot] != (inflight == 0))
        fail($sformatf("slot %0d in-flight zero is %0d", slot, inflight_zero[slot]));
      if (victim.slot_busy[slot] != ((queued > 0) || (inflight > 0) || owed)) begin
        fail($sformatf(
             "slot %0d busy is %0d (queued %0d, in flight %0d, owed %0d, state %0d)",
             slot,
             victim.slot_busy[slot],
             queued,
             inflight,
             owed,
             dir_state_q[slot]
             ));
        if (errors < 3)
          $display(
              "  dut chain %0d head %0d, recall phase %0d",
              u_tracker.chain_valid[slot],
              u_tracker.chain_head[slot],
              recall_phase[slot]
          );
      end
      owed_prev[slot] = owed;
    end
    checks++;

    if (trace_slot >= 0) begin
      if (pass_now && pass_slot == trace_slot)
        $display("%0d: pass head %0d n %0d", cycle, pass.pass.head, pass_count);
      if (merge.append_valid && u_tracker.link_slot == trace_slot)
        $display(
            "%0d: append entry %0d merge %0d line %h",
            cycle,
            merge.append_req.entry,
            merge.merge,
            merge.append_req.line_addr
        );
      if (residency.release_valid && residency.release_slot == trace_slot)
        $display("%0d: release refill %0d", cycle, residency.release_refill);
      if (residency.drain_valid && residency.drain_slot == trace_slot)
        $display("%0d: drain", cycle);
      for (int lane = 0; lane < ZAM_FILL_LANES; lane++) begin
        if (residency.held_valid[lane] && residency.held_slot[lane] == trace_slot)
          $display("%0d: held on lane %0d", cycle, lane);
      end
      if (dir.alloc_valid && dir.alloc_slot == trace_slot)
        $display("%0d: alloc line %h", cycle, dir.alloc_line_addr);
      if (!rst_n) $display("%0d: reset", cycle);
    end

    // PASS
    if (pass_now) check_pass();
    expect_true(perf_passes == pass_now, "pass event mismatch");
    perf_passes_count += int'(perf_passes);

    // RETIRE AND RESULT
    if (pass.retire_valid) begin
      model_inflight[pass.retire_slot]--;
      groups.push_back(retiring.pop_front());
    end

    // FILL AND RECALL EVENTS OF THIS CYCLE
    // Both fill lanes can report a held line in one cycle.
    for (int lane = 0; lane < ZAM_FILL_LANES; lane++) begin
      zam_slot_t slot;
      if (!residency.held_valid[lane]) continue;
      slot = residency.held_slot[lane];
      model_owed[slot] = 1'b1;
      acquisition_passes[slot] = 0;
      if (recall_on_held && recall_phase[slot] == 0) begin
        recall_phase[slot] = 1;
        recall_block_next[slot] <= 1'b1;
      end
    end
    held_pairs += int'(&residency.held_valid);
    release_now = residency.release_valid;

    // APPEND
    check_append();

    // DIRECTORY STAND-IN
    // Residency events change the slot state at the end of their cycle, as in
    // the directory, after the allocation of the same cycle.
    if (residency.filling_valid) dir_state_q[residency.filling_slot] <= ZAM_SLOT_FILLING;
    if (residency.ready_valid) dir_state_q[residency.ready_slot] <= ZAM_SLOT_VALID;
    if (residency.drain_valid) dir_state_q[residency.drain_slot] <= ZAM_SLOT_DRAINING;
    if (residency.release_valid) begin
      dir_state_q[residency.release_slot] <=
          residency.release_refill ? ZAM_SLOT_NEED_FILL : ZAM_SLOT_INVALID;
    end

    // RESPONSES AND FREES
    respond();

    // REFILL REQUESTS
    if (refill_valid && refill_ready_q) begin
      expect_true(expect_refill[refill_slot],
                  "refill for a slot that was not released with a chain");
      expect_true(refill_line_addr == dir_line_q[refill_slot], "refill line address");
      expect_true(dir_state_q[refill_slot] == ZAM_SLOT_NEED_FILL,
                  "refill of a slot not in need-fill");
      expect_refill[refill_slot] = 1'b0;
      fill_phase[refill_slot] = 1;
      fill_timer[refill_slot] = $urandom_range(fill_min, fill_max);
      refills_done++;
    end
    refill_ready_q <= $urandom_range(0, 99) >= p_refill_stall;

    // STAND-INS FOR THE NEXT CYCLE
    fill_step();
    recall_step(release_now);
    ingress_step();
    line_buffer_step();

    deny_q   <= $urandom_range(0, 99) < p_deny;
    rotate_q <= rotate_fixed ? 3'd0 : 3'($urandom_range(0, 7));
    busy_prev   = merge.group_busy;
    block_prev  = recall_block_q;
    state_prev  = dir_state_q;
    bubble_prev = pass.bubble;
  endtask

  // PASS CHECK
  task automatic check_pass();
    zam_pass_t p;
    zam_entry_t members[ZAM_MAX_MEMBERS];
    int count;
    int index;
    op_t head;
    logic [127:0] old_value;
    logic [127:0] current;
    logic [127:0] expected_new;
    logic [127:0] pass_new;
    logic [127:0] rets[ZAM_MAX_MEMBERS];
    logic [127:0] mask;
    logic equal;
    result_t result;
    int slot;

    p = pass.pass;
    slot = int'(p.slot);
    count = int'(p.members.count_minus_one) + 1;
    members[0] = p.head;
    for (int k = 1; k < count; k++) members[k] = p.members.others[k-1];

    // issue rules, judged in the selection cycle before the pass
    expect_true(state_prev[slot] == ZAM_SLOT_VALID, "pass on a slot that was not valid");
    expect_true(!bubble_prev, "pass right after a bubble request");
    expect_true(!block_prev[slot] || owed_select[slot], "pass on a recall-blocked slot");
    expect_true(!busy_prev[p.head], "pass of a group that was busy");
    expect_true(cycle - last_fp_pass[slot] >= ZAM_FP_ISSUE_GAP, $sformatf(
                "pass %0d cycles after an FP pass", cycle - last_fp_pass[slot]));
    expect_true(dir.touch_valid && (dir.touch_slot == p.slot), "no touch with the pass");

    // arrival order and exactly-once
    if (dir_state_q[slot] == ZAM_SLOT_INVALID || !line_index.exists(dir_line_q[slot])) begin
      fail("pass on a slot without a line");
      return;
    end
    index = line_index[dir_line_q[slot]];
    if (line_queue[index].size() < count) begin
      fail($sformatf("pass of %0d members with %0d queued", count, line_queue[index].size()));
      return;
    end
    for (int k = 0; k < count; k++) begin
      if (line_queue[index][k] != members[k] || !live[members[k]]) begin
        fail(
            $sformatf(
            "member %0d of the pass is entry %0d, expected %0d", k, members[k], line_queue[index][k]
            ));
        return;
      end
    end
    for (int k = 0; k < count; k++) void'(line_queue[index].pop_front());
    checks++;

    // merge rule
    head = ops[members[0]];
    expect_true(
        p.word == head.word && p.byte_offset == head.offset && p.size == head.size &&
                p.op_class == head.op_class,
        "pass fields differ from the head");
    if (head.op_class == ZAM_CL_FP) begin
      expect_true(p.fp_op == head.fp_op && p.fp_fmt == head.fp_fmt, "pass FP fields");
    end
    mask = size_mask(head.size);
    expect_true(p.compare == (head.compare & mask), "pass compare value");
    for (int k = 1; k < count; k++) begin
      op_t member;
      member = ops[members[k]];
      expect_true(mergeable(head.op_class), "FP or WAIT op in a group");
      expect_true(
          member.word == head.word && member.offset == head.offset &&
                  member.size == head.size && member.op_class == head.op_class,
          "group members differ in word, size or class");
      if (head.op_class == ZAM_CL_CMP) begin
        expect_true((member.compare & mask) == (head.compare & mask),
                    "compare group with different compare values");
      end
      expect_true(member.merge_enable, "op merged while merging was off");
    end
    for (int k = 0; k < count; k++) begin
      if (ops[members[k]].directed) begin
        expect_true(ops[members[k]].starts_group == (k == 0), $sformatf(
                    "directed op %0d is member %0d", ops[members[k]].seq, k));
      end
    end

    // combined value against serial execution on a random old value
    if ((head.op_class == ZAM_CL_CMP || head.op_class == ZAM_CL_WAIT) && $urandom_range(0, 2) != 0)
      old_value = head.compare & mask;
    else old_value = pick_value(head.size);
    current = old_value;
    for (int k = 0; k < count; k++) begin
      rets[k] = current;
      current = serial_step(ops[members[k]], current);
    end
    expected_new = current;
    pass_new = pass_apply(p, old_value, equal);
    case (head.op_class)
      ZAM_CL_WAIT: begin
        expect_true(p.combined[21:0] == head.operand[21:0], "WAIT pass lost its IDs");
        expect_true(pass_new == (old_value & mask), "WAIT changed the word");
      end
      ZAM_CL_LOGIC: begin
        expect_true(((p.combined[63:0] | p.combined[127:64]) & ~mask[63:0]) == '0,
                    "LOGIC combined value not masked to size");
        expect_true(
            pass_new == expected_new, $sformatf(
            "LOGIC group of %0d: pass gives %h, serial gives %h", count, pass_new, expected_new));
      end
      default: begin
        expect_true((p.combined & ~mask) == '0, "combined value not masked to size");
        expect_true(pass_new == expected_new, $sformatf(
                    "class %0d group of %0d: pass gives %h, serial gives %h",
                    head.op_class,
                    count,
                    pass_new,
                    expected_new
                    ));
      end
    endcase

    for (int k = 0; k < count; k++) begin
      expect_ret[members[k]] = rets[k] & mask;
      result.members[k] = members[k];
    end
    result.count = count;
    result.old_value = with_noise(old_value, head.size);
    result.equal = equal;

    // model state
    ring_valid[(cycle+RETIRE_DELAY)%RING] = 1'b1;
    ring_slot[(cycle+RETIRE_DELAY)%RING] = p.slot;
    ring_result[(cycle+RETIRE_DELAY)%RING] = result;
    model_inflight[slot]++;
    model_owed[slot] = 1'b0;
    acquisition_passes[slot]++;
    if (head.op_class == ZAM_CL_FP) last_fp_pass[slot] = cycle;
    passes++;
    merged_members += count - 1;
    if (count > max_group) max_group = count;
    pass_cycles.push_back(cycle);
    pass_slots.push_back(p.slot);
    pass_sizes.push_back(count);
  endtask

  // APPEND CHECK
  // The tracker looks the line up in A1 and settles the slot in A2, so its
  // view of the op is checked against this directory in A2. A hit whose slot
  // is released without refill in this cycle may already be gone here. The op
  // links from A3 in the next cycle, and the model counts it as linked from A2.
  bit link_due = 1'b0;
  zam_entry_t link_due_entry;
  zam_slot_t link_due_slot;
  bit last_link_valid = 1'b0;
  zam_line_addr_t last_link_line;
  zam_slot_t last_link_slot;

  // SETS NAMED IN THE PREVIOUS CYCLE
  bit look_prev_advance = 1'b0;
  bit look_prev_hold_valid = 1'b0;
  logic [ZAM_SET_W-1:0] look_prev_hold_set;
  bit look_prev_next_valid = 1'b0;
  logic [ZAM_SET_W-1:0] look_prev_next_set;
  int hold_run = 0;
  bit grant_prev = 1'b0;
  logic [ZAM_SET_W-1:0] grant_prev_set;

  // The fill engine chooses a victim from a snapshot of the set named in the
  // previous cycle: the held op when A2 held, the op in A1 when A2 advanced.
  task automatic check_snapshot_sets(bit hold, bit link_now, zam_slot_t hit_slot);
    logic [ZAM_SET_W-1:0] set;
    bit named;

    expect_true(victim.look_hold_valid == staged, "held op not named for the snapshot");
    if (staged) begin
      expect_true(victim.look_hold_set == zam_set_of(staged_op.line),
                  "held op named with another set");
    end
    expect_true(victim.look_next_valid == chain.valid, "op in A1 not named for the snapshot");
    if (chain.valid) begin
      expect_true(victim.look_next_set == zam_set_of(chain.req.line_addr),
                  "op in A1 named with another set");
    end
    expect_true(dir.lookup_line_addr_next == chain.line_addr_next,
                "next head address not passed to the directory");
    expect_true(dir.lookup_valid == chain.valid && dir.lookup_line_addr == chain.req.line_addr,
                "head not passed to the directory checker");
    expect_true(victim.advance == (!staged || link_now), "advance differs from the stage move");
    expect_true(victim.append_valid == (staged && !victim.req_valid),
                "append mark differs from a hit in A2");
    if (victim.append_valid && link_now) begin
      expect_true(victim.append_slot == hit_slot, "append mark on another slot");
    end

    if (victim.req_valid) begin
      set = zam_set_of(staged_op.line);
      if (look_prev_advance) begin
        named = look_prev_next_valid && (look_prev_next_set == set);
      end else begin
        named = look_prev_hold_valid && (look_prev_hold_set == set);
      end
      expect_true(named, "victim request without a snapshot of its set");
      snapshot_requests++;
      if (victim.grant && hold_run >= 3) long_holds_granted++;
      if (victim.grant && grant_prev && (grant_prev_set == set)) same_set_misses++;
    end
    hold_run = hold ? hold_run + 1 : 0;
    grant_prev = dir.alloc_valid;
    grant_prev_set = zam_set_of(dir.alloc_line_addr);

    if (victim.look_hold_valid && victim.look_next_valid) begin
      if (victim.look_hold_set == victim.look_next_set) candidate_same_sets++;
      else candidate_other_sets++;
    end
    free_marks += int'(victim.free_valid);
    look_prev_advance = victim.advance;
    look_prev_hold_valid = victim.look_hold_valid;
    look_prev_hold_set = victim.look_hold_set;
    look_prev_next_valid = victim.look_next_valid;
    look_prev_next_set = victim.look_next_set;
  endtask

  task automatic check_append();
    zam_slot_t slot;
    zam_slot_t view_slot;
    bit hit;
    bit view_hit;
    bit clash;
    bit expect_link;
    bit handshake;
    bit link_now;
    bit hold;
    handshake = chain.valid && chain.ready;
    link_now = u_tracker.step;

    // the op that left A2 in the previous cycle links now
    expect_true(merge.append_valid == link_due, "link not one cycle after A2");
    if (link_due && merge.append_valid) begin
      expect_true(merge.append_req.entry == link_due_entry && merge.append_slot == link_due_slot,
                  $sformatf("A3 links entry %0d to slot %0d, expected entry %0d on slot %0d",
                            merge.append_req.entry, merge.append_slot, link_due_entry,
                            link_due_slot));
    end
    expect_true(perf_ops == link_due, "op event mismatch");
    perf_ops_count += int'(perf_ops);
    hold = 1'b0;
    hit = 1'b0;
    slot = '0;
    expect_true(chain.ready == (!staged || link_now), "chain ready while the append stage holds");
    if (staged) begin
      hit = lookup(staged_op.line, slot);
      view_hit = u_tracker.second_hit_q;
      view_slot = u_tracker.second_slot_q;
      clash = view_hit && residency.release_valid && !residency.release_refill &&
          (residency.release_slot == view_slot);
      if (view_hit && !clash) begin
        expect_true(hit && (slot == view_slot), $sformatf(
                    "append stage sees a hit on slot %0d, directory hit %0d on slot %0d",
                    view_slot, hit, slot));
      end else if (!view_hit) begin
        expect_true(!hit, "append stage sees a miss on a resident line");
      end
      expect_link = view_hit ? !clash : victim.grant;
      expect_true(link_now == expect_link, $sformatf(
                  "link %0d, expected %0d (hit %0d, clash %0d)", link_now, expect_link, view_hit,
                  clash));
      hold = !view_hit && !victim.grant;
      expect_true(victim.req_valid == !view_hit, "victim request without a miss");
    end else begin
      expect_true(!victim.req_valid && !dir.alloc_valid && !link_now, "append without an op");
    end
    if (hold) hold_cycles++;
    expect_true(perf_set_full_hold == hold, "set-full hold event mismatch");
    perf_hold_count += int'(perf_set_full_hold);
    perf_merged_count += int'(perf_merged);

    check_snapshot_sets(hold, link_now, slot);

    if (first_cycle_check) begin
      expect_true(handshake, "op offered in the first cycle after reset not taken");
      first_cycle_check <= 1'b0;
    end

    // allocation of a new line
    if (dir.alloc_valid) begin
      zam_slot_t target;
      target = dir.alloc_slot;
      expect_true(link_now && victim.grant && (target == victim.slot),
                  "allocation without a grant");
      expect_true(dir.alloc_line_addr == staged_op.line, "allocation of another line");
      expect_true(
          dir_state_q[target] == ZAM_SLOT_INVALID || dir_state_q[target] == ZAM_SLOT_VALID,
          "allocation of a way with a fill or a recall");
      if (dir_state_q[target] == ZAM_SLOT_VALID) begin
        expect_true(
            line_queue[line_index[dir_line_q[target]]].size() == 0 &&
                    model_inflight[target] == 0 && !model_owed[target],
            "victim way still has work");
        allocations_over_valid++;
      end
      dir_state_q[target] <= ZAM_SLOT_NEED_FILL;
      dir_line_q[target]  <= dir.alloc_line_addr;
      fill_phase[target] = 1;
      fill_timer[target] = $urandom_range(fill_min, fill_max);
    end

    // the op joins the chain of the slot that holds its line
    if (link_now) begin
      op_t op;
      zam_slot_t target;
      op = staged_op;
      target = u_tracker.step_slot;
      if (dir.alloc_valid) begin
        expect_true(target == dir.alloc_slot, "miss linked away from its new way");
      end else begin
        expect_true(hit && (target == slot), $sformatf(
                    "op on line %h linked to slot %0d, line is in slot %0d (hit %0d)", op.line,
                    target, slot, hit));
      end
      if (last_link_valid && (last_link_line == op.line)) begin
        expect_true(target == last_link_slot, "two ops on one line in two slots");
        same_line_pairs++;
      end
      op.merge_enable = ctrl.merge_enable;
      ops[op.entry] = op;
      line_queue[line_index[op.line]].push_back(op.entry);
      staged = 1'b0;
      appends++;
      link_cycles.push_back(cycle);
    end
    last_link_valid = link_now;
    last_link_line  = staged_op.line;
    last_link_slot  = u_tracker.step_slot;
    link_due = link_now;
    link_due_entry = staged_op.entry;
    link_due_slot = u_tracker.step_slot;

    if (handshake) begin
      op_t op;
      op = presented;
      op.seq = seq_next;
      seq_next++;
      ops[op.entry]  = op;
      live[op.entry] = 1'b1;
      staged_op = op;
      staged = 1'b1;
      presenting = 1'b0;
      last_op   = op;
      have_last = 1'b1;
    end
  endtask

  // RESPONSE STAND-IN
  task automatic respond();
    // split answer of this cycle
    if (split_waits.size() > 0 && split_waits[0].due == cycle) begin
      split_wait_t wait_item;
      wait_item = split_waits.pop_front();
      if (!split.rsp_valid) begin
        fail("split response missing");
      end else begin
        expect_true(split.rsp_value == expect_ret[wait_item.entry], $sformatf(
                    "entry %0d (op %0d class %0d) returns %h, serial gives %h",
                    wait_item.entry,
                    ops[wait_item.entry].seq,
                    ops[wait_item.entry].op_class,
                    split.rsp_value,
                    expect_ret[wait_item.entry]
                    ));
      end
      free_queue.push_back(wait_item.entry);
    end else begin
      expect_true(!split.rsp_valid, "split response without a request");
    end

    // freed entry of this cycle
    if (free.valid) begin
      live[free.entry] = 1'b0;
      pool.push_back(free.entry);
    end

    // next split request, others first and the head last
    split.req_valid <= 1'b0;
    if (groups.size() > 0 && $urandom_range(0, 99) >= p_split_stall) begin
      result_t group;
      int member;
      group  = groups[0];
      member = (group_next + 1 < group.count) ? group_next + 1 : 0;
      split.req_valid <= 1'b1;
      split.req_entry <= group.members[member];
      split.req_old_value <= group.old_value;
      split.req_compare_equal <= group.equal;
      split_waits.push_back('{group.members[member], cycle + 1 + ZAM_SPLIT_LAT});
      group_next++;
      if (group_next == group.count) begin
        void'(groups.pop_front());
        group_next = 0;
      end
    end

    free.valid <= 1'b0;
    if (free_queue.size() > 0 && $urandom_range(0, 99) >= p_free_stall) begin
      free.valid <= 1'b1;
      free.entry <= free_queue.pop_front();
    end
  endtask

  // FILL STAND-IN
  // Up to two fills become held in one cycle, one on each lane.
  task automatic fill_step();
    bit filling_sent;
    int held_sent;
    int first_lane;
    bit ready_sent;
    filling_sent = 1'b0;
    held_sent = 0;
    first_lane = $urandom_range(0, 1);
    ready_sent = 1'b0;
    residency.filling_valid <= 1'b0;
    residency.held_valid <= '0;
    residency.ready_valid <= 1'b0;
    for (int slot = 0; slot < ZAM_SLOTS; slot++) begin
      if (fill_phase[slot] != 0 && fill_timer[slot] > 0) fill_timer[slot]--;
      if (fill_phase[slot] == 1 && fill_timer[slot] == 0 && !filling_sent) begin
        filling_sent = 1'b1;
        residency.filling_valid <= 1'b1;
        residency.filling_slot <= ZAM_SLOT_W'(slot);
        fill_phase[slot] = 2;
        fill_timer[slot] = $urandom_range(1, 4);
      end else if (fill_phase[slot] == 2 && fill_timer[slot] == 0 && held_sent < ZAM_FILL_LANES)
          begin
        int lane;
        lane = (held_sent == 0) ? first_lane : 1 - first_lane;
        held_sent++;
        residency.held_valid[lane]  <= 1'b1;
        residency.held_slot[lane]   <= ZAM_SLOT_W'(slot);
        residency.held_poison[lane] <= 2'($urandom_range(0, 3));
        fill_phase[slot] = 3;
        fill_timer[slot] = $urandom_range(1, 4);
      end else if (fill_phase[slot] == 3 && fill_timer[slot] == 0 && !ready_sent) begin
        ready_sent = 1'b1;
        residency.ready_valid <= 1'b1;
        residency.ready_slot <= ZAM_SLOT_W'(slot);
        fill_phase[slot] = 0;
      end
    end
  endtask

  // RECALL STAND-IN
  task automatic recall_step(bit release_now);
    bit drain_sent;
    bit release_sent;
    int active;
    drain_sent   = 1'b0;
    release_sent = 1'b0;
    residency.drain_valid <= 1'b0;
    residency.release_valid <= 1'b0;
    residency.release_refill <= 1'b0;

    active = 0;
    for (int slot = 0; slot < ZAM_SLOTS; slot++) begin
      active += int'(recall_phase[slot] != 0);
      if (recall_phase[slot] == 1 && recall_block_q[slot] && dir_state_q[slot] == ZAM_SLOT_VALID &&
          !first_pass_owed[slot] && inflight_zero[slot] && !drain_sent) begin
        expect_true(acquisition_passes[slot] > 0, "recall drained an acquisition without a pass");
        expect_true(model_inflight[slot] == 0 && !model_owed[slot], "recall drained a busy slot");
        drain_sent = 1'b1;
        residency.drain_valid <= 1'b1;
        residency.drain_slot <= ZAM_SLOT_W'(slot);
        recall_phase[slot] = 2;
        recall_timer[slot] = $urandom_range(2, 6);
      end else if (recall_phase[slot] == 2 && !release_sent) begin
        if (recall_timer[slot] > 0) begin
          recall_timer[slot]--;
        end else begin
          bit refill;
          refill = line_queue[line_index[dir_line_q[slot]]].size() > 0;
          release_sent = 1'b1;
          residency.release_valid  <= 1'b1;
          residency.release_slot   <= ZAM_SLOT_W'(slot);
          residency.release_refill <= refill;
          expect_refill[slot] = refill;
          recall_block_next[slot] <= 1'b0;
          recall_phase[slot] = 0;
          recalls_done++;
        end
      end
    end

    // new recall of a held line
    if (traffic_on && active < ZAM_RECALLS && $urandom_range(0, 999) < p_recall) begin
      zam_slot_t slot;
      if (lookup(lines[$urandom_range(0, lines.size()-1)], slot)) begin
        if (recall_phase[slot] == 0 && !expect_refill[slot] &&
            (dir_state_q[slot] == ZAM_SLOT_VALID || fill_phase[slot] == 3)) begin
          recall_phase[slot] = 1;
          recall_block_next[slot] <= 1'b1;
        end
      end
    end

    for (int slot = 0; slot < ZAM_SLOTS; slot++) recall_busy_q[slot] <= recall_phase[slot] != 0;
  endtask

  // INGRESS STAND-IN
  task automatic ingress_step();
    if (presenting) return;
    chain.valid <= 1'b0;
    if (pool.size() == 0) return;
    if (script.size() > 0) begin
      present(script.pop_front());
    end else if (traffic_on && $urandom_range(0, 99) < p_req) begin
      present(random_op());
    end
  endtask

  // LINE BUFFER STAND-IN
  task automatic line_buffer_step();
    int next;
    next = int'((cycle + 1) % RING);
    pass.retire_valid <= ring_valid[next];
    pass.retire_slot  <= ring_slot[next];
    if (ring_valid[next]) retiring.push_back(ring_result[next]);
    ring_valid[next] = 1'b0;
    pass.bubble <= $urandom_range(0, 99) < p_bubble;
    for (int slot = 0; slot < ZAM_SLOTS; slot++) owed_select[slot] = owed_prev[slot];
  endtask

  // TEST HELPERS
  typedef enum {
    ACT_WAIT,
    ACT_DRAIN,
    ACT_RESET,
    ACT_DONE
  } action_e;

  // Lines are never reused across phases, so a line left resident keeps its queue.
  function automatic zam_line_addr_t new_line(int set);
    zam_line_addr_t line;
    line = {ZAM_TAG_W'(32'h0035_0000 + line_serial * 13), ZAM_SET_W'(set)};
    line_index[line] = line_serial;
    line_serial++;
    return line;
  endfunction

  function automatic void set_lines(int count, int sets);
    lines.delete();
    for (int index = 0; index < count; index++) lines.push_back(new_line(index % sets));
  endfunction

  function automatic bit quiet();
    if (presenting || staged || link_due || script.size() > 0 || pool.size() != ZAM_ENTRIES)
      return 1'b0;
    for (int slot = 0; slot < ZAM_SLOTS; slot++) begin
      if (recall_phase[slot] != 0 || expect_refill[slot]) return 1'b0;
    end
    return 1'b1;
  endfunction

  function automatic void check_counters();
    for (int index = 0; index < MAX_LINES; index++) begin
      expect_true(line_queue[index].size() == 0, "op never issued");
    end
    expect_true(perf_ops_count == appends, $sformatf(
                "ops counter %0d, appended %0d", perf_ops_count, appends));
    expect_true(perf_passes_count == passes, "passes counter");
    expect_true(perf_merged_count == merged_members, $sformatf(
                "merged counter %0d, merged members %0d", perf_merged_count, merged_members));
    expect_true(perf_hold_count == hold_cycles, "set-full hold counter");
  endfunction

  // One op to each line, so that every line becomes resident.
  function automatic void warm_lines();
    foreach (lines[index]) begin
      script.push_back(shape_op(lines[index], ZAM_CL_ADD, ZAM_SIZE_8, 7, 0));
    end
  endfunction

  function automatic op_t directed_op(zam_line_addr_t line, zam_class_e op_class, zam_size_e size,
                                      int word, int offset, bit starts_group);
    op_t op;
    op = shape_op(line, op_class, size, word, offset);
    op.directed = 1'b1;
    op.starts_group = starts_group;
    return op;
  endfunction

  // THROUGHPUT WINDOW
  int window_appends;
  int window_passes;
  longint window_cycle;

  function automatic void window_open();
    window_appends = appends;
    window_passes  = passes;
    window_cycle   = cycle;
  endfunction

  function automatic void window_close(string what, real target);
    real ops_rate;
    ops_rate = real'(appends - window_appends) / real'(cycle - window_cycle);
    $display("%s: %0.3f ops per cycle, %0.3f passes per cycle", what, ops_rate,
             real'(passes - window_passes) / real'(cycle - window_cycle));
    expect_true(ops_rate >= target, $sformatf("%s below %0.2f ops per cycle", what, target));
  endfunction

  // DIRECTED SCRIPTS
  // Each row is class, size, word, byte offset, first member of its group, and
  // the compare value (0 random, 1 shared, 2 another).
  typedef int spec_row_t[6];

  localparam int SPEC_RACE = 0;  // three rows
  localparam int SPEC_ORDER = 3;  // 33 rows
  localparam int SPEC_FP_A = 36;  // three rows
  localparam int SPEC_FP_B = 39;  // three rows

  localparam spec_row_t SPEC[42] = '{
      // G takes op2 while its fold is in flight, op3 links H behind it
      '{
          0,
          3,
          1,
          0,
          1,
          0
      },
      '{0, 3, 1, 0, 0, 0},
      '{6, 3, 1, 0, 1, 0},
      // ADD, ADD, SWAP, ADD, SWAP, SWAP
      '{
          0,
          3,
          2,
          0,
          1,
          0
      },
      '{0, 3, 2, 0, 0, 0},
      '{6, 3, 2, 0, 1, 0},
      '{0, 3, 2, 0, 1, 0},
      '{6, 3, 2, 0, 1, 0},
      '{6, 3, 2, 0, 0, 0},
      // five ADDs make a full group and one more
      '{
          0,
          2,
          3,
          4,
          1,
          0
      },
      '{0, 2, 3, 4, 0, 0},
      '{0, 2, 3, 4, 0, 0},
      '{0, 2, 3, 4, 0, 0},
      '{0, 2, 3, 4, 1, 0},
      // any mix of CLR, SET and EOR
      '{
          1,
          1,
          3,
          2,
          1,
          0
      },
      '{1, 1, 3, 2, 0, 0},
      '{1, 1, 3, 2, 0, 0},
      '{1, 1, 3, 2, 0, 0},
      // compares with equal compare values, then another value
      '{
          7,
          4,
          4,
          0,
          1,
          1
      },
      '{7, 4, 4, 0, 0, 1},
      '{7, 4, 4, 0, 0, 1},
      '{7, 4, 4, 0, 1, 2},
      // one kind of max or min per group
      '{
          2,
          0,
          5,
          3,
          1,
          0
      },
      '{2, 0, 5, 3, 0, 0},
      '{3, 0, 5, 3, 1, 0},
      '{5, 0, 5, 3, 1, 0},
      // word, size and offset must match
      '{
          0,
          3,
          6,
          0,
          1,
          0
      },
      '{0, 3, 7, 0, 1, 0},
      '{0, 2, 7, 0, 1, 0},
      '{0, 2, 7, 4, 1, 0},
      // FP and WAIT stay alone
      '{
          8,
          3,
          0,
          0,
          1,
          0
      },
      '{8, 3, 0, 0, 1, 0},
      '{9, 3, 0, 0, 1, 0},
      '{9, 3, 0, 0, 1, 0},
      '{6, 3, 0, 0, 1, 0},
      '{6, 3, 0, 0, 0, 0},
      // FP interlock, two lines
      '{
          8,
          3,
          0,
          0,
          1,
          0
      },
      '{0, 3, 0, 0, 1, 0},
      '{0, 3, 1, 0, 1, 0},
      '{8, 2, 2, 4, 1, 0},
      '{8, 1, 3, 6, 1, 0},
      '{6, 3, 0, 0, 1, 0}
  };

  function automatic void push_spec(zam_line_addr_t line, int first, int count);
    logic [127:0] shared;
    shared = random_wide();
    for (int k = first; k < first + count; k++) begin
      op_t op;
      op = directed_op(
          line,
          zam_class_e'(SPEC[k][0]),
          zam_size_e'(SPEC[k][1]),
          SPEC[k][2],
          SPEC[k][3],
          SPEC[k][4] != 0
      );
      op.keep_compare = SPEC[k][5] != 0;
      if (SPEC[k][5] == 1) op.compare = shared;
      if (SPEC[k][5] == 2) op.compare = ~shared;
      script.push_back(op);
    end
  endfunction

  // Lines 0 to 8 open a group each and line 8 reclaims the entry of line 0.
  // Line 0 then reclaims the entry of line 1, and line 1 that of line 2.
  localparam int RECLAIM_ORDER[15] = '{0, 1, 2, 3, 4, 5, 6, 7, 8, 8, 1, 0, 2, 1, 3};
  localparam int RECLAIM_STARTS[15] = '{1, 1, 1, 1, 1, 1, 1, 1, 1, 0, 0, 1, 0, 1, 0};
  zam_line_addr_t reclaim_lines[$];

  // DIRECTED: GROUP FORMATION AND ORDER
  function automatic action_e plan_order(int step, output int arg);
    arg = 0;
    case (step)
      0: begin
        set_lines(3, 3);
        fill_min = 3;
        fill_max = 6;
        warm_lines();
        return ACT_DRAIN;
      end
      1: begin
        // G takes op2 while its fold is in flight, op3 links H behind it
        push_spec(lines[0], SPEC_RACE, 3);
        return ACT_DRAIN;
      end
      2: begin
        // groups formed behind a fill
        fill_min = 150;
        fill_max = 150;
        push_spec(new_line(1), SPEC_ORDER, 33);
        return ACT_DRAIN;
      end
      3: begin
        // nine open groups for eight table entries: the oldest entry goes first
        fill_min = 150;
        fill_max = 150;
        reclaim_lines.delete();
        for (int k = 0; k < 9; k++) reclaim_lines.push_back(new_line(k));
        for (int k = 0; k < 15; k++) begin
          script.push_back(
              directed_op(
              reclaim_lines[RECLAIM_ORDER[k]], ZAM_CL_ADD, ZAM_SIZE_8, 0, 0, RECLAIM_STARTS[k] != 0
              ));
        end
        return ACT_DRAIN;
      end
      4: begin
        // merging off: every op is a group of its own
        merge_enable_q = 1'b0;
        fill_min = 3;
        fill_max = 6;
        for (int k = 0; k < 6; k++) begin
          script.push_back(directed_op(lines[2], ZAM_CL_ADD, ZAM_SIZE_8, 1, 0, 1));
        end
        return ACT_DRAIN;
      end
      default: begin
        merge_enable_q = 1'b1;
        expect_true(max_group == 4, $sformatf("largest group %0d, expected 4", max_group));
        return ACT_DONE;
      end
    endcase
  endfunction

  // DIRECTED: FP INTERLOCK
  function automatic action_e plan_fp_gap(int step, output int arg);
    arg = 0;
    case (step)
      0: begin
        set_lines(3, 3);
        warm_lines();
        return ACT_DRAIN;
      end
      1: begin
        merge_enable_q = 1'b0;
        // lines 0 and 1 alternate, FP ops of line 0 wait out their gap
        for (int round = 0; round < 20; round++) begin
          push_spec(lines[0], SPEC_FP_A, 3);
          push_spec(lines[1], SPEC_FP_B, 3);
        end
        return ACT_DRAIN;
      end
      2: begin
        merge_enable_q = 1'b1;
        class_weight = '{5, 0, 0, 0, 0, 0, 0, 0, 80, 15};
        p_req = 100;
        traffic_on = 1'b1;
        arg = 3000;
        return ACT_WAIT;
      end
      3: return ACT_DRAIN;
      default: return ACT_DONE;
    endcase
  endfunction

  // DIRECTED: SET-FULL HOLD
  int hold_before;

  function automatic action_e plan_hold(int step, output int arg);
    arg = 0;
    case (step)
      0: begin
        set_lines(10, 1);
        fill_min = 200;
        fill_max = 200;
        for (int index = 0; index < 9; index++) begin
          script.push_back(directed_op(lines[index], ZAM_CL_ADD, ZAM_SIZE_8, 0, 0, 1));
        end
        arg = 60;
        return ACT_WAIT;
      end
      1: begin
        expect_true(staged && staged_op.line == lines[8], "ninth line not waiting");
        expect_true(hold_cycles >= 45, $sformatf("only %0d hold cycles", hold_cycles));
        hold_before = hold_cycles;
        return ACT_DRAIN;
      end
      default: begin
        expect_true(hold_cycles > hold_before + 100, "hold ended before a way was free");
        return ACT_DONE;
      end
    endcase
  endfunction

  // DIRECTED: RECALL RACING THE FIRST PASS, THEN RANDOM RECALLS
  function automatic action_e plan_recall(int step, output int arg);
    arg = 0;
    case (step)
      0: begin
        set_lines(8, 2);
        fill_min = 2;
        fill_max = 12;
        recall_on_held = 1'b1;
        p_same = 40;
        p_req = 60;
        traffic_on = 1'b1;
        arg = 4000;
        return ACT_WAIT;
      end
      1: return ACT_DRAIN;
      2: begin
        // both slots of a cycle with two held reports owe their first pass
        expect_true(held_pairs >= 10, $sformatf(
                    "only %0d cycles with two held reports under recall", held_pairs));
        recall_on_held = 1'b0;
        p_recall = 60;
        traffic_on = 1'b1;
        arg = 8000;
        return ACT_WAIT;
      end
      3: return ACT_DRAIN;
      default: begin
        expect_true(recalls_done > 50 && refills_done > 10, $sformatf(
                    "only %0d recalls and %0d refills", recalls_done, refills_done));
        return ACT_DONE;
      end
    endcase
  endfunction

  // THROUGHPUT ON ONE HOT WORD
  function automatic action_e plan_hot(bit merging, int step, output int arg);
    arg = 0;
    case (step)
      0: begin
        set_lines(1, 1);
        warm_lines();
        return ACT_DRAIN;
      end
      1: begin
        merge_enable_q = merging;
        hot_mode = 1'b1;
        p_req = 100;
        traffic_on = 1'b1;
        arg = 200;
        return ACT_WAIT;
      end
      2: begin
        window_open();
        arg = 20000;
        return ACT_WAIT;
      end
      3: begin
        window_close(merging ? "hot word, merging on" : "hot word, merging off", 0.95);
        return ACT_DRAIN;
      end
      default: begin
        hot_mode = 1'b0;
        if (!merging) expect_true(max_group == 1, "merged with merging off");
        return ACT_DONE;
      end
    endcase
  endfunction

  // ONE GROUP PER CYCLE FROM A BACKLOG
  function automatic void backlog_fill(bit merging);
    merge_enable_q = merging;
    fill_min = 300;
    fill_max = 300;
    set_lines(1, 1);
    pass_cycles.delete();
    for (int k = 0; k < ZAM_ENTRIES; k++) begin
      script.push_back(shape_op(lines[0], ZAM_CL_ADD, ZAM_SIZE_8, 0, 0));
    end
  endfunction

  function automatic void backlog_check(bit merging);
    int run;
    int expected;
    expected = merging ? ZAM_ENTRIES / ZAM_MAX_MEMBERS : ZAM_ENTRIES;
    expect_true(pass_cycles.size() == expected, $sformatf(
                "%0d passes, expected %0d", pass_cycles.size(), expected));
    run = 1;
    for (int k = 1; k < pass_cycles.size(); k++) begin
      if (pass_cycles[k] == pass_cycles[k-1] + 1) run++;
    end
    $display("backlog, merging %0d: %0d passes, %0d back to back", merging, pass_cycles.size(),
             run);
    expect_true(run == expected, "backlog did not issue one group per cycle");
  endfunction

  function automatic action_e plan_backlog(int step, output int arg);
    arg = 0;
    case (step)
      0: begin
        backlog_fill(1'b0);
        return ACT_DRAIN;
      end
      1: begin
        backlog_check(1'b0);
        backlog_fill(1'b1);
        return ACT_DRAIN;
      end
      default: begin
        backlog_check(1'b1);
        return ACT_DONE;
      end
    endcase
  endfunction

  // SCATTERED RESIDENT LINES
  function automatic action_e plan_scattered(int step, output int arg);
    arg = 0;
    case (step)
      0: begin
        set_lines(32, 16);
        warm_lines();
        return ACT_DRAIN;
      end
      1: begin
        merge_enable_q = 1'b0;
        class_weight = '{20, 10, 4, 4, 4, 4, 10, 20, 12, 12};
        p_req = 100;
        traffic_on = 1'b1;
        arg = 200;
        return ACT_WAIT;
      end
      2: begin
        window_open();
        arg = 20000;
        return ACT_WAIT;
      end
      3: begin
        window_close("scattered lines", 0.95);
        return ACT_DRAIN;
      end
      default: return ACT_DONE;
    endcase
  endfunction

  // APPEND STAGE CORNERS
  // Pairs on one new line, misses that may take the way of the next op's
  // line, a burst of misses on one empty set, then recalls racing the stage.
  function automatic action_e plan_append(int step, output int arg);
    zam_line_addr_t line;
    arg = 0;
    case (step)
      0: begin
        set_lines(8, 1);
        fill_min = 2;
        fill_max = 4;
        warm_lines();
        return ACT_DRAIN;
      end
      1: begin
        rotate_fixed = 1'b1;
        for (int round = 0; round < 30; round++) begin
          op_t stale;
          line = new_line(0);
          script.push_back(shape_op(line, ZAM_CL_ADD, ZAM_SIZE_8, 0, 0));
          script.push_back(shape_op(line, ZAM_CL_SWAP, ZAM_SIZE_8, 1, 0));
          script.push_back(shape_op(new_line(0), ZAM_CL_ADD, ZAM_SIZE_8, 2, 0));
          stale = shape_op(lines[0], ZAM_CL_ADD, ZAM_SIZE_8, 3, 0);
          stale.take_victim = 1'b1;
          script.push_back(stale);
        end
        return ACT_DRAIN;
      end
      2: begin
        rotate_fixed = 1'b0;
        link_cycles.delete();
        for (int way = 0; way < ZAM_WAYS; way++) begin
          script.push_back(shape_op(new_line(5), ZAM_CL_ADD, ZAM_SIZE_8, 0, 0));
        end
        return ACT_DRAIN;
      end
      3: begin
        expect_true(link_cycles.size() == ZAM_WAYS, $sformatf(
                    "%0d links in the burst", link_cycles.size()));
        for (int k = 1; k < link_cycles.size(); k++) begin
          expect_true(link_cycles[k] == link_cycles[k-1] + 1, "burst of misses not back to back");
        end
        set_lines(6, 1);
        warm_lines();
        return ACT_DRAIN;
      end
      4: begin
        p_recall = 300;
        p_same = 30;
        p_req = 100;
        traffic_on = 1'b1;
        arg = 6000;
        return ACT_WAIT;
      end
      5: return ACT_DRAIN;
      6: begin
        traffic_on = 1'b1;
        arg = 3000;
        return ACT_WAIT;
      end
      7: return ACT_DRAIN;
      default: begin
        $display("append: %0d bypasses, %0d stale hits on a new victim, %0d released hits",
                 cover_bypass, cover_taken, cover_released);
        $display("append: %0d clashes in A2, %0d same-line pairs, %0d victims over lines",
                 cover_clash, same_line_pairs, allocations_over_valid);
        $display("append: %0d refills for an op in A3 alone", cover_link_refill);
        expect_true(cover_bypass >= 30 && same_line_pairs >= 30, "too few same-line pairs");
        expect_true(cover_taken > 0, "no hit on a way taken in the same cycle");
        expect_true(cover_released > 0 && cover_clash > 0, "no release meeting the append stage");
        expect_true(cover_link_refill > 0, "no release meeting an op in A3");
        return ACT_DONE;
      end
    endcase
  endfunction

  // RANDOM MIX WITH EVERY DISTURBANCE
  // Three rounds of six traffic parts, with a reset in the middle of traffic
  // between rounds.
  function automatic action_e plan_random(int step, output int arg);
    int part;
    arg = 0;
    if (step == 0) begin
      set_lines($urandom_range(2, 24), $urandom_range(1, 16));
      p_req = $urandom_range(30, 100);
      p_same = $urandom_range(0, 80);
      p_deny = $urandom_range(0, 30);
      p_bubble = $urandom_range(0, 10);
      p_recall = $urandom_range(0, 30);
      p_split_stall = $urandom_range(0, 40);
      p_free_stall = $urandom_range(0, 40);
      p_refill_stall = $urandom_range(0, 50);
      fill_min = $urandom_range(2, 10);
      fill_max = fill_min + $urandom_range(0, 40);
      $display("lines %0d, req %0d, same %0d, deny %0d, bubble %0d, recall %0d", lines.size(),
               p_req, p_same, p_deny, p_bubble, p_recall);
    end
    if (step >= 21) return ACT_DONE;
    if (step == 20) return ACT_DRAIN;
    part = step % 7;
    if (part == 6) begin
      arg = $urandom_range(1, 4);
      return ACT_RESET;
    end
    traffic_on = 1'b1;
    merge_enable_q = $urandom_range(0, 3) != 0;
    arg = $urandom_range(500, 2500);
    return ACT_WAIT;
  endfunction

  function automatic action_e plan(int step, output int arg);
    case (test_name)
      "order": return plan_order(step, arg);
      "fp_gap": return plan_fp_gap(step, arg);
      "hold": return plan_hold(step, arg);
      "recall": return plan_recall(step, arg);
      "hot_off": return plan_hot(1'b0, step, arg);
      "hot_on": return plan_hot(1'b1, step, arg);
      "backlog": return plan_backlog(step, arg);
      "scattered": return plan_scattered(step, arg);
      "append": return plan_append(step, arg);
      default: return plan_random(step, arg);
    endcase
  endfunction

  assign ctrl = '{merge_enable: merge_enable_q, default: '0};

  // COVERAGE OF INTERNAL CORNERS
  // Counted from unit internals for the log only, never used as expected values.
  int cover_clash = 0;
  int cover_released = 0;
  int cover_taken = 0;
  int cover_bypass = 0;
  int cover_reclaim = 0;
  int cover_closing = 0;
  int cover_pop_push = 0;
  int cover_refill_read = 0;
  int cover_forward = 0;
  int cover_full = 0;
  int cover_link_refill = 0;

  always @(posedge clk) begin
    if (rst_n) begin
      cover_clash += int'(u_tracker.release_clash);
      cover_released += int'(chain.valid && chain.ready && dir.lookup_hit &&
                             u_tracker.lookup_released);
      cover_taken += int'(chain.valid && chain.ready && dir.lookup_hit && u_tracker.lookup_taken);
      cover_bypass += int'(chain.valid && chain.ready && u_tracker.lookup_bypass);
      cover_reclaim += int'(u_combiner.u_merge.open_new && !u_combiner.u_merge.hit_found &&
                            !u_combiner.u_merge.free_found);
      cover_closing += int'(merge.append_valid &&
                            ((u_combiner.u_merge.slot_hit & u_combiner.u_merge.closing) != '0));
      cover_pop_push += int'(u_tracker.issue_valid && merge.append_valid && !merge.merge &&
                             (u_tracker.link_slot == u_tracker.issue_slot));
      cover_refill_read += int'(u_tracker.refill_read);
      cover_forward += int'(u_combiner.u_merge.fold_valid_q && u_combiner.u_merge.fold_forward_q);
      cover_full += int'(merge.merge && (merge.merge_index == 2'd3));
      cover_link_refill += int'(residency.release_valid && residency.release_refill &&
                                merge.append_valid && (u_tracker.link_slot == residency.release_slot) &&
                                !u_tracker.chain_valid[residency.release_slot]);
    end
  end

  // TEST SEQUENCE
  // Plans do no waiting of their own, so every wait below exists once.
  initial begin
    action_e action;
    int arg;
    int waited;
    if (!$value$plusargs("TEST=%s", test_name)) test_name = "random";
    void'($value$plusargs("TRACE=%d", trace_slot));
    repeat (8) @(negedge clk);
    for (int step = 0; step < 1000; step++) begin
      action = plan(step, arg);
      if (action == ACT_DONE) break;
      case (action)
        ACT_WAIT: repeat (arg) @(negedge clk);
        ACT_RESET: begin
          reset_cycles_left = arg;
          repeat (arg + 2) @(negedge clk);
        end
        default: begin
          traffic_on = 1'b0;
          waited = 0;
          while (!quiet() && waited < DRAIN_LIMIT) begin
            @(negedge clk);
            waited++;
          end
          if (!quiet()) begin
            fail($sformatf(
                 "no progress: %0d entries free, %0d ops on line 0",
                 pool.size(),
                 line_queue[0].size()
                 ));
          end
          repeat (4) @(negedge clk);
        end
      endcase
    end
    traffic_on = 1'b0;
    check_counters();
    $display("corners: %0d release clashes, %0d table reclaims, %0d merges refused at issue",
             cover_clash, cover_reclaim, cover_closing);
    $display("corners: %0d issue and append on one slot, %0d refill reads, %0d forwarded folds",
             cover_pop_push, cover_refill_read, cover_forward);
    $display("corners: %0d full groups, %0d cycles with two held reports", cover_full, held_pairs);
    $display("victim snapshot: %0d requests, %0d granted after three held cycles,",
             snapshot_requests, long_holds_granted,
             " %0d in the set granted just before, A1 and A2 in one set %0d and apart %0d,",
             same_set_misses, candidate_same_sets, candidate_other_sets,
             " %0d resets with an op in A2, %0d slots marked free", resets_with_staged, free_marks);
    $display("%s: %0d appends, %0d passes, %0d merged, %0d hold cycles, %0d recalls, %0d checks",
             test_name, appends, passes, merged_members, hold_cycles, recalls_done, checks);
    if (errors == 0) $display("PASS %s", test_name);
    else $display("FAIL %s (%0d errors)", test_name, errors);
    $finish;
  end

endmodule
