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
  localparam int WRITEBACK_WINDOW = 16;
  localparam int WRITEBACK_MEM_LATENCY = 200;
  localparam int WRITEBACK_MARGIN = 150;
  localparam int WRITEBACK_TAIL = 1000;
  localparam int WRITEBACK_CAP = 16000;

  int writeback_part;
  int writeback_old_lines;
  int writeback_reads_out;
  int writeback_writes_out;
  bit writeback_stop;
  bit writeback_used[addr_t];
  int writeback_pool[$];
  bit writeback_busy[int];
  bit writeback_dirty[int];
  int writeback_issued;
  fl_burst writeback_bursts[$];

  // dirty evictions of P and the memory B of each line
  longint writeback_evicted[addr_t];
  longint writeback_b_seen[addr_t];
  addr_t writeback_aw_line[int];

  // totals over the runs
  int writeback_refused_total;
  int writeback_most_waiting;
  int writeback_newer_total;

  function addr_t writeback_line_in(int s, int st);
    addr_t a;
    do a = cfg.line_in_set(s, st, 3); while (writeback_used.exists(a >> 6));
    writeback_used[a >> 6] = 1;
    return a;
  endfunction

  // lines of P's write-backs that had entered the buffer and had no memory B by cycle t
  function int writeback_in_flight(longint t);
    int n = 0;
    foreach (writeback_evicted[la])
      if (writeback_evicted[la] <= t && (!writeback_b_seen.exists(la) || writeback_b_seen[la] > t)) n++;
    return n;
  endfunction

  task writeback_memory_watch(int s);
    virtual fl_axi_if vif = env.mem[s].vif;
    while (!writeback_stop) begin
      @(posedge apb_vif.clk);
      if (vif.rst_n !== 1'b1) continue;
      if (vif.awvalid === 1'b1 && vif.awready === 1'b1) writeback_aw_line[int'(vif.awid)] = addr_t'(vif.awaddr) >> 6;
      if (vif.bvalid === 1'b1 && vif.bready === 1'b1 && writeback_aw_line.exists(int'(vif.bid))) begin
        addr_t la = writeback_aw_line[int'(vif.bid)];
        if (!writeback_b_seen.exists(la)) writeback_b_seen[la] = cycle;
      end
    end
  endtask

  function fl_burst writeback_partial_write(addr_t a);
    fl_burst w = env.write(a, 0, 6, INCR, 12'h200 + 12'(writeback_issued++ % 64), writeback_part);
    int hole = $urandom_range(63);
    w.wstrb[0] = {$urandom, $urandom};
    w.wstrb[0][hole] = 1'b0;
    w.wstrb[0][(hole + 1 + $urandom_range(62)) % 64] = 1'b1;
    w.compute();
    w.expect_resp = OKAY;
    return w;
  endfunction

  // a set of the pool that no request of P holds, with a dirty line of P when asked
  function int writeback_free_set(bit dirty);
    int picks[$];
    foreach (writeback_pool[i])
      if (!writeback_busy[writeback_pool[i]] && (!dirty || writeback_dirty[writeback_pool[i]]))
        picks.push_back(writeback_pool[i]);
    if (picks.size() == 0) return -1;
    return picks[$urandom_range(picks.size() - 1)];
  endfunction

  // Newer reads and partial writes of P, one at a time per set of the pool. A read is sent only to a
  // set whose line of P is dirty, and a write leaves its line dirty.
  task writeback_stream(int s);
    fl_burst out[$];
    int out_set[$];
    int gap = 0;
    while (!writeback_stop) begin
      int reads = 0;
      int writes = 0;
      for (int i = out.size() - 1; i >= 0; i--)
        if (out[i].done || out[i].aborted) begin
          writeback_busy[out_set[i]] = 0;
          writeback_dirty[out_set[i]] = out[i].write;
          out.delete(i);
          out_set.delete(i);
        end
      foreach (out[i]) if (out[i].write) writes++;
      else reads++;
      if (gap > 0) gap--;
      else begin
        gap = $urandom_range(WRITEBACK_MEM_LATENCY / 4);
        if (reads < writeback_reads_out) begin
          int st = writeback_free_set(1);
          if (st >= 0) begin
            fl_burst r = env.read(writeback_line_in(s, st), 0, 6, INCR, 12'h100 + 12'(writeback_issued++ % 64),
                                  writeback_part);
            r.expect_resp = OKAY;
            writeback_busy[st] = 1;
            out.push_back(r);
            out_set.push_back(st);
            writeback_bursts.push_back(r);
          end
        end
        if (writes < writeback_writes_out) begin
          int st = writeback_free_set(0);
          if (st >= 0) begin
            fl_burst w = writeback_partial_write(writeback_line_in(s, st));
            writeback_busy[st] = 1;
            out.push_back(w);
            out_set.push_back(st);
            writeback_bursts.push_back(w);
          end
        end
      end
      env.tick();
    end
  endtask

  // first line of a run of n fresh lines inside one page of slice s, none in a set of the pool
  function addr_t writeback_old_run(int s, int n);
    addr_t a;
    bit clash;
    do begin
      a = cfg.rand_line(s, 2);
      a = (a & ~addr_t'('hFFF)) | addr_t'(64 * $urandom_range(64 - n));
      clash = 0;
      for (int k = 0; k < n; k++) begin
        addr_t la = (a >> 6) + addr_t'(k);
        if (writeback_used.exists(la)) clash = 1;
        foreach (writeback_pool[i]) if (cfg.set_of(la << 6) == writeback_pool[i]) clash = 1;
      end
    end while (clash);
    for (int k = 0; k < n; k++) writeback_used[(a >> 6) + k] = 1;
    return a;
  endfunction

  // a dirty line of P in way 0 of every set, by full-line writes
  task writeback_fill_dirty(int s, int sets[$]);
    foreach (sets[i]) begin
      fl_burst w = env.write(writeback_line_in(s, sets[i]), 0, 6, INCR, 12'h0F0 + 12'(i % 16), writeback_part);
      w.expect_resp = OKAY;
      writeback_dirty[sets[i]] = 1;
      writeback_busy[sets[i]] = 0;
    end
    env.drain(100000);
    env.tick(4 * WRITEBACK_MEM_LATENCY);
  endtask

  task writeback_run(int run, int s);
    int pool_size = (cfg.sets >= 64) ? 16 : cfg.sets - writeback_old_lines;
    int old_sets[$];
    addr_t base;
    fl_burst old;
    longint t0;
    writeback_pool.delete();
    writeback_busy.delete();
    writeback_dirty.delete();
    writeback_bursts.delete();
    writeback_evicted.delete();
    writeback_b_seen.delete();
    writeback_aw_line.delete();

    // the pool first, then the old read in the other sets
    while (writeback_pool.size() < pool_size) begin
      int st = $urandom_range(cfg.sets - 1);
      bit taken = 0;
      foreach (writeback_pool[i]) if (writeback_pool[i] == st) taken = 1;
      if (!taken) writeback_pool.push_back(st);
    end
    base = writeback_old_run(s, writeback_old_lines);
    for (int k = 0; k < writeback_old_lines; k++) old_sets.push_back(cfg.set_of(base + addr_t'(64 * k)));
    writeback_fill_dirty(s, old_sets);
    writeback_fill_dirty(s, writeback_pool);

    env.model.commit_log.delete();
    env.model.log_commits = 1;
    writeback_stop = 0;
    fork
      writeback_stream(s);
      writeback_memory_watch(s);
    join_none

    // the newer lines hold the write-back room when the old read arrives
    env.tick(WRITEBACK_MEM_LATENCY / 2);
    old = env.read(base, writeback_old_lines - 1, 6, INCR, 12'h0A5, writeback_part);
    old.expect_resp = OKAY;
    t0 = cycle;
    while (!old.done && cycle - t0 < WRITEBACK_CAP) env.tick();
    if (old.done) env.tick(WRITEBACK_TAIL);
    writeback_stop = 1;
    env.drain(100000);
    env.tick(50);
    writeback_check(run, s, old);
    env.model.log_commits = 0;
    env.model.commit_log.delete();
  endtask

  task writeback_check(int run, int s, fl_burst old);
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
    int ahead = (writeback_old_lines - 1) + writeback_reads_out + writeback_writes_out;
    longint wb_time = WRITEBACK_MEM_LATENCY + WRITEBACK_MARGIN;
    longint bound = WRITEBACK_WINDOW + (ahead + 1) * wb_time;
    longint worst = 0;
    longint end_cycle = cycle;

    for (int r = 0; r < old.nreq(); r++) is_old[old.req_la[r] & mask] = 1;

    // first refusal and commit of every line of P, and P's dirty evictions
    foreach (env.model.commit_log[i]) begin
      fl_mon_ev e = env.model.commit_log[i];
      addr_t la = e.addr & mask;
      if (e.slice != s || e.part != writeback_part || (e.src != MSRC_READ && e.src != MSRC_WRITE)) continue;
      if (e.out != MOUT_REFUSE && e.vvalid && e.vdirty) writeback_evicted[e.vaddr & mask] = e.cycle;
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
      if (writeback_in_flight(refused[l]) >= 1) on_quota++;
      wait_cycles = (committed.exists(l) ? committed[l] : end_cycle) - refused[l];
      if (wait_cycles > worst) worst = wait_cycles;
      foreach (committed[x]) begin
        if (is_old.exists(x) || committed[x] <= refused[l] + WRITEBACK_WINDOW ||
            (committed.exists(l) && committed[x] > committed[l]))
          continue;
        newer_during++;
        if (!took_room[x] || first[x] <= refused[l] + WRITEBACK_WINDOW || overtook.exists(x)) continue;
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
             "unanswered", lines_refused, on_quota, writeback_part, most_waiting);
    $display("wb_quota_wait: run %0d, longest wait of an old line %0d cycles, bound %0d (%0d lines ahead, %0d cycles per write-back), %0d newer lines committed while an old line waited, %0d of them offered in the wait took write-back room, %0d dirty evictions",
             run, worst, bound, ahead, wb_time, newer_during, violations, writeback_evicted.num());
    writeback_refused_total += on_quota;
    writeback_newer_total += newer_during;
    if (most_waiting > writeback_most_waiting) writeback_most_waiting = most_waiting;
  endtask

  task t_wb_quota_wait();
    int runs = (cfg.sets >= 64) ? 3 : 6;
    int parts[$];
    void'($value$plusargs("runs=%d", runs));
    for (int p = 0; p < cfg.parts; p++) parts.push_back(p);
    parts.shuffle();
    writeback_part = parts[0];
    writeback_old_lines = (cfg.sets >= 64) ? 8 : 2;
    writeback_reads_out = (cfg.sets >= 64) ? 2 : 1;
    writeback_writes_out = (cfg.sets >= 64) ? 2 : 1;
    writeback_refused_total = 0;
    writeback_most_waiting = 0;
    writeback_newer_total = 0;
    writeback_issued = 0;
    writeback_used.delete();

    // P allocates in way 0 only, with one write-back in flight (WB_MAX 0 acts as 1); the others keep
    // out of way 0
    for (int p = 0; p < cfg.parts; p++)
      env.part_write(p, PREG_WAYS, (p == writeback_part) ? 32'h1 : ((32'h1 << cfg.ways) - 2));
    env.part_write(writeback_part, PREG_WB_MAX, $urandom_range(1));
    all_pf_fixed(0);
    settle();
    env.set_memory(WRITEBACK_MEM_LATENCY / 2, WRITEBACK_MEM_LATENCY, 100);
    env.set_backpressure(100, 100);
    env.note($sformatf("wb_quota_wait: partition %0d at WB_MAX 1 in one way, an old read of %0d lines with dirty victims beside %0d reads and %0d partial writes of its own with dirty victims",
                       writeback_part, writeback_old_lines, writeback_reads_out, writeback_writes_out));

    for (int r = 0; r < runs; r++) writeback_run(r, r % cfg.slices);

    $display("wb_quota_wait: %0d runs, %0d old lines refused while the partition held its write-back quota, at most %0d lines waiting at once, %0d newer lines committed while an old line waited",
             runs, writeback_refused_total, writeback_most_waiting, writeback_newer_total);
    if (writeback_refused_total < 1 || writeback_most_waiting < 2)
      env.error("wb_quota_wait: not reached, no old line refused on the write-back quota while other lines of its partition waited");
  endtask

  // Partition A sits at its MSHR_MAX of 1 and keeps sending reads, hits among them, and partial
  // writes, so that it waits on its quota for most of the run with its held line requests in the
  // slave. Partition B reads and writes its own warm lines beside it. The ENTRIES limits of A and B
  // add up to the reorder entries and the write slots, so no line request of B waits for an entry or
  // slot that A holds (Partitions). A's writes stay within its WRITES from AW to B, as the
  // interconnect must keep them, and A's reads go past its READS by fewer bursts than the slave
  // splits at once, so neither channel is held for A's limit. B is never held (Quota wait), its
  // requests all hit, and its quotas are far from full, so each of them is granted within the grant
  // bound of Commit and answered at most one miss later, counted from its address handshake. The
  // isolation variant also compares B's hit rate and mean read latency with B's run alone.
  localparam int ENTRY_MEM_LATENCY = 100;
  localparam int ENTRY_MARGIN = 150;
  localparam int ENTRY_GRANT_BOUND = 2000;

  int entry_a;
  int entry_b;
  bit entry_a_stop;
  bit entry_used[addr_t];
  addr_t entry_a_warm[$];
  addr_t entry_b_warm[$];
  int entry_a_reads;
  int entry_a_writes;
  int entry_b_reads;
  int entry_b_writes;
  int entry_a_read_lines;
  int entry_a_read_burst;
  int entry_a_write_burst;
  int entry_b_reads_out;
  int entry_b_writes_out;
  int entry_a_issued;

  // A's read line requests accepted and unanswered, and write line requests with all their W beats
  // in and no B, at their peaks
  int entry_a_rd_peak;
  int entry_a_wr_peak;

  // B's results of one phase
  fl_burst entry_b_done[$];
  int entry_b_hits;
  int entry_b_misses;

  function addr_t entry_fresh_page(int s);
    addr_t a;
    do a = cfg.rand_line(s, 5) & ~addr_t'('hFFF); while (entry_used.exists(a >> 12));
    entry_used[a >> 12] = 1;
    return a;
  endfunction

  function int entry_lines(fl_burst list[$], bit accepted_only, bit w_in_only);
    int n = 0;
    foreach (list[i]) begin
      if (list[i].done || list[i].aborted) continue;
      if (accepted_only && list[i].t_addr == 0) continue;
      if (w_in_only && !list[i].w_done) continue;
      n += list[i].nreq();
    end
    return n;
  endfunction

  // A: bursts of its warm lines that hit, one burst in four of fresh lines that miss, and partial
  // writes of fresh and warm lines. A's misses go one at a time under its MSHR_MAX, so they are kept
  // few enough for A's own reads to be answered within the slice checker's 20,000 cycles.
  task entry_a_traffic(int s);
    fl_burst reads[$];
    fl_burst writes[$];
    addr_t page = entry_fresh_page(s);
    int next = 0;
    while (!entry_a_stop) begin
      int rd;
      int wr;
      int rd_acc;
      int wr_in;
      while (reads.size() > 0 && (reads[0].done || reads[0].aborted)) void'(reads.pop_front());
      while (writes.size() > 0 && (writes[0].done || writes[0].aborted)) void'(writes.pop_front());
      rd = entry_lines(reads, 0, 0);
      wr = entry_lines(writes, 0, 0);
      rd_acc = entry_lines(reads, 1, 0);
      wr_in = entry_lines(writes, 1, 1);
      if (rd_acc > entry_a_rd_peak) entry_a_rd_peak = rd_acc;
      if (wr_in > entry_a_wr_peak) entry_a_wr_peak = wr_in;
      if (rd + entry_a_read_burst <= entry_a_read_lines) begin
        fl_burst r;
        if ($urandom_range(3) == 0) begin
          r = env.read(page + addr_t'(64 * next), entry_a_read_burst - 1, 6, INCR, 12'h400 + 12'(entry_a_issued++ % 16),
                       entry_a);
          next += entry_a_read_burst;
        end else begin
          int k = $urandom_range(entry_a_warm.size() - entry_a_read_burst);
          r = env.read(entry_a_warm[k], entry_a_read_burst - 1, 6, INCR, 12'h400 + 12'(entry_a_issued++ % 16), entry_a);
        end
        r.expect_resp = OKAY;
        reads.push_back(r);
      end
      if (next + entry_a_read_burst > 64) begin
        page = entry_fresh_page(s);
        next = 0;
      end
      if (wr + entry_a_write_burst <= entry_a_writes) begin
        bit fresh = $urandom_range(1);
        int k = $urandom_range(entry_a_warm.size() - entry_a_write_burst);
        fl_burst w = env.write(fresh ? page + addr_t'(64 * next) : entry_a_warm[k], entry_a_write_burst - 1, 6, INCR,
                               12'h500 + 12'(entry_a_issued++ % 16), entry_a);
        foreach (w.wstrb[i]) begin
          int hole = $urandom_range(63);
          w.wstrb[i] = {$urandom, $urandom};
          w.wstrb[i][hole] = 1'b0;
        end
        w.compute();
        w.expect_resp = OKAY;
        writes.push_back(w);
        if (fresh) next += entry_a_write_burst;
      end
      if (next + entry_a_read_burst > 64) begin
        page = entry_fresh_page(s);
        next = 0;
      end
      env.tick();
    end
  endtask

  // B: single-line reads and writes of its warm lines, all hits, each kind kept at its count
  task entry_b_traffic(int s, int reads_wanted);
    fl_burst out[$];
    int reads_done = 0;
    entry_b_done.delete();
    while (reads_done < reads_wanted) begin
      int rd = 0;
      int wr = 0;
      for (int i = out.size() - 1; i >= 0; i--)
        if (out[i].done || out[i].aborted) begin
          if (!out[i].write && out[i].done) reads_done++;
          entry_b_done.push_back(out[i]);
          out.delete(i);
        end
      foreach (out[i]) if (out[i].write) wr++;
      else rd++;
      if (rd < entry_b_reads_out) begin
        fl_burst r = env.read(entry_b_warm[$urandom_range(entry_b_warm.size() - 1)], 0, 6, INCR,
                              12'h600 + 12'($urandom_range(7)), entry_b);
        r.expect_resp = OKAY;
        out.push_back(r);
      end
      if (wr < entry_b_writes_out) begin
        fl_burst w = env.write(entry_b_warm[$urandom_range(entry_b_warm.size() - 1)], 0, 6, INCR,
                               12'h700 + 12'($urandom_range(7)), entry_b);
        if ($urandom_range(1)) w.wstrb[0] = {$urandom, $urandom};
        w.compute();
        w.expect_resp = OKAY;
        out.push_back(w);
      end
      env.tick();
    end
    foreach (out[i]) begin
      env.wait_done(out[i], 40000);
      entry_b_done.push_back(out[i]);
    end
  endtask

  // one phase of B, alone or beside A, with B's hit rate and its read and write latencies from the
  // address handshake, and the mean read latency from the queue
  task automatic entry_phase(int s, bit with_a, int reads, output real hit_rate, output real read_lat,
                           output real read_lat_queue, output longint read_worst, output longint write_worst);
    bit [31:0] h0;
    bit [31:0] m0;
    bit [31:0] h1;
    bit [31:0] m1;
    longint sum = 0;
    longint sum_queue = 0;
    int n = 0;
    cnt(s, entry_b, CNT_HIT, h0);
    cnt(s, entry_b, CNT_MISS, m0);
    entry_a_stop = 0;
    if (with_a) begin
      fork
        entry_a_traffic(s);
      join_none
      env.tick(2 * ENTRY_MEM_LATENCY);
    end
    entry_b_traffic(s, reads);
    entry_a_stop = 1;
    env.drain(200000);
    cnt(s, entry_b, CNT_HIT, h1);
    cnt(s, entry_b, CNT_MISS, m1);
    read_worst = 0;
    write_worst = 0;
    foreach (entry_b_done[i]) begin
      fl_burst b = entry_b_done[i];
      longint lat = b.t_done - b.t_addr;
      if (!b.done) continue;
      if (b.write) begin
        if (lat > write_worst) write_worst = lat;
      end else begin
        if (lat > read_worst) read_worst = lat;
        sum += lat;
        sum_queue += b.t_done - b.t_queued;
        n++;
      end
    end
    entry_b_hits = int'(h1 - h0);
    entry_b_misses = int'(m1 - m0);
    hit_rate = real'(h1 - h0) / real'((h1 - h0) + (m1 - m0) + 1e-9);
    read_lat = real'(sum) / real'(n > 0 ? n : 1);
    read_lat_queue = real'(sum_queue) / real'(n > 0 ? n : 1);
  endtask

  task entry_entries(int p, int reads, int writes, string tag);
    bit [31:0] v;
    bit [31:0] want = (32'(writes) << 16) | 32'(reads);
    env.part_write(p, PREG_ENTRIES, want);
    env.apb.rd(part_reg(p, PREG_ENTRIES), v);
    if (v != want) env.error($sformatf("%s: partition %0d ENTRIES reads 0x%08h after a write of 0x%08h", tag, p, v, want));
  endtask

  task t_quota_wait_share(bit isolation);
    string tag = isolation ? "quota_wait_isolation" : "quota_wait_share";
    bit roomy = cfg.robs >= 32;
    int write_slots = cfg.wdbs;
    int half = cfg.ways / 2;
    int slices_run = (isolation && cfg.slices > 2) ? 2 : cfg.slices;
    int reads = isolation ? 1000 : 400;
    longint miss_time = ENTRY_MEM_LATENCY + ENTRY_MARGIN;
    longint bound = ENTRY_GRANT_BOUND + miss_time;
    int a_refused = 0;

    entry_a = $urandom_range(cfg.parts - 1);
    entry_b = (entry_a + 1 + $urandom_range(cfg.parts - 2)) % cfg.parts;
    entry_b_reads = roomy ? 16 : cfg.robs / 2;
    entry_b_writes = roomy ? 8 : write_slots / 2;
    entry_a_reads = cfg.robs - entry_b_reads;
    entry_a_writes = write_slots - entry_b_writes;
    entry_a_read_burst = roomy ? 16 : 2;
    entry_a_read_lines = entry_a_reads + (roomy ? 2 : 1) * entry_a_read_burst;
    entry_a_write_burst = roomy ? 4 : 1;
    entry_b_reads_out = roomy ? 4 : 1;
    entry_b_writes_out = roomy ? 2 : 1;
    entry_a_issued = 0;
    entry_used.delete();

    // A: MSHR_MAX 1 in the lower half of the ways; B: the upper half and a normal quota
    env.part_write(entry_a, PREG_WAYS, (32'h1 << half) - 1);
    env.part_write(entry_b, PREG_WAYS, (32'h1 << cfg.ways) - (32'h1 << half));
    env.part_write(entry_a, PREG_MSHR_MAX, $urandom_range(1));
    entry_entries(entry_a, entry_a_reads, entry_a_writes, tag);
    entry_entries(entry_b, entry_b_reads, entry_b_writes, tag);
    all_pf_fixed(0);
    settle();
    env.set_memory(ENTRY_MEM_LATENCY / 2, ENTRY_MEM_LATENCY, 100);
    env.set_backpressure(100, 100);
    env.model.log_commits = 1;
    $display("%s: partition A %0d at MSHR_MAX 1 with ENTRIES %0d reads and %0d writes keeps %0d read and %0d write line requests outstanding, partition B %0d with ENTRIES %0d and %0d reads and writes its warm lines, %0d and %0d outstanding",
             tag, entry_a, entry_a_reads, entry_a_writes, entry_a_read_lines, entry_a_writes, entry_b, entry_b_reads,
             entry_b_writes, entry_b_reads_out, entry_b_writes_out);

    for (int s = 0; s < slices_run; s++) begin
      int b_lines = (cfg.sets >= 64) ? 64 * half : cfg.sets;
      int a_lines = (cfg.sets >= 64) ? 64 : cfg.sets;
      real solo_hit;
      real solo_lat;
      real solo_lat_queue;
      real hit;
      real lat;
      real lat_queue;
      longint solo_rd_worst;
      longint solo_wr_worst;
      longint rd_worst;
      longint wr_worst;

      // warm lines: B's fit its ways, A's hits come from a page of its own
      entry_b_warm.delete();
      entry_a_warm.delete();
      if (cfg.sets >= 64) begin
        for (int k = 0; k < b_lines; k++) entry_b_warm.push_back(cfg.rand_line(s, 6));
      end else begin
        for (int st = 0; st < cfg.sets; st++) entry_b_warm.push_back(cfg.line_in_set(s, st, 6));
      end
      begin
        addr_t page = entry_fresh_page(s);
        for (int k = 0; k < a_lines; k++) entry_a_warm.push_back(page + addr_t'(64 * k));
      end
      foreach (entry_b_warm[k]) void'(env.read(entry_b_warm[k], 0, 6, INCR, 12'h7F0 + 12'(k % 8), entry_b));
      env.drain(100000);
      for (int k = 0; k < a_lines; k += entry_a_read_burst)
        void'(env.read(entry_a_warm[k], entry_a_read_burst - 1, 6, INCR, 12'h7E0, entry_a));
      env.drain(100000);

      entry_phase(s, 0, reads, solo_hit, solo_lat, solo_lat_queue, solo_rd_worst, solo_wr_worst);
      $display("%s: slice %0d B alone, %0d hits %0d misses, hit rate %.4f, mean read latency %.2f cycles from AR (%.2f from the queue), slowest read %0d and write %0d cycles",
               tag, s, entry_b_hits, entry_b_misses, solo_hit, solo_lat, solo_lat_queue, solo_rd_worst, solo_wr_worst);

      env.model.commit_log.delete();
      entry_a_rd_peak = 0;
      entry_a_wr_peak = 0;
      entry_phase(s, 1, reads, hit, lat, lat_queue, rd_worst, wr_worst);
      foreach (env.model.commit_log[i])
        if (env.model.commit_log[i].part == entry_a && env.model.commit_log[i].out == MOUT_REFUSE &&
            env.model.commit_log[i].slice == s)
          a_refused++;
      env.model.commit_log.delete();

      $display("%s: slice %0d B beside A, %0d hits %0d misses, hit rate %.4f, mean read latency %.2f cycles from AR (%.2f from the queue), slowest read %0d and write %0d cycles, bound %0d",
               tag, s, entry_b_hits, entry_b_misses, hit, lat, lat_queue, rd_worst, wr_worst, bound);
      $display("%s: slice %0d, A held up to %0d accepted read line requests (READS %0d, %0d reorder entries) and %0d write line requests with their data in (WRITES %0d), %0d commits of A refused",
               tag, s, entry_a_rd_peak, entry_a_reads, cfg.robs, entry_a_wr_peak, entry_a_writes, a_refused);
      if (rd_worst > bound)
        env.error($sformatf("%s: slice %0d B's slowest read took %0d cycles from its AR, bound %0d", tag, s, rd_worst,
                            bound));
      if (wr_worst > bound)
        env.error($sformatf("%s: slice %0d B's slowest write took %0d cycles from its AW, bound %0d", tag, s, wr_worst,
                            bound));

      if (isolation) begin
        $display("%s: slice %0d B's hit rate %.1f%% of alone, target 98%%, mean read latency %s%.1f%%, target at most +15%%",
                 tag, s, 100.0 * hit / solo_hit, (lat >= solo_lat) ? "+" : "", 100.0 * (lat / solo_lat - 1.0));
        if (hit < 0.98 * solo_hit)
          env.error($sformatf("%s: slice %0d B's hit rate fell to %.4f from %.4f alone", tag, s, hit, solo_hit));
        if (lat > 1.15 * solo_lat)
          env.error($sformatf("%s: slice %0d B's mean read latency rose from %.2f to %.2f cycles", tag, s, solo_lat,
                              lat));
      end

      // reached: A waited on its quota with more read line requests at the slave than its READS, and
      // its writes at its WRITES
      if (a_refused == 0 || entry_a_rd_peak <= entry_a_reads || entry_a_wr_peak < entry_a_writes)
        env.error($sformatf("%s: slice %0d not reached, A had %0d refusals, up to %0d read line requests at the slave and %0d writes with their data in",
                            tag, s, a_refused, entry_a_rd_peak, entry_a_wr_peak));
      a_refused = 0;
    end
    env.model.log_commits = 0;
  endtask
