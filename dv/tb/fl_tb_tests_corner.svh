  // A partial write to x while x's fill is in flight and the dirty victim v
  // that x evicted still sits unsent in the write-back buffer, kept there by a
  // full write tracker.
  task t_fill_victim_merge();
    int hold = 2500;
    int reached = 0;
    int held = 0;
    int rounds = 0;
    int per_slice = (cfg.slices > 2) ? 2 : 4;
    env.set_memory(100, 100, 100);
    env.part_write(1, PREG_WAYS, 32'h1);
    env.part_write(2, PREG_WAYS, 32'h0);
    all_pf_fixed(0);
    settle();
    start_aw_watch();
    start_ar_watch();
    env.model.log_commits = 1;
    for (int s = 0; s < cfg.slices; s++)
      for (int round = 0; round < per_slice; round++) begin
        int st = $urandom_range(cfg.sets - 1);
        addr_t v = cfg.line_in_set(s, st);
        addr_t x = cfg.line_in_set(s, st);
        fl_burst w;
        fl_burst rx;
        fl_burst wx;
        fl_burst r;
        longint t_free;
        bit by_write;
        bit hit;

        w = full_write(v, 12'h730, 1);
        env.wait_done(w, 2000);
        block_write_port(s, 2, hold, t_free);
        env.mem[s].lat_min = 400;
        env.mem[s].lat_max = 400;

        // A miss of x evicts v and starts x's fill, and then the write arrives.
        // After a partial write miss it joins the fill; after a read miss it is
        // held until the fill, so the read does not see it.
        by_write = (round % 2 == 0);
        if (by_write) begin
          rx = env.write(x, 0, 6, INCR, 12'h731, 1);
          rx.wstrb[0] = 64'hF000_0000_0000_000F;
          rx.compute();
        end else rx = env.read(x, 0, 6, INCR, 12'h731, 1);
        rx.expect_resp = OKAY;
        while (!mem_ar_cycle.exists(x >> 6) && cycle < t_free) env.tick();
        env.tick($urandom_range(30));
        wx = env.write(x, 0, 6, INCR, 12'h732, $urandom_range(1));
        wx.wstrb[0] = {$urandom, $urandom} & 64'h0FF0_FFFF_0F0F_FFF0;
        wx.compute();
        wx.expect_resp = OKAY;
        env.wait_done(wx, 2000);
        env.wait_done(rx, 2000);
        env.mem[s].lat_min = 100;
        env.mem[s].lat_max = 100;

        // the write came after x's memory read and before its data, with v
        // unsent, and committed as a merge into x's miss
        hit = wx.done && mem_ar_cycle.exists(x >> 6) && wx.t_addr > mem_ar_cycle[x>>6] &&
            mem_r_cycle.exists(x >> 6) && wx.t_addr < mem_r_cycle[x>>6] && aw_count(v) == 0;
        if (hit && by_write && merged(x, wx.t_addr)) reached++;
        if (hit && !by_write) held++;
        if (wx.done && mem_r_cycle.exists(x >> 6) && wx.t_done < mem_r_cycle[x>>6])
          env.error($sformatf("slice %0d: B of the write to 0x%0h before the fill it merged with", s, x));
        env.note($sformatf("fill_victim_merge: slice %0d round %0d, %s miss, write %0d cycles after x's memory read, %0d before its data, v %s",
                           s, round, by_write ? "write" : "read", mem_ar_cycle.exists(x >> 6) ? wx.t_addr - mem_ar_cycle[x>>6] : -1,
                           mem_r_cycle.exists(x >> 6) ? mem_r_cycle[x>>6] - wx.t_addr : -1,
                           aw_count(v) == 0 ? "unsent" : "sent"));

        // v reaches memory once and whole, x holds the merged bytes
        wait_writes_done(s, hold + 3000);
        while (aw_count(v) == 0 && cycle < t_free + 3000) env.tick();
        wait_writes_done(s, 3000);
        rounds++;
        if (aw_count(v) != 1)
          env.error($sformatf("slice %0d: memory got %0d writes of victim 0x%0h, expected one", s, aw_count(v), v));
        else if (env.mem[s].peek(v >> 6) != model_line(v))
          env.error($sformatf("slice %0d: memory line 0x%0h does not hold the victim's data", s, v));
        r = env.read(x, 0, 6, INCR, 12'h733, 0);
        r.expect_resp = OKAY;
        env.wait_done(r, 2000);
        if (r.done && r.rdata[0] != model_line(x))
          env.error($sformatf("slice %0d: line 0x%0h lost the bytes of the merged write", s, x));
        env.drain();
      end
    env.note($sformatf("fill_victim_merge: with the victim unsent, a write merged into the fill in flight in %0d rounds and was held behind a read in %0d, of %0d",
                       reached, held, rounds));
    if (reached == 0) env.error("no write merged into x's fill in flight with the victim unsent, so the case was not reached");
  endtask

  // a write to line a committed as MERGE after the given cycle
  function bit merged(addr_t a, longint after);
    foreach (env.model.commit_log[i])
      if (env.model.commit_log[i].src == MSRC_WRITE && env.model.commit_log[i].out == MOUT_MERGE &&
          env.model.commit_log[i].addr == (a >> 6) && env.model.commit_log[i].cycle > after)
        return 1;
    return 0;
  endfunction

  // A stream prefetches into a page while a clean-invalidate of the page
  // starts. A prefetch that commits REG_WINDOW or more cycles after the
  // MAINT_CMD transfer, up to the cycle after DONE rises, never allocates in
  // the range, the stream of the page is invalidated, and no line of the page
  // is valid at DONE.
  task t_range_prefetch_race();
    int raced = 0;
    int dropped = 0;
    int rounds = 0;
    bit few_mshrs = (cfg.mshrs < 8);
    int per_slice = few_mshrs ? 24 : ((cfg.slices > 2) ? 1 : 4);
    env.set_memory(60, 60, 100, 1);
    all_pf_fixed(0);
    pf_fixed(0, 5);
    settle();
    env.model.log_allocs = 1;
    start_ar_watch();
    for (int s = 0; s < cfg.slices; s++)
      for (int round = 0; round < per_slice; round++) begin
        addr_t page = cfg.rand_line(s, 3) & ~48'hFFF;
        int first;
        int early = 0;
        int window = 0;
        int late = 0;
        int after = 0;
        longint latest = 0;
        int valid_after = 0;
        int in_flight = 0;
        longint t_cmd;
        longint t_busy;
        longint t_done;
        bit [31:0] status;
        addr_t dirty[$];
        fl_burst r;

        // dirty lines for the clean, then the trigger
        for (int k = 0; k < 4; k++) dirty.push_back(write_line(page + addr_t'(64 * (8 + 16 * k)), 0));
        env.drain();
        first = env.model.alloc_log.size();
        env.model.commit_log.delete();
        env.model.log_commits = 1;
        r = env.read(page, 0, 6, INCR, 12'h740, 0);
        r.expect_resp = OKAY;
        while (r.t_addr == 0) env.tick();
        // With four MSHRs the stream stops after two probes until a fill frees one, so there the command is moved
        // across the whole miss to meet the next probes in the pipe.
        env.tick(few_mshrs ? 2 + 5 * round : 2 + 3 * (s * per_slice + round) % 24);

        // t_cmd and t_busy are the cycles of the APB transfers, and a commit
        // record carries the cycle after its commit
        env.apb.wr(REG_MAINT_ADDR_LO, 32'(page));
        env.apb.wr(REG_MAINT_ADDR_HI, 32'(page >> 32));
        env.apb.wr(REG_MAINT_SIZE, 4096);
        env.apb.wr(REG_MAINT_CMD, 32'(MOP_CINV_RANGE));
        t_cmd = cycle;
        t_busy = t_cmd;
        for (int i = 1; i < 64; i++) begin
          addr_t la = (page >> 6) + addr_t'(i);
          if (mem_ar_cycle.exists(la) && mem_ar_cycle[la] <= t_cmd &&
              (!mem_r_cycle.exists(la) || mem_r_cycle[la] > t_cmd))
            in_flight++;
        end
        do begin
          env.apb.rd(REG_MAINT_STATUS, status);
          if (status[0] !== 1'b1) t_busy = cycle;
        end while (status[0] !== 1'b1 && cycle - t_cmd < 50000);
        t_done = cycle;
        if (status[0] !== 1'b1) env.error($sformatf("slice %0d: clean-invalidate of page 0x%0h not done", s, page));
        env.wait_done(r, 2000);
        for (int i = 0; i < 64; i++)
          if (env.model.get_set(s, cfg.set_of(page + addr_t'(64 * i))).find((page >> 6) + addr_t'(i)) >= 0)
            valid_after++;

        // no stream of the page is left, so nothing is prefetched into it later
        env.tick(200);

        // Prefetches of the page by the command, in the window, while the range
        // surely held, and after DONE. DONE rose after the last busy read, a
        // commit in the cycle after DONE still sees the range, and its record
        // carries one cycle more.
        for (int j = first; j < env.model.alloc_log.size(); j++) begin
          alloc_rec_t a = env.model.alloc_log[j];
          if ((a.la >> 6) != (page >> 12) || !a.prefetch) continue;
          if (a.cycle <= t_cmd) early++;
          else if (a.cycle <= t_cmd + REG_WINDOW) window++;
          else if (a.cycle <= t_busy + 3) begin
            late++;
            if (a.cycle - t_cmd > latest) latest = a.cycle - t_cmd;
          end else after++;
        end
        foreach (env.model.commit_log[j])
          if (env.model.commit_log[j].src == MSRC_PREFETCH && env.model.commit_log[j].out == MOUT_DROP &&
              (env.model.commit_log[j].addr >> 6) == (page >> 12) &&
              env.model.commit_log[j].cycle > t_cmd + REG_WINDOW && env.model.commit_log[j].cycle <= t_busy + 3)
            dropped++;
        env.model.log_commits = 0;
        rounds++;
        if (early > 0 && in_flight > 0) raced++;
        env.note($sformatf("range_prefetch_race: slice %0d round %0d, %0d prefetches before the command, %0d fills in flight at it, %0d prefetches in the window, %0d while running, %0d after DONE, %0d lines valid at DONE, DONE read %0d cycles after the command",
                           s, round, early, in_flight, window, late, after, valid_after, t_done - t_cmd));
        if (late != 0)
          env.error($sformatf("slice %0d: %0d prefetch allocations in page 0x%0h while its clean-invalidate ran, the last %0d cycles after the command",
                              s, late, page, latest));
        if (after != 0)
          env.error($sformatf("slice %0d: %0d prefetch allocations in page 0x%0h after DONE with no trigger after the command",
                              s, after, page));
        if (valid_after != 0)
          env.error($sformatf("slice %0d: %0d lines of page 0x%0h valid at DONE of its clean-invalidate", s,
                              valid_after, page));
        expect_in_memory(dirty, "range_prefetch_race");
        env.drain();
      end

    // A range over two pages of two slices, where the first slice writes back
    // dirty lines to a slow memory. A demand read in the second page, after
    // its slice has finished the walk, starts a stream that must not allocate
    // in the range until every slice is done.
    if (cfg.slices > 1) begin
      addr_t page_a;
      addr_t page_b;
      int sb = 0;
      int first;
      int late = 0;
      longint t_cmd;
      longint t_walked;
      longint t_busy;
      bit [31:0] status;
      addr_t dirty[$];
      fl_burst r;

      for (int tries = 0; tries < 1000 && sb == 0; tries++) begin
        page_a = cfg.rand_line(0, 3) & ~48'hFFF;
        sb = cfg.slice_of(page_a + 48'h1000);
      end
      page_b = page_a + 48'h1000;
      for (int k = 0; k < 8; k++) dirty.push_back(write_line(page_a + addr_t'(64 * (4 + 8 * k)), 0));
      env.drain();
      env.mem[0].lat_min = 600;
      env.mem[0].lat_max = 600;
      first = env.model.alloc_log.size();

      env.apb.wr(REG_MAINT_ADDR_LO, 32'(page_a));
      env.apb.wr(REG_MAINT_ADDR_HI, 32'(page_a >> 32));
      env.apb.wr(REG_MAINT_SIZE, 8192);
      env.apb.wr(REG_MAINT_CMD, 32'(MOP_CINV_RANGE));
      t_cmd = cycle;
      do env.apb.rd(slice_reg(sb, SREG_STATUS), status); while (status[1] && cycle - t_cmd < 20000);
      t_walked = cycle;
      r = env.read(page_b, 0, 6, INCR, 12'h741, 0);
      r.expect_resp = OKAY;
      t_busy = t_cmd;
      do begin
        env.apb.rd(REG_MAINT_STATUS, status);
        if (status[0] !== 1'b1) t_busy = cycle;
      end while (status[0] !== 1'b1 && cycle - t_cmd < 50000);
      if (status[0] !== 1'b1) env.error($sformatf("clean-invalidate of pages 0x%0h and 0x%0h not done", page_a, page_b));
      env.wait_done(r, 2000);
      env.mem[0].lat_min = 60;
      env.mem[0].lat_max = 60;

      for (int j = first; j < env.model.alloc_log.size(); j++) begin
        alloc_rec_t a = env.model.alloc_log[j];
        if ((a.la >> 6) == (page_b >> 12) && a.prefetch && a.cycle > t_cmd + REG_WINDOW && a.cycle <= t_busy + 3)
          late++;
      end
      env.note($sformatf("range_prefetch_race: slice %0d done %0d cycles after the command, its demand read accepted at %0d, DONE last read 0 at %0d, %0d prefetches in its page before DONE",
                         sb, t_walked - t_cmd, r.t_addr - t_cmd, t_busy - t_cmd, late));
      if (late != 0)
        env.error($sformatf("slice %0d: %0d prefetch allocations in page 0x%0h after its own walk and before DONE", sb,
                            late, page_b));
      if (!(r.t_addr > t_walked && r.t_addr + 20 < t_busy))
        env.error("the demand read did not fall between the end of its slice's walk and DONE, so the case was not reached");
      expect_in_memory(dirty, "range_prefetch_race");
      env.drain();
    end

    env.note($sformatf("range_prefetch_race: the command met prefetch fills in flight in %0d of %0d rounds, %0d probes of the pages dropped at commit while the range held",
                       raced, rounds, dropped));
    if (raced == 0) env.error("no clean-invalidate started while prefetches of its page were in flight, so the race was not reached");
    if (dropped == 0) env.error("no probe of a page reached commit while its range held, so the drop at commit was not reached");
  endtask

  // A retained dirty line takes a double-bit data error. Its reads return
  // SLVERR and replacement passes it over. Maintenance, or a quota release
  // followed by an eviction, writes it back as read, logs POISON_WB and
  // queues its address.
  task t_retained_poison();
    bit ok;
    int rounds = 0;
    int last_set = -1;
    need_injector(ok);
    if (!ok) return;
    env.set_memory(40, 40, 100);
    env.part_write(1, PREG_WAYS, 32'h3);
    env.part_write(1, PREG_RETAIN, 32'h1);
    all_pf_fixed(0);
    settle();
    start_aw_watch();

    // Each release walks every set, which takes too long in the large build,
    // so that build runs the set/way variant in one slice.
    for (int s = 0; s < ((cfg.slices > 2) ? 1 : cfg.slices); s++)
      for (int by_release = 0; by_release < ((cfg.slices > 2) ? 1 : 2); by_release++) begin
        // the closing read adopts the line again, so the second round of a slice takes another set
        int st = (by_release == 0) ? $urandom_range(cfg.sets - 1) :
                                     (last_set + 1 + $urandom_range(cfg.sets - 2)) % cfg.sets;
        addr_t l = cfg.line_in_set(s, st);
        int word = $urandom_range(7);
        int way;
        int passed = 0;
        int first;
        bit [31:0] v;
        bit [31:0] count0;
        fl_burst b;
        fl_set ms;
        last_set = st;

        // l is adopted at its allocation and made dirty
        b = full_write(l, 12'h750, 1);
        env.wait_done(b, 2000);
        ms = env.model.get_set(s, st);
        way = ms.find(l >> 6);
        if (way < 0 || !ms.retained[way] || !ms.dirty[way]) begin
          env.error($sformatf("slice %0d set %0d: line 0x%0h is not retained and dirty in the model", s, st, l));
          continue;
        end
        inject_data(s, l >> 6, word, 2);
        b = env.read(l, 0, 6, INCR, 12'h751, 1);
        b.expect_resp = SLVERR;
        env.wait_done(b, 2000);

        // replacement takes the other way every time
        env.model.log_allocs = 1;
        first = env.model.alloc_log.size();
        // a full-line write of l itself would clear its poison
        for (int k = 0; k < 6; k++) begin
          addr_t other;
          do other = cfg.line_in_set(s, st); while (other == l);
          b = full_write(other, 12'h752, 1);
          env.wait_done(b, 2000);
        end
        for (int j = first; j < env.model.alloc_log.size(); j++)
          if (env.model.alloc_log[j].slice == s && env.model.alloc_log[j].set == st) begin
            if (env.model.alloc_log[j].way == way) env.error($sformatf("slice %0d: replacement picked retained way %0d", s, way));
            else passed++;
          end
        b = env.read(l, 0, 6, INCR, 12'h753, 1);
        b.expect_resp = SLVERR;
        env.wait_done(b, 2000);
        if (aw_count(l) != 0) env.error($sformatf("slice %0d: retained line 0x%0h written to memory while cached", s, l));

        // taken out by set/way clean-invalidate, or released and then evicted
        env.apb.wr(slice_reg(s, SREG_ERR_INFO), 32'h3);
        env.apb.wr(REG_INT_STATUS, 32'h7F);
        env.apb.rd(slice_reg(s, SREG_ERR_COUNT), count0);
        if (by_release) begin
          env.maint(MOP_RELEASE_PART, 1);
          for (int k = 0; k < 6 && env.model.get_set(s, st).find(l >> 6) >= 0; k++) begin
            addr_t other;
            do other = cfg.line_in_set(s, st); while (other == l);
            b = full_write(other, 12'h754, 1);
            env.wait_done(b, 2000);
          end
        end else begin
          env.maint(MOP_CINV_WAY, 0, way, st);
        end
        wait_writes_done(s, 3000);
        rounds++;
        env.note($sformatf("retained_poison: slice %0d, %s, %0d allocations passed the retained way, %0d writes of the line",
                           s, by_release ? "quota release and eviction" : "set/way clean-invalidate", passed, aw_count(l)));
        if (passed == 0) env.error($sformatf("slice %0d: no allocation in set %0d, replacement was not exercised", s, st));

        // written back as read: every word but the poisoned one is exact
        if (aw_count(l) != 1)
          env.error($sformatf("slice %0d: poisoned retained line 0x%0h reached memory %0d times, expected once", s, l,
                              aw_count(l)));
        else begin
          line_t got = env.mem[s].peek(l >> 6);
          fl_line ml = env.model.line(l >> 6);
          line_t want;
          strb_t unknown;
          ml.value_at(ml.head(), want, unknown);
          for (int k = 0; k < 8; k++)
            if (k != word && got[k*64+:64] != want[k*64+:64])
              env.error($sformatf("slice %0d: word %0d of the written-back line 0x%0h is 0x%016h, expected 0x%016h", s,
                                  k, l, got[k*64+:64], want[k*64+:64]));
        end

        // logged as POISON_WB, counted, queued, and the interrupt raised
        env.tick(20);
        env.apb.rd(slice_reg(s, SREG_ERR_INFO), v);
        if (!v[0] || v[6:4] != 3'd4)
          env.error($sformatf("slice %0d: ERR_INFO 0x%08h after the poisoned write-back, expected VALID and TYPE 4", s, v));
        expect_reg(slice_reg(s, SREG_ERR_ADDR_LO), 32'(l) & 32'hFFFF_FFC0, $sformatf("slice %0d ERR_ADDR_LO", s));
        expect_reg(slice_reg(s, SREG_ERR_ADDR_HI), 32'(l >> 32), $sformatf("slice %0d ERR_ADDR_HI", s));
        env.apb.rd(slice_reg(s, SREG_ERR_COUNT), v);
        if (v[31:16] != count0[31:16] + 1)
          env.error($sformatf("slice %0d: ERR_COUNT.UE went from %0d to %0d, expected one more", s, count0[31:16],
                              v[31:16]));
        expect_reg(slice_reg(s, SREG_PQ_STATUS), 32'h1, $sformatf("slice %0d PQ_STATUS", s));
        expect_reg(slice_reg(s, SREG_PQ_HEAD_HI), 32'h8000_0000 | 32'(l >> 32), $sformatf("slice %0d PQ_HEAD_HI", s));
        env.apb.rd(REG_INT_STATUS, v);
        if (!v[1] || !v[4])
          env.error($sformatf("slice %0d: INT_STATUS 0x%02h after the poisoned write-back, expected UE and POISON", s,
                              v));
        if (apb_vif.irq_error !== 1'b1) env.error("irq_error low with UE set and enabled");

        // the model compares the whole log and pops the queue
        env.check_errors($sformatf("retained_poison slice %0d round %0d", s, by_release));
        expect_reg(slice_reg(s, SREG_PQ_STATUS), 32'h0, $sformatf("slice %0d PQ_STATUS after the pop", s));
        env.apb.wr(REG_INT_STATUS, 32'h7F);

        // the line is gone from the cache and memory data reads back with OKAY
        b = env.read(l, 0, 6, INCR, 12'h755, 1);
        b.to_model = 0;
        b.expect_resp = OKAY;
        env.wait_done(b, 2000);
        env.drain();
      end
    env.note($sformatf("retained_poison: %0d rounds", rounds));
  endtask
