  // Partition P holds one MSHR (MSHR_MAX 1) and prefetches, and a trigger read of P starts a stream
  // whose probes run while two more demand reads of P, one in each pipe, arrive at an offset that
  // moves from round to round. In half of the rounds P has no way, so every probe of P is dropped
  // for want of a candidate and every demand read is a no-allocate miss, and in the others P has
  // one way. Only P sends, its lines are read and never written and P's misses cannot empty the
  // pool, so a refusal of one of P's reads can only be on its quota.
  //
  // Each read must be answered within MSHR_PROBE_GRANT + (MSHR_PROBE_AHEAD + 1) x miss time of its
  // AR. The first term is the bound of Commit on entering the tag pipe, and the second lets every
  // miss that can hold P's one MSHR ahead of it finish first: the other two reads of the round and
  // the prefetches that allocate before the quota wait begins. A miss time is the longest memory
  // latency and MSHR_PROBE_MARGIN for the memory port, the fill, the release and the retry.
  localparam int MSHR_PROBE_GRANT = 2000;
  localparam int MSHR_PROBE_AHEAD = 4;
  localparam int MSHR_PROBE_MARGIN = 150;
  localparam int MSHR_PROBE_LAT_MAX = 40;
  localparam int MSHR_PROBE_NEAR = 3;

  int mshr_probe_part;
  int mshr_probe_cases;
  int mshr_probe_other;
  int mshr_probe_refused;
  int mshr_probe_drops;
  int mshr_probe_idle_cases;
  longint mshr_probe_worst;
  bit mshr_probe_stop;
  bit mshr_probe_quiet[int][longint];

  // cycles with no memory read outstanding
  task mshr_probe_watch(int s);
    while (!mshr_probe_stop) begin
      @(posedge env.mem[s].vif.clk);
      if (env.mem[s].rd_id.num() == 0 && env.mem[s].rd_q.size() == 0) mshr_probe_quiet[s][cycle] = 1;
    end
  endtask

  // neither cached nor missing in the model
  function bit mshr_probe_free(addr_t a);
    fl_line l;
    if (env.model.get_set(cfg.slice_of(a), cfg.set_of(a)).find(a >> 6) >= 0) return 0;
    l = env.model.line(a >> 6);
    return l.miss == null || l.miss.complete;
  endfunction

  function addr_t mshr_probe_line(int s, int parity, addr_t avoid_page);
    addr_t a;
    do a = cfg.rand_line(s, 7);
    while ((cfg.set_of(a) & 1) != parity || (a >> 12) == avoid_page || !mshr_probe_free(a));
    return a;
  endfunction

  task mshr_probe_round(int round, int s, int offset, longint bound);
    addr_t trigger = cfg.rand_line(s, 7);
    addr_t demand[2];
    fl_burst reads[3];
    int first = env.model.commit_log.size();
    int refused[$];
    int dropped[$];
    longint refused_cycle[$];
    longint dropped_cycle[$];
    int cases = 0;
    int other_pipe = 0;
    int idle = 0;

    while (!mshr_probe_free(trigger)) trigger = cfg.rand_line(s, 7);
    demand[0] = mshr_probe_line(s, 0, trigger >> 12);
    demand[1] = mshr_probe_line(s, 1, trigger >> 12);
    reads[0] = env.read(trigger, 0, 6, INCR, 12'h6A0, mshr_probe_part);
    while (reads[0].t_addr == 0) env.tick();
    env.tick(offset);
    reads[1] = env.read(demand[0], 0, 6, INCR, 12'h6A1, mshr_probe_part);
    env.tick($urandom_range(2));
    reads[2] = env.read(demand[1], 0, 6, INCR, 12'h6A2, mshr_probe_part);

    foreach (reads[i]) begin
      reads[i].expect_resp = OKAY;
      env.wait_done(reads[i], int'(bound));
      if (reads[i].done) begin
        longint took = reads[i].t_done - reads[i].t_addr;
        if (took > mshr_probe_worst) mshr_probe_worst = took;
        if (took > bound)
          env.error($sformatf("mshr_max_one_probe round %0d: read answered %0d cycles after its AR, bound %0d, %s",
                              round, took, bound, reads[i].describe()));
      end
    end
    env.wait_commits_quiet(64);

    // refusals beside dropped probes
    for (int k = first; k < env.model.commit_log.size(); k++) begin
      fl_mon_ev e = env.model.commit_log[k];
      if (e.slice != s || e.part != mshr_probe_part) continue;
      if (e.src == MSRC_READ && e.out == MOUT_REFUSE) begin
        refused.push_back(e.pipe);
        refused_cycle.push_back(e.cycle);
      end
      if (e.src == MSRC_PREFETCH && e.out == MOUT_DROP) begin
        dropped.push_back(e.pipe);
        dropped_cycle.push_back(e.cycle);
      end
    end
    foreach (refused_cycle[i]) begin
      bit near = 0;
      bit other = 0;
      bit quiet = mshr_probe_quiet.exists(s) && mshr_probe_quiet[s].exists(refused_cycle[i] - 1);
      foreach (dropped_cycle[j])
        if (dropped_cycle[j] >= refused_cycle[i] - MSHR_PROBE_NEAR && dropped_cycle[j] <= refused_cycle[i] + MSHR_PROBE_NEAR) begin
          near = 1;
          if (dropped[j] != refused[i]) other = 1;
        end
      cases += near;
      other_pipe += other;
      idle += near && quiet;
    end
    mshr_probe_cases += cases;
    mshr_probe_other += other_pipe;
    mshr_probe_refused += refused_cycle.size();
    mshr_probe_idle_cases += idle;
    mshr_probe_drops += dropped_cycle.size();
    if (env.trace)
      env.note($sformatf("mshr_max_one_probe round %0d: slice %0d offset %0d, %0d refusals, %0d probe drops, %0d refusals beside a drop",
                         round, s, offset, refused_cycle.size(), dropped_cycle.size(), cases));
    env.model.commit_log.delete();
  endtask

  task t_mshr_max_one_probe();
    int rounds = (cfg.build == 2) ? 120 : 60;
    int one_way = 1 << $urandom_range(cfg.ways - 1);
    longint bound = MSHR_PROBE_GRANT + (MSHR_PROBE_AHEAD + 1) * (MSHR_PROBE_LAT_MAX + MSHR_PROBE_MARGIN);
    void'($value$plusargs("rounds=%d", rounds));
    mshr_probe_part = $urandom_range(cfg.parts - 1);
    mshr_probe_cases = 0;
    mshr_probe_other = 0;
    mshr_probe_refused = 0;
    mshr_probe_drops = 0;
    mshr_probe_worst = 0;
    mshr_probe_idle_cases = 0;
    mshr_probe_stop = 0;
    mshr_probe_quiet.delete();

    all_pf_fixed(0);
    pf_fixed(mshr_probe_part, 5);
    env.part_write(mshr_probe_part, PREG_MSHR_MAX, $urandom_range(1));
    settle();
    env.set_backpressure(100, 100);
    env.model.log_commits = 1;
    env.model.commit_log.delete();
    for (int s = 0; s < cfg.slices; s++) begin
      int ss = s;
      fork
        mshr_probe_watch(ss);
      join_none
    end
    $display("mshr_max_one_probe: partition %0d at MSHR_MAX 1 and level 5, %0d rounds, one way 0x%0h in odd rounds, read bound %0d cycles",
             mshr_probe_part, rounds, one_way, bound);

    for (int round = 0; round < rounds; round++) begin
      int s = round % cfg.slices;
      int lat = $urandom_range(MSHR_PROBE_LAT_MAX - 4, 4);
      env.set_memory(lat, lat + $urandom_range(4), 100);
      env.part_write(mshr_probe_part, PREG_WAYS, (round % 2 == 0) ? 32'h0 : 32'(one_way));
      settle();
      mshr_probe_round(round, s, (round / 2) % 32, bound);
    end
    env.model.log_commits = 0;
    mshr_probe_stop = 1;

    $display("mshr_max_one_probe: %0d demand refusals and %0d probe drops of partition %0d, %0d refusals within %0d cycles of a drop (%0d of them with the drop in the other pipe, %0d with no memory read outstanding), slowest read %0d cycles (bound %0d)",
             mshr_probe_refused, mshr_probe_drops, mshr_probe_part, mshr_probe_cases, MSHR_PROBE_NEAR, mshr_probe_other,
             mshr_probe_idle_cases, mshr_probe_worst, bound);
    if (mshr_probe_cases == 0)
      env.error("mshr_max_one_probe: not reached, no demand read was refused beside a dropped probe of its partition");
    env.part_write(mshr_probe_part, PREG_WAYS, (32'h1 << cfg.ways) - 1);
    env.part_write(mshr_probe_part, PREG_MSHR_MAX, cfg.mshrs);
  endtask

  // Partition T streams at level 5 with one token per window of P cycles and nothing else runs. At
  // the start of every window the prefetcher sees T's token and sends several lines before the
  // commit that spends it, so probes of T stand in both pipes with one token between them. The
  // model spends the tokens in commit order (token_judge) and fails a window with a second
  // allocation, an allocation without a token and a tokenless probe that is dropped and never
  // probed again. Its stream table checks that no line of a stream is lost (pf_quiet).
  localparam int TOKEN_LAT_MIN = 20;
  localparam int TOKEN_LAT_MAX = 40;

  task t_token_one_window();
    int periods[3] = '{64, 32, 100};
    int part = $urandom_range(cfg.parts - 1);
    int pages = (cfg.build == 2) ? cfg.streams : 4;
    bit used[addr_t];
    longint allocs0;
    longint back0;
    longint windows0;
    longint both0;
    longint contested0;
    void'($value$plusargs("pages=%d", pages));

    all_pf_fixed(0);
    pf_fixed(part, 5);
    env.part_write(part, PREG_PF_TOKENS, {16'd64, 16'd0});
    settle();
    env.set_memory(TOKEN_LAT_MIN, TOKEN_LAT_MAX, 100);
    env.set_backpressure(100, 100);
    env.model.pf_quiet = 1;
    env.model.token_part = part;
    $display("token_one_window: partition %0d at level 5 with N 1, %0d pages per slice in each of %0d rounds", part,
             pages, $size(periods));

    foreach (periods[round]) begin
      int period = periods[round];
      allocs0 = env.model.token_allocs;
      back0 = env.model.token_back;
      windows0 = env.model.token_windows;
      both0 = env.model.token_windows_both;
      contested0 = env.model.token_contested;

      env.part_write(part, PREG_PF_TOKENS, (32'(period) << 16) | 32'd1);
      settle();
      for (int s = 0; s < cfg.slices; s++)
        for (int k = 0; k < pages; k++) begin
          addr_t page;
          fl_burst r;
          do page = cfg.rand_line(s, 9) & ~addr_t'('hFFF); while (used.exists(page >> 12));
          used[page >> 12] = 1;
          r = env.read(page, 0, 6, INCR, 12'h6B0 + 12'(s), part);
          r.expect_resp = OKAY;
        end
      env.drain();
      env.wait_commits_quiet(4 * period, 400000);
      env.model.token_judge();
      $display("token_one_window: round %0d, P %0d, %0d windows with probes, %0d with probes in both pipes, %0d where a probe of the other pipe committed within two cycles of the allocation, %0d allocations, %0d probes sent back",
               round, period, env.model.token_windows - windows0, env.model.token_windows_both - both0,
               env.model.token_contested - contested0, env.model.token_allocs - allocs0, env.model.token_back - back0);

      // N 0 between rounds, so that the next round's write always restarts the windows
      env.part_write(part, PREG_PF_TOKENS, {16'd64, 16'd0});
      settle();
    end
    void'(env.model.pf_check());
    env.model.token_part = -1;
    env.model.pf_quiet = 0;

    $display("token_one_window: allocations came %0d to %0d cycles into their windows", env.model.token_first_offset,
             env.model.token_last_offset);
    $display("token_one_window: %0d allocations, %0d over N, %0d probes sent back (%0d of them with a token left), %0d dropped (%0d with a token and a candidate way, %0d without a token)",
             env.model.token_allocs, env.model.token_over, env.model.token_back, env.model.token_back_with_token,
             env.model.token_dropped, env.model.token_drop_with_token, env.model.token_drop_dry);
    if (env.model.token_windows_both == 0 || env.model.token_contested == 0)
      env.error("token_one_window: not reached, no window had probes of both pipes beside its allocation");
    env.part_write(part, PREG_PF_TOKENS, {16'd64, 16'd64});
  endtask

  // A line request of line L reaches stage 5 at a swept offset from the memory R handshake of L's
  // fill. The first request is a read miss or a partial write miss, and the second a partial write
  // or a read. Each read must return a version that Ordering and hazards allows, and a read of L
  // after both have finished must hold every written byte.
  localparam int MERGE_LATENCY = 60;
  localparam int MERGE_EARLY = 24;
  localparam int MERGE_LATE = 8;
  localparam int MERGE_SPAN_LO = -4;
  localparam int MERGE_SPAN_HI = 6;

  localparam int MERGE_NONE = -1000;

  bit merge_used[addr_t];
  int merge_seen[2][int];
  int merge_last[4];
  int merge_outcome[4][int];

  function addr_t merge_line(int s);
    addr_t a;
    do a = cfg.rand_line(s, 5); while (merge_used.exists(a >> 6) || !mshr_probe_free(a));
    merge_used[a >> 6] = 1;
    return a;
  endfunction

  function fl_burst merge_write(addr_t a, bit [11:0] id);
    fl_burst w = new(1, a, 0, 6, INCR, id, 0);
    int hole = $urandom_range(63);
    w.wstrb[0] = {$urandom, $urandom};
    w.wstrb[0][hole] = 1'b0;
    w.wstrb[0][(hole + 1 + $urandom_range(62)) % 64] = 1'b1;
    w.expect_resp = OKAY;
    env.send(w);
    return w;
  endfunction

  // next version of the line
  function line_t merge_apply(line_t base, fl_burst w);
    line_t v = base;
    for (int b = 0; b < 64; b++) if (w.req_wstrb[0][b]) v[b*8+:8] = w.req_wdata[0][b*8+:8];
    return v;
  endfunction

  // the versions from the last write with its B before the read's AR to the last write with its AW
  // no later than the read's last R beat
  function void merge_check_read(fl_burst r, line_t versions[$], fl_burst writes[$], string what);
    int lo = 0;
    int hi = 0;
    bit ok = 0;
    if (!r.done || r.rresp[0] != OKAY) return;
    foreach (writes[i]) begin
      if (writes[i].done && writes[i].t_done < r.t_addr) lo = i + 1;
      if (writes[i].t_addr != 0 && writes[i].t_addr <= r.t_done) hi = i + 1;
    end
    for (int k = lo; k <= hi; k++) if (r.rdata[0] == versions[k]) ok = 1;
    if (!ok)
      env.error($sformatf("fill_merge_sweep: %s of line 0x%0h returned none of versions %0d to %0d", what, r.addr, lo, hi));
  endfunction

  task merge_trial(int s, bit first_write, bit second_write, int delay);
    addr_t a = merge_line(s);
    addr_t la = a >> 6;
    line_t versions[$];
    fl_burst writes[$];
    fl_burst first;
    fl_burst second;
    fl_burst after;
    longint ar_at;
    longint start = cycle;
    longint reach = 0;
    int outcome = -1;
    int from = env.model.commit_log.size();

    versions.push_back(env.mem[s].peek(la));
    if (first_write) begin
      first = merge_write(a, 12'h6C0);
      writes.push_back(first);
    end else begin
      first = env.read(a, 0, 6, INCR, 12'h6C1, 0);
      first.expect_resp = OKAY;
    end
    while (ar_count(a) == 0 && cycle - start < 1000) env.tick();
    if (ar_count(a) == 0) begin
      env.error($sformatf("fill_merge_sweep: no memory read of line 0x%0h", a));
      return;
    end
    ar_at = mem_ar_cycle[la];
    while (cycle < ar_at + MERGE_LATENCY + delay) env.tick();
    if (second_write) begin
      second = merge_write(a, 12'h6C2);
      writes.push_back(second);
    end else begin
      second = env.read(a, 0, 6, INCR, 12'h6C3, 1);
      second.expect_resp = OKAY;
    end
    env.wait_done(first, 5000);
    env.wait_done(second, 5000);
    foreach (writes[i]) versions.push_back(merge_apply(versions[i], writes[i]));

    // later read of the line
    after = env.read(a, 0, 6, INCR, 12'h6C4, 1);
    after.expect_resp = OKAY;
    env.wait_done(after, 5000);
    if (after.done && after.rdata[0] != versions[$])
      env.error($sformatf("fill_merge_sweep: read of line 0x%0h after %0d writes does not hold them", a, writes.size()));
    if (!first_write) merge_check_read(first, versions, writes, "first read");
    if (!second_write) merge_check_read(second, versions, writes, "second read");

    // second request against the fill
    begin
      bit past_first = 0;
      for (int k = from; k < env.model.commit_log.size(); k++) begin
        fl_mon_ev e = env.model.commit_log[k];
        if ((e.addr & (cfg.pa_mask() >> 6)) != la || (e.src != MSRC_READ && e.src != MSRC_WRITE)) continue;
        if (!past_first) begin
          if (e.out == MOUT_ALLOC) past_first = 1;
          continue;
        end
        if (e.src == (second_write ? MSRC_WRITE : MSRC_READ)) begin
          reach = e.cycle - 1;
          outcome = e.out;
          break;
        end
      end
    end
    if (reach > 0 && mem_r_cycle.exists(la)) begin
      int off = int'(reach - mem_r_cycle[la]);
      int kind = 2 * first_write + second_write;
      merge_seen[second_write][off] = merge_seen[second_write].exists(off) ? merge_seen[second_write][off] + 1 : 1;
      if (outcome == MOUT_MERGE && (merge_last[kind] == MERGE_NONE || off > merge_last[kind])) merge_last[kind] = off;
      merge_outcome[kind][off] = outcome;
    end
    env.model.commit_log.delete();
  endtask

  task t_fill_merge_sweep();
    int missing = 0;
    env.set_memory(MERGE_LATENCY, MERGE_LATENCY, 100);
    foreach (env.mem[s]) env.mem[s].out_of_order = 0;
    env.set_backpressure(100, 100);
    all_pf_fixed(0);
    settle();
    start_ar_watch();
    merge_used.delete();
    merge_seen[0].delete();
    merge_seen[1].delete();
    merge_last = '{default: MERGE_NONE};
    foreach (merge_outcome[kind]) merge_outcome[kind].delete();
    env.model.log_commits = 1;
    env.model.commit_log.delete();

    for (int s = 0; s < cfg.slices; s++)
      for (int kind = 0; kind < 4; kind++)
        for (int delay = -MERGE_EARLY; delay <= MERGE_LATE; delay++) merge_trial(s, kind[1], kind[0], delay);
    env.model.log_commits = 0;

    for (int second_write = 0; second_write < 2; second_write++) begin
      string list = "";
      int seen[int] = merge_seen[second_write];
      foreach (seen[off]) list = {list, $sformatf(" %0d:%0d", off, seen[off])};
      $display("fill_merge_sweep: %s reached stage 5 at these offsets from the fill's R handshake (offset:trials)%s",
               second_write ? "second writes" : "second reads", list);
      for (int off = MERGE_SPAN_LO; off <= MERGE_SPAN_HI; off++)
        if (!merge_seen[second_write].exists(off)) missing++;
    end

    // outcomes and last merge per kind
    for (int kind = 0; kind < 4; kind++) begin
      string row = "";
      for (int off = MERGE_SPAN_LO; off <= MERGE_SPAN_HI; off++)
        row = {row, " ", merge_outcome[kind].exists(off) ? outcome_name(merge_outcome[kind][off]) : "-"};
      $display("fill_merge_sweep: %s behind a %s miss, offsets %0d to %0d:%s, last merge %s", kind[0] ? "write" : "read",
               kind[1] ? "partial write" : "read", MERGE_SPAN_LO, MERGE_SPAN_HI, row,
               (merge_last[kind] == MERGE_NONE) ? "none" : $sformatf("at %0d", merge_last[kind]));

      // a write behind a read waiting on the miss is held until the fill and never merges
      if (kind != 1 && (merge_last[kind] < MERGE_SPAN_LO || merge_last[kind] >= MERGE_SPAN_HI)) missing++;
    end
    if (missing != 0)
      env.error($sformatf("fill_merge_sweep: not reached, %0d offsets from %0d to %0d missing or a merge edge outside them",
                          missing, MERGE_SPAN_LO, MERGE_SPAN_HI));
  endtask
