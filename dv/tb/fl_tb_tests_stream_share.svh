  // streams of A and B, occasional reads of C
  localparam int SHARE_WARM_PAGES = 8;
  localparam int SHARE_OCCASIONAL_PAGES = 2;
  localparam int SHARE_MISS_EVERY = 8;
  localparam int SHARE_STREAM_IDS = 16;
  localparam int SHARE_OCCASIONAL_IDS = 2;
  localparam int SHARE_OCCASIONAL_GAP = 16;
  localparam int SHARE_OCCASIONAL_OPEN = 4;
  localparam int SHARE_RAMP = 500;
  localparam int SHARE_STAGGER = 200;
  localparam int SHARE_CYCLES = 4000;
  localparam int SHARE_ALONE_CYCLES = 2000;
  localparam int SHARE_LOW = 40;
  localparam int SHARE_HIGH = 60;
  localparam int SHARE_REGION = 40;

  // grant bound of a read next in line for its pipe plus one miss, a watchdog on every read burst from its
  // AR handshake to its last R beat
  localparam int SHARE_READ_BOUND = 2250;

  localparam int SHARE_A = 0;
  localparam int SHARE_B = 1;
  localparam int SHARE_C = 2;
  localparam int SHARE_ROLES = 3;

  int share_part[SHARE_ROLES];
  int share_reads[SHARE_ROLES];
  int share_lines;
  bit share_stop;
  int share_senders;
  bit share_measure;
  bit share_page_used[addr_t];
  addr_t share_warm[int][$];
  addr_t share_fresh[int];
  int share_position[int];
  int share_count[int];
  int share_held[int];
  int share_id_most[int];
  fl_burst share_sent[int][$];
  bit share_sent_warm[int][$];

  function int share_key(int s, int role);
    return s * SHARE_ROLES + role;
  endfunction

  function string share_name(int role);
    return (role == SHARE_A) ? "A" : (role == SHARE_B) ? "B" : "C";
  endfunction

  function bit [11:0] share_id(int role);
    int ids = (role == SHARE_C) ? SHARE_OCCASIONAL_IDS : SHARE_STREAM_IDS;
    return 12'h700 + 12'(32 * role) + 12'($urandom_range(ids - 1));
  endfunction

  function addr_t share_new_page(int s, int role);
    addr_t page;
    do page = cfg.rand_line(s, SHARE_REGION + role) & ~addr_t'('hFFF); while (share_page_used.exists(page >> 12));
    share_page_used[page >> 12] = 1;
    return page;
  endfunction

  // each warm page in a 64-set block of its own, so that a partition's warm lines take one way of a set
  function void share_pick_warm(int s, int role, int pages);
    int key = share_key(s, role);
    bit block_used[int];
    share_warm[key] = {};
    while (share_warm[key].size() < pages) begin
      addr_t page = share_new_page(s, role);
      int block = cfg.set_of(page) / 64;
      if (block_used.exists(block) && block_used.num() < cfg.sets / 64) continue;
      block_used[block] = 1;
      share_warm[key].push_back(page);
    end
  endfunction

  function addr_t share_fresh_line(int key, int s, int role, int lines);
    addr_t a = share_fresh[key];
    share_fresh[key] += addr_t'(64 * lines);
    if (share_fresh[key][11:0] == 0) share_fresh[key] = share_new_page(s, role);
    return a;
  endfunction

  // The reads of one ID that are open together are always of different lines, so an R that leaves AR
  // order within an ID carries another line and fails the model's data check.
  function addr_t share_stream_next(int s, int role);
    int key = share_key(s, role);
    addr_t a;
    share_count[key]++;
    if (share_count[key] % SHARE_MISS_EVERY == 0) return share_fresh_line(key, s, role, share_lines);
    a = share_warm[key][share_position[key] / 64] + addr_t'(64 * (share_position[key] % 64));
    share_position[key] = (share_position[key] + share_lines) % (64 * share_warm[key].size());
    return a;
  endfunction

  // A stream keeps two ARs waiting, because the master presents the next AR in the cycle of a handshake
  // only when it is already queued. Its line requests count from the send to the end of their burst.
  task automatic share_stream(int s, int role, int delay);
    int key = share_key(s, role);
    fl_burst open[$];
    share_senders++;
    env.tick(delay);
    while (!share_stop) begin
      int lines = 0;
      int waiting = 0;
      int per_id[SHARE_STREAM_IDS];
      for (int i = open.size() - 1; i >= 0; i--)
        if (open[i].done || open[i].aborted) open.delete(i);
      foreach (per_id[k]) per_id[k] = 0;
      foreach (open[i]) begin
        lines += open[i].nreq();
        if (open[i].tag < 0) waiting++;
        else per_id[open[i].id % SHARE_STREAM_IDS]++;
      end
      foreach (per_id[k]) if (per_id[k] > share_id_most[key]) share_id_most[key] = per_id[k];

      if (lines + share_lines > share_reads[role]) begin
        if (share_measure) share_held[key]++;
      end else if (waiting < 2) begin
        fl_burst r = env.read(share_stream_next(s, role), share_lines - 1, 6, INCR, share_id(role),
                              share_part[role]);
        r.expect_resp = OKAY;
        open.push_back(r);
        share_sent[key].push_back(r);
      end
      env.tick();
    end
    share_senders--;
  endtask

  // C reads a warm line that it has not open or, one time in four, a fresh line, and its reads overtake
  // the queued ARs of the streams
  task automatic share_occasional(int s);
    int key = share_key(s, SHARE_C);
    fl_burst open[$];
    share_senders++;
    while (!share_stop) begin
      for (int i = open.size() - 1; i >= 0; i--)
        if (open[i].done || open[i].aborted) open.delete(i);

      if ($urandom_range(SHARE_OCCASIONAL_GAP - 1) == 0 && open.size() < SHARE_OCCASIONAL_OPEN) begin
        bit warm = $urandom_range(3) != 0;
        bit busy;
        addr_t a;
        fl_burst r;
        if (warm)
          do begin
            a = share_warm[key][$urandom_range(share_warm[key].size() - 1)] + addr_t'(64 * $urandom_range(63));
            busy = 0;
            foreach (open[i]) if (open[i].addr == a) busy = 1;
          end while (busy);
        else a = share_fresh_line(key, s, SHARE_C, 1);
        r = new(0, a, 0, 6, INCR, share_id(SHARE_C), 4'(share_part[SHARE_C]));
        env.route(r);
        r.expect_resp = OKAY;
        env.mst[r.slice].push_ahead(r);
        open.push_back(r);
        share_sent[key].push_back(r);
        share_sent_warm[key].push_back(warm);
      end
      env.tick();
    end
    share_senders--;
  endtask

  // every partition reads its warm pages once in 4-line bursts, within its READS
  task share_warm_up();
    int next[int];
    fl_burst open[int][$];
    bit busy = 1;
    for (int s = 0; s < cfg.slices; s++)
      for (int role = 0; role < SHARE_ROLES; role++) begin
        next[share_key(s, role)] = 0;
        open[share_key(s, role)] = {};
      end

    while (busy) begin
      busy = 0;
      for (int s = 0; s < cfg.slices; s++)
        for (int role = 0; role < SHARE_ROLES; role++) begin
          int key = share_key(s, role);
          int total = 64 * share_warm[key].size();
          for (int i = open[key].size() - 1; i >= 0; i--)
            if (open[key][i].done || open[key][i].aborted) open[key].delete(i);
          if (4 * (open[key].size() + 1) <= share_reads[role] && next[key] < total) begin
            fl_burst r = env.read(share_warm[key][next[key] / 64] + addr_t'(64 * (next[key] % 64)), 3, 6, INCR,
                                  share_id(role), share_part[role]);
            r.expect_resp = OKAY;
            open[key].push_back(r);
            next[key] += 4;
          end
          if (open[key].size() > 0 || next[key] < total) busy = 1;
        end
      env.tick();
    end
    env.drain();
  endtask

  // one phase: C alone, or A and B beside C, ramped up before a measured window
  task share_phase(string label, bit streams, int lines, int cycles, output real occasional_latency,
                   output real head_latency);
    longint hits[int];
    longint misses[int];
    longint t0;
    longint t1;
    longint slowest = 0;
    longint occasional_sum = 0;
    longint warm_sum = 0;
    longint head_sum = 0;
    int occasional_reads = 0;
    int warm_reads = 0;
    int head_reads = 0;
    int late = 0;

    share_lines = lines;
    for (int s = 0; s < cfg.slices; s++)
      for (int role = 0; role < SHARE_ROLES; role++) begin
        int key = share_key(s, role);
        share_sent[key] = {};
        share_sent_warm[key] = {};
        share_held[key] = 0;
        share_id_most[key] = 0;
        share_count[key] = 0;
        share_position[key] = 0;
        share_fresh[key] = share_new_page(s, role);
        hits[key] = env.model.counter(s, share_part[role], CNT_HIT);
        misses[key] = env.model.counter(s, share_part[role], CNT_MISS);
      end

    share_stop = 0;
    share_measure = 0;
    for (int s = 0; s < cfg.slices; s++) begin
      automatic int k = s;
      fork
        share_occasional(k);
      join_none
      if (streams)
        fork
          share_stream(k, SHARE_A, 0);
          share_stream(k, SHARE_B, SHARE_STAGGER);
        join_none
    end
    env.tick(SHARE_RAMP);
    t0 = cycle;
    share_measure = 1;
    env.tick(cycles);
    t1 = cycle;
    share_measure = 0;

    // the senders leave before the drain, which ends at once when nothing is open
    share_stop = 1;
    while (share_senders > 0) env.tick();
    env.drain(100000);

    // every read answered within the bound
    for (int s = 0; s < cfg.slices; s++)
      for (int role = 0; role < SHARE_ROLES; role++)
        for (int i = 0; i < share_sent[share_key(s, role)].size(); i++) begin
          fl_burst b = share_sent[share_key(s, role)][i];
          if (!b.done) continue;
          if (b.t_done - b.t_addr > slowest) slowest = b.t_done - b.t_addr;
          if (b.t_done - b.t_addr > SHARE_READ_BOUND) begin
            late++;
            if (late <= 10)
              env.error($sformatf("stream_share, %s: read of partition %0d (%s) answered %0d cycles after its AR in cycle %0d, bound %0d, %s",
                                  label, share_part[role], share_name(role), b.t_done - b.t_addr, b.t_addr,
                                  SHARE_READ_BOUND, b.describe()));
          end
        end

    // shares of the R lines of A and B in the window
    if (streams)
      for (int s = 0; s < cfg.slices; s++) begin
        int served[2] = '{0, 0};
        real share[2];
        for (int role = SHARE_A; role <= SHARE_B; role++) begin
          int key = share_key(s, role);
          for (int i = 0; i < share_sent[key].size(); i++) begin
            fl_burst b = share_sent[key][i];
            foreach (b.t_req_done[r]) if (b.t_req_done[r] >= t0 && b.t_req_done[r] < t1) served[role]++;
          end
        end
        for (int role = SHARE_A; role <= SHARE_B; role++) begin
          int key = share_key(s, role);
          share[role] = 100.0 * real'(served[role]) / real'(served[0] + served[1] > 0 ? served[0] + served[1] : 1);
          $display("stream_share: %s, slice %0d partition %0d (%s) %0d R lines in %0d cycles, %.1f%% of the two, target %0d%% to %0d%%",
                   label, s, share_part[role], share_name(role), served[role], t1 - t0, share[role], SHARE_LOW,
                   SHARE_HIGH);
          $display("stream_share: %s, slice %0d partition %0d (%s) %0d hits and %0d misses, at its READS of %0d in %0d of the cycles, at most %0d reads of one ID open",
                   label, s, share_part[role], share_name(role),
                   env.model.counter(s, share_part[role], CNT_HIT) - hits[key],
                   env.model.counter(s, share_part[role], CNT_MISS) - misses[key], share_reads[role], share_held[key],
                   share_id_most[key]);
          if (share[role] < SHARE_LOW || share[role] > SHARE_HIGH)
            env.error($sformatf("stream_share, %s: slice %0d partition %0d (%s) took %.1f%% of the R lines of the two streams (%0d of %0d) from cycle %0d to %0d, target %0d%% to %0d%%",
                                label, s, share_part[role], share_name(role), share[role], served[role],
                                served[0] + served[1], t0, t1, SHARE_LOW, SHARE_HIGH));
          if (env.model.counter(s, share_part[role], CNT_HIT) == hits[key] ||
              env.model.counter(s, share_part[role], CNT_MISS) == misses[key] || share_id_most[key] < 2)
            env.error($sformatf("stream_share, %s: slice %0d partition %0d (%s) not reached, it needs hits, misses and two reads of one ID open",
                                label, s, share_part[role], share_name(role)));
          if (lines > 1 && share_held[key] == 0)
            env.error($sformatf("stream_share, %s: slice %0d partition %0d (%s) not reached, it was never at its READS",
                                label, s, share_part[role], share_name(role)));
        end
        $display("stream_share: %s, slice %0d the two streams took %.3f R lines per cycle", label, s,
                 real'(served[0] + served[1]) / real'(t1 - t0));
      end

    // latency of C, AR handshake to first R beat
    for (int s = 0; s < cfg.slices; s++) begin
      int key = share_key(s, SHARE_C);
      for (int i = 0; i < share_sent[key].size(); i++) begin
        fl_burst b = share_sent[key][i];
        if (!b.done) continue;
        occasional_sum += b.t_first - b.t_addr;
        occasional_reads++;
        if (share_sent_warm[key][i]) begin
          bit behind = 0;
          warm_sum += b.t_first - b.t_addr;
          warm_reads++;
          for (int j = 0; j < i; j++)
            if (share_sent[key][j].id == b.id && share_sent[key][j].t_done >= b.t_addr) behind = 1;
          if (!behind) begin
            head_sum += b.t_first - b.t_addr;
            head_reads++;
          end
        end
      end
    end
    if (occasional_reads == 0) env.error($sformatf("stream_share, %s: no read of partition %0d (C) answered", label,
                                                   share_part[SHARE_C]));
    occasional_latency = real'(occasional_sum) / real'(occasional_reads > 0 ? occasional_reads : 1);
    head_latency = real'(head_sum) / real'(head_reads > 0 ? head_reads : 1);
    $display("stream_share: %s, partition %0d (C) mean latency %.2f cycles over %0d reads, %.2f over its %0d reads of warm lines, %.2f over the %0d of them with no older read of their ID open",
             label, share_part[SHARE_C], occasional_latency, occasional_reads,
             real'(warm_sum) / real'(warm_reads > 0 ? warm_reads : 1), warm_reads,
             head_latency, head_reads);
    $display("stream_share: %s, slowest read %0d cycles from AR to last R beat, bound %0d, %0d over it", label, slowest,
             SHARE_READ_BOUND, late);
  endtask

  task t_stream_share();
    int parts[$];
    int stream_ways = cfg.ways * 3 / 8;
    int occasional_mshrs = cfg.mshrs / 6;
    int stream_mshrs = (cfg.mshrs - occasional_mshrs) / 2;
    bit [31:0] stream_mask = (32'h1 << stream_ways) - 1;
    real alone[2];
    real single[2];
    real bursts[2];
    if (cfg.parts < SHARE_ROLES) begin
      env.error($sformatf("stream_share needs %0d partitions, the build has %0d", SHARE_ROLES, cfg.parts));
      return;
    end
    for (int p = 0; p < cfg.parts; p++) parts.push_back(p);
    parts.shuffle();
    foreach (share_part[role]) share_part[role] = parts[role];
    share_reads[SHARE_A] = cfg.robs * 3 / 8;
    share_reads[SHARE_B] = cfg.robs * 3 / 8;
    share_reads[SHARE_C] = cfg.robs / 8;

    // A and B alike, C in the ways left
    env.part_write(share_part[SHARE_A], PREG_WAYS, stream_mask);
    env.part_write(share_part[SHARE_B], PREG_WAYS, stream_mask << stream_ways);
    env.part_write(share_part[SHARE_C], PREG_WAYS,
                   ((32'h1 << cfg.ways) - 1) & ~(stream_mask | (stream_mask << stream_ways)));
    env.part_write(share_part[SHARE_A], PREG_MSHR_MAX, stream_mshrs);
    env.part_write(share_part[SHARE_B], PREG_MSHR_MAX, stream_mshrs);
    env.part_write(share_part[SHARE_C], PREG_MSHR_MAX, occasional_mshrs);
    for (int role = 0; role < SHARE_ROLES; role++) begin
      env.part_write(share_part[role], PREG_WB_MAX, cfg.wbbs / 4);
      env.part_write(share_part[role], PREG_ENTRIES, (32'(cfg.wdbs / 4) << 16) | 32'(share_reads[role]));
    end
    all_pf_fixed(0);
    settle();

    env.set_memory(60, 140, 100, 1);
    env.set_backpressure(100, 100);
    foreach (env.mst[s]) env.mst[s].max_rd = cfg.robs;
    share_page_used.delete();
    for (int s = 0; s < cfg.slices; s++) begin
      share_pick_warm(s, SHARE_A, SHARE_WARM_PAGES);
      share_pick_warm(s, SHARE_B, SHARE_WARM_PAGES);
      share_pick_warm(s, SHARE_C, SHARE_OCCASIONAL_PAGES);
    end
    env.note($sformatf("stream_share: A (partition %0d) and B (partition %0d) stream with READS %0d and MSHR_MAX %0d each in %0d ways, C (partition %0d) reads now and then with READS %0d and MSHR_MAX %0d",
                       share_part[SHARE_A], share_part[SHARE_B], share_reads[SHARE_A], stream_mshrs, stream_ways,
                       share_part[SHARE_C], share_reads[SHARE_C], occasional_mshrs));
    share_warm_up();

    share_phase("C alone", 0, 1, SHARE_ALONE_CYCLES, alone[0], alone[1]);
    share_phase("single-line reads", 1, 1, SHARE_CYCLES, single[0], single[1]);
    share_phase("4-line bursts", 1, 4, SHARE_CYCLES, bursts[0], bursts[1]);
    foreach (alone[k]) begin
      string reads = "all its reads";
      if (k > 0) reads = "its warm reads with no older read of their ID open";
      $display("stream_share: partition %0d (C) mean latency of %s %.2f cycles alone, %.2f beside single-line streams (%s), %.2f beside 4-line bursts (%s)",
               share_part[SHARE_C], reads, alone[k], single[k], share_rise(single[k], alone[k]), bursts[k],
               share_rise(bursts[k], alone[k]));
    end
  endtask

  function string share_rise(real value, real base);
    if (value >= base) return $sformatf("+%.1f%%", 100.0 * (value / base - 1.0));
    return $sformatf("%.1f%%", 100.0 * (value / base - 1.0));
  endfunction
