// VICTIM AFTER THE LAST PASS
// Seven ways of a set wait for fills the LLC model holds back, the eighth
// holds a resident line. Its last ops are immediately followed by a miss to
// the same set, which can only take that way once the pass has left.
task test_victim_after_last_pass();
  for (int round = 0; round < 8; round++) begin
    bit [41:0] resident = line_in(round, 300);
    bit [41:0] fresh = line_in(round, 310);
    bit [41:0] filling[7];
    void'(send(random_op(resident, 0)));
    settle();
    for (int k = 0; k < 7; k++) begin
      filling[k] = line_in(round, 301 + k);
      env.llc.hold_fill[filling[k]] = 1'b1;
      void'(send(random_op(filling[k], 0)));
    end
    step(40);
    for (int i = 0; i <= round % 3; i++) void'(send(random_op(resident, 0)));
    void'(send(random_op(fresh, 0)));
    step(30 + 5 * round);
    foreach (filling[k]) env.llc.release_fill(env.cycle, filling[k]);
    settle();
    expect_true(!env.llc.held.exists(resident), $sformatf(
                "case not covered: line 0x%011x was not the victim of the miss to its set", resident
                ));
  end
  finish(1'b1, "8 sets", "");
endtask

// FILL BEFORE READOUT
// A steady stream on hot lines keeps every bank port busy while misses in
// another set return their fills within two cycles, before the victim's
// readout can have finished.
task test_fill_before_readout();
  zam_tb_lines_t hot;
  int count = 0;
  for (int s = 12; s < 16; s++) for (int k = 0; k < 4; k++) hot.push_back(line_in(s, 500 + k));
  warm(hot);
  env.llc.fill_min = 1;
  env.llc.fill_max = 2;
  env.llc.beat_gap_max = 0;
  env.home.keep_log = 1'b0;
  for (int round = 0; round < 4; round++) begin
    int set = 8 + round;
    zam_tb_lines_t victims;
    for (int k = 0; k < 8; k++) victims.push_back(line_in(set, 400 + k));
    warm(victims);
    for (int i = 0; i < 1600; i++) begin
      if (i % 100 == 50) begin
        void'(send(random_op(victims[env.rng.below(8)], 0)));
        void'(send(random_op(line_in(set, 420 + i / 100), 0)));
        count += 2;
      end
      void'(load_add(
          addr_of(hot[env.rng.below(hot.size())], 8 * env.rng.below(8)), env.rng.next()
      ));
      count++;
    end
    wait_home_idle();
  end
  finish(1'b1, $sformatf("%0d ops, %0d write-backs", count, env.llc.wbs_seen), "");
endtask

// MERGED GROUP UNDER RESPONSE BACKPRESSURE
// Response ready drops for a few cycles after every response, so a group's
// first answer leaves while its other members wait, and new traffic to other
// lines takes the entries that free up.
function zam_tb_op_t merge_op(int kind, bit [47:0] addr, bit [127:0] compare);
  case (kind)
    0:
    return make_op(
        env.rng.chance(
            70
        ) ? ZAM_OP_LOAD : ZAM_OP_STORE,
        ZAM_FN_ADD,
        ZAM_SIZE_8,
        addr,
        128'(env.rng.next())
    );
    1:
    return make_op(ZAM_OP_LOAD, 4'(1 + env.rng.below(3)), ZAM_SIZE_8, addr, 128'(env.rng.next()));
    2: return make_op(ZAM_OP_LOAD, ZAM_FN_SMAX, ZAM_SIZE_8, addr, 128'(env.rng.next()));
    3: return make_op(ZAM_OP_LOAD, ZAM_FN_UMIN, ZAM_SIZE_4, addr, pick_value(2));
    4: return make_op(ZAM_OP_SWAP, 4'd0, ZAM_SIZE_8, addr, 128'(env.rng.below(4)));
    default:
    return make_op(ZAM_OP_COMPARE, 4'd0, ZAM_SIZE_16, addr, 128'(env.rng.below(4)), compare);
  endcase
endfunction

task test_merged_group_backpressure();
  bit [41:0] hot_line = line_in(6, 600);
  zam_tb_lines_t others;
  bit [31:0] merged_before;
  bit [31:0] merged_after;
  int count = 0;
  for (int k = 0; k < 12; k++) others.push_back(line_in(k, 610));
  others.push_back(hot_line);
  warm(others);
  void'(others.pop_back());
  apb_read(REG_PERF_MERGED, merged_before);
  env.home.keep_log = 1'b0;
  for (int kind = 0; kind < 6; kind++) begin
    bit [47:0] addr = addr_of(hot_line, kind == 5 ? 32 : 8 + 8 * (kind % 3));
    env.rsp.hold_after = 1 + kind % 4;
    for (int i = 0; i < 800; i++) begin
      if (env.rng.chance(75)) void'(send(merge_op(kind, addr, 128'(env.rng.below(2)))));
      else void'(send(random_op(others[env.rng.below(others.size())], 0)));
      count++;
    end
    wait_home_idle();
  end
  env.rsp.hold_after = 0;
  apb_read(REG_PERF_MERGED, merged_after);
  finish(merged_after != merged_before, $sformatf(
         "%0d ops, %0d merged", count, merged_after - merged_before),
         "case not covered: PERF_MERGED did not move");
endtask
