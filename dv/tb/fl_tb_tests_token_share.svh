  // prefetch queue shared with a partition short of tokens
  localparam int SHARE_WINDOW = 512;
  localparam int SHARE_WARM_WINDOWS = 8;
  localparam int SHARE_A_LEVEL = 5;
  localparam int SHARE_MEM_LATENCY = 40;

  // a probe may lose the race to its own demand read, whose timing is free,
  // so two lines per page are allowed for it
  localparam int SHARE_MARGIN = 2;

  // A's streams may see the commit that spends its last token a few cycles
  // late, so each window's token cycles run this much past that commit
  localparam int SHARE_TOKEN_SLACK = 4;

  int share_a;
  int share_b;
  int share_tokens;
  int share_b_level;
  int share_gap;
  longint share_token_write;

  // results of B's last run, per slice
  int share_hits[int];
  int share_misses[int];
  int share_issued[int];
  longint share_trigger[int][$];
  longint share_last[int][$];

  // one line at a time
  task automatic share_read_page(addr_t base, bit [11:0] id);
    for (int i = 0; i < 64; i++) begin
      fl_burst r = env.read(base + addr_t'(64 * i), 0, 6, INCR, id, share_b);
      r.expect_resp = OKAY;
      env.wait_done(r);
      env.tick(share_gap);
    end
  endtask

  // from the demand allocation of line 0 to the last prefetch
  function void share_stream_span(addr_t base, int first, output longint trigger, output longint last);
    trigger = -1;
    last = -1;
    for (int j = first; j < env.model.alloc_log.size(); j++) begin
      alloc_rec_t r = env.model.alloc_log[j];
      if ((r.la >> 6) != (base >> 12)) continue;
      if (!r.prefetch && (r.la & 63) == 0 && trigger < 0) trigger = r.cycle;
      if (r.prefetch) last = r.cycle;
    end
  endfunction

  // lines of a page allocated once
  // In the formal build a line may be allocated twice, because a prefetched
  // line can leave B's one way before its read.
  function void share_page_check(addr_t base, int first, string phase);
    bit [63:0] pf;
    bit [63:0] dem;
    int twice;
    page_allocs(base >> 12, first, pf, dem, twice);
    if (twice != 0 && cfg.sets >= 64)
      env.error($sformatf("%s: page 0x%0h has %0d lines allocated twice", phase, base >> 12, twice));
    if ((pf | dem) != '1)
      env.error($sformatf("%s: lines %016h of page 0x%0h never allocated", phase, ~(pf | dem), base >> 12));
    if (pf != env.model.pf_predicted(base >> 12))
      env.error($sformatf("%s: page 0x%0h prefetched lines %016h, the model's streams give %016h", phase, base >> 12, pf,
                          env.model.pf_predicted(base >> 12)));
  endfunction

  // B reads in every slice at once
  task automatic share_phase_b(addr_t pages[int][$], string phase);
    bit [31:0] hit0[int];
    bit [31:0] miss0[int];
    bit [31:0] iss0[int];
    int first = env.model.alloc_log.size();
    int done = 0;

    for (int s = 0; s < cfg.slices; s++) begin
      cnt(s, share_b, CNT_HIT, hit0[s]);
      cnt(s, share_b, CNT_MISS, miss0[s]);
      cnt(s, share_b, CNT_PF_ISSUED, iss0[s]);
      share_trigger[s].delete();
      share_last[s].delete();
    end

    for (int s = 0; s < cfg.slices; s++) begin
      int ss = s;
      fork
        begin
          foreach (pages[ss][k]) share_read_page(pages[ss][k], 12'(12'h500 + ss));
          done++;
        end
      join_none
    end
    while (done < cfg.slices) env.tick();
    env.tick(16);

    for (int s = 0; s < cfg.slices; s++) begin
      bit [31:0] hit1;
      bit [31:0] miss1;
      bit [31:0] iss1;
      cnt(s, share_b, CNT_HIT, hit1);
      cnt(s, share_b, CNT_MISS, miss1);
      cnt(s, share_b, CNT_PF_ISSUED, iss1);
      share_hits[s] = int'(hit1 - hit0[s]);
      share_misses[s] = int'(miss1 - miss0[s]);
      share_issued[s] = int'(iss1 - iss0[s]);
      foreach (pages[s][k]) begin
        longint trigger;
        longint last;
        share_stream_span(pages[s][k], first, trigger, last);
        share_trigger[s].push_back(trigger);
        share_last[s].push_back(last);
        share_page_check(pages[s][k], first, phase);
        $display("pf_token_share: %s, slice %0d page 0x%0h, B's stream %0d cycles from its trigger to its last prefetch",
                 phase, s, pages[s][k] >> 12, last - trigger);
        if (trigger < 0 || last < 0)
          env.error($sformatf("%s: slice %0d page 0x%0h has no trigger or no prefetch", phase, s, pages[s][k] >> 12));
      end
      $display("pf_token_share: %s, slice %0d, partition %0d read %0d pages, %0d hits, %0d misses, PF_ISSUED %0d",
               phase, s, share_b, pages[s].size(), share_hits[s], share_misses[s], share_issued[s]);
      if (share_hits[s] + share_misses[s] != 64 * pages[s].size())
        env.error($sformatf("%s: slice %0d HIT and MISS rose by %0d for %0d line requests", phase, s,
                            share_hits[s] + share_misses[s], 64 * pages[s].size()));
    end
  endtask

  // A's prefetch allocations per window
  function void share_a_windows(int s, output longint nth[longint], output int count[longint]);
    longint anchor = share_token_write + 1;
    foreach (env.model.alloc_log[j]) begin
      alloc_rec_t r = env.model.alloc_log[j];
      longint w;
      if (r.slice != s || r.part != share_a || !r.prefetch || r.cycle < anchor) continue;
      w = (r.cycle - anchor) / SHARE_WINDOW;
      count[w] = count.exists(w) ? count[w] + 1 : 1;
      if (count[w] == share_tokens) nth[w] = r.cycle;
    end
  endfunction

  // cycles of [from, to] in which A may have held a token, from each window's
  // start to its N-th allocation or to its end when A fell short of N
  function longint share_token_cycles(int s, longint from, longint to);
    longint nth[longint];
    int count[longint];
    longint anchor = share_token_write + 1;
    longint total = 0;
    share_a_windows(s, nth, count);
    for (longint w = (from - anchor) / SHARE_WINDOW; w <= (to - anchor) / SHARE_WINDOW; w++) begin
      longint start = anchor + w * SHARE_WINDOW;
      longint stop = nth.exists(w) ? nth[w] + SHARE_TOKEN_SLACK : start + SHARE_WINDOW - 1;
      if (stop > start + SHARE_WINDOW - 1) stop = start + SHARE_WINDOW - 1;
      if (start < from) start = from;
      if (stop > to) stop = to;
      if (stop >= start) total += stop - start + 1;
    end
    return total;
  endfunction

  // A's windows inside [from, to] that reached N
  function void share_full_windows(int s, longint from, longint to, output int windows, output int full);
    longint nth[longint];
    int count[longint];
    longint anchor = share_token_write + 1;
    longint w_first = (from - anchor + SHARE_WINDOW - 1) / SHARE_WINDOW;
    longint w_last = (to - anchor + 1) / SHARE_WINDOW - 1;
    share_a_windows(s, nth, count);
    windows = (w_last >= w_first) ? int'(w_last - w_first + 1) : 0;
    full = 0;
    for (longint w = w_first; w <= w_last; w++) if (nth.exists(w)) full++;
  endfunction

  // in the formal build B has one way in four sets, so its two pages are
  // chosen with the same set for every line to keep the phases comparable
  function bit share_same_sets(addr_t x, addr_t y);
    for (int i = 0; i < 64; i++) if (cfg.set_of(x + addr_t'(64 * i)) != cfg.set_of(y + addr_t'(64 * i))) return 0;
    return 1;
  endfunction

  task t_pf_token_share();
    bit roomy = cfg.sets >= 64;
    int a_streams = roomy ? 4 : 1;
    int b_pages = roomy ? 4 : 1;
    int half = cfg.ways / 2;
    int pool = cfg.mshrs - cfg.mshr_rsv;
    bit [31:0] mask_low = (32'd1 << half) - 1;
    addr_t a_pages[int][$];
    addr_t control_pages[int][$];
    addr_t shared_pages[int][$];
    bit [31:0] a_issued_before[int];
    int control_hits[int];
    int control_issued[int];
    longint control_span[int];
    longint shared_from;
    longint shared_to;
    int refused = 0;
    int log_first;

    share_a = $urandom_range(cfg.parts - 1);
    share_b = (share_a + 1 + $urandom_range(cfg.parts - 2)) % cfg.parts;
    share_tokens = $urandom_range(2, 1);

    // B's stream covers the whole page where its ways hold it, and the reads
    // come back to back. With one way of four sets B looks four lines ahead
    // and leaves idle cycles for the fills.
    share_b_level = roomy ? 5 : 1;
    share_gap = roomy ? 0 : 48;

    env.set_memory(SHARE_MEM_LATENCY, SHARE_MEM_LATENCY, 100);
    env.set_backpressure(100, 100);
    env.model.pf_quiet = 1;
    env.model.log_allocs = 1;

    // disjoint ways, fixed levels, A short of tokens
    all_pf_fixed(0);
    env.part_write(share_a, PREG_WAYS, mask_low);
    env.part_write(share_b, PREG_WAYS, mask_low << half);
    pf_fixed(share_a, SHARE_A_LEVEL);
    pf_fixed(share_b, share_b_level);
    env.part_write(share_b, PREG_PF_TOKENS, {16'd64, 16'd64});
    env.part_write(share_a, PREG_PF_TOKENS, (32'(SHARE_WINDOW) << 16) | 32'(share_tokens));
    share_token_write = cycle;
    settle();

    for (int s = 0; s < cfg.slices; s++)
      if (roomy) begin
        for (int k = 0; k < a_streams; k++) a_pages[s].push_back(cfg.rand_line(s, 12) & ~48'hFFF);
        for (int k = 0; k < b_pages; k++) begin
          control_pages[s].push_back(cfg.rand_line(s, 13) & ~48'hFFF);
          shared_pages[s].push_back(cfg.rand_line(s, 14) & ~48'hFFF);
        end
      end else begin
        addr_t c = cfg.rand_line(s) & ~48'hFFF;
        addr_t x;
        addr_t y;
        do x = cfg.rand_line(s) & ~48'hFFF; while (x == c || !share_same_sets(c, x));
        do y = cfg.rand_line(s) & ~48'hFFF; while (y == c || y == x);
        control_pages[s].push_back(c);
        shared_pages[s].push_back(x);
        a_pages[s].push_back(y);
      end
    $display("pf_token_share: partition A %0d, PF_TOKENS N %0d P %0d, level %0d, %0d streams per slice", share_a,
             share_tokens, SHARE_WINDOW, SHARE_A_LEVEL, a_streams);
    $display("pf_token_share: partition B %0d, level %0d, %0d pages per run and slice, %0d idle cycles between reads",
             share_b, share_b_level, b_pages, share_gap);

    // B alone
    share_phase_b(control_pages, "control");
    for (int s = 0; s < cfg.slices; s++) begin
      control_hits[s] = share_hits[s];
      control_issued[s] = share_issued[s];
      control_span[s] = 0;
      foreach (share_last[s][k])
        if (share_last[s][k] - share_trigger[s][k] > control_span[s])
          control_span[s] = share_last[s][k] - share_trigger[s][k];
      // B's stream ahead of its reads
      if (control_issued[s] < b_pages * (63 - SHARE_MARGIN))
        env.error($sformatf("control: slice %0d PF_ISSUED %0d for %0d pages, so B's stream fell behind its reads", s,
                            control_issued[s], b_pages));
    end

    // A's streams, then windows for its lines to pile up
    for (int s = 0; s < cfg.slices; s++) cnt(s, share_a, CNT_PF_ISSUED, a_issued_before[s]);
    log_first = env.model.commit_log.size();
    env.model.log_commits = 1;
    for (int s = 0; s < cfg.slices; s++)
      foreach (a_pages[s][k]) begin
        fl_burst r = env.read(a_pages[s][k], 0, 6, INCR, 12'h5F0, share_a);
        r.expect_resp = OKAY;
        env.wait_done(r);
      end
    env.tick(SHARE_WARM_WINDOWS * SHARE_WINDOW);

    shared_from = cycle;
    share_phase_b(shared_pages, "shared");
    shared_to = cycle;
    env.model.log_commits = 0;
    for (int j = log_first; j < env.model.commit_log.size(); j++)
      if (env.model.commit_log[j].src == MSRC_PREFETCH && env.model.commit_log[j].out == MOUT_REFUSE &&
          env.model.commit_log[j].part == share_a)
        refused++;
    env.model.commit_log.delete();
    $display("pf_token_share: %0d probes of A sent back at commit up to the end of B's run beside it", refused);

    for (int s = 0; s < cfg.slices; s++) begin
      int windows;
      int full;
      bit [31:0] a_issued_after;

      // A had lines waiting for tokens
      cnt(s, share_a, CNT_PF_ISSUED, a_issued_after);
      share_full_windows(s, shared_from, shared_to, windows, full);
      $display("pf_token_share: slice %0d, A spent its N in %0d of %0d windows of B's run beside it, %0d of %0d lines issued",
               s, full, windows, a_issued_after - a_issued_before[s], 63 * a_pages[s].size());
      if (windows == 0) env.error($sformatf("slice %0d: B's shared phase holds no whole window of A", s));
      else if (2 * full < windows)
        env.error($sformatf("slice %0d: A spent its %0d tokens in only %0d of %0d windows, so few of its lines waited", s,
                            share_tokens, full, windows));
      if (a_issued_after - a_issued_before[s] >= 63 * a_pages[s].size())
        env.error($sformatf("slice %0d: A's streams ran out of lines before B's shared phase ended", s));

      // B's counts within the race margin
      if (share_issued[s] < control_issued[s] - b_pages * SHARE_MARGIN)
        env.error($sformatf("slice %0d: B's PF_ISSUED %0d beside A, %0d alone, margin %0d", s, share_issued[s],
                            control_issued[s], b_pages * SHARE_MARGIN));
      if (share_hits[s] < control_hits[s] - b_pages * SHARE_MARGIN)
        env.error($sformatf("slice %0d: B's hits %0d beside A, %0d alone, margin %0d", s, share_hits[s],
                            control_hits[s], b_pages * SHARE_MARGIN));

      // B's stream pauses only for its own tokens and for the MSHR reservation.
      // A's fills return well inside a window, so A holds at most N of the
      // pool's MSHRS - MSHR_RSV at once. That stretches a stream bound by the
      // pool by pool / (pool - N) and one more fill. While A holds a token its
      // streams take turns with B's, which costs B at most those cycles.
      foreach (share_last[s][k]) begin
        longint span = share_last[s][k] - share_trigger[s][k];
        longint shared_tokens = share_token_cycles(s, share_trigger[s][k], share_last[s][k]);
        longint bound = (control_span[s] * pool + pool - share_tokens - 1) / (pool - share_tokens) +
            2 * SHARE_MEM_LATENCY + shared_tokens;
        $display("pf_token_share: slice %0d page 0x%0h, B's stream %0d cycles beside A, bound %0d, alone %0d, A's tokens %0d",
                 s, shared_pages[s][k] >> 12, span, bound, control_span[s], shared_tokens);
        if (span > bound)
          env.error($sformatf("slice %0d page 0x%0h: B's stream took %0d cycles beside A, %0d alone, bound %0d", s,
                              shared_pages[s][k] >> 12, span, control_span[s], bound));
      end
    end

    // A's streams finish at the default tokens
    env.part_write(share_a, PREG_PF_TOKENS, {16'd64, 16'd64});
    env.wait_commits_quiet();
  endtask
