  // The partition rules of the slave, judged from the ports and the commit records alone (interface
  // specification, Slave entries and Quota wait). Partition P runs with small ENTRIES limits and more
  // line requests outstanding than they allow, at an MSHR_MAX of 1 in the first phase and a WB_MAX of 1
  // in the second, so its misses are refused on a quota and its reads and writes queue at the slave.
  // Partition Q hits its warm lines beside it.
  // Every P line is fresh or a warm line with no other request outstanding, so each refusal of P is
  // on its quota and each commit record belongs to exactly one line request.
  localparam int RULES_GRANT_BOUND = 2000;
  localparam int RULES_HIT_MARGIN = 250;

  // A line request that enters its tag pipe in cycle e commits in cycle e + 4 (Commit, the lone
  // read), later only by the cycles in which a stage 5 holds for an MSHR or a write-back entry. A first
  // commit record later than that after the wait began comes from a line request that entered the
  // pipe during the wait.
  localparam int RULES_PIPE = 4;

  // the slave may still send these of a partition once its wait has begun
  localparam int RULES_TAKEN_READS = 8;
  localparam int RULES_TAKEN_WRITES = 5;

  typedef struct {
    fl_burst b;
    int      r;
    bit      write;
    int      part;
    addr_t   la;
    longint  t_addr;
    longint  t_in;
    longint  t_end;
    longint  first;
    int      first_out;
    longint  fin;
    int      fin_out;
  } rules_req_t;

  int rules_p;
  int rules_q;
  int rules_p_reads;
  int rules_p_writes;
  int rules_q_reads;
  int rules_q_writes;
  int rules_run_lines;
  int rules_q_out;
  bit rules_stop;
  bit rules_q_stop;
  int rules_issued;
  int rules_rd_peak;
  int rules_wr_peak;
  bit rules_used[addr_t];
  bit rules_busy[addr_t];
  bit rules_pool[longint];
  addr_t rules_p_warm[$];
  addr_t rules_q_warm[$];
  fl_burst rules_bursts[$];
  fl_burst rules_p_open[$];
  fl_burst rules_q_open[$];
  rules_req_t rules_reqs[$];

  // totals over the slices
  int rules_waits;
  int rules_newer;
  int rules_q_in_waits;
  int rules_violations;
  int rules_phase;

  // first line of a run of n unused lines inside one page of slice s
  function addr_t rules_fresh_run(int s, int n);
    addr_t a;
    bit clash;
    do begin
      a = cfg.rand_line(s, 7);
      a = (a & ~addr_t'('hFFF)) | addr_t'(64 * $urandom_range(64 - n));
      clash = 0;
      for (int k = 0; k < n; k++) if (rules_used.exists((a >> 6) + k)) clash = 1;
    end while (clash);
    for (int k = 0; k < n; k++) rules_used[(a >> 6) + k] = 1;
    return a;
  endfunction

  // a fresh line in one of a few sets, so that P's misses there evict its own dirty lines
  function addr_t rules_fresh_hot(int s);
    addr_t a;
    if (cfg.sets < 64) return rules_fresh_run(s, 1);
    do a = cfg.line_in_set(s, 2 * $urandom_range(7) + $urandom_range(1), 7); while (rules_used.exists(a >> 6));
    rules_used[a >> 6] = 1;
    return a;
  endfunction

  function void rules_prune(ref fl_burst list[$]);
    for (int i = list.size() - 1; i >= 0; i--)
      if (list[i].done || list[i].aborted) begin
        foreach (list[i].req_la[r]) rules_busy.delete(list[i].req_la[r]);
        list.delete(i);
      end
  endfunction

  function void rules_track(fl_burst b, ref fl_burst list[$]);
    b.expect_resp = OKAY;
    foreach (b.req_la[r]) rules_busy[b.req_la[r]] = 1;
    list.push_back(b);
    rules_bursts.push_back(b);
  endfunction

  // P: fresh single-line reads, warm reads, narrow reads of fresh runs, partial and full writes
  task rules_p_traffic(int s, int lines);
    int rd_cap = rules_p_reads + rules_run_lines + 2;
    int wr_cap = rules_p_writes + 2;
    while (rules_issued < lines) begin
      int rd = 0;
      int wr = 0;
      int rd_acc = 0;
      int wr_in = 0;
      rules_prune(rules_p_open);
      foreach (rules_p_open[i]) begin
        fl_burst b = rules_p_open[i];
        if (b.write) begin
          wr++;
          if (b.w_done) wr_in++;
        end else begin
          rd += b.nreq();
          if (b.t_addr != 0) rd_acc += b.nreq() - b.t_req_done.num();
        end
      end
      if (rd_acc > rules_rd_peak) rules_rd_peak = rd_acc;
      if (wr_in > rules_wr_peak) rules_wr_peak = wr_in;

      if (rd < rd_cap && $urandom_range(2) == 0) begin
        int kind = $urandom_range(9);
        bit [11:0] id = 12'h0A0 + 12'($urandom_range(3));
        fl_burst r = null;
        if (kind < 4) begin
          r = env.read(rules_phase ? rules_fresh_hot(s) : rules_fresh_run(s, 1), 0, 6, INCR, id, rules_p);
        end else if (kind < 7) begin
          addr_t w = rules_p_warm[$urandom_range(rules_p_warm.size() - 1)];
          if (!rules_busy.exists(w >> 6)) r = env.read(w, 0, 6, INCR, id, rules_p);
        end else begin
          r = env.read(rules_fresh_run(s, rules_run_lines), 2 * rules_run_lines - 1, 5, INCR, id, rules_p);
        end
        if (r != null) begin
          rules_track(r, rules_p_open);
          rules_issued += r.nreq();
        end
      end

      if (wr < wr_cap && $urandom_range(2) == 0) begin
        fl_burst w = env.write(rules_phase ? rules_fresh_hot(s) : rules_fresh_run(s, 1), 0, 6, INCR,
                               12'h0C0 + 12'($urandom_range(3)), rules_p);
        if ($urandom_range(1)) begin
          int hole = $urandom_range(63);
          w.wstrb[0] = {$urandom, $urandom};
          w.wstrb[0][hole] = 1'b0;
          w.compute();
        end
        rules_track(w, rules_p_open);
        rules_issued++;
      end
      env.tick();
    end
  endtask

  // Q: single-line reads of its warm lines, all hits
  task rules_q_traffic(int s);
    while (!rules_q_stop) begin
      rules_prune(rules_q_open);
      if (rules_q_open.size() < rules_q_out) begin
        addr_t a = rules_q_warm[$urandom_range(rules_q_warm.size() - 1)];
        if (!rules_busy.exists(a >> 6))
          rules_track(env.read(a, 0, 6, INCR, 12'h0B0 + 12'($urandom_range(1)), rules_q), rules_q_open);
      end
      env.tick();
    end
  endtask

  // cycles in which a stage 5 of slice s waits for an MSHR or a write-back entry
  task rules_pool_watch(int s);
    while (!rules_q_stop) begin
      for (int p = 0; p < 2; p++) if (pool_wait_since.exists(s * 2 + p)) rules_pool[cycle] = 1;
      env.tick();
    end
  endtask

  function int rules_pool_cycles(longint from, longint to);
    int n = 0;
    for (longint c = from; c <= to; c++) if (rules_pool.exists(c)) n++;
    return n;
  endfunction

  function string rules_req_name(rules_req_t q);
    return $sformatf("%s line 0x%0h of partition %0d (address handshake %0d, first record %0d %s, commit %0d)",
                     q.write ? "write" : "read", q.la << 6, q.part, q.t_addr, q.first, outcome_name(q.first_out),
                     q.fin);
  endfunction

  function void rules_fail(string msg);
    rules_violations++;
    env.error(msg);
  endfunction

  task rules_run(int s, int lines);
    int p_lines = (cfg.sets >= 64) ? 32 : cfg.sets;
    int q_lines = (cfg.sets >= 64) ? 64 : cfg.sets;
    rules_p_warm.delete();
    rules_q_warm.delete();
    for (int k = 0; k < p_lines; k++)
      rules_p_warm.push_back((cfg.sets >= 64) ? cfg.rand_line(s, 6) : cfg.line_in_set(s, k, 6));
    for (int k = 0; k < q_lines; k++)
      rules_q_warm.push_back((cfg.sets >= 64) ? cfg.rand_line(s, 5) : cfg.line_in_set(s, k, 5));
    foreach (rules_p_warm[k]) rules_used[rules_p_warm[k] >> 6] = 1;
    foreach (rules_q_warm[k]) rules_used[rules_q_warm[k] >> 6] = 1;
    foreach (rules_p_warm[k]) void'(env.read(rules_p_warm[k], 0, 6, INCR, 12'h0E0, rules_p));
    env.drain(100000);
    foreach (rules_q_warm[k]) void'(env.read(rules_q_warm[k], 0, 6, INCR, 12'h0E1, rules_q));
    env.drain(100000);

    rules_bursts.delete();
    rules_p_open.delete();
    rules_q_open.delete();
    rules_busy.delete();
    rules_pool.delete();
    rules_issued = 0;
    rules_rd_peak = 0;
    rules_wr_peak = 0;
    env.model.commit_log.delete();
    env.model.log_commits = 1;
    rules_q_stop = 0;
    fork
      rules_q_traffic(s);
      rules_pool_watch(s);
    join_none
    rules_p_traffic(s, lines);
    rules_q_stop = 1;
    env.drain(100000);
    env.tick(20);
    env.model.log_commits = 0;
    rules_check(s);
    env.model.commit_log.delete();
  endtask

  task rules_check(int s);
    addr_t mask = cfg.pa_mask() >> 6;
    int by_line[addr_t][$];
    int marked[int];
    longint wait_start[$];
    longint wait_end[$];
    int rd_held_peak[2] = '{0, 0};
    int wr_held_peak[2] = '{0, 0};
    int taken_rd_most = 0;
    int taken_wr_most = 0;
    int commits_most = 0;
    int skipped = 0;
    int newer = 0;
    int q_in_waits = 0;
    longint wait_longest = 0;
    longint q_worst = 0;
    longint q_bound = RULES_GRANT_BOUND + RULES_HIT_MARGIN;
    longint open_start = -1;
    int unmatched = 0;

    // line requests
    rules_reqs.delete();
    foreach (rules_bursts[i]) begin
      fl_burst b = rules_bursts[i];
      if (b.aborted || !b.done) continue;
      for (int r = 0; r < b.nreq(); r++) begin
        rules_req_t q;
        q.b = b;
        q.r = r;
        q.write = b.write;
        q.part = cfg.part_of(b.user);
        q.la = b.req_la[r] & mask;
        q.t_addr = b.t_addr;
        q.t_in = b.write ? b.t_wlast : b.t_addr;
        q.t_end = b.write ? b.t_done : b.t_req_done[r];
        q.first = -1;
        q.fin = -1;
        by_line[q.la].push_back(rules_reqs.size());
        rules_reqs.push_back(q);
      end
    end

    // first record and commit of each line request, and the waits of P from its refusals
    foreach (env.model.commit_log[i]) begin
      fl_mon_ev e = env.model.commit_log[i];
      addr_t la = e.addr & mask;
      int k = -1;
      if (e.slice != s || (e.src != MSRC_READ && e.src != MSRC_WRITE)) continue;
      if (e.part != rules_p && e.part != rules_q) continue;
      if (by_line.exists(la))
        foreach (by_line[la][j]) begin
          rules_req_t q = rules_reqs[by_line[la][j]];
          if (q.write == (e.src == MSRC_WRITE) && q.part == e.part && q.t_addr <= e.cycle && e.cycle <= q.t_end)
            k = by_line[la][j];
        end
      if (k < 0) begin
        unmatched++;
        if (unmatched <= 5)
          env.error($sformatf("slave_rules slice %0d: %s record of line 0x%0h partition %0d in cycle %0d matches no line request",
                              s, outcome_name(e.out), la << 6, e.part, e.cycle));
        continue;
      end
      if (rules_reqs[k].first < 0) begin
        rules_reqs[k].first = e.cycle;
        rules_reqs[k].first_out = e.out;
      end
      if (e.out != MOUT_REFUSE && rules_reqs[k].fin < 0) begin
        rules_reqs[k].fin = e.cycle;
        rules_reqs[k].fin_out = e.out;
      end
      if (e.part != rules_p) continue;
      if (e.out == MOUT_REFUSE) begin
        if (marked.num() == 0) open_start = e.cycle + 3;
        marked[k] = 1;
      end else if (marked.exists(k)) begin
        marked.delete(k);
        if (marked.num() == 0) begin
          wait_start.push_back(open_start);
          wait_end.push_back(e.cycle + 3);
        end
      end
    end
    if (marked.num() != 0) env.error($sformatf("slave_rules slice %0d: %0d marked lines of partition %0d never committed", s, marked.num(), rules_p));

    foreach (rules_reqs[k])
      if (rules_reqs[k].fin < 0)
        rules_fail($sformatf("slave_rules slice %0d: %s never committed", s, rules_req_name(rules_reqs[k])));

    // entries: a read holds one from before its first record to its last R beat, and a write a
    // slot from its W beat to its commit
    foreach (rules_reqs[x]) begin
      int pi;
      int held = 0;
      int limit;
      rules_req_t a = rules_reqs[x];
      if (a.first < 0 || a.fin < 0) continue;
      pi = (a.part == rules_p) ? 0 : 1;
      if (!a.write) begin
        limit = (a.part == rules_p) ? rules_p_reads : rules_q_reads;
        foreach (rules_reqs[y]) begin
          rules_req_t b = rules_reqs[y];
          if (!b.write && b.part == a.part && b.first >= 0 && b.first <= a.first && b.t_end >= a.first) held++;
        end
        if (held > rd_held_peak[pi]) rd_held_peak[pi] = held;
        if (held > limit)
          rules_fail($sformatf("slave_rules slice %0d: %0d read line requests of partition %0d held entries in cycle %0d, READS %0d",
                               s, held, a.part, a.first, limit));
      end else begin
        limit = (a.part == rules_p) ? rules_p_writes : rules_q_writes;
        foreach (rules_reqs[y]) begin
          rules_req_t b = rules_reqs[y];
          if (b.write && b.part == a.part && b.fin >= 0 && b.t_in <= a.t_in && b.fin > a.t_in) held++;
        end
        if (held > wr_held_peak[pi]) wr_held_peak[pi] = held;
        if (held > limit)
          rules_fail($sformatf("slave_rules slice %0d: %0d write line requests of partition %0d held slots in cycle %0d, WRITES %0d",
                               s, held, a.part, a.t_in, limit));
      end
    end

    // the waits of P
    foreach (wait_start[w]) begin
      longint ws = wait_start[w];
      longint we = wait_end[w];
      int taken_rd = 0;
      int taken_wr = 0;
      int commits = 0;
      int rd_ub = 0;
      int wr_ub = 0;
      int allowed;
      if (we - ws > wait_longest) wait_longest = we - ws;
      foreach (rules_reqs[k]) begin
        rules_req_t q = rules_reqs[k];
        if (q.part == rules_q) begin
          if (q.fin >= ws && q.fin <= we) q_in_waits++;
          continue;
        end

        // not taken before the wait: no commit record until it has ended
        if (q.t_addr >= ws && q.t_addr <= we) begin
          newer++;
          if (q.first >= 0 && q.first <= we)
            rules_fail($sformatf("slave_rules slice %0d: %s arrived during the wait of cycles %0d to %0d and reached its tag pipe within it",
                                 s, rules_req_name(q), ws, we));
        end

        // taken before the wait
        if (q.first <= we && q.first >= ws + RULES_PIPE + rules_pool_cycles(ws - 1, q.first)) begin
          if (q.write) taken_wr++;
          else taken_rd++;
        end

        // commits within the wait against the entries and slots held when it began
        if (q.fin >= ws && q.fin <= we) commits++;
        if (!q.write && q.t_addr < ws && q.t_end >= ws) rd_ub++;
        if (q.write && q.t_in < ws && q.fin >= ws) wr_ub++;
      end
      allowed = ((rd_ub < rules_p_reads) ? rd_ub : rules_p_reads) + ((wr_ub < rules_p_writes) ? wr_ub : rules_p_writes);
      if (commits > commits_most) commits_most = commits;
      if (commits > allowed)
        rules_fail($sformatf("slave_rules slice %0d: %0d line requests of partition %0d committed in the wait of cycles %0d to %0d, which began with at most %0d entries and slots held",
                             s, commits, rules_p, ws, we, allowed));
      if (rules_pool_cycles(ws - 1, we) > 0) skipped++;
      if (taken_rd > taken_rd_most) taken_rd_most = taken_rd;
      if (taken_wr > taken_wr_most) taken_wr_most = taken_wr;
      if (taken_rd > RULES_TAKEN_READS || taken_wr > RULES_TAKEN_WRITES) begin
        rules_fail($sformatf("slave_rules slice %0d: %0d reads and %0d writes of partition %0d entered a tag pipe in the wait of cycles %0d to %0d, at most %0d and %0d",
                             s, taken_rd, taken_wr, rules_p, ws, we, RULES_TAKEN_READS, RULES_TAKEN_WRITES));
        foreach (env.model.commit_log[i]) begin
          fl_mon_ev e = env.model.commit_log[i];
          if (e.slice == s && (e.src == MSRC_READ || e.src == MSRC_WRITE) && e.cycle >= ws - 8 && e.cycle <= ws + 12)
            $display("slave_rules:   cycle %0d pipe %0d %s %s line 0x%0h partition %0d%s", e.cycle, e.pipe,
                     e.src == MSRC_WRITE ? "write" : "read", outcome_name(e.out), (e.addr & mask) << 6, e.part,
                     rules_pool.exists(e.cycle) ? ", stage-5 pool wait" : "");
        end
        foreach (rules_reqs[k])
          if (rules_reqs[k].part == rules_p && rules_reqs[k].first >= ws && rules_reqs[k].first <= we)
            $display("slave_rules:   %s", rules_req_name(rules_reqs[k]));
      end
    end

    // Q is not held by P
    foreach (rules_reqs[k]) begin
      rules_req_t q = rules_reqs[k];
      longint lat = q.t_end - q.t_addr;
      if (q.part != rules_q || q.write) continue;
      if (lat > q_worst) q_worst = lat;
      if (lat > q_bound) rules_fail($sformatf("slave_rules slice %0d: %s answered %0d cycles after its AR, bound %0d", s, rules_req_name(q), lat, q_bound));
    end

    $display("slave_rules: phase %0d slice %0d, %0d line requests, %0d waits of partition %0d (longest %0d cycles, %0d with a stage-5 pool wait in %0d cycles of the run), %0d lines arrived in them, partition %0d committed %0d lines in them",
             rules_phase, s, rules_reqs.size(), wait_start.size(), rules_p, wait_longest, skipped, rules_pool.num(), newer, rules_q,
             q_in_waits);
    $display("slave_rules: slice %0d, most read line requests of partition %0d accepted and unanswered %0d, seen holding entries %0d (READS %0d), writes with data in %0d, seen holding slots %0d (WRITES %0d)",
             s, rules_p, rules_rd_peak, rd_held_peak[0], rules_p_reads, rules_wr_peak, wr_held_peak[0], rules_p_writes);
    $display("slave_rules: slice %0d, in one wait at most %0d reads and %0d writes entered a pipe and %0d line requests committed, partition %0d held up to %0d entries, slowest read %0d cycles (bound %0d)",
             s, taken_rd_most, taken_wr_most, commits_most, rules_q, rd_held_peak[1], q_worst, q_bound);

    rules_waits += wait_start.size();
    rules_newer += newer;
    rules_q_in_waits += q_in_waits;
    if (rules_rd_peak <= rules_p_reads || rules_wr_peak < rules_p_writes)
      env.error($sformatf("slave_rules slice %0d: not reached, partition %0d had at most %0d read line requests accepted and %0d writes with data in",
                          s, rules_p, rules_rd_peak, rules_wr_peak));
  endtask

  task t_slave_rules();
    bit roomy = cfg.robs >= 32;
    int half = cfg.ways / 2;
    int lines = roomy ? 500 : 300;
    void'($value$plusargs("lines=%d", lines));
    rules_p = $urandom_range(cfg.parts - 1);
    rules_q = (rules_p + 1 + $urandom_range(cfg.parts - 2)) % cfg.parts;
    rules_p_reads = roomy ? 6 : 2;
    rules_p_writes = roomy ? 3 : 2;
    rules_q_reads = cfg.robs - rules_p_reads;
    rules_q_writes = cfg.wdbs - rules_p_writes;
    rules_run_lines = roomy ? 3 : 2;
    rules_q_out = roomy ? 2 : 1;
    rules_waits = 0;
    rules_newer = 0;
    rules_q_in_waits = 0;
    rules_violations = 0;
    rules_used.delete();

    env.part_write(rules_p, PREG_WAYS, (32'h1 << half) - 1);
    env.part_write(rules_q, PREG_WAYS, (32'h1 << cfg.ways) - (32'h1 << half));
    env.part_write(rules_p, PREG_ENTRIES, (32'(rules_p_writes) << 16) | 32'(rules_p_reads));
    env.part_write(rules_q, PREG_ENTRIES, (32'(rules_q_writes) << 16) | 32'(rules_q_reads));
    all_pf_fixed(0);
    settle();
    env.set_memory(60, 160, 100);
    env.set_backpressure(100, 100);

    for (rules_phase = 0; rules_phase < 2; rules_phase++) begin
      string quota = rules_phase ? "WB_MAX" : "MSHR_MAX";
      env.part_write(rules_p, PREG_MSHR_MAX, rules_phase ? cfg.mshrs : $urandom_range(1));
      env.part_write(rules_p, PREG_WB_MAX, rules_phase ? $urandom_range(1) : cfg.wbbs + cfg.mwrs);
      settle();
      rules_waits = 0;
      rules_newer = 0;
      rules_q_in_waits = 0;
      $display("slave_rules: partition %0d at %s 1 with ENTRIES %0d reads and %0d writes, partition %0d with %0d and %0d reading its warm lines",
               rules_p, quota, rules_p_reads, rules_p_writes, rules_q, rules_q_reads, rules_q_writes);

      for (int s = 0; s < cfg.slices; s++) rules_run(s, lines);

      $display("slave_rules: %s, %0d waits, %0d lines arrived during waits, %0d commits of partition %0d in them, %0d rule violations so far",
               quota, rules_waits, rules_newer, rules_q_in_waits, rules_q, rules_violations);
      if (rules_waits < 1 || rules_newer < 1 || rules_q_in_waits < 1)
        env.error($sformatf("slave_rules: not reached at %s 1, no wait, no line arrived during a wait or no commit of the other partition in one",
                            quota));
    end
  endtask
