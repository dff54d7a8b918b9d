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

  // Two masters, each with a partition and IDs of its own, read and write one small pool of lines in
  // sets of both parities, so that both tag pipes see same-line requests of either master while a
  // fill of the line is in flight. Memory answers each read after a random delay and out of order, so
  // the fill's R handshake falls on every cycle around the second request's commit, also on the cycle
  // of its registered answer. The model checks every read and the flush compare checks memory.
  localparam int RACE_LAT_MIN = 8;
  localparam int RACE_LAT_MAX = 96;
  localparam int RACE_SPAN_LO = -4;
  localparam int RACE_SPAN_HI = 6;

  typedef struct {
    addr_t la;
    longint ar;
    longint r;
  } race_fill_t;

  race_fill_t race_fills[$];
  addr_t race_ar_line[int];
  longint race_ar_cycle[int];
  bit race_stop;

  task race_watch(int s);
    virtual fl_axi_if vif = env.mem[s].vif;
    while (!race_stop) begin
      @(posedge vif.clk);
      if (vif.rst_n !== 1'b1) continue;
      if (vif.arvalid === 1'b1 && vif.arready === 1'b1) begin
        race_ar_line[s * 4096 + int'(vif.arid)] = addr_t'(vif.araddr) >> 6;
        race_ar_cycle[s * 4096 + int'(vif.arid)] = cycle;
      end
      if (vif.rvalid === 1'b1 && vif.rready === 1'b1 && vif.rlast === 1'b1 &&
          race_ar_line.exists(s * 4096 + int'(vif.rid))) begin
        race_fill_t f;
        f.la = race_ar_line[s * 4096 + int'(vif.rid)];
        f.ar = race_ar_cycle[s * 4096 + int'(vif.rid)];
        f.r = cycle;
        race_fills.push_back(f);
      end
    end
  endtask

  // one master's traffic in one slice: single-line reads, partial writes and full writes of the pool
  task race_master(int s, int master, addr_t pool[$], int depth, int lines);
    fl_burst out[$];
    int sent = 0;
    while (sent < lines) begin
      for (int i = out.size() - 1; i >= 0; i--) if (out[i].done || out[i].aborted) out.delete(i);
      if (out.size() < depth) begin
        addr_t a = pool[$urandom_range(pool.size() - 1)];
        bit [11:0] id = 12'h6D0 + 12'(16 * master) + 12'($urandom_range(7));
        int kind = $urandom_range(99);
        fl_burst b;
        if (kind < 50) b = env.read(a, 0, 6, INCR, id, master);
        else begin
          b = new(1, a, 0, 6, INCR, id, 4'(master));
          if (kind < 85) begin
            int hole = $urandom_range(63);
            b.wstrb[0] = {$urandom, $urandom};
            b.wstrb[0][hole] = 1'b0;
          end
          env.send(b);
        end
        b.expect_resp = OKAY;
        out.push_back(b);
        sent++;
        env.tick($urandom_range(3) == 0 ? $urandom_range(12) : 0);
      end else env.tick();
    end
    foreach (out[i]) env.wait_done(out[i], 40000);
  endtask

  task t_same_line_masters();
    int lines = (cfg.build == 2) ? 8000 : 3000;
    int depth = (cfg.robs >= 32) ? 8 : 2;
    int per_set = cfg.ways + 4;
    int sets_used = 4;
    int seen[2][int];
    int outcome[2][int][int];
    int other_master = 0;
    int merged = 0;
    int refused = 0;
    int missing = 0;
    void'($value$plusargs("lines=%d", lines));

    for (int p = 0; p < 2; p++) env.part_write(p, PREG_WAYS, (32'h1 << cfg.ways) - 1);
    all_pf_fixed(0);
    settle();
    env.set_memory(RACE_LAT_MIN, RACE_LAT_MAX, 90);
    foreach (env.mem[s]) env.mem[s].out_of_order = 1;
    env.set_backpressure(90, 90);
    race_fills.delete();
    race_ar_line.delete();
    race_ar_cycle.delete();
    race_stop = 0;
    env.model.log_commits = 1;
    env.model.commit_log.delete();
    $display("same_line_masters: two masters in partitions 0 and 1, %0d line requests each per slice, %0d outstanding, %0d lines in each of %0d sets per slice, memory at %0d to %0d cycles",
             lines, depth, per_set, sets_used, RACE_LAT_MIN, RACE_LAT_MAX);

    for (int s = 0; s < cfg.slices; s++) begin
      addr_t pool[$];
      int ss = s;
      for (int k = 0; k < sets_used; k++) begin
        int st = (k * (cfg.sets / sets_used)) | (k & 1);
        for (int w = 0; w < per_set; w++) pool.push_back(cfg.line_in_set(s, st, 4));
      end
      fork
        race_watch(ss);
      join_none
      fork
        race_master(ss, 0, pool, depth, lines);
        race_master(ss, 1, pool, depth, lines);
      join
    end
    env.drain(100000);
    race_stop = 1;
    env.tick(2);
    env.model.log_commits = 0;

    // second requests of a line against each fill of it
    foreach (env.model.commit_log[i]) begin
      fl_mon_ev e = env.model.commit_log[i];
      addr_t la = e.addr & (cfg.pa_mask() >> 6);
      longint reach = e.cycle - 1;
      if (e.src != MSRC_READ && e.src != MSRC_WRITE) continue;
      if (e.out == MOUT_ALLOC || e.out == MOUT_NOALLOC) continue;
      foreach (race_fills[f]) begin
        race_fill_t fill = race_fills[f];
        int off = int'(reach - fill.r);
        int write = (e.src == MSRC_WRITE);
        if (fill.la != la || reach <= fill.ar || off < RACE_SPAN_LO || off > RACE_SPAN_HI) continue;
        seen[write][off] = seen[write].exists(off) ? seen[write][off] + 1 : 1;
        if (!outcome[write][off].exists(e.out)) outcome[write][off][e.out] = 0;
        outcome[write][off][e.out]++;
        if (e.out == MOUT_MERGE) merged++;
        if (e.out == MOUT_REFUSE) refused++;

        // the allocating commit of this fill
        for (int j = i - 1; j >= 0; j--) begin
          fl_mon_ev a = env.model.commit_log[j];
          if ((a.addr & (cfg.pa_mask() >> 6)) != la || a.out != MOUT_ALLOC || a.cycle - 1 > fill.ar) continue;
          if (a.part != e.part) other_master++;
          break;
        end
        break;
      end
    end
    env.model.commit_log.delete();

    for (int write = 0; write < 2; write++) begin
      string row = "";
      for (int off = RACE_SPAN_LO; off <= RACE_SPAN_HI; off++) begin
        string text = "";
        if (!seen[write].exists(off)) begin
          missing++;
          text = "-";
        end else
          foreach (outcome[write][off][o]) text = {text, (text == "") ? "" : "/", $sformatf("%s:%0d", outcome_name(o), outcome[write][off][o])};
        row = {row, $sformatf(" %0d=%s", off, text)};
      end
      $display("same_line_masters: %s reaching stage 5 at offsets %0d to %0d from the fill's R handshake:%s",
               write ? "writes" : "reads", RACE_SPAN_LO, RACE_SPAN_HI, row);
    end
    $display("same_line_masters: %0d fills, %0d merges and %0d refusals in the span, %0d of the requests from the master that did not allocate",
             race_fills.size(), merged, refused, other_master);
    if (missing != 0 || merged == 0 || refused == 0 || other_master == 0)
      env.error($sformatf("same_line_masters: not reached, %0d offsets from %0d to %0d without a request, %0d merges, %0d refusals, %0d from the other master",
                          missing, RACE_SPAN_LO, RACE_SPAN_HI, merged, refused, other_master));
  endtask

  // Partition P holds one MSHR and one write-back (MSHR_MAX 1, WB_MAX 1) in way 0 and keeps that way
  // dirty in a pool of sets, so nearly every miss of P evicts a dirty line and meets one quota or the
  // other. Partition Q reads its warm lines in the other ways beside it, as B does for the isolation
  // target, and its hit rate and mean read latency are compared with its run alone. Every request of
  // P must be answered and every line of P must reach a commit other than a refusal.
  localparam int ONE_MEM_MIN = 100;
  localparam int ONE_MEM_MAX = 200;
  localparam int ONE_P_OUT = 8;
  localparam int ONE_Q_OUT = 4;
  localparam int ONE_POOL = 16;
  localparam int ONE_STALL = 5000;

  int one_p;
  int one_q;
  bit one_stop;
  int one_issued;
  int one_pool[$];
  fl_burst one_p_bursts[$];

  task one_p_traffic(int s);
    fl_burst out[$];
    while (!one_stop) begin
      for (int i = out.size() - 1; i >= 0; i--) if (out[i].done || out[i].aborted) out.delete(i);
      if (out.size() < ONE_P_OUT) begin
        addr_t a = cfg.line_in_set(s, one_pool[$urandom_range(one_pool.size() - 1)], 3);
        bit [11:0] id = 12'h240 + 12'(one_issued % 32);
        fl_burst b;
        one_issued++;
        if ($urandom_range(3) != 0) begin
          int hole = $urandom_range(63);
          b = new(1, a, 0, 6, INCR, id, 4'(one_p));
          b.wstrb[0] = {$urandom, $urandom};
          b.wstrb[0][hole] = 1'b0;
          env.send(b);
        end else b = env.read(a, 0, 6, INCR, id, one_p);
        b.expect_resp = OKAY;
        out.push_back(b);
        one_p_bursts.push_back(b);
        env.tick($urandom_range(4));
      end else env.tick();
    end
  endtask

  task automatic one_q_phase(int s, addr_t warm[$], bit with_p, int reads, output real hit_rate, output real mean_lat,
                             output longint worst);
    bit [31:0] h0;
    bit [31:0] m0;
    bit [31:0] h1;
    bit [31:0] m1;
    longint sum = 0;
    longint last = cycle;
    int done = 0;
    fl_burst pend[$];
    worst = 0;
    cnt(s, one_q, CNT_HIT, h0);
    cnt(s, one_q, CNT_MISS, m0);
    one_stop = 0;
    if (with_p) begin
      fork
        one_p_traffic(s);
      join_none
      env.tick(2 * ONE_MEM_MAX);
    end
    while (done < reads) begin
      while (pend.size() > 0 && pend[0].done) begin
        fl_burst b = pend.pop_front();
        longint lat = b.t_done - b.t_addr;
        sum += lat;
        if (lat > worst) worst = lat;
        done++;
        last = cycle;
      end

      // a slice that answers nothing is reported once and the phase ends
      if (cycle - last > ONE_STALL) begin
        int p_open = 0;
        int recent = 0;
        int shown = 0;
        foreach (one_p_bursts[i]) if (!one_p_bursts[i].done && !one_p_bursts[i].aborted) p_open++;
        env.error($sformatf("quota_one_isolation: slice %0d answered no read of Q for %0d cycles, %0d reads of Q and %0d requests of P open, oldest %s",
                            s, ONE_STALL, pend.size(), p_open, pend[0].describe()));

        // the slice's last commit records, and how many came during the stall
        foreach (env.model.commit_log[i]) if (env.model.commit_log[i].slice == s && env.model.commit_log[i].cycle > last) recent++;
        env.note($sformatf("quota_one_isolation: slice %0d, %0d commit records since cycle %0d, the last ones:", s, recent, last));
        for (int i = env.model.commit_log.size() - 1; i >= 0 && shown < 8; i--) begin
          fl_mon_ev e = env.model.commit_log[i];
          if (e.slice != s) continue;
          env.note($sformatf("  cycle %0d pipe %0d %s of partition %0d line 0x%0h set %0d: %s, victim valid %0b dirty %0b", e.cycle,
                             e.pipe, source_name(e.src), e.part, e.addr, e.set, outcome_name(e.out), e.vvalid, e.vdirty));
          shown++;
        end
        break;
      end
      if (pend.size() < ONE_Q_OUT) begin
        fl_burst r = env.read(warm[$urandom_range(warm.size() - 1)], 0, 6, INCR, 12'h2A0 + 12'($urandom_range(7)), one_q);
        r.expect_resp = OKAY;
        pend.push_back(r);
      end
      env.tick();
    end
    one_stop = 1;
    foreach (pend[i]) env.wait_done(pend[i], 2000);
    env.drain(20000);
    cnt(s, one_q, CNT_HIT, h1);
    cnt(s, one_q, CNT_MISS, m1);
    hit_rate = real'(h1 - h0) / real'((h1 - h0) + (m1 - m0) + 1e-9);
    mean_lat = real'(sum) / real'(done);
  endtask

  task t_quota_one_isolation();
    int slices_run = (cfg.slices > 2) ? 2 : cfg.slices;
    int reads = 4000;
    void'($value$plusargs("reads=%d", reads));
    one_p = $urandom_range(cfg.parts - 1);
    one_q = (one_p + 1 + $urandom_range(cfg.parts - 2)) % cfg.parts;
    one_issued = 0;

    for (int p = 0; p < cfg.parts; p++)
      env.part_write(p, PREG_WAYS, (p == one_p) ? 32'h1 : ((32'h1 << cfg.ways) - 2));
    env.part_write(one_p, PREG_MSHR_MAX, 1);
    env.part_write(one_p, PREG_WB_MAX, 1);
    all_pf_fixed(0);
    settle();
    env.set_memory(ONE_MEM_MIN, ONE_MEM_MAX, 100);
    env.set_backpressure(100, 100);
    $display("quota_one_isolation: partition P %0d at MSHR_MAX 1 and WB_MAX 1 in way 0 with dirty victims, %0d outstanding; partition Q %0d reads its warm lines, %0d outstanding, %0d reads a phase",
             one_p, ONE_P_OUT, one_q, ONE_Q_OUT, reads);

    for (int s = 0; s < slices_run; s++) begin
      addr_t warm[$];
      real solo_hit;
      real solo_lat;
      real hit;
      real lat;
      longint solo_worst;
      longint worst;
      longint committed[addr_t];
      int p_refused = 0;
      int p_dirty = 0;
      int lost = 0;

      // P's pool of sets, each with a dirty line of P in way 0
      one_pool.delete();
      while (one_pool.size() < ONE_POOL) begin
        int st = $urandom_range(cfg.sets - 1);
        bit taken = 0;
        foreach (one_pool[i]) if (one_pool[i] == st) taken = 1;
        if (!taken) one_pool.push_back(st);
      end
      foreach (one_pool[i]) begin
        fl_burst w = env.write(cfg.line_in_set(s, one_pool[i], 3), 0, 6, INCR, 12'h2F0 + 12'(i % 16), one_p);
        w.expect_resp = OKAY;
      end
      env.drain(40000);

      // warm lines of Q
      warm.delete();
      for (int k = 0; k < 256; k++) warm.push_back(cfg.rand_line(s, 7));
      foreach (warm[k]) void'(env.read(warm[k], 0, 6, INCR, 12'h2E0 + 12'(k % 8), one_q));
      env.drain(40000);

      env.note($sformatf("quota_one_isolation: slice %0d, Q alone", s));
      one_q_phase(s, warm, 0, reads, solo_hit, solo_lat, solo_worst);
      one_p_bursts.delete();
      env.model.commit_log.delete();
      env.model.log_commits = 1;
      env.note($sformatf("quota_one_isolation: slice %0d, Q beside P", s));
      one_q_phase(s, warm, 1, reads, hit, lat, worst);
      env.model.log_commits = 0;

      foreach (env.model.commit_log[i]) begin
        fl_mon_ev e = env.model.commit_log[i];
        if (e.slice != s || e.part != one_p || (e.src != MSRC_READ && e.src != MSRC_WRITE)) continue;
        if (e.out == MOUT_REFUSE) p_refused++;
        else begin
          committed[e.addr & (cfg.pa_mask() >> 6)] = e.cycle;
          if (e.vvalid && e.vdirty) p_dirty++;
        end
      end
      env.model.commit_log.delete();
      foreach (one_p_bursts[i]) begin
        fl_burst b = one_p_bursts[i];
        if (!b.done) lost++;
        else if (!committed.exists(b.req_la[0] & (cfg.pa_mask() >> 6))) begin
          lost++;
          if (lost <= 10) env.error($sformatf("quota_one_isolation: slice %0d line of P answered without a commit, %s", s, b.describe()));
        end
      end

      $display("quota_one_isolation: slice %0d Q alone hit rate %.4f mean latency %.2f slowest %0d; beside P hit rate %.4f (%.1f%% of alone, target 98%%) mean latency %.2f (%s%.1f%%, target at most +15%%) slowest %0d",
               s, solo_hit, solo_lat, solo_worst, hit, 100.0 * hit / solo_hit, lat, (lat >= solo_lat) ? "+" : "",
               100.0 * (lat / solo_lat - 1.0), worst);
      $display("quota_one_isolation: slice %0d P sent %0d requests, %0d commits of P refused, %0d dirty evictions, %0d requests lost",
               s, one_p_bursts.size(), p_refused, p_dirty, lost);
      if (hit < 0.98 * solo_hit)
        env.error($sformatf("quota_one_isolation: slice %0d Q's hit rate fell to %.4f from %.4f alone", s, hit, solo_hit));
      if (lat > 1.15 * solo_lat)
        env.error($sformatf("quota_one_isolation: slice %0d Q's mean read latency rose from %.2f to %.2f cycles", s,
                            solo_lat, lat));
      if (lost != 0) env.error($sformatf("quota_one_isolation: slice %0d %0d requests of P lost", s, lost));
      if (p_refused == 0 || p_dirty == 0)
        env.error($sformatf("quota_one_isolation: slice %0d not reached, %0d refusals and %0d dirty evictions of P", s,
                            p_refused, p_dirty));
    end
    for (int p = 0; p < cfg.parts; p++) env.part_write(p, PREG_WAYS, (32'h1 << cfg.ways) - 1);
    env.part_write(one_p, PREG_MSHR_MAX, cfg.mshrs);
    env.part_write(one_p, PREG_WB_MAX, cfg.wbbs + cfg.mwrs);
  endtask
