  // scrub with injected errors during maintenance
  bit scrub_stop;
  int scrub_injected[SCRUB_KINDS];
  bit scrub_sets_hit[int];
  int scrub_parts[2];

  // reads and partial writes of partitions 1 and 2, answered as the model predicts
  task scrub_traffic(addr_t lines[$]);
    while (!scrub_stop) begin
      addr_t a = lines[$urandom_range(lines.size() - 1)];
      int s = cfg.slice_of(a);
      if (env.mst[s].outstanding() < 16) begin
        if ($urandom_range(3) == 0) begin
          fl_burst w = env.write(a, 0, 6, INCR, rand_id(16), scrub_parts[$urandom_range(1)]);
          w.wstrb[0] = {$urandom, $urandom};
          w.compute();
        end else void'(env.read(a, 0, 6, INCR, rand_id(16), scrub_parts[$urandom_range(1)]));
      end
      env.tick($urandom_range(12));
    end
  endtask

  // One error of the given kind in a line that the model holds with no fill
  // in flight, in a set with no lost way that no other error of the round
  // went to, so that two flips never add up in one entry. The injector finds the line's way when it is
  // asked and tells the model the line when the flip lands, so the line must
  // stay in its way in between, which traffic that allocates or a walk that
  // invalidates does not ensure.
  task scrub_inject_one(addr_t lines[$], int kind);
    for (int tries = 0; tries < 50; tries++) begin
      addr_t a = lines[$urandom_range(lines.size() - 1)];
      int s = cfg.slice_of(a);
      int st = cfg.set_of(a);
      fl_set ms = env.model.get_set(s, st);
      int w = ms.find(a >> 6);
      if (w < 0 || ms.fill[w] != null || ms.any_lost() || scrub_sets_hit.exists(s * cfg.sets + st)) continue;
      scrub_sets_hit[s*cfg.sets+st] = 1;
      case (kind)
        SCRUB_TAG_CE: inject_tag(s, st, w, 1);
        SCRUB_TAG_UE: inject_tag(s, st, w, 2);
        SCRUB_DATA_CE: inject_data(s, a >> 6, $urandom_range(7), 1);
        default: inject_data(s, a >> 6, $urandom_range(7), 2);
      endcase
      scrub_injected[kind]++;
      return;
    end
  endtask

  // poison goes to lines under traffic, so that reads meet it, and the rest to quiet lines
  task scrub_inject_kind(addr_t lines[$], addr_t quiet[$], int kind);
    if (kind == SCRUB_DATA_UE) scrub_inject_one(lines, kind);
    else scrub_inject_one(quiet, kind);
  endtask

  task t_scrub_errors();
    bit ok;
    bit [31:0] all_ways = (cfg.ways == 16) ? 32'hFFFF : (32'h1 << cfg.ways) - 1;
    bit [31:0] low_ways = (cfg.ways > 4) ? 32'h0F : 32'h1;
    bit [3:0] ops[$] = '{MOP_CINV_WAY, MOP_CLEAN_PART, MOP_CLEAN_ALL, MOP_CINV_PART, MOP_FLUSH_ALL};
    int per_slice = (cfg.slices > 2) ? 8 : 24;
    longint walk_finds[SCRUB_KINDS] = '{default: 0};
    int interval;
    // a lost way closes its set to later errors, so it comes last
    int first_kinds[SCRUB_KINDS] = '{SCRUB_DATA_UE, SCRUB_TAG_CE, SCRUB_DATA_CE, SCRUB_TAG_UE};
    need_injector(ok);
    if (!ok) return;
    // A walk over every set of the large build takes tens of thousands of
    // cycles, so it gets one. The four sets of the formal build take few
    // errors at a time, so it runs the commands four times.
    if (cfg.slices > 2) ops = '{MOP_CINV_WAY, MOP_CLEAN_ALL};
    if (cfg.sets <= 4) ops = {ops, ops, ops, ops};
    // the injector tells the model on the edge after a flip lands, which orders it against the commits
    err_injector.tell_model = 1;
    scrub_injected = '{default: 0};
    // two partitions share the ways, partition 0 among them in the formal build
    scrub_parts = '{1, (cfg.parts > 2) ? 2 : 0};
    env.set_memory(10, 60, 100);
    all_pf_fixed(0);
    env.part_write(scrub_parts[0], PREG_WAYS, low_ways);
    env.part_write(scrub_parts[1], PREG_WAYS, all_ways & ~low_ways);
    env.apb.wr(REG_INT_ENABLE, 32'h7F);
    settle();

    foreach (ops[k]) begin
      addr_t lines[$];
      addr_t quiet[$];
      bit [31:0] status;
      longint steps0 = env.model.scrub_steps;
      longint finds0[SCRUB_KINDS] = env.model.scrub_finds_maint;
      longint t0;
      longint from;
      int target;

      // Dirty and clean lines of both partitions in every slice. Traffic
      // leaves the quiet ones alone, so that a tag error or a correctable
      // word there is found by a walk step or the scrubber, not by a read.
      for (int s = 0; s < cfg.slices; s++)
        for (int i = 0; i < per_slice; i++) begin
          addr_t a = cfg.rand_line(s);
          if (i < per_slice / 2) lines.push_back(a);
          else quiet.push_back(a);
          if (i % 3 == 2) void'(env.read(a, 0, 6, INCR, rand_id(16), scrub_parts[i%2]));
          else begin
            fl_burst w = env.write(a, 0, 6, INCR, rand_id(16), scrub_parts[i%2]);
            if (i % 3 == 1) begin
              w.wstrb[0] = {$urandom, $urandom};
              w.compute();
            end
          end
        end
      env.drain();

      // errors of every kind before the command starts, more while a clean runs
      interval = $urandom_range(4, 1);
      scrub_write(interval, from);
      scrub_sets_hit.delete();
      foreach (first_kinds[i]) scrub_inject_kind(lines, quiet, first_kinds[i]);
      scrub_inject_one(quiet, SCRUB_TAG_CE);
      scrub_inject_one(quiet, SCRUB_DATA_CE);
      target = cfg.set_of(lines[0]);
      if (ops[k] == MOP_CINV_WAY)
        env.apb.wr(REG_MAINT_CMD, {4'h0, 12'(target), 4'h0, 4'($urandom_range(cfg.ways - 1)), 4'h0, ops[k]});
      else env.apb.wr(REG_MAINT_CMD, {16'h0, 8'h0, 4'(scrub_parts[$urandom_range(1)]), ops[k]});
      scrub_stop = 0;
      fork
        scrub_traffic(lines);
      join_none
      t0 = cycle;
      do begin
        env.apb.rd(REG_MAINT_STATUS, status);
        if (status[0] !== 1'b1 && !ops[k][1] && $urandom_range(3) == 0)
          scrub_inject_kind(lines, quiet, $urandom_range(SCRUB_KINDS - 1));
        env.tick($urandom_range(400, 50));
      end while (status[0] !== 1'b1 && cycle - t0 < 400000);
      if (status[0] !== 1'b1) env.error($sformatf("maintenance op 0x%0h not done after %0d cycles", ops[k], cycle - t0));
      scrub_stop = 1;
      env.drain();
      scrub_gaps(from, interval, 0, $sformatf("scrub_errors op 0x%0h", ops[k]));
      env.apb.wr(REG_SCRUB, 0);

      if (env.model.scrub_steps == steps0)
        env.error($sformatf("no scrub step committed while op 0x%0h ran", ops[k]));
      if (ops[k] != MOP_CINV_WAY)
        foreach (walk_finds[i]) walk_finds[i] += env.model.scrub_finds_maint[i] - finds0[i];
      env.note($sformatf("scrub_errors: op 0x%0h, %0d scrub steps, finds during the command %0d %0d %0d %0d",
                         ops[k], env.model.scrub_steps - steps0,
                         env.model.scrub_finds_maint[0] - finds0[0], env.model.scrub_finds_maint[1] - finds0[1],
                         env.model.scrub_finds_maint[2] - finds0[2], env.model.scrub_finds_maint[3] - finds0[3]));

      // the logs, queues and interrupts in full, then cleared for the next command
      env.check_errors($sformatf("scrub_errors op 0x%0h", ops[k]));
      for (int s = 0; s < cfg.slices; s++) env.apb.wr(slice_reg(s, SREG_ERR_INFO), 32'h3);
      env.apb.wr(REG_INT_STATUS, 32'h7F);
    end

    err_injector.tell_model = 0;
    $display("scrub_errors: injected %0d tag CE, %0d tag UE, %0d data CE, %0d data UE", scrub_injected[0],
             scrub_injected[1], scrub_injected[2], scrub_injected[3]);
    begin
      string names[SCRUB_KINDS] = '{"tag CE", "tag UE", "data CE", "data UE"};
      foreach (walk_finds[i])
        if (walk_finds[i] == 0)
          env.error($sformatf("the scrubber found no %s during a partition or whole-cache command", names[i]));
    end
  endtask

  // Poison of a line taken back from the write-back buffer. Partition 1 owns
  // way 0 and evicts its poisoned dirty line x while a full write tracker keeps
  // the entry unsent, then partition 0 reads x back from the buffer.
  task t_poison_takeover();
    bit ok;
    int hold = 3000;
    int taken = 0;
    int rounds = 0;
    int per_slice = (cfg.slices > 2) ? 1 : 3;
    bit [31:0] all_ways = (cfg.ways == 16) ? 32'hFFFF : (32'h1 << cfg.ways) - 1;
    longint model_taken0 = env.model.poison_takeovers;
    need_injector(ok);
    if (!ok) return;
    err_injector.tell_model = 1;
    env.set_memory(100, 100, 100);
    env.part_write(0, PREG_WAYS, all_ways & ~32'h1);
    env.part_write(1, PREG_WAYS, 32'h1);
    env.part_write(2, PREG_WAYS, 32'h0);
    all_pf_fixed(0);
    settle();
    start_aw_watch();
    start_ar_watch();
    for (int s = 0; s < cfg.slices; s++)
      for (int round = 0; round < per_slice; round++) begin
        int st = $urandom_range(cfg.sets - 1);
        addr_t x = cfg.line_in_set(s, st);
        addr_t z = cfg.line_in_set(s, st);
        int aw_before = aw_count(x);
        int ar_before = ar_count(x);
        fl_burst w;
        fl_burst rx;
        fl_burst r;
        longint t_free;
        bit reached;

        w = full_write(x, 12'h720, 1);
        env.wait_done(w, 2000);
        inject_data(s, x >> 6, $urandom_range(7), 2);
        block_write_port(s, 2, hold, t_free);
        w = full_write(z, 12'h721, 1);
        env.wait_done(w, 2000);

        // the allocating read takes x over, and a second read hits it
        rx = env.read(x, 0, 6, INCR, 12'h722, 0);
        env.wait_done(rx, 2000);
        r = env.read(x, 0, 6, INCR, 12'h723, 0);
        env.wait_done(r, 2000);
        reached = rx.done && rx.t_done < t_free && ar_count(x) == ar_before && aw_count(x) == aw_before;
        if (reached) taken++;

        // x reaches memory once, from the clean and not from the cancelled entry
        wait_writes_done(s, hold + 3000);
        env.maint(MOP_CLEAN_RANGE, 0, 0, 0, x, 64);
        wait_writes_done(s, 3000);
        rounds++;
        if (reached && aw_count(x) != aw_before + 1)
          env.error($sformatf("slice %0d: line 0x%0h was written to memory %0d times after its takeover, expected once",
                              s, x, aw_count(x) - aw_before));
        env.note($sformatf("poison_takeover: slice %0d round %0d, x 0x%0h %s", s, round, x,
                           reached ? "taken over unsent" : "not taken over unsent"));
        env.check_errors($sformatf("poison_takeover slice %0d round %0d", s, round));
        env.apb.wr(slice_reg(s, SREG_ERR_INFO), 32'h3);
        env.apb.wr(REG_INT_STATUS, 32'h7F);
      end
    err_injector.tell_model = 0;
    env.note($sformatf("poison_takeover: x was taken over unsent in %0d of %0d rounds, the model carried poison in %0d",
                       taken, rounds, env.model.poison_takeovers - model_taken0));
    if (taken == 0 || env.model.poison_takeovers == model_taken0)
      env.error("no poisoned line was taken over from the write-back buffer, so the case was not reached");
  endtask

  // A clean-all walk with the scrubber at interval 1 and no traffic must end
  // within the time that the testbench gives every maintenance command.
  task t_scrub_walk_progress();
    addr_t lines[$];
    bit [31:0] status;
    longint t0;
    longint plain;
    longint scrubbed;
    longint steps0;
    all_pf_fixed(0);
    settle();
    for (int round = 0; round < 2; round++) begin
      for (int s = 0; s < cfg.slices; s++)
        for (int i = 0; i < 16; i++) begin
          if (round == 0) lines.push_back(cfg.rand_line(s));
          void'(full_write(lines[s*16+i], rand_id(16), 0));
        end
      env.drain();
      if (round == 1) env.apb.wr(REG_SCRUB, 32'd1);
      steps0 = env.model.scrub_steps;
      t0 = cycle;
      env.maint(MOP_CLEAN_ALL);
      if (round == 0) plain = cycle - t0;
      else scrubbed = cycle - t0;
    end
    env.note($sformatf("scrub_walk_progress: clean all took %0d cycles with the scrubber off and %0d at interval 1, %0d scrub steps",
                       plain, scrubbed, env.model.scrub_steps - steps0));
    if (env.model.scrub_steps == steps0) env.error("no scrub step committed while the walk ran");

    // a walk still held back ends once the scrubber stops
    env.apb.wr(REG_SCRUB, 0);
    t0 = cycle;
    do env.apb.rd(REG_MAINT_STATUS, status); while (status[0] !== 1'b1 && cycle - t0 < 200000);
    expect_in_memory(lines, "clean all under the scrubber");
  endtask

  // The scrub timer makes a step due every INTERVAL cycles and counts a step
  // that comes due while another waits only once. One step can wait for the
  // pipe while the next is owed, so after a wait three steps can come within
  // INTERVAL cycles, but four steps of a slice never do. Where the slice is
  // quiet, every step comes exactly INTERVAL cycles after the last. Steps
  // taken before the write's cycle plus 32 are left out, because the register
  // reaches the timer a few cycles after the write.
  int scrub_close_threes;

  function int scrub_gap_check(int s, longint steps[$], longint from, int interval, bit exact, string where);
    int checked = 0;
    int bad = 0;
    for (int i = 1; i < steps.size(); i++) begin
      if (i >= 2 && steps[i-2] >= from && steps[i] - steps[i-2] < interval) scrub_close_threes++;
      if (exact && steps[i-1] >= from) begin
        checked++;
        if (steps[i] - steps[i-1] != interval && bad++ < 4)
          env.error($sformatf("%s: slice %0d scrub steps at cycles %0d and %0d, %0d apart in a quiet slice at INTERVAL %0d",
                              where, s, steps[i-1], steps[i], steps[i] - steps[i-1], interval));
      end
      if (!exact && i >= 3 && steps[i-3] >= from) begin
        checked++;
        if (steps[i] - steps[i-3] < interval && bad++ < 4)
          env.error($sformatf("%s: slice %0d four scrub steps from cycle %0d to %0d, within INTERVAL %0d", where, s,
                              steps[i-3], steps[i], interval));
      end
    end
    return checked;
  endfunction

  // The steps of every slice since the SCRUB write, all checked against one
  // interval. The steps seen at the issue register must be those the model
  // saw commit, apart from up to four in flight in each pipe.
  longint scrub_model_steps;

  task scrub_gaps(longint from, int interval, bit exact, string where);
    int checked = 0;
    int seen = 0;
    longint committed = env.model.scrub_steps - scrub_model_steps;
    scrub_close_threes = 0;
    for (int s = 0; s < cfg.slices; s++) begin
      longint steps[$];
      err_injector.take_scrub_steps(s, steps);
      seen += steps.size();
      checked += scrub_gap_check(s, steps, from, interval, exact, where);
    end
    env.note($sformatf("%s: %0d scrub steps issued, %0d committed, %0d %s checked at INTERVAL %0d, %0d runs of three within it",
                       where, seen, committed, checked, exact ? "gaps" : "runs of four", interval, scrub_close_threes));
    if (checked == 0) env.error($sformatf("%s: no scrub step interval could be checked", where));
    if (seen < committed || seen > committed + 8 * cfg.slices)
      env.error($sformatf("%s: %0d scrub steps issued but %0d committed", where, seen, committed));
  endtask

  task scrub_write(int interval, output longint from);
    longint steps[$];
    env.apb.wr(REG_SCRUB, 32'(interval));
    from = cycle + 32;
    for (int s = 0; s < cfg.slices; s++) err_injector.take_scrub_steps(s, steps);
    scrub_model_steps = env.model.scrub_steps;
  endtask

  // replacement-state parity errors: lookups and replacements in quiet sets,
  // scrub steps, and traffic
  int rstate_reached[3];
  bit rstate_used[int];

  // a set of the slice that no round has used, or any set once they run out
  function int rstate_fresh_set(int s);
    for (int tries = 0; tries < 64; tries++) begin
      int st = $urandom_range(cfg.sets - 1);
      if (!rstate_used.exists(s * cfg.sets + st)) begin
        rstate_used[s*cfg.sets+st] = 1;
        return st;
      end
    end
    return $urandom_range(cfg.sets - 1);
  endfunction

  // lowest candidate of the highest RRPV, or the lowest invalid candidate
  function int rrip_victim(fl_set ms, bit [31:0] rrpv);
    int best = -1;
    for (int w = 0; w < ms.ways; w++) if (!ms.valid[w]) return w;
    for (int w = 0; w < ms.ways; w++) if (best < 0 || rrpv[2*w+:2] > rrpv[2*best+:2]) best = w;
    return best;
  endfunction

  task rstate_inject(int s, int st);
    if (!err_injector.rstate_error(s, st)) begin
      env.error($sformatf("replacement-state error injection into slice %0d set %0d failed", s, st));
      return;
    end
    wait_landed();
    if (!err_injector.tell_model) env.model.rstate_error(s, st);
  endtask

  // the first record after the clear, and the CE count, read from the slice
  task rstate_log_check(int s, int sets[$], bit [31:0] count0, int ce, string where);
    bit [31:0] info;
    bit [31:0] count;
    env.tick(2 * LOG_SKEW);
    env.apb.rd(slice_reg(s, SREG_ERR_INFO), info);
    env.apb.rd(slice_reg(s, SREG_ERR_COUNT), count);
    if (!info[0] || info[6:4] != 3'(LOG_RSTATE) || !(int'(info[27:16]) inside {sets}))
      env.error($sformatf("%s: slice %0d ERR_INFO 0x%08h, expected a valid RSTATE record of set %p", where, s, info,
                          sets));
    if (count[15:0] - count0[15:0] != 16'(ce) || count[31:16] != count0[31:16])
      env.error($sformatf("%s: slice %0d ERR_COUNT went from 0x%08h to 0x%08h, expected %0d more CE and no UE", where,
                          s, count0, count, ce));
  endtask

  // Every way of a fresh set is filled and all but the last are hit, so the
  // last is the victim of the old state. After the flip a miss (replace) or
  // a hit on way h then a miss (lookup) must find every RRPV at 3, so the
  // victim is the lowest way other than h.
  task rstate_round(int s, bit lookup);
    int st = rstate_fresh_set(s);
    fl_set ms = env.model.get_set(s, st);
    addr_t a;
    int old_victims[$];
    int hit_way = -1;
    int expect_way;
    int got_way;
    bit [31:0] count0;
    fl_burst b;

    for (int w = 0; w < ms.ways; w++)
      if (ms.valid[w] || ms.lost[w]) env.maint(MOP_CINV_WAY, 0, w, st);
    for (int w = 0; w < ms.ways; w++) begin
      do a = cfg.line_in_set(s, st); while (ms.find(a >> 6) >= 0);
      b = full_write(a, rand_id(16), 0);
      env.wait_done(b, 4000);
    end
    for (int w = 0; w + 1 < ms.ways; w++) begin
      b = env.read(addr_t'(ms.la[w]) << 6, 0, 6, INCR, rand_id(16), 0);
      env.wait_done(b, 4000);
    end
    env.drain();
    foreach (ms.rrpv[i]) old_victims.push_back(rrip_victim(ms, ms.rrpv[i]));

    env.apb.wr(slice_reg(s, SREG_ERR_INFO), 32'h3);
    env.apb.rd(slice_reg(s, SREG_ERR_COUNT), count0);
    rstate_inject(s, st);
    // a hit way whose reset state gives a victim that the old state would not
    if (lookup) begin
      int useful[$];
      for (int w = 0; w < ms.ways; w++) if (!(((w == 0) ? 1 : 0) inside {old_victims})) useful.push_back(w);
      hit_way = (useful.size() != 0) ? useful[$urandom_range(useful.size() - 1)] : $urandom_range(ms.ways - 1);
      b = env.read(addr_t'(ms.la[hit_way]) << 6, 0, 6, INCR, rand_id(16), 0);
      env.wait_done(b, 4000);
    end
    expect_way = (hit_way == 0) ? 1 : 0;
    do a = cfg.line_in_set(s, st); while (ms.find(a >> 6) >= 0);
    b = env.read(a, 0, 6, INCR, rand_id(16), 0);
    env.wait_done(b, 4000);
    env.drain();
    rstate_log_check(s, '{st}, count0, 1, $sformatf("rstate_errors %s round", lookup ? "lookup" : "replace"));

    got_way = ms.find(a >> 6);
    if (got_way != expect_way)
      env.error($sformatf("rstate_errors: slice %0d set %0d, the miss after the parity error took way %0d, expected way %0d",
                          s, st, got_way, expect_way));
    else if (!(got_way inside {old_victims})) rstate_reached[lookup ? 0 : 1]++;
    env.note($sformatf("rstate_errors: slice %0d set %0d %s, victim way %0d, old state's victims %p", s, st,
                       lookup ? $sformatf("hit way %0d", hit_way) : "no hit", got_way, old_victims));
  endtask

  // Errors in quiet sets of every slice, found by scrub steps alone. The
  // steps of the quiet cache also give the exact interval.
  task rstate_scrub();
    int sets[][$];
    bit [31:0] count0[$];
    int interval = $urandom_range(24, 8);
    int per_slice = (cfg.sets > 8) ? 3 : 1;
    longint resets0 = env.model.rstate_scrub_resets;
    longint from;
    longint t0;
    bit pending;

    sets = new[cfg.slices];
    for (int s = 0; s < cfg.slices; s++) begin
      bit [31:0] c;
      env.apb.wr(slice_reg(s, SREG_ERR_INFO), 32'h3);
      env.apb.rd(slice_reg(s, SREG_ERR_COUNT), c);
      count0.push_back(c);
      for (int i = 0; i < per_slice; i++) begin
        int st;
        do st = rstate_fresh_set(s); while (st inside {sets[s]});
        sets[s].push_back(st);
        rstate_inject(s, st);
      end
    end

    // every set of the slice comes once a pass
    scrub_write(interval, from);
    t0 = cycle;
    do begin
      env.tick(256);
      pending = 0;
      for (int s = 0; s < cfg.slices; s++)
        for (int i = 0; i < sets[s].size(); i++) if (env.model.get_set(s, sets[s][i]).rstate_bad) pending = 1;
    end while (pending && cycle - t0 < 3 * cfg.sets * interval + 1000);
    if (pending) env.error($sformatf("rstate_errors: a parity error was not found by the scrubber in %0d cycles", cycle - t0));
    env.tick(4 * interval);
    scrub_gaps(from, interval, 1, "rstate_errors quiet scrub");
    for (int s = 0; s < cfg.slices; s++) rstate_log_check(s, sets[s], count0[s], sets[s].size(), "rstate_errors scrub");
    rstate_reached[2] += int'(env.model.rstate_scrub_resets - resets0);

    // a scrubber turned off takes no step once the write has arrived
    scrub_write(0, from);
    env.tick(64);
    for (int s = 0; s < cfg.slices; s++) begin
      longint steps[$];
      err_injector.take_scrub_steps(s, steps);
    end
    env.tick(8 * interval);
    for (int s = 0; s < cfg.slices; s++) begin
      longint steps[$];
      err_injector.take_scrub_steps(s, steps);
      if (steps.size() != 0)
        env.error($sformatf("rstate_errors: slice %0d took %0d scrub steps after SCRUB was written 0", s, steps.size()));
    end
  endtask

  // reads and writes to a few sets of every slice under the scrubber, with
  // errors landing between their commits
  task rstate_traffic();
    addr_t lines[$];
    int interval = $urandom_range(6, 1);
    longint resets0 = env.model.rstate_resets;
    longint from;
    longint t0;
    int injected = 0;

    for (int s = 0; s < cfg.slices; s++)
      for (int k = 0; k < 4; k++) begin
        int st = $urandom_range(cfg.sets - 1);
        for (int i = 0; i < cfg.ways + 2; i++) lines.push_back(cfg.line_in_set(s, st));
      end
    scrub_write(interval, from);
    scrub_stop = 0;
    scrub_parts = '{0, 0};
    fork
      scrub_traffic(lines);
    join_none
    t0 = cycle;
    while (cycle - t0 < 20000) begin
      addr_t a = lines[$urandom_range(lines.size() - 1)];
      int s = cfg.slice_of(a);
      int st = cfg.set_of(a);
      if (!env.model.get_set(s, st).rstate_bad) begin
        rstate_inject(s, st);
        injected++;
      end
      env.tick($urandom_range(300, 20));
    end
    scrub_stop = 1;
    env.drain();
    scrub_gaps(from, interval, 0, "rstate_errors traffic");
    env.apb.wr(REG_SCRUB, 0);
    env.note($sformatf("rstate_errors: %0d parity errors injected under traffic, %0d applied at commits", injected,
                       env.model.rstate_resets - resets0));
    if (env.model.rstate_resets == resets0) env.error("rstate_errors: no parity error under traffic reached a commit");
  endtask

  task t_rstate_errors();
    bit ok;
    bit [31:0] all_ways = (cfg.ways == 16) ? 32'hFFFF : (32'h1 << cfg.ways) - 1;
    int rounds = (cfg.slices > 2) ? 2 : (cfg.sets <= 4) ? 4 : 6;
    string names[3] = '{"lookup", "replacement", "scrub"};
    need_injector(ok);
    if (!ok) return;
    err_injector.tell_model = 1;
    rstate_reached = '{default: 0};
    env.set_memory(10, 60, 100);
    all_pf_fixed(0);
    env.part_write(0, PREG_WAYS, all_ways);
    for (int p = 1; p < cfg.parts; p++) env.part_write(p, PREG_WAYS, 0);
    env.apb.wr(REG_INT_ENABLE, 32'h7F);
    settle();

    for (int s = 0; s < cfg.slices; s++)
      for (int round = 0; round < rounds; round++) rstate_round(s, round % 2 == 0);
    env.check_errors("rstate_errors lookups and replacements");
    for (int s = 0; s < cfg.slices; s++) env.apb.wr(slice_reg(s, SREG_ERR_INFO), 32'h3);
    env.apb.wr(REG_INT_STATUS, 32'h7F);

    rstate_scrub();
    env.check_errors("rstate_errors scrub");
    for (int s = 0; s < cfg.slices; s++) env.apb.wr(slice_reg(s, SREG_ERR_INFO), 32'h3);
    env.apb.wr(REG_INT_STATUS, 32'h7F);

    rstate_traffic();
    env.check_errors("rstate_errors traffic");
    err_injector.tell_model = 0;

    env.note($sformatf("rstate_errors: parity errors that changed the victim after a lookup %0d, after no lookup %0d, found by scrub steps %0d",
                       rstate_reached[0], rstate_reached[1], rstate_reached[2]));
    foreach (rstate_reached[i])
      if (rstate_reached[i] == 0) env.error($sformatf("rstate_errors: the %s case was not reached", names[i]));
  endtask
