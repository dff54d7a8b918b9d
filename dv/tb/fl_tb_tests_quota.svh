  // While a line of partition P refused on MSHR_MAX is marked, P waits on its quota (interface
  // specification, Quota wait): the slave offers no new line request of P to the tag pipes, and no
  // prefetch of P allocates an MSHR. The wait begins in the third cycle after the refusing commit. Take an
  // old line l first refused at cycle t. Nothing in this test stalls a pipe, so a line offered before the
  // wait reaches its first commit by t + QUOTA_HOLD_WINDOW, which covers the start of the wait, the
  // pipe's stages and its skid registers. A line of P whose first commit comes later and before l commits
  // was offered during the wait. The test makes no full-line write and no two writes of one line, which
  // the wait does not hold. Every line is fresh and the two partitions cannot empty the MSHR pool, so each
  // refusal of a line of P is taken to be on its quota.
  localparam int QUOTA_HOLD_WINDOW = 16;

  // Only lines offered before the wait began can take an MSHR ahead of l. They are at most the old read's
  // other lines and the quota_reads_out + quota_writes_out newer lines of P that the stream keeps
  // outstanding, plus the prefetches of the window. With MSHR_MAX 1 each of them holds the quota for one
  // miss, and one miss held it at t, so l commits by t + window + (ahead + 1) x miss time. The miss time
  // is the longest memory latency plus this allowance for the memory port queue, the fill, the MSHR release, the
  // wake register and the retry's pass through the pipe.
  localparam int QUOTA_MISS_MARGIN = 150;
  localparam int QUOTA_MEM_LATENCY = 200;

  // Q's misses never meet its quota or an empty pool, so a Q read is granted within the grant bound of
  // the specification and answered one miss later. Where the lines of P can fill the reorder buffer, a Q
  // read may first wait for one of them, which is answered within the bound of a waiting line.
  localparam int QUOTA_GRANT_BOUND = 2000;

  // The stream runs until the old read is answered and this long after, or until the cap. The cap keeps
  // a starved old read under the slice checker's answer bound of 20,000 cycles, so that the checks
  // below report it.
  localparam int QUOTA_TAIL = 2000;
  localparam int QUOTA_CAP = 16000;

  localparam int QUOTA_OLD = 0;
  localparam int QUOTA_READ = 1;
  localparam int QUOTA_WRITE = 2;

  int quota_part;
  int quota_control;
  int quota_old_lines;
  int quota_reads_out;
  int quota_writes_out;
  int quota_control_out;
  bit quota_stop;
  bit quota_used[addr_t];
  fl_burst quota_bursts[$];
  int quota_kinds[$];
  fl_burst quota_control_bursts[$];
  int quota_issued;

  // totals over the runs
  int quota_newer_reads;
  int quota_newer_writes;
  int quota_pf_probes;
  int quota_control_served;
  int quota_violations;

  function addr_t quota_fresh_line(int s);
    addr_t a;
    do a = cfg.rand_line(s); while (quota_used.exists(a >> 6));
    quota_used[a >> 6] = 1;
    return a;
  endfunction

  // first line of a run of n unused lines inside one page of slice s
  function addr_t quota_fresh_run(int s, int n);
    addr_t a;
    bit clash;
    do begin
      a = cfg.rand_line(s);
      a = (a & ~addr_t'('hFFF)) | addr_t'(64 * $urandom_range(64 - n));
      clash = 0;
      for (int k = 0; k < n; k++) if (quota_used.exists((a >> 6) + k)) clash = 1;
    end while (clash);
    for (int k = 0; k < n; k++) quota_used[(a >> 6) + k] = 1;
    return a;
  endfunction

  function int quota_pending(ref fl_burst list[$]);
    int n = 0;
    foreach (list[i]) if (!list[i].done && !list[i].aborted) n++;
    return n;
  endfunction

  // Newer single-line reads and partial writes of P, and single-line reads of Q, each kept at its count.
  // A free place waits a random gap, so that newer lines reach the port at every point of a wait. The
  // first ones go at once, so that a newer line of P can reach its commit beside the old read's lines.
  task quota_stream(int s);
    fl_burst reads[$];
    fl_burst writes[$];
    int gap = 0;
    while (!quota_stop) begin
      if (gap > 0) gap--;
      else begin
        gap = $urandom_range(QUOTA_MEM_LATENCY);
        if (quota_pending(reads) < quota_reads_out) begin
          fl_burst r = env.read(quota_fresh_line(s), 0, 6, INCR, 12'h100 + 12'(quota_issued % 64), quota_part);
          r.expect_resp = OKAY;
          reads.push_back(r);
          quota_bursts.push_back(r);
          quota_kinds.push_back(QUOTA_READ);
          quota_issued++;
        end
        if (quota_pending(writes) < quota_writes_out) begin
          fl_burst w = env.write(quota_fresh_line(s), 0, 6, INCR, 12'h200 + 12'(quota_issued % 64), quota_part);
          int hole = $urandom_range(63);
          w.wstrb[0] = {$urandom, $urandom};
          w.wstrb[0][hole] = 1'b0;
          w.wstrb[0][(hole + 1 + $urandom_range(62)) % 64] = 1'b1;
          w.compute();
          w.expect_resp = OKAY;
          writes.push_back(w);
          quota_bursts.push_back(w);
          quota_kinds.push_back(QUOTA_WRITE);
          quota_issued++;
        end
      end
      if (quota_pending(quota_control_bursts) < quota_control_out) begin
        fl_burst c = env.read(quota_fresh_line(s), 0, 6, INCR, 12'h300 + 12'(quota_issued % 64), quota_control);
        c.expect_resp = OKAY;
        quota_control_bursts.push_back(c);
        quota_issued++;
      end
      env.tick();
    end
  endtask

  task quota_run(int run, int s);
    fl_burst old;
    longint t0;
    quota_bursts.delete();
    quota_kinds.delete();
    quota_control_bursts.delete();
    env.model.commit_log.delete();
    env.model.log_commits = 1;

    old = env.read(quota_fresh_run(s, quota_old_lines), quota_old_lines - 1, 6, INCR, 12'h0A5, quota_part);
    old.expect_resp = OKAY;
    quota_bursts.push_back(old);
    quota_kinds.push_back(QUOTA_OLD);

    // newer reads queue behind the old read's AR
    quota_stop = 0;
    fork
      quota_stream(s);
    join_none
    t0 = cycle;
    while (old.t_addr == 0 && cycle - t0 < 1000) env.tick();
    if (old.t_addr == 0) env.error($sformatf("quota_wait run %0d: the old read's AR was not taken", run));
    while (!old.done && cycle - t0 < QUOTA_CAP) env.tick();
    if (old.done) env.tick(QUOTA_TAIL);
    quota_stop = 1;
    env.drain(100000);
    env.tick(50);

    quota_check(run, s, old);
    env.model.log_commits = 0;
    env.model.commit_log.delete();
  endtask

  task quota_check(int run, int s, fl_burst old);
    addr_t mask = cfg.pa_mask() >> 6;
    int owner[addr_t];
    longint first[addr_t];
    longint refused[addr_t];
    longint committed[addr_t];
    int first_out[addr_t];
    longint pf_cycle[$];
    bit pf_alloc[$];
    bit offered_in_wait[addr_t];
    bit newer_arrived[addr_t];
    bit control_waited[int];
    int newer_reads = 0;
    int newer_writes = 0;
    int lines_refused = 0;
    int most_waiting = 0;
    int pf_probes = 0;
    int pf_allocs = 0;
    int overtaken = 0;
    int violations = 0;
    int newer_out = quota_reads_out + quota_writes_out;
    int ahead_most = (quota_old_lines - 1) + newer_out;
    longint worst_wait = 0;
    longint worst_bound = 0;
    longint control_worst = 0;
    longint miss_time = QUOTA_MEM_LATENCY + QUOTA_MISS_MARGIN;
    longint control_bound = QUOTA_GRANT_BOUND + miss_time;

    if (quota_old_lines + quota_reads_out + quota_control_out > cfg.robs)
      control_bound += QUOTA_HOLD_WINDOW + (ahead_most + 1) * miss_time;

    // line requests of P by line address
    foreach (quota_bursts[i])
      for (int r = 0; r < quota_bursts[i].nreq(); r++) begin
        addr_t la = quota_bursts[i].req_la[r] & mask;
        owner[la] = i;
        first[la] = -1;
        refused[la] = -1;
        committed[la] = -1;
      end

    // first commit record, first refusal and commit of each line, and every prefetch probe of P
    foreach (env.model.commit_log[i]) begin
      fl_mon_ev e = env.model.commit_log[i];
      addr_t la = e.addr & mask;
      if (e.slice != s || e.part != quota_part) continue;
      if (e.src == MSRC_PREFETCH) begin
        pf_cycle.push_back(e.cycle);
        pf_alloc.push_back(e.out == MOUT_ALLOC);
        continue;
      end
      if ((e.src != MSRC_READ && e.src != MSRC_WRITE) || !owner.exists(la) || committed[la] >= 0) continue;
      if (first[la] < 0) begin
        first[la] = e.cycle;
        first_out[la] = e.out;
      end
      if (e.out != MOUT_REFUSE) committed[la] = e.cycle;
      else if (refused[la] < 0) refused[la] = e.cycle;
    end

    foreach (committed[la])
      if (committed[la] < 0 && !quota_bursts[owner[la]].aborted)
        env.error($sformatf("quota_wait run %0d: line 0x%0h of partition %0d has no commit", run, la << 6,
                            quota_part));

    // lines of P waiting at once
    foreach (refused[x]) begin
      int waiting = 0;
      if (refused[x] < 0) continue;
      foreach (refused[y]) if (refused[y] >= 0 && refused[y] <= refused[x] && committed[y] > refused[x]) waiting++;
      if (waiting > most_waiting) most_waiting = waiting;
    end

    for (int r = 0; r < old.nreq(); r++) begin
      addr_t l = old.req_la[r] & mask;
      longint open;
      longint bound;
      int ahead = ahead_most;
      if (refused[l] < 0 || committed[l] < 0) continue;
      lines_refused++;
      open = refused[l] + QUOTA_HOLD_WINDOW;

      foreach (first[x])
        if (quota_kinds[owner[x]] != QUOTA_OLD && quota_bursts[owner[x]].t_addr > open &&
            quota_bursts[owner[x]].t_addr < committed[l])
          newer_arrived[x] = 1;

      // no line of P is offered during the wait
      foreach (first[x]) begin
        if (x == l || first[x] <= open || first[x] >= committed[l] || offered_in_wait.exists(x)) continue;
        offered_in_wait[x] = 1;
        violations++;
        if (violations <= 10)
          env.error($sformatf("quota_wait run %0d: %s of line 0x%0h reached its first commit in cycle %0d (%s), while old line 0x%0h waited from cycle %0d to %0d",
                              run, quota_kinds[owner[x]] == QUOTA_WRITE ? "write" : "read", x << 6, first[x],
                              outcome_name(first_out[x]), l << 6, refused[l], committed[l]));
      end

      // prefetches of P do not allocate
      foreach (pf_cycle[k]) begin
        if (pf_alloc[k] && pf_cycle[k] > refused[l] && pf_cycle[k] <= open) ahead++;
        if (pf_cycle[k] <= open || pf_cycle[k] >= committed[l]) continue;
        pf_probes++;
        if (pf_alloc[k]) begin
          pf_allocs++;
          violations++;
          if (violations <= 10)
            env.error($sformatf("quota_wait run %0d: prefetch of partition %0d allocated in cycle %0d while old line 0x%0h waited from cycle %0d to %0d",
                                run, quota_part, pf_cycle[k], l << 6, refused[l], committed[l]));
        end
      end

      bound = QUOTA_HOLD_WINDOW + (ahead + 1) * miss_time;
      if (committed[l] - refused[l] > worst_wait) worst_wait = committed[l] - refused[l];
      if (bound > worst_bound) worst_bound = bound;
      if (committed[l] - refused[l] > bound)
        env.error($sformatf("quota_wait run %0d: old line 0x%0h waited %0d cycles from its first refusal in cycle %0d, bound %0d",
                            run, l << 6, committed[l] - refused[l], refused[l], bound));

      foreach (quota_control_bursts[i])
        if (quota_control_bursts[i].done && quota_control_bursts[i].t_done > open &&
            quota_control_bursts[i].t_done < committed[l])
          control_waited[i] = 1;
    end

    foreach (newer_arrived[x])
      if (quota_kinds[owner[x]] == QUOTA_READ) newer_reads++;
      else newer_writes++;

    // commits of P while the old read was in flight, other than its own
    foreach (committed[x])
      if (quota_kinds[owner[x]] != QUOTA_OLD && committed[x] > old.t_addr && committed[x] < old.t_done) overtaken++;
    foreach (pf_cycle[k]) if (pf_alloc[k] && pf_cycle[k] > old.t_addr && pf_cycle[k] < old.t_done) overtaken++;

    foreach (quota_control_bursts[i]) begin
      fl_burst c = quota_control_bursts[i];
      if (!c.done) continue;
      if (c.t_done - c.t_addr > control_worst) control_worst = c.t_done - c.t_addr;
      if (c.t_done - c.t_addr > control_bound)
        env.error($sformatf("quota_wait run %0d: read of partition %0d took %0d cycles from its AR, bound %0d, %s",
                            run, quota_control, c.t_done - c.t_addr, control_bound, c.describe()));
    end

    $display("quota_wait: run %0d slice %0d, old read of %0d lines answered %0d cycles after its AR, %0d of its lines refused, at most %0d lines of partition %0d waiting at once",
             run, s, old.nreq(), old.done ? old.t_done - old.t_addr : -1, lines_refused, most_waiting, quota_part);
    $display("quota_wait: run %0d, %0d newer reads and %0d newer writes accepted while an old line waited, %0d prefetch probes of partition %0d in those waits (%0d allocated), %0d lines and prefetches of the partition committed while the old read was in flight",
             run, newer_reads, newer_writes, pf_probes, quota_part, pf_allocs, overtaken);
    $display("quota_wait: run %0d, longest wait of an old line %0d cycles (largest bound %0d), %0d rule violations, partition %0d answered %0d reads during the waits, slowest %0d cycles (bound %0d)",
             run, worst_wait, worst_bound, violations, quota_control, control_waited.num(), control_worst,
             control_bound);
    quota_newer_reads += newer_reads;
    quota_newer_writes += newer_writes;
    quota_pf_probes += pf_probes;
    quota_control_served += control_waited.num();
    quota_violations += violations;

    if (lines_refused < 1 || most_waiting < 2)
      env.error($sformatf("quota_wait run %0d: not reached, %0d old lines refused and at most %0d lines waiting at once",
                          run, lines_refused, most_waiting));
  endtask

  task t_quota_wait();
    int runs = (cfg.robs >= 32) ? 2 : 6;
    int parts[$];
    void'($value$plusargs("runs=%d", runs));
    for (int p = 0; p < cfg.parts; p++) parts.push_back(p);
    parts.shuffle();
    quota_part = parts[0];
    quota_control = parts[1];

    // the formal build has four reorder-buffer entries
    quota_old_lines = (cfg.robs >= 32) ? 8 : 2;
    quota_reads_out = 2;
    quota_writes_out = 1;
    quota_control_out = (cfg.robs >= 32) ? 3 : 1;
    quota_newer_reads = 0;
    quota_newer_writes = 0;
    quota_pf_probes = 0;
    quota_control_served = 0;
    quota_violations = 0;
    quota_issued = 0;
    quota_used.delete();

    // P gets one miss (MSHR_MAX 0 acts as 1) and half the ways, Q a normal quota and the other half
    env.part_write(quota_part, PREG_WAYS, (32'h1 << (cfg.ways / 2)) - 1);
    env.part_write(quota_control, PREG_WAYS, (32'h1 << cfg.ways) - (32'h1 << (cfg.ways / 2)));
    env.part_write(quota_part, PREG_MSHR_MAX, $urandom_range(1));
    env.part_write(quota_control, PREG_MSHR_MAX, (cfg.mshrs / 4 > 2) ? cfg.mshrs / 4 : 2);
    all_pf_fixed(0);
    pf_fixed(quota_part, 2);
    settle();
    env.set_memory(QUOTA_MEM_LATENCY / 2, QUOTA_MEM_LATENCY, 100);
    env.set_backpressure(100, 100);
    env.note($sformatf("quota_wait: partition %0d at MSHR_MAX 1 with an old read of %0d lines, %0d reads and %0d writes of its own and %0d reads of partition %0d outstanding",
                       quota_part, quota_old_lines, quota_reads_out, quota_writes_out, quota_control_out,
                       quota_control));

    for (int r = 0; r < runs; r++) quota_run(r, r % cfg.slices);

    $display("quota_wait: %0d runs, %0d newer reads and %0d newer writes accepted while an old line waited, %0d prefetch probes of partition %0d in those waits, %0d reads of partition %0d answered in them, %0d rule violations",
             runs, quota_newer_reads, quota_newer_writes, quota_pf_probes, quota_part, quota_control_served,
             quota_control, quota_violations);
    if (quota_newer_reads < 2 || quota_newer_writes < 1 || quota_pf_probes < 1 || quota_control_served < 1)
      env.error("quota_wait: not reached, too few newer lines, prefetch probes or control reads while an old line waited");
  endtask
