// Functional cover points of the top-level testbench, sampled at the ports and inside the DUT.
module zam_tb_coverage
  import zam_pkg::*;
(
    input logic clk
);

  // REQUEST FIELDS BY ENTRY
  logic       [3:0] opcode_of   [ZAM_ENTRIES];
  logic       [3:0] func_of     [ZAM_ENTRIES];
  logic       [2:0] size_of     [ZAM_ENTRIES];
  logic             store_of    [ZAM_ENTRIES];
  zam_class_e       class_of    [ZAM_ENTRIES];  // class of the pass led by the entry
  zam_size_e        pass_size_of[ZAM_ENTRIES];

  // RECALL LOOKUP STATES
  typedef enum int {
    RECALL_ABSENT,
    RECALL_NEED_FILL,
    RECALL_FILLING,
    RECALL_VALID_IDLE,
    RECALL_VALID_CHAIN,
    RECALL_DRAINING,
    RECALL_WRITE_BACK
  } recall_state_e;

  // BARRIER EVENTS
  typedef enum int {
    BARRIER_RELEASE_GEN0,
    BARRIER_RELEASE_GEN1,
    BARRIER_WRAP,
    BARRIER_BUSY
  } barrier_event_e;

  logic [ZAM_BARRIERS-1:0] released_q;
  logic [ZAM_BARRIERS-1:0] last_generation_q;

  // COVERGROUPS
  covergroup request_cg with function sample (logic [3:0] opcode, logic [2:0] size, logic hit);
    option.per_instance = 1;
    opcode_cp: coverpoint opcode {
      bins store = {ZAM_OP_STORE};
      bins load = {ZAM_OP_LOAD};
      bins swap = {ZAM_OP_SWAP};
      bins compare = {ZAM_OP_COMPARE};
      bins wait_op = {ZAM_OP_WAIT};
    }
    size_cp: coverpoint size {
      bins size_1 = {ZAM_SIZE_1};
      bins size_2 = {ZAM_SIZE_2};
      bins size_4 = {ZAM_SIZE_4};
      bins size_8 = {ZAM_SIZE_8};
      bins size_16 = {ZAM_SIZE_16};
    }
    hit_cp: coverpoint hit {
      bins miss = {1'b0};
      bins hit = {1'b1};
    }
    opcode_hit_cx: cross opcode_cp, hit_cp;
    size_hit_cx: cross size_cp, hit_cp;
  endgroup

  // Sampled for AtomicStore and AtomicLoad only, the opcodes that carry a function.
  covergroup function_cg with function sample (logic [3:0] func, logic hit);
    option.per_instance = 1;
    func_cp: coverpoint func {
      bins add = {ZAM_FN_ADD};
      bins clr = {ZAM_FN_CLR};
      bins eor = {ZAM_FN_EOR};
      bins set = {ZAM_FN_SET};
      bins smax = {ZAM_FN_SMAX};
      bins smin = {ZAM_FN_SMIN};
      bins umax = {ZAM_FN_UMAX};
      bins umin = {ZAM_FN_UMIN};
      bins fadd = {ZAM_FN_FADD};
      bins fmin = {ZAM_FN_FMIN};
      bins fmax = {ZAM_FN_FMAX};
    }
    hit_cp: coverpoint hit {
      bins miss = {1'b0};
      bins hit = {1'b1};
    }
    func_hit_cx: cross func_cp, hit_cp;
  endgroup

  covergroup merge_cg with function sample (zam_class_e op_class, logic [ZAM_MEMBER_W-1:0] count_minus_one);
    option.per_instance = 1;
    class_cp: coverpoint op_class {
      bins add = {ZAM_CL_ADD};
      bins logic_op = {ZAM_CL_LOGIC};
      bins smax = {ZAM_CL_SMAX};
      bins smin = {ZAM_CL_SMIN};
      bins umax = {ZAM_CL_UMAX};
      bins umin = {ZAM_CL_UMIN};
      bins swap = {ZAM_CL_SWAP};
      bins compare = {ZAM_CL_CMP};
    }
    members_cp: coverpoint count_minus_one {
      bins one = {2'd0};
      bins two = {2'd1};
      bins three = {2'd2};
      bins four = {2'd3};
    }
    class_members_cx: cross class_cp, members_cp;
  endgroup

  // Sampled for groups of two or more members.
  covergroup store_load_cg with function sample (int stores, int members);
    option.per_instance = 1;
    mix_cp: coverpoint (stores == 0) ? 0 : (stores == members) ? 2 : 1 {
      bins loads_only = {0};
      bins stores_and_loads = {1};
      bins stores_only = {2};
    }
  endgroup

  covergroup compare_cg with function sample (logic equal, logic merged, logic wide);
    option.per_instance = 1;
    equal_cp: coverpoint equal {
      bins fails = {1'b0};
      bins succeeds = {1'b1};
    }
    group_cp: coverpoint merged {
      bins single = {1'b0};
      bins merged = {1'b1};
    }
    width_cp: coverpoint wide {
      bins narrow = {1'b0};
      bins wide = {1'b1};
    }
    compare_cx: cross equal_cp, group_cp, width_cp;
  endgroup

  covergroup recall_cg with function sample (recall_state_e state);
    option.per_instance = 1;
    state_cp: coverpoint state {
      bins absent = {RECALL_ABSENT};
      bins need_fill = {RECALL_NEED_FILL};
      bins filling = {RECALL_FILLING};
      bins valid_idle = {RECALL_VALID_IDLE};
      bins valid_chain = {RECALL_VALID_CHAIN};
      bins draining = {RECALL_DRAINING};
      bins write_back = {RECALL_WRITE_BACK};
    }
  endgroup

  covergroup barrier_cg with function sample (barrier_event_e kind);
    option.per_instance = 1;
    event_cp: coverpoint kind {
      bins release_gen0 = {BARRIER_RELEASE_GEN0};
      bins release_gen1 = {BARRIER_RELEASE_GEN1};
      bins wrap = {BARRIER_WRAP};
      bins busy = {BARRIER_BUSY};
    }
  endgroup

  covergroup watch_cg with function sample (logic full, logic arm);
    option.per_instance = 1;
    full_cp: coverpoint full {
      bins full = {1'b1};
    }
    refused_cp: coverpoint full && arm {
      bins refused = {1'b1};
    }
  endgroup

  covergroup response_cg with function sample (logic [3:0] status);
    option.per_instance = 1;
    status_cp: coverpoint status {
      bins ok = {ZAM_ST_OK};
      bins illegal = {ZAM_ST_ILLEGAL};
      bins poison = {ZAM_ST_POISON};
      bins ecc = {ZAM_ST_ECC};
      bins bar_err = {ZAM_ST_BAR_ERR};
      bins bar_busy = {ZAM_ST_BAR_BUSY};
      bins not_armed = {ZAM_ST_NOT_ARMED};
    }
  endgroup

  covergroup wake_cg with function sample (logic [1:0] reason);
    option.per_instance = 1;
    reason_cp: coverpoint reason {
      bins write = {ZAM_WAKE_WRITE};
      bins recall = {ZAM_WAKE_RECALL};
      bins evict = {ZAM_WAKE_EVICT};
    }
  endgroup

  request_cg    request_cov = new;
  function_cg   function_cov = new;
  merge_cg      merge_cov = new;
  store_load_cg store_load_cov = new;
  compare_cg    compare_cov = new;
  recall_cg     recall_cov = new;
  barrier_cg    barrier_cov = new;
  watch_cg      watch_cov = new;
  response_cg   response_cov = new;
  wake_cg       wake_cov = new;

  // REQUESTS
  // The decoded fields are kept by entry when the ingress pushes the request,
  // and the hit is the registered directory lookup in the cycle the op links.
  always @(posedge clk) begin
    zam_entry_t entry;
    if (tb_top.u_dut.rst_ni) begin
      if (tb_top.u_dut.u_ingress.chain_push) begin
        entry = tb_top.u_dut.u_ingress.capture_entry_q;
        opcode_of[entry] <= tb_top.u_dut.u_ingress.capture_opcode_q;
        func_of[entry]   <= tb_top.u_dut.u_ingress.capture_func_q;
        size_of[entry]   <= tb_top.u_dut.u_ingress.capture_size_q;
      end
      if (tb_top.u_dut.u_tracker.link) begin
        entry = tb_top.u_dut.u_tracker.link_req_q.entry;
        store_of[entry] <= tb_top.u_dut.u_tracker.link_req_q.store;
        request_cov.sample(opcode_of[entry], size_of[entry], tb_top.u_dut.u_tracker.link_hit_q);
        if (opcode_of[entry] inside {ZAM_OP_STORE, ZAM_OP_LOAD}) begin
          function_cov.sample(func_of[entry], tb_top.u_dut.u_tracker.link_hit_q);
        end
      end
    end
  end

  // PASSES AND COMPARE RESULTS
  always @(posedge clk) begin
    zam_pass_t        pass;
    zam_pass_result_t result;
    int               stores;
    if (tb_top.u_dut.rst_ni && tb_top.u_dut.pass_bus.valid) begin
      pass = tb_top.u_dut.pass_bus.pass;
      class_of[pass.head] <= pass.op_class;
      pass_size_of[pass.head] <= pass.size;
      if (pass.op_class inside {[ZAM_CL_ADD : ZAM_CL_CMP]}) begin
        merge_cov.sample(pass.op_class, pass.members.count_minus_one);
        if (pass.members.count_minus_one != '0) begin
          stores = int'(store_of[pass.head]);
          for (int member = 0; member < ZAM_MAX_MEMBERS - 1; member++) begin
            if (member < int'(pass.members.count_minus_one)) begin
              stores += int'(store_of[pass.members.others[member]]);
            end
          end
          store_load_cov.sample(stores, int'(pass.members.count_minus_one) + 1);
        end
      end
    end
    if (tb_top.u_dut.rst_ni && tb_top.u_dut.result_bus.valid) begin
      result = tb_top.u_dut.result_bus.result;
      if (class_of[result.head] == ZAM_CL_CMP && result.status == ZAM_ST_OK) begin
        compare_cov.sample(result.compare_equal, result.members.count_minus_one != '0,
                           pass_size_of[result.head] == ZAM_SIZE_16);
      end
    end
  end

  // RECALL LOOKUP
  // The state is that of the way holding the line when the engine checks the
  // directory and the pending write-back table, two cycles after the request.
  always @(posedge clk) begin
    zam_line_addr_t  line;
    zam_slot_t       slot;
    zam_slot_state_e state;
    recall_state_e   seen;
    if (tb_top.u_dut.rst_ni && tb_top.u_dut.u_recall_engine.lookup2_valid_q) begin
      line = tb_top.u_dut.u_recall_engine.lookup2_addr_q;
      seen = RECALL_ABSENT;
      for (int way = 0; way < ZAM_WAYS; way++) begin
        slot  = {zam_set_of(line), ZAM_WAY_W'(way)};
        state = tb_top.u_dut.dir_bus.state[slot];
        if (state != ZAM_SLOT_INVALID && tb_top.u_dut.dir_bus.tag[slot] == zam_tag_of(line)) begin
          case (state)
            ZAM_SLOT_NEED_FILL: seen = RECALL_NEED_FILL;
            ZAM_SLOT_FILLING:   seen = RECALL_FILLING;
            ZAM_SLOT_DRAINING:  seen = RECALL_DRAINING;
            default: begin
              seen = tb_top.u_dut.u_tracker.chain_valid[slot] ? RECALL_VALID_CHAIN : RECALL_VALID_IDLE;
            end
          endcase
        end
      end
      if (tb_top.u_dut.u_recall_engine.wb_table_hit_i) seen = RECALL_WRITE_BACK;
      recall_cov.sample(seen);
    end
  end

  // BARRIERS, WATCH TABLE AND PORTS
  always @(posedge clk) begin
    logic [ZAM_BARRIER_W-1:0] barrier;
    if (!tb_top.u_dut.rst_ni) begin
      released_q <= '0;
    end else begin
      if (tb_top.evt_valid && tb_top.u_dut.evt_ready_i) begin
        if (tb_top.evt_type == ZAM_EVT_RELEASE) begin
          barrier = tb_top.evt_barrier;
          barrier_cov.sample(tb_top.evt_generation ? BARRIER_RELEASE_GEN1 : BARRIER_RELEASE_GEN0);
          if (released_q[barrier] && last_generation_q[barrier] && !tb_top.evt_generation) begin
            barrier_cov.sample(BARRIER_WRAP);
          end
          released_q[barrier] <= 1'b1;
          last_generation_q[barrier] <= tb_top.evt_generation;
        end else begin
          wake_cov.sample(tb_top.evt_reason);
        end
      end
      if (tb_top.rsp_valid && tb_top.u_dut.rsp_ready_i) begin
        response_cov.sample(tb_top.rsp_status);
        if (tb_top.rsp_status == ZAM_ST_BAR_BUSY) barrier_cov.sample(BARRIER_BUSY);
      end
      if (&tb_top.u_dut.u_watch_table.valid_q) begin
        watch_cov.sample(1'b1, tb_top.u_dut.watch_bus.arm_valid);
      end
    end
  end

  // BOUNDARY PROBES
  // Cycles of interest of the boundary tests, counted into the test class.
  // An op taken by the first append stage, or held in the second or third,
  // is compared with the allocation, eviction or release of its own cycle or
  // of the cycle before. The release is taken from the residency interface
  // and not from the write-back handoff, because the two need not fall in
  // one cycle.
  logic                                                alloc_q;
  zam_line_addr_t                                      alloc_line_q;
  logic                                                evict_q;
  zam_line_addr_t                                      evict_line_q;
  logic                                                release_q;
  logic                                                release_refill_q;
  zam_slot_t                                           release_slot_q;
  zam_line_addr_t                                      release_line_q;
  logic           [ZAM_FILL_LANES-1:0]                 beat0_q;
  logic           [ZAM_FILL_LANES-1:0]                 beat1_q;
  logic           [ZAM_FILL_LANES-1:0]                 beat_poison_q;
  logic           [ZAM_FILL_LANES-1:0][ZAM_MSHR_W-1:0] beat_tag_q;

  always @(posedge clk) begin
    logic                                                take;
    zam_line_addr_t                                      line;
    zam_slot_t                                           slot;
    zam_line_addr_t                                      released_line;
    logic                                                slot_hit;
    logic           [ZAM_FILL_LANES-1:0]                 accept;
    logic           [ZAM_FILL_LANES-1:0]                 beat;
    logic           [ZAM_FILL_LANES-1:0]                 poison;
    logic           [ZAM_FILL_LANES-1:0][ZAM_MSHR_W-1:0] tag;
    logic           [ZAM_FILL_LANES-1:0]                 back_to_back;
    logic           [ZAM_FILL_LANES-1:0]                 pair_poison;
    logic           [               1:0]                 pattern;
    if (!tb_top.u_dut.rst_ni) begin
      alloc_q   <= 1'b0;
      evict_q   <= 1'b0;
      release_q <= 1'b0;
      beat0_q   <= '0;
      beat1_q   <= '0;
    end else begin
      // lookups after an allocation, an eviction or a release
      take = tb_top.u_dut.chain_bus.valid && tb_top.u_dut.chain_bus.ready;
      line = tb_top.u_dut.chain_bus.req.line_addr;
      if (take && alloc_q && line == alloc_line_q) begin
        zam_tb_tests::probe_hits[zam_tb_tests::PROBE_ALLOC_LINE]++;
      end
      if (take && alloc_q && line != alloc_line_q &&
          line[ZAM_SET_W-1:0] == alloc_line_q[ZAM_SET_W-1:0]) begin
        zam_tb_tests::probe_hits[zam_tb_tests::PROBE_ALLOC_SET]++;
      end
      if (take && evict_q && line == evict_line_q) begin
        zam_tb_tests::probe_hits[zam_tb_tests::PROBE_EVICT_LINE]++;
      end
      if (take && release_q && line == release_line_q) begin
        zam_tb_tests::probe_hits[release_refill_q ? zam_tb_tests::PROBE_RELEASE_REFILL_LOOKUP :
                                 zam_tb_tests::PROBE_RELEASE_EMPTY_LOOKUP]++;
      end

      // appends in the release cycle and in the cycle after
      slot = tb_top.u_dut.residency_bus.release_slot;
      released_line = {tb_top.u_dut.dir_bus.tag[slot], slot[ZAM_SLOT_W-1-:ZAM_SET_W]};
      if (tb_top.u_dut.residency_bus.release_valid) begin
        slot_hit = tb_top.u_dut.victim_bus.append_valid &&
            tb_top.u_dut.victim_bus.append_slot == slot;
        if (tb_top.u_dut.residency_bus.release_refill) begin
          if (slot_hit || (tb_top.u_dut.merge_bus.append_valid &&
                           tb_top.u_dut.merge_bus.append_slot == slot)) begin
            zam_tb_tests::probe_hits[zam_tb_tests::PROBE_RELEASE_REFILL_APPEND]++;
          end
        end else if (slot_hit) begin
          zam_tb_tests::probe_hits[zam_tb_tests::PROBE_RELEASE_EMPTY_APPEND]++;
        end
      end
      if (release_q && release_refill_q &&
          ((tb_top.u_dut.victim_bus.append_valid &&
            tb_top.u_dut.victim_bus.append_slot == release_slot_q) ||
           (tb_top.u_dut.merge_bus.append_valid &&
            tb_top.u_dut.merge_bus.append_slot == release_slot_q))) begin
        zam_tb_tests::probe_hits[zam_tb_tests::PROBE_REFILL_APPEND_NEXT]++;
      end
      if (release_q && !release_refill_q && tb_top.u_dut.victim_bus.req_valid &&
          tb_top.u_dut.victim_bus.req_line_addr == release_line_q) begin
        zam_tb_tests::probe_hits[zam_tb_tests::PROBE_EMPTY_MISS_NEXT]++;
      end

      alloc_q <= tb_top.u_dut.dir_bus.alloc_valid;
      alloc_line_q <= tb_top.u_dut.dir_bus.alloc_line_addr;
      evict_q <= tb_top.u_dut.dir_bus.alloc_valid && tb_top.u_dut.victim_bus.victim_valid;
      evict_line_q <= tb_top.u_dut.victim_bus.victim_line_addr;
      release_q <= tb_top.u_dut.residency_bus.release_valid;
      release_refill_q <= tb_top.u_dut.residency_bus.release_refill;
      release_slot_q <= slot;
      release_line_q <= released_line;

      // fill beats on the lanes
      accept = {
        tb_top.u_dut.lrd1_valid_i && tb_top.u_dut.lrd1_ready_o,
        tb_top.u_dut.lrd0_valid_i && tb_top.u_dut.lrd0_ready_o
      };
      beat = {tb_top.u_dut.lrd1_beat_i, tb_top.u_dut.lrd0_beat_i};
      poison = {tb_top.u_dut.lrd1_poison_i, tb_top.u_dut.lrd0_poison_i};
      tag = {tb_top.u_dut.lrd1_tag_i, tb_top.u_dut.lrd0_tag_i};
      back_to_back = '0;
      pair_poison = '0;
      for (int lane = 0; lane < ZAM_FILL_LANES; lane++) begin
        if (accept[lane] && beat[lane] && beat0_q[lane] && tag[lane] == beat_tag_q[lane]) begin
          back_to_back[lane] = 1'b1;
          pair_poison[lane] = poison[lane] || beat_poison_q[lane];
          pattern = {poison[lane], beat_poison_q[lane]};
          case (pattern)
            2'b01:   zam_tb_tests::probe_hits[zam_tb_tests::PROBE_FILL_POISON_FIRST]++;
            2'b10:   zam_tb_tests::probe_hits[zam_tb_tests::PROBE_FILL_POISON_SECOND]++;
            2'b11:   zam_tb_tests::probe_hits[zam_tb_tests::PROBE_FILL_POISON_BOTH]++;
            default: zam_tb_tests::probe_hits[zam_tb_tests::PROBE_FILL_CLEAN]++;
          endcase
        end
        if (accept[lane] && !beat[lane] && beat1_q[lane] &&
            poison[lane] != beat_poison_q[lane]) begin
          zam_tb_tests::probe_hits[zam_tb_tests::PROBE_FILL_STREAM_CHANGE]++;
        end
      end
      if (&back_to_back && |pair_poison) begin
        zam_tb_tests::probe_hits[zam_tb_tests::PROBE_FILL_PAIR_POISON]++;
      end
      beat0_q <= accept & ~beat;
      beat1_q <= accept & beat;
      beat_poison_q <= poison;
      beat_tag_q <= tag;
    end
  end

  // RESET PROBES
  // The event flags follow the cycle, so a test that reads them at the
  // falling edge can take rst_ni low in the next cycle. The counters key a
  // reset on the cycle in which rst_ni falls. The queue head is not valid
  // in the reset cycle of the units, so an op behind a pop is seen only
  // when rst_ni falls in the cycle after the pop.
  logic                      reset_pin_q = 1'b0;
  logic                      handoff_q;
  logic [ZAM_FILL_LANES-1:0] first_beat_q;
  logic [ZAM_FILL_LANES-1:0] last_beat_q;
  logic [ZAM_FILL_LANES-1:0] poison_beat_q;
  logic                      pop_q;

  always_comb begin
    logic [ZAM_FILL_LANES-1:0] accept;
    logic [ZAM_FILL_LANES-1:0] beat;
    accept = {
      tb_top.u_dut.lrd1_valid_i && tb_top.u_dut.lrd1_ready_o,
      tb_top.u_dut.lrd0_valid_i && tb_top.u_dut.lrd0_ready_o
    };
    beat = {tb_top.u_dut.lrd1_beat_i, tb_top.u_dut.lrd0_beat_i};
    zam_tb_tests::moved_now[zam_tb_tests::MOVED_HANDOFF] = tb_top.u_dut.rst_ni &&
        tb_top.u_dut.recall_wb_valid && tb_top.u_dut.recall_wb_ready;
    zam_tb_tests::moved_now[zam_tb_tests::MOVED_FIRST_BEAT] = |(accept & ~beat);
    zam_tb_tests::moved_now[zam_tb_tests::MOVED_LAST_BEAT] = |(accept & beat);
    zam_tb_tests::moved_now[zam_tb_tests::MOVED_LAST_PAIR] = &(accept & beat);
    zam_tb_tests::moved_now[zam_tb_tests::MOVED_POP] = tb_top.u_dut.rst_ni &&
        tb_top.u_dut.chain_bus.valid && tb_top.u_dut.chain_bus.ready;
  end

  always @(posedge clk) begin
    logic                      fall;
    logic                      handoff;
    logic                      pop;
    logic [ZAM_FILL_LANES-1:0] accept;
    logic [ZAM_FILL_LANES-1:0] beat;
    logic [ZAM_FILL_LANES-1:0] poison;
    fall = reset_pin_q && !tb_top.u_dut.rst_ni;
    handoff = tb_top.u_dut.recall_wb_valid && tb_top.u_dut.recall_wb_ready;
    pop = tb_top.u_dut.chain_bus.valid && tb_top.u_dut.chain_bus.ready;
    accept = {
      tb_top.u_dut.lrd1_valid_i && tb_top.u_dut.lrd1_ready_o,
      tb_top.u_dut.lrd0_valid_i && tb_top.u_dut.lrd0_ready_o
    };
    beat = {tb_top.u_dut.lrd1_beat_i, tb_top.u_dut.lrd0_beat_i};
    poison = {tb_top.u_dut.lrd1_poison_i, tb_top.u_dut.lrd0_poison_i};

    // recall release
    if (fall && handoff) zam_tb_tests::probe_hits[zam_tb_tests::PROBE_RESET_HANDOFF]++;
    if (fall && handoff_q) zam_tb_tests::probe_hits[zam_tb_tests::PROBE_RESET_RELEASE]++;

    // fill beat data and poison
    if (fall && |first_beat_q) zam_tb_tests::probe_hits[zam_tb_tests::PROBE_RESET_FIRST_BEAT]++;
    if (fall && |last_beat_q) zam_tb_tests::probe_hits[zam_tb_tests::PROBE_RESET_LAST_BEAT]++;
    if (fall && |poison_beat_q) zam_tb_tests::probe_hits[zam_tb_tests::PROBE_RESET_POISON_BEAT]++;
    if (fall && &last_beat_q) zam_tb_tests::probe_hits[zam_tb_tests::PROBE_RESET_LAST_PAIR]++;

    // chain queue pops
    if (fall && pop) zam_tb_tests::probe_hits[zam_tb_tests::PROBE_RESET_POP]++;
    if (fall && pop_q && tb_top.u_dut.chain_bus.valid) begin
      zam_tb_tests::probe_hits[zam_tb_tests::PROBE_RESET_AFTER_POP]++;
    end

    reset_pin_q <= tb_top.u_dut.rst_ni;
    handoff_q <= tb_top.u_dut.rst_ni && handoff;
    first_beat_q <= accept & ~beat;
    last_beat_q <= accept & beat;
    poison_beat_q <= accept & poison;
    pop_q <= tb_top.u_dut.rst_ni && pop;
  end
endmodule
