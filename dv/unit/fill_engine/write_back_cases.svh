  // WRITE-BACKS ONCE TRAFFIC STOPS
  // Every staged victim must still reach a write lane when no later readout
  // or recall line joins it in staging.
  task automatic write_backs_after_traffic_case();
    apply_reset(2);
    knobs = random_knobs();
    run(1500);
    drain(400);
    check(table_count() == 0, $sformatf(
          "%0d write-backs left once traffic stopped", table_count()));
    final_checks("write-backs after traffic");
  endtask

  // LONE WRITE-BACK
  // One set is filled with no victim, then a ninth line evicts one of them
  // while write-back staging is empty.
  task automatic lone_write_back_case();
    int set;
    int victims_before;

    apply_reset(2);
    knobs = random_knobs();
    knobs.request_percent = 0;
    knobs.recall_percent = 0;
    knobs.force_percent = 0;
    knobs.random_busy_percent = 0;
    set = $urandom_range(ZAM_SETS - 1);
    victims_before = victims;

    for (int way = 0; way <= ZAM_WAYS; way++) begin
      zam_line_addr_t line;
      do begin
        line = {zam_tag_t'({$urandom(), $urandom()}), ZAM_SET_W'(set)};
      end while (resident.exists(line));
      if (way == ZAM_WAYS) drain(300);

      request_line  = line;
      request_valid = 1'b1;
      for (int waited = 0; waited < 50 && request_valid; waited++) run(1);
      check(!request_valid, $sformatf("lone write-back: line %0d of set %0d not granted", way, set));
    end

    check(victims == victims_before + 1, $sformatf(
          "lone write-back: %0d victims instead of one", victims - victims_before));
    drain(300);
    check(table_count() == 0, "lone write-back never acknowledged");
    final_checks("lone write-back");
  endtask
