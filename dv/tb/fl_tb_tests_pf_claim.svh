  // A line that B's stream takes while the same line is in flight as a probe of A, which has no token
  // by the time the probe commits, must still be prefetched for B once A's probe is sent back (Token
  // windows). A probe stays in flight for a long time only behind a stalled pipe, so partition D
  // fills the write-back buffer with memory AW held, and D's next miss with a dirty victim waits at
  // stage 5 of pipe 0 (Commit). A's stream then sends its pipe-0 lines into the stalled pipe, and its
  // pipe-1 lines are cached already, so no probe takes A's only token before the stall ends.
  // Partition C triggers more pages than the stream table holds, which replaces A's stream, and B's
  // trigger below A's lines starts a new stream over them. When AW is released, the first of A's
  // stalled probes takes the token and the others reach their commit with none.
  localparam int CLAIM_STALL_WAIT = 600;
  localparam int CLAIM_A_LEVEL = 2;
  localparam int CLAIM_B_LEVEL = 3;
  localparam int CLAIM_DEPTH = 16;
  localparam int CLAIM_HOLD = 400;

  int claim_a;
  int claim_b;
  int claim_c;
  int claim_d;
  bit claim_used[addr_t];
  bit claim_watch;
  int claim_mem_reads[addr_t];

  function int claim_pipe(addr_t a);
    return cfg.set_of(a) & 1;
  endfunction

  function addr_t claim_fresh_page(int s, int region);
    addr_t a;
    do a = cfg.rand_line(s, region) & ~addr_t'('hFFF); while (claim_used.exists(a >> 12));
    claim_used[a >> 12] = 1;
    return a;
  endfunction

  task claim_memory_watch(int s);
    virtual fl_axi_if vif = env.mem[s].vif;
    while (claim_watch) begin
      @(posedge apb_vif.clk);
      if (vif.rst_n === 1'b1 && vif.arvalid === 1'b1 && vif.arready === 1'b1) begin
        addr_t la = addr_t'(vif.araddr) >> 6;
        claim_mem_reads[la] = claim_mem_reads.exists(la) ? claim_mem_reads[la] + 1 : 1;
      end
    end
  endtask

  // every partition reads with IDs of its own, so that no read waits behind D's stalled one
  function fl_burst claim_read(addr_t a, int part);
    fl_burst r = env.read(a, 0, 6, INCR, 12'h300 + 12'(16 * part + $urandom_range(15)), part);
    r.expect_resp = OKAY;
    return r;
  endfunction

  // D: a dirty line in each of its ways of a number of even sets, then misses there with memory AW
  // held until one of them no longer answers
  task claim_stall_pipe0(int s, output bit stalled);
    int sets[$];
    int d_ways = cfg.ways / 4;
    fl_burst pending;
    stalled = 0;
    while (sets.size() < cfg.wbbs + 8) begin
      int st = 2 * $urandom_range(cfg.sets / 2 - 1);
      bit known = 0;
      foreach (sets[i]) if (sets[i] == st) known = 1;
      if (!known) sets.push_back(st);
    end
    // every way of D must hold a dirty line, or a miss takes an empty way and leaves no write-back
    foreach (sets[i])
      for (int k = 0; k < d_ways; k++) begin
        fl_burst w = env.write(cfg.line_in_set(s, sets[i], 10), 0, 6, INCR, 12'h3F0 + 12'(k), claim_d);
        w.expect_resp = OKAY;
      end
    env.drain(100000);
    env.tick(400);

    env.mem[s].aw_pct = 0;
    foreach (sets[i]) begin
      longint t0 = cycle;
      pending = claim_read(cfg.line_in_set(s, sets[i], 11), claim_d);
      while (!pending.done && cycle - t0 < CLAIM_STALL_WAIT) env.tick();
      if (!pending.done) begin
        stalled = 1;
        env.note($sformatf("pfe_dup_sent: slice %0d pipe 0 stalled by partition %0d's miss of 0x%0h after %0d misses with dirty victims",
                           s, claim_d, pending.addr, i));
        break;
      end
    end
  endtask

  task claim_round(int round, int s, output int reached, output int lost);
    addr_t page = claim_fresh_page(s, 9);
    addr_t line0;
    int i;
    int first_log;
    longint t_b = -1;
    bit b_below = 0;
    bit stalled;
    fl_burst r;
    bit [31:0] b_issued0;
    bit [31:0] b_issued1;
    reached = 0;
    lost = 0;

    // A's trigger line i goes to pipe 1, so its stream's even lines i + 1, i + 3 ... go to the
    // stalled pipe 0. B's trigger i - 2 starts B's stream at i - 1.
    do i = $urandom_range(64 - CLAIM_DEPTH, 3); while (claim_pipe(page + addr_t'(64 * i)) != 1);
    line0 = page >> 6;

    // A's pipe-1 lines are cached already, by full-line writes of D that start no stream, so that
    // only A's stalled probes can take its token
    for (int y = i + 2; y <= i + CLAIM_DEPTH / 2; y += 2) begin
      fl_burst w = env.write(page + addr_t'(64 * y), 0, 6, INCR, 12'h3E0, claim_d);
      w.expect_resp = OKAY;
    end
    env.drain(100000);
    env.tick(400);

    env.part_write(claim_a, PREG_PF_TOKENS, {16'hFFFF, 16'd1});
    settle();
    claim_stall_pipe0(s, stalled);
    if (!stalled) begin
      env.error($sformatf("pfe_dup_sent round %0d: pipe 0 of slice %0d did not stall", round, s));
      env.mem[s].aw_pct = 100;
      env.drain(100000);
      return;
    end
    cnt(s, claim_b, CNT_PF_ISSUED, b_issued0);
    first_log = env.model.commit_log.size();

    // A's stream with one token, then C's triggers over the whole stream table
    r = claim_read(page + addr_t'(64 * i), claim_a);
    env.wait_done(r);
    env.tick(60);
    for (int k = 0; k < cfg.streams + 4; k++) begin
      addr_t c = claim_fresh_page(s, 12);
      int j;
      do j = $urandom_range(63); while (claim_pipe(c + addr_t'(64 * j)) != 1);
      r = claim_read(c + addr_t'(64 * j), claim_c);
      if (k % 8 == 7) env.wait_done(r);
    end
    env.wait_done(r);
    env.tick(20);

    // A gets no further token, and B's miss of i - 2 starts B's stream
    env.part_write(claim_a, PREG_PF_TOKENS, {16'hFFFF, 16'd0});
    r = claim_read(page + addr_t'(64 * (i - 2)), claim_b);
    env.wait_done(r);
    env.tick(CLAIM_HOLD);
    env.mem[s].aw_pct = 100;
    env.drain(100000);
    env.wait_commits_quiet();
    cnt(s, claim_b, CNT_PF_ISSUED, b_issued1);

    // B's trigger, and B's probe below A's trigger line, which only a new stream makes
    for (int k = first_log; k < env.model.commit_log.size(); k++) begin
      fl_mon_ev e = env.model.commit_log[k];
      addr_t la = e.addr & (cfg.pa_mask() >> 6);
      if (e.slice != s || (la >> 6) != (page >> 12)) continue;
      if (e.src == MSRC_READ && e.part == claim_b && la == line0 + addr_t'(i - 2) && e.out != MOUT_REFUSE)
        t_b = e.cycle;
      if (e.src == MSRC_PREFETCH && e.part == claim_b && la == line0 + addr_t'(i - 1)) b_below = 1;
    end
    if (t_b < 0) env.error($sformatf("pfe_dup_sent round %0d: B's read of line %0d has no commit", round, i - 2));
    if (!b_below)
      env.error($sformatf("pfe_dup_sent round %0d: B never probed line %0d, so its trigger did not start a new stream over A's lines",
                          round, i - 1));

    // lines of B's range whose probe of A came back after B's trigger
    for (int y = i - 1; y <= i - 2 + CLAIM_DEPTH && y < 64; y++) begin
      longint a_back = -1;
      bit b_alloc = 0;
      for (int k = first_log; k < env.model.commit_log.size(); k++) begin
        fl_mon_ev e = env.model.commit_log[k];
        addr_t la = e.addr & (cfg.pa_mask() >> 6);
        if (e.slice != s || la != line0 + addr_t'(y) || e.src != MSRC_PREFETCH) continue;
        if (e.part == claim_a && e.out == MOUT_REFUSE && e.cycle > t_b && a_back < 0) a_back = e.cycle;
        if (e.part == claim_b && e.out == MOUT_ALLOC) b_alloc = 1;
      end
      if (a_back < 0 || t_b < 0 || !b_below) continue;
      reached++;
      if (!b_alloc) begin
        int reads = claim_mem_reads.exists(line0 + addr_t'(y)) ? claim_mem_reads[line0 + addr_t'(y)] : 0;
        lost++;
        env.error($sformatf("pfe_dup_sent round %0d: line %0d of page 0x%0h, in B's stream from line %0d and sent back from A's probe in cycle %0d, was never prefetched for B (%0d memory reads of it)",
                            round, y, page >> 12, i - 1, a_back, reads));
      end
    end
    $display("pfe_dup_sent: round %0d slice %0d page 0x%0h, A's stream from line %0d, B's from line %0d, %0d lines of B's range came back from A's probes after B's trigger, %0d of them never prefetched for B, B's PF_ISSUED rose by %0d",
             round, s, page >> 12, i + 1, i - 1, reached, lost, b_issued1 - b_issued0);

    // A's lines still held go at the default tokens before the next round
    env.part_write(claim_a, PREG_PF_TOKENS, {16'd64, 16'd64});
    env.wait_commits_quiet();
  endtask

  task t_pfe_dup_sent();
    int rounds = 3;
    int parts[$];
    int quarter = cfg.ways / 4;
    int reached_total = 0;
    int lost_total = 0;
    void'($value$plusargs("rounds=%d", rounds));
    for (int p = 0; p < cfg.parts; p++) parts.push_back(p);
    parts.shuffle();
    claim_a = parts[0];
    claim_b = parts[1];
    claim_c = parts[2];
    claim_d = parts[3];

    // a quarter of the ways each, fixed levels, C and D without streams of their own
    all_pf_fixed(0);
    env.part_write(claim_a, PREG_WAYS, ((32'h1 << quarter) - 1));
    env.part_write(claim_b, PREG_WAYS, ((32'h1 << quarter) - 1) << quarter);
    env.part_write(claim_c, PREG_WAYS, ((32'h1 << quarter) - 1) << (2 * quarter));
    env.part_write(claim_d, PREG_WAYS, ((32'h1 << quarter) - 1) << (3 * quarter));
    pf_fixed(claim_a, CLAIM_A_LEVEL);
    pf_fixed(claim_b, CLAIM_B_LEVEL);
    settle();
    env.set_memory(40, 40, 100);
    env.set_backpressure(100, 100);
    env.model.log_commits = 1;
    $display("pfe_dup_sent: A %0d with one token at level %0d, B %0d at level %0d, C %0d triggers pages, D %0d stalls pipe 0",
             claim_a, CLAIM_A_LEVEL, claim_b, CLAIM_B_LEVEL, claim_c, claim_d);

    claim_watch = 1;
    fork
      claim_memory_watch(0);
    join_none
    for (int round = 0; round < rounds; round++) begin
      int reached;
      int lost;
      claim_round(round, 0, reached, lost);
      reached_total += reached;
      lost_total += lost;
    end
    claim_watch = 0;
    env.model.log_commits = 0;
    env.model.commit_log.delete();
    env.part_write(claim_a, PREG_PF_TOKENS, {16'd64, 16'd64});

    $display("pfe_dup_sent: %0d rounds, %0d lines of B's streams came back from A's probes after B's trigger, %0d never prefetched for B",
             rounds, reached_total, lost_total);
    if (reached_total == 0)
      env.error("pfe_dup_sent: not reached, no probe of A in B's stream range came back after B's trigger");
  endtask
