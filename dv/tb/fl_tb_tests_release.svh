  // A probe refused at its commit for want of a token must not lose its line (Token windows): the line
  // waits for the partition's next token and is probed again. A probe over MSHR_MAX is dropped (Partitions),
  // so the case that tells the two apart is a probe of P without a token that commits in the cycle after
  // one of P's MSHRs was freed while P held MSHR_MAX misses. P then holds MSHR_MAX - 1 misses, so only the
  // missing token can refuse it. P's streams run alone with N tokens per window, MSHR_MAX N + 1 and memory
  // answering about one window after the read, so one of P's fills is often freed just after the
  // allocation that took the window's last token, while the probes loaded behind that allocation reach
  // their commit.
  //
  // P is the only partition with traffic, so the live entries of the MSHR table are P's misses. The
  // specification leaves open when after the memory answer a freed MSHR counts as room again, so a
  // refusal is judged only where the table itself held fewer than MSHR_MAX live entries in the commit
  // cycle, and the design is never held to an earlier free than its own.
  localparam int RELEASE_EDGE = 4;

  int release_part;
  bit release_used[addr_t];

  // totals over all rounds
  int release_cases;
  int release_case_drops;
  int release_judged;
  int release_lost;
  int release_quota_drops;
  int release_misaligned;
  int release_token_cases;
  int release_token_case_drops;

  function addr_t release_fresh_page(int s);
    addr_t a;
    do a = cfg.rand_line(s, 11) & ~addr_t'('hFFF); while (release_used.exists(a >> 12));
    release_used[a >> 12] = 1;
    return a;
  endfunction

  function int release_live(int s, longint c);
    if (!fl_tb_pkg::live_count.exists(s) || !fl_tb_pkg::live_count[s].exists(c)) return -1;
    return fl_tb_pkg::live_count[s][c];
  endfunction

  // tokens P has left at commit c, N less the allocations of its window before it, or -1 where the
  // commit or an allocation lies near a window edge, which the register write and the monitors place
  // only within a few cycles
  function int release_tokens(longint c, longint start, int period, int tokens, longint alloc_cycle[$]);
    longint w0;
    int used = 0;
    if (c < start + RELEASE_EDGE) return -1;
    w0 = start + ((c - start) / period) * period;
    if (c - w0 < RELEASE_EDGE || c - w0 > period - RELEASE_EDGE) return -1;
    foreach (alloc_cycle[i]) begin
      if (alloc_cycle[i] >= w0 - RELEASE_EDGE && alloc_cycle[i] < w0 + RELEASE_EDGE) return -1;
      if (alloc_cycle[i] >= w0 && alloc_cycle[i] < c) used++;
    end
    return (used >= tokens) ? 0 : tokens - used;
  endfunction

  task release_round(int round, int pages);
    int period = (cfg.build == 2) ? 48 + 16 * $urandom_range(2) : 64 + 32 * $urandom_range(2);
    int tokens = (cfg.build == 2) ? 1 : $urandom_range(2, 1);
    int quota = tokens + 1;
    int mask = (1 << cfg.ways) - 1;
    int first_log;
    longint start;

    // memory answers about one window after the read, less the fill's way through the slice
    env.set_memory(period - 28, period - 4, 100);
    env.part_write(release_part, PREG_MSHR_MAX, cfg.mshrs);
    env.part_write(release_part, PREG_PF_TOKENS, (32'(period) << 16) | 32'd0);
    settle();

    // streams of lines 1 to 63, paused while P has no token
    for (int s = 0; s < cfg.slices; s++)
      for (int k = 0; k < pages; k++) begin
        fl_burst r = env.read(release_fresh_page(s), 0, 6, INCR, 12'h5A0 + 12'(s), release_part);
        r.expect_resp = OKAY;
        env.wait_done(r);
      end
    env.drain();
    env.tick(100);

    first_log = env.model.commit_log.size();
    fl_tb_pkg::releases.delete();
    fl_tb_pkg::live_count.delete();
    fl_tb_pkg::log_releases = 1;
    env.part_write(release_part, PREG_MSHR_MAX, quota);
    settle();
    env.part_write(release_part, PREG_PF_TOKENS, (32'(period) << 16) | 32'(tokens));
    start = cycle + 1;
    env.wait_commits_quiet(4 * period);
    fl_tb_pkg::log_releases = 0;

    for (int s = 0; s < cfg.slices; s++) begin
      longint alloc_cycle[$];
      int alloc_pipe[$];
      bit freed[longint];
      fl_mon_ev probes[$];
      int drops = 0;
      int judged = 0;
      int cases = 0;

      for (int k = first_log; k < env.model.commit_log.size(); k++) begin
        fl_mon_ev e = env.model.commit_log[k];
        if (e.slice != s) continue;
        if (e.part != release_part || e.src != MSRC_PREFETCH) begin
          env.error($sformatf("probe_release_drop round %0d: slice %0d commit of source %0d by partition %0d while only the streams of %0d run",
                              round, s, e.src, e.part, release_part));
          continue;
        end
        probes.push_back(e);
        if (e.out == MOUT_ALLOC) begin
          alloc_cycle.push_back(e.cycle - 1);
          alloc_pipe.push_back(e.pipe);
        end
      end
      foreach (fl_tb_pkg::releases[i])
        if (fl_tb_pkg::releases[i].slice == s) freed[fl_tb_pkg::releases[i].cycle] = 1;

      // the live count falls in the cycle of each release event and never stands at MSHR_MAX at an
      // allocation, or the cycles of the monitors do not line up
      foreach (freed[k]) begin
        int rise = 0;
        foreach (alloc_cycle[i]) if (alloc_cycle[i] == k - 1) rise++;
        if (release_live(s, k - 1) >= 0 && release_live(s, k) != release_live(s, k - 1) - 1 + rise)
          release_misaligned++;
      end
      foreach (alloc_cycle[i]) if (release_live(s, alloc_cycle[i]) >= quota) release_misaligned++;

      foreach (probes[i]) begin
        fl_mon_ev e = probes[i];
        longint c = e.cycle - 1;
        int held = release_live(s, c);
        int left;
        int rise = 0;
        bit reprobed = 0;
        bit at_free;
        if (c < start || held < 0) continue;
        if (e.out == MOUT_DROP) drops++;
        left = release_tokens(c, start, period, tokens, alloc_cycle);
        if (left < 0) continue;

        // a set whose candidate ways are all busy has no victim, which drops any probe
        if ((int'(e.busy) & mask) == mask) continue;

        // the other pipe's allocation in the same cycle may have claimed the room first, and the quota
        // was full just before a release when it was full with the allocations of the cycle before
        foreach (alloc_cycle[j]) begin
          if (alloc_cycle[j] == c && alloc_pipe[j] != e.pipe) held++;
          if (alloc_cycle[j] == c - 1) rise++;
        end
        at_free = freed.exists(c) && release_live(s, c - 1) + rise >= quota;
        if (held >= quota) begin
          if (e.out == MOUT_DROP) release_quota_drops++;
          continue;
        end

        // with a token and room the probe may allocate, and the specification does not bound how
        // often a probe is dropped for a shortage, so these are only counted
        if (left > 0) begin
          if (at_free) begin
            release_token_cases++;
            if (e.out == MOUT_DROP) release_token_case_drops++;
          end
          continue;
        end
        if (e.out == MOUT_ALLOC) begin
          env.error($sformatf("probe_release_drop round %0d: slice %0d line 0x%0h allocated in cycle %0d after %0d allocations of its window",
                              round, s, e.addr, c, tokens));
          continue;
        end

        // refused for want of a token alone, so its line must be probed again
        for (int j = i + 1; j < probes.size(); j++) if (probes[j].addr == e.addr) reprobed = 1;
        judged++;
        if (at_free) begin
          cases++;
          if (e.out == MOUT_DROP) release_case_drops++;
        end
        if (!reprobed) begin
          release_lost++;
          env.error($sformatf("probe_release_drop round %0d: slice %0d line 0x%0h, probe of partition %0d without a token committed in cycle %0d with %0d of %0d MSHRs held%s, was %s and never probed again",
                              round, s, e.addr, release_part, c, held, quota,
                              at_free ? " in the cycle after a release from a full quota" : "",
                              (e.out == MOUT_DROP) ? "dropped" : "refused"));
        end
      end
      $display("probe_release_drop: round %0d slice %0d, N %0d P %0d MSHR_MAX %0d, %0d probes, %0d allocations, %0d dropped, %0d releases, %0d refused for want of a token alone, %0d of them after a release from a full quota",
               round, s, tokens, period, quota, probes.size(), alloc_cycle.size(), drops, freed.num(), judged, cases);
      release_judged += judged;
      release_cases += cases;
    end

    env.part_write(release_part, PREG_MSHR_MAX, cfg.mshrs);
    env.part_write(release_part, PREG_PF_TOKENS, {16'd64, 16'd64});
    env.wait_commits_quiet();
    env.model.commit_log.delete();
    fl_tb_pkg::live_count.delete();
  endtask

  task t_probe_release_drop();
    int rounds = (cfg.build == 2) ? 7 : 4;
    int minimum = (cfg.build == 2) ? 10 : 20;
    int pages = (cfg.build == 2) ? cfg.streams : 6;
    void'($value$plusargs("rounds=%d", rounds));
    void'($value$plusargs("pages=%d", pages));
    release_part = $urandom_range(cfg.parts - 1);
    all_pf_fixed(0);
    pf_fixed(release_part, 5);
    settle();
    env.set_backpressure(100, 100);
    env.model.log_commits = 1;
    $display("probe_release_drop: partition %0d alone at level 5, %0d rounds of %0d pages per slice", release_part, rounds,
             pages);

    for (int round = 0; round < rounds; round++) release_round(round, pages);
    env.model.log_commits = 0;

    $display("probe_release_drop: %0d probes refused for want of a token alone, %0d of them in the cycle after a release from a full quota (%0d dropped there), %0d never probed again, %0d drops at a full quota",
             release_judged, release_cases, release_case_drops, release_lost, release_quota_drops);
    $display("probe_release_drop: %0d probes with a token and room in the cycle after a release from a full quota, %0d of them dropped",
             release_token_cases, release_token_case_drops);
    if (release_misaligned != 0)
      env.error($sformatf("probe_release_drop: %0d releases or allocations disagree with the live MSHR count, so the monitors' cycles do not line up",
                          release_misaligned));
    if (release_cases < minimum)
      env.error($sformatf("probe_release_drop: case reached %0d times, at least %0d needed", release_cases, minimum));
  endtask
