  // every register is back at its reset value, and the counters hold only
  // what the model counted since the reset
  task reset_values(string when);
    bit [31:0] all_ways = (cfg.ways == 16) ? 32'hFFFF : (32'h1 << cfg.ways) - 1;
    expect_reg(REG_MAINT_STATUS, 32'h1, {when, ": MAINT_STATUS"});
    expect_reg(REG_SCRUB, 0, {when, ": SCRUB"});
    expect_reg(REG_INT_STATUS, 0, {when, ": INT_STATUS"});
    expect_reg(REG_DRAIN, 32'h040C, {when, ": DRAIN"});
    expect_reg(REG_LFSR_SEED, 32'h1D2B_ACE1, {when, ": LFSR_SEED"});
    for (int p = 0; p < cfg.parts; p++) begin
      expect_reg(part_reg(p, PREG_WAYS), all_ways, $sformatf("%s: PART[%0d].WAYS", when, p));
      expect_reg(part_reg(p, PREG_PF), 32'h30, $sformatf("%s: PART[%0d].PF", when, p));
      expect_reg(part_reg(p, PREG_RETAIN), 0, $sformatf("%s: PART[%0d].RETAIN", when, p));
      expect_reg(part_reg(p, PREG_PF_REUSE), 32'h0519_0800, $sformatf("%s: PART[%0d].PF_REUSE", when, p));
    end
    for (int s = 0; s < cfg.slices; s++) begin
      longint occupied;
      occupied = 0;
      expect_reg(slice_reg(s, SREG_LFSR_STATE), 32'h1D2B_ACE1, $sformatf("%s: slice %0d LFSR_STATE", when, s));
      expect_reg(slice_reg(s, SREG_ERR_COUNT), 0, $sformatf("%s: slice %0d ERR_COUNT", when, s));
      expect_reg(slice_reg(s, SREG_PQ_STATUS), 0, $sformatf("%s: slice %0d PQ_STATUS", when, s));
      for (int p = 0; p < cfg.parts; p++) begin
        expect_reg(cnt_reg(s, p, CNT_THR_LEVEL), 32'd3, $sformatf("%s: slice %0d partition %0d THR_LEVEL", when, s, p));
        expect_reg(cnt_reg(s, p, CNT_OCCUPANCY), 32'(env.model.counter(s, p, CNT_OCCUPANCY)),
                   $sformatf("%s: slice %0d partition %0d OCCUPANCY", when, s, p));
        occupied += last_read[15:0];
        expect_reg(cnt_reg(s, p, CNT_HIT), 32'(env.model.counter(s, p, CNT_HIT)),
                   $sformatf("%s: slice %0d partition %0d HIT", when, s, p));
        expect_reg(cnt_reg(s, p, CNT_MISS), 32'(env.model.counter(s, p, CNT_MISS)),
                   $sformatf("%s: slice %0d partition %0d MISS", when, s, p));
      end
      env.check_occupancy_bound(s, occupied, when);
    end
  endtask

  // read misses of partition 0 in its single way, so its intervals close often
  task churn(int s, int region);
    addr_t lines[$];
    for (int k = 0; k < 8; k++) begin
      int st = $urandom_range(cfg.sets - 1);
      for (int i = 0; i < 4; i++) lines.push_back(cfg.line_in_set(s, st, region));
    end
    while (!random_stop) begin
      if (env.mst[s].outstanding() < 40) void'(env.read(lines[$urandom_range(lines.size() - 1)], 0, 6, INCR, rand_id(16), 0));
      else env.tick();
    end
  endtask

  // Reset lands while misses, write-backs, a throttle computation and a
  // clean-all walk are under way, and in the second round the scrubber too.
  // Afterwards every port takes an access in its first ready cycle, the
  // registers are at reset, and the cache is empty.
  task t_reset_all_work();
    int rounds = 2;
    int floor = 64 * cfg.parts;
    for (int round = 0; round < rounds; round++) begin
      bit seen_miss = 0;
      bit seen_wb = 0;
      bit seen_walk = 0;
      bit seen_thr = 0;
      bit scrub = (round == 1);
      bit [31:0] status;
      longint t0;

      // slow memory, short intervals, the scrubber at its fastest
      env.set_backpressure(80, 80);
      env.set_memory(150, 400, 60);
      for (int p = 0; p < cfg.parts; p++) begin
        env.part_write(p, PREG_WAYS, (p == 0) ? 32'h1 : 32'h6 << (2 * (p % (cfg.ways / 2 - 1))));
        env.part_write(p, PREG_PF_REUSE, {1'b0, 7'd5, 1'b0, 7'd25, 16'(floor)});
        env.part_write(p, PREG_PF, (p % 2) ? 32'h32 : 32'h30);
      end
      if (scrub) env.apb.wr(REG_SCRUB, 32'd1);
      settle();

      fork
        run_random(1000000, cfg.parts, 30 + round);
      join_none
      for (int s = 0; s < cfg.slices; s++) begin
        int ss = s;
        fork
          churn(ss, 60 + round);
        join_none
      end
      env.tick(3000);
      env.apb.wr(REG_MAINT_CMD, 32'(MOP_CLEAN_ALL));

      // wait for every kind of work to be outstanding in the same cycle
      t0 = cycle;
      while (cycle - t0 < 20000) begin
        seen_miss = 0;
        seen_wb = 0;
        seen_thr = 0;
        foreach (env.mem[s]) begin
          if (env.mem[s].rd_id.num() > 0) seen_miss = 1;
          if (env.mem[s].wr_id.num() > 0 || env.mem[s].vif.awvalid === 1'b1) seen_wb = 1;
          if (env.model.thr_exp[s].size() > 0) seen_thr = 1;
        end
        env.apb.rd(REG_MAINT_STATUS, status);
        seen_walk = !status[0];
        if (scrub) begin
          env.apb.rd(REG_SCRUB, status);
          seen_walk &= status != 0;
        end
        if (seen_miss && seen_wb && seen_walk && seen_thr) break;
      end
      env.note($sformatf("reset_all_work: round %0d reset with misses %0b, write-backs %0b, %s %0b, throttle computation %0b",
                         round, seen_miss, seen_wb, scrub ? "walk and scrub" : "walk", seen_walk, seen_thr));
      if (!(seen_miss && seen_wb && seen_walk && seen_thr))
        env.error($sformatf("round %0d: not every kind of work was outstanding at the reset", round));

      random_stop = 1;
      env.reset_dut($urandom_range(20, 2));
      reset_check(40 + round);
      env.drain(100000);
      reset_values($sformatf("round %0d after reset", round));
    end

    // the cache works from empty after the last reset
    run_random(600, cfg.parts, 50);
    env.drain(100000);
  endtask
