  // A miss of partition P refused because its dirty victim would exceed WB_MAX is served, as a line
  // refused on MSHR_MAX is (interface specification, Quota wait), ahead of P's newer line requests.
  // Only the lines that P had offered to the pipes before the wait began can take P's write-back room
  // ahead of it, so an old line first refused in cycle t commits by t + window + (ahead + 1) x the
  // time of one write-back, from its entry into the buffer to its memory B and the wake of the
  // refused line. P has one way, so every miss of P evicts P's line of its set, and the test keeps
  // those lines dirty. Every line is fresh and P stays far below MSHR_MAX and the MSHR pool, so a
  // refusal of P's line while P holds WB_MAX write-backs is taken to be on the write-back quota. A
  // newer line whose first commit record comes after the wait began was offered during the wait, and
  // it must not take write-back room (evict a dirty line) before the old line commits.
  localparam int WBQ_WINDOW = 16;
  localparam int WBQ_MEM_LATENCY = 200;
  localparam int WBQ_MARGIN = 150;
  localparam int WBQ_TAIL = 1000;
  localparam int WBQ_CAP = 16000;

  int wbq_part;
  int wbq_old_lines;
  int wbq_reads_out;
  int wbq_writes_out;
  bit wbq_stop;
  bit wbq_used[addr_t];
  int wbq_pool[$];
  bit wbq_busy[int];
  bit wbq_dirty[int];
  int wbq_issued;
  fl_burst wbq_bursts[$];

  // dirty evictions of P and the memory B of each line
  longint wbq_evicted[addr_t];
  longint wbq_b_seen[addr_t];
  addr_t wbq_aw_line[int];

  // totals over the runs
  int wbq_refused_total;
  int wbq_most_waiting;
  int wbq_newer_total;

  function addr_t wbq_line_in(int s, int st);
    addr_t a;
    do a = cfg.line_in_set(s, st, 3); while (wbq_used.exists(a >> 6));
    wbq_used[a >> 6] = 1;
    return a;
  endfunction

  // lines of P's write-backs that had entered the buffer and had no memory B by cycle t
  function int wbq_in_flight(longint t);
    int n = 0;
    foreach (wbq_evicted[la])
      if (wbq_evicted[la] <= t && (!wbq_b_seen.exists(la) || wbq_b_seen[la] > t)) n++;
    return n;
  endfunction

  task wbq_memory_watch(int s);
    virtual fl_axi_if vif = env.mem[s].vif;
    while (!wbq_stop) begin
      @(posedge apb_vif.clk);
      if (vif.rst_n !== 1'b1) continue;
      if (vif.awvalid === 1'b1 && vif.awready === 1'b1) wbq_aw_line[int'(vif.awid)] = addr_t'(vif.awaddr) >> 6;
      if (vif.bvalid === 1'b1 && vif.bready === 1'b1 && wbq_aw_line.exists(int'(vif.bid))) begin
        addr_t la = wbq_aw_line[int'(vif.bid)];
        if (!wbq_b_seen.exists(la)) wbq_b_seen[la] = cycle;
      end
    end
  endtask

  function fl_burst wbq_partial_write(addr_t a);
    fl_burst w = env.write(a, 0, 6, INCR, 12'h200 + 12'(wbq_issued++ % 64), wbq_part);
    int hole = $urandom_range(63);
    w.wstrb[0] = {$urandom, $urandom};
    w.wstrb[0][hole] = 1'b0;
    w.wstrb[0][(hole + 1 + $urandom_range(62)) % 64] = 1'b1;
    w.compute();
    w.expect_resp = OKAY;
    return w;
  endfunction

  // a set of the pool that no request of P holds, with a dirty line of P when asked
  function int wbq_free_set(bit dirty);
    int picks[$];
    foreach (wbq_pool[i])
      if (!wbq_busy[wbq_pool[i]] && (!dirty || wbq_dirty[wbq_pool[i]])) picks.push_back(wbq_pool[i]);
    if (picks.size() == 0) return -1;
    return picks[$urandom_range(picks.size() - 1)];
  endfunction

  // Newer reads and partial writes of P, one at a time per set of the pool. A read is sent only to a
  // set whose line of P is dirty, and a write leaves its line dirty.
  task wbq_stream(int s);
    fl_burst out[$];
    int out_set[$];
    int gap = 0;
    while (!wbq_stop) begin
      int reads = 0;
      int writes = 0;
      for (int i = out.size() - 1; i >= 0; i--)
        if (out[i].done || out[i].aborted) begin
          wbq_busy[out_set[i]] = 0;
          wbq_dirty[out_set[i]] = out[i].write;
          out.delete(i);
          out_set.delete(i);
        end
      foreach (out[i]) if (out[i].write) writes++;
      else reads++;
      if (gap > 0) gap--;
      else begin
        gap = $urandom_range(WBQ_MEM_LATENCY / 4);
        if (reads < wbq_reads_out) begin
          int st = wbq_free_set(1);
          if (st >= 0) begin
            fl_burst r = env.read(wbq_line_in(s, st), 0, 6, INCR, 12'h100 + 12'(wbq_issued++ % 64), wbq_part);
            r.expect_resp = OKAY;
            wbq_busy[st] = 1;
            out.push_back(r);
            out_set.push_back(st);
            wbq_bursts.push_back(r);
          end
        end
        if (writes < wbq_writes_out) begin
          int st = wbq_free_set(0);
          if (st >= 0) begin
            fl_burst w = wbq_partial_write(wbq_line_in(s, st));
            wbq_busy[st] = 1;
            out.push_back(w);
            out_set.push_back(st);
            wbq_bursts.push_back(w);
          end
        end
      end
      env.tick();
    end
  endtask

  // first line of a run of n fresh lines inside one page of slice s, none in a set of the pool
  function addr_t wbq_old_run(int s, int n);
    addr_t a;
    bit clash;
    do begin
      a = cfg.rand_line(s, 2);
      a = (a & ~addr_t'('hFFF)) | addr_t'(64 * $urandom_range(64 - n));
      clash = 0;
      for (int k = 0; k < n; k++) begin
        addr_t la = (a >> 6) + addr_t'(k);
        if (wbq_used.exists(la)) clash = 1;
        foreach (wbq_pool[i]) if (cfg.set_of(la << 6) == wbq_pool[i]) clash = 1;
      end
    end while (clash);
    for (int k = 0; k < n; k++) wbq_used[(a >> 6) + k] = 1;
    return a;
  endfunction

  // a dirty line of P in way 0 of every set, by full-line writes
  task wbq_fill_dirty(int s, int sets[$]);
    foreach (sets[i]) begin
      fl_burst w = env.write(wbq_line_in(s, sets[i]), 0, 6, INCR, 12'h0F0 + 12'(i % 16), wbq_part);
      w.expect_resp = OKAY;
      wbq_dirty[sets[i]] = 1;
      wbq_busy[sets[i]] = 0;
    end
    env.drain(100000);
    env.tick(4 * WBQ_MEM_LATENCY);
  endtask

  task wbq_run(int run, int s);
    int pool_size = (cfg.sets >= 64) ? 16 : cfg.sets - wbq_old_lines;
    int old_sets[$];
    addr_t base;
    fl_burst old;
    longint t0;
    wbq_pool.delete();
    wbq_busy.delete();
    wbq_dirty.delete();
    wbq_bursts.delete();
    wbq_evicted.delete();
    wbq_b_seen.delete();
    wbq_aw_line.delete();

    // the pool first, then the old read in the other sets
    while (wbq_pool.size() < pool_size) begin
      int st = $urandom_range(cfg.sets - 1);
      bit taken = 0;
      foreach (wbq_pool[i]) if (wbq_pool[i] == st) taken = 1;
      if (!taken) wbq_pool.push_back(st);
    end
    base = wbq_old_run(s, wbq_old_lines);
    for (int k = 0; k < wbq_old_lines; k++) old_sets.push_back(cfg.set_of(base + addr_t'(64 * k)));
    wbq_fill_dirty(s, old_sets);
    wbq_fill_dirty(s, wbq_pool);

    env.model.commit_log.delete();
    env.model.log_commits = 1;
    wbq_stop = 0;
    fork
      wbq_stream(s);
      wbq_memory_watch(s);
    join_none

    // the newer lines hold the write-back room when the old read arrives
    env.tick(WBQ_MEM_LATENCY / 2);
    old = env.read(base, wbq_old_lines - 1, 6, INCR, 12'h0A5, wbq_part);
    old.expect_resp = OKAY;
    t0 = cycle;
    while (!old.done && cycle - t0 < WBQ_CAP) env.tick();
    if (old.done) env.tick(WBQ_TAIL);
    wbq_stop = 1;
    env.drain(100000);
    env.tick(50);
    wbq_check(run, s, old);
    env.model.log_commits = 0;
    env.model.commit_log.delete();
  endtask

  task wbq_check(int run, int s, fl_burst old);
    addr_t mask = cfg.pa_mask() >> 6;
    longint first[addr_t];
    longint refused[addr_t];
    longint committed[addr_t];
    bit took_room[addr_t];
    bit is_old[addr_t];
    bit overtook[addr_t];
    int violations = 0;
    int on_quota = 0;
    int lines_refused = 0;
    int most_waiting = 0;
    int newer_during = 0;
    int ahead = (wbq_old_lines - 1) + wbq_reads_out + wbq_writes_out;
    longint wb_time = WBQ_MEM_LATENCY + WBQ_MARGIN;
    longint bound = WBQ_WINDOW + (ahead + 1) * wb_time;
    longint worst = 0;
    longint end_cycle = cycle;

    for (int r = 0; r < old.nreq(); r++) is_old[old.req_la[r] & mask] = 1;

    // first refusal and commit of every line of P, and P's dirty evictions
    foreach (env.model.commit_log[i]) begin
      fl_mon_ev e = env.model.commit_log[i];
      addr_t la = e.addr & mask;
      if (e.slice != s || e.part != wbq_part || (e.src != MSRC_READ && e.src != MSRC_WRITE)) continue;
      if (e.out != MOUT_REFUSE && e.vvalid && e.vdirty) wbq_evicted[e.vaddr & mask] = e.cycle;
      if (committed.exists(la)) continue;
      if (!first.exists(la)) first[la] = e.cycle;
      if (e.out != MOUT_REFUSE) begin
        committed[la] = e.cycle;
        took_room[la] = e.vvalid && e.vdirty;
      end
      else if (!refused.exists(la)) refused[la] = e.cycle;
    end

    // lines of P waiting at once
    foreach (refused[x]) begin
      int waiting = 0;
      foreach (refused[y])
        if (refused[y] <= refused[x] && (!committed.exists(y) || committed[y] > refused[x])) waiting++;
      if (waiting > most_waiting) most_waiting = waiting;
    end

    foreach (is_old[l]) begin
      longint wait_cycles;
      if (!refused.exists(l)) continue;
      lines_refused++;
      if (wbq_in_flight(refused[l]) >= 1) on_quota++;
      wait_cycles = (committed.exists(l) ? committed[l] : end_cycle) - refused[l];
      if (wait_cycles > worst) worst = wait_cycles;
      foreach (committed[x]) begin
        if (is_old.exists(x) || committed[x] <= refused[l] + WBQ_WINDOW ||
            (committed.exists(l) && committed[x] > committed[l]))
          continue;
        newer_during++;
        if (!took_room[x] || first[x] <= refused[l] + WBQ_WINDOW || overtook.exists(x)) continue;
        overtook[x] = 1;
        violations++;
        if (violations <= 10)
          env.error($sformatf("wb_quota_wait run %0d: newer line 0x%0h, first seen at commit in cycle %0d, took write-back room in cycle %0d while old line 0x%0h waited from cycle %0d",
                              run, x << 6, first[x], committed[x], l << 6, refused[l]));
      end
      if (!committed.exists(l))
        env.error($sformatf("wb_quota_wait run %0d: old line 0x%0h first refused in cycle %0d has no commit by cycle %0d, bound %0d cycles",
                            run, l << 6, refused[l], end_cycle, bound));
      else if (wait_cycles > bound)
        env.error($sformatf("wb_quota_wait run %0d: old line 0x%0h waited %0d cycles from its first refusal in cycle %0d, bound %0d",
                            run, l << 6, wait_cycles, refused[l], bound));
    end

    $display("wb_quota_wait: run %0d slice %0d, old read of %0d lines %s, %0d of its lines refused, %0d of them while partition %0d held its WB_MAX of write-backs, at most %0d lines of the partition waiting at once",
             run, s, old.nreq(), old.done ? $sformatf("answered %0d cycles after its AR", old.t_done - old.t_addr) :
             "unanswered", lines_refused, on_quota, wbq_part, most_waiting);
    $display("wb_quota_wait: run %0d, longest wait of an old line %0d cycles, bound %0d (%0d lines ahead, %0d cycles per write-back), %0d newer lines committed while an old line waited, %0d of them offered in the wait took write-back room, %0d dirty evictions",
             run, worst, bound, ahead, wb_time, newer_during, violations, wbq_evicted.num());
    wbq_refused_total += on_quota;
    wbq_newer_total += newer_during;
    if (most_waiting > wbq_most_waiting) wbq_most_waiting = most_waiting;
  endtask

  task t_wb_quota_wait();
    int runs = (cfg.sets >= 64) ? 3 : 6;
    int parts[$];
    void'($value$plusargs("runs=%d", runs));
    for (int p = 0; p < cfg.parts; p++) parts.push_back(p);
    parts.shuffle();
    wbq_part = parts[0];
    wbq_old_lines = (cfg.sets >= 64) ? 8 : 2;
    wbq_reads_out = (cfg.sets >= 64) ? 2 : 1;
    wbq_writes_out = (cfg.sets >= 64) ? 2 : 1;
    wbq_refused_total = 0;
    wbq_most_waiting = 0;
    wbq_newer_total = 0;
    wbq_issued = 0;
    wbq_used.delete();

    // P allocates in way 0 only, with one write-back in flight (WB_MAX 0 acts as 1); the others keep
    // out of way 0
    for (int p = 0; p < cfg.parts; p++)
      env.part_write(p, PREG_WAYS, (p == wbq_part) ? 32'h1 : ((32'h1 << cfg.ways) - 2));
    env.part_write(wbq_part, PREG_WB_MAX, $urandom_range(1));
    all_pf_fixed(0);
    settle();
    env.set_memory(WBQ_MEM_LATENCY / 2, WBQ_MEM_LATENCY, 100);
    env.set_backpressure(100, 100);
    env.note($sformatf("wb_quota_wait: partition %0d at WB_MAX 1 in one way, an old read of %0d lines with dirty victims beside %0d reads and %0d partial writes of its own with dirty victims",
                       wbq_part, wbq_old_lines, wbq_reads_out, wbq_writes_out));

    for (int r = 0; r < runs; r++) wbq_run(r, r % cfg.slices);

    $display("wb_quota_wait: %0d runs, %0d old lines refused while the partition held its write-back quota, at most %0d lines waiting at once, %0d newer lines committed while an old line waited",
             runs, wbq_refused_total, wbq_most_waiting, wbq_newer_total);
    if (wbq_refused_total < 1 || wbq_most_waiting < 2)
      env.error("wb_quota_wait: not reached, no old line refused on the write-back quota while other lines of its partition waited");
  endtask

