// error injection is not part of the ports; a bound helper that knows the
// arrays registers one of these, and tests that need it fail without it
virtual class fl_err_injector;
  // the injector tells the model itself, one cycle after the flip landed
  bit tell_model;
  pure virtual function bit tag_error(int slice, int set, int way, int bits);
  pure virtual function bit data_error(int slice, bit [47:0] line_addr, int word, int bits);
  pure virtual function bit idle();
  pure virtual function bit rstate_error(int slice, int set);
  // cycles at which the tag pipes of the slice took scrub steps since the last call
  pure virtual function void take_scrub_steps(int slice, output longint cycles[$]);
endclass

fl_err_injector err_injector;

class fl_tests;
  fl_env env;
  fl_build cfg;
  int build;
  string name;

  function new(int build);
    this.build = build;
  endfunction

  function longint default_cycles(string t);
    case (t)
      "random_traffic", "reset_mid_traffic", "random_init": return 400000;
      "perf_miss_random", "perf_stream", "perf_isolation", "review_r9", "review_r10": return 300000;
      "prefetch_stream", "way_masks": return 600000;
      "throttle", "maintenance": return 400000;
      // twice the budget in the formal build, whose four MSHRs stretched a run to 1.11 million cycles at seed 12
      "random_config_a", "random_config_b", "random_config_c", "random_config_errors", "random_config_large":
      return (build == 2) ? 2000000 : 1000000;
      "reset_all_work": return 400000;
      "scrub_errors": return 1500000;
      "scrub_walk_progress": return 800000;
      "line_collisions", "line_collisions_deep": return 2000000;
      "pf_token_share", "probe_release_drop": return 400000;
      "mshr_max_one_probe", "token_one_window", "fill_merge_sweep": return 400000;
      "same_line_masters": return 600000;
      "quota_wait_isolation": return 600000;
      default: return 200000;
    endcase
  endfunction

  task main();
    longint mc;
    int seed;
    if (!$value$plusargs("TEST=%s", name)) name = "smoke";
    test_name = name;

    // tests that share a body draw their own sequence from the seed
    if (seed_offset(name) != 0) begin
      if (!$value$plusargs("seed=%d", seed)) seed = 1;
      process::self().srandom(seed + seed_offset(name));
    end
    max_cycles = default_cycles(name);
    if ($value$plusargs("max_cycles=%d", mc)) max_cycles = mc;
    env = new(build);
    cfg = env.cfg;
    $display("test %s, build %0d, %0d slices, watchdog %0d cycles, first draw 0x%08h", name, build, cfg.slices,
             max_cycles, $urandom);
    hash_selfcheck();
    env.start();
    env.reset_dut($urandom_range(24, 3));
    if (name != "reset_mid_traffic") env.wait_init();
    case (name)
      "smoke": t_smoke();
      "bursts": t_bursts();
      "misroute": t_misroute();
      "random_traffic": t_random(4000);
      "reset_mid_traffic": t_reset_mid_traffic();
      "random_init": t_random(1500);
      "mem_errors": t_mem_errors();
      "registers": t_registers();
      "registers_directed": t_registers_directed();
      "registers_back_to_back": t_registers_back_to_back();
      "review_r1": t_r1();
      "review_r2": t_r2();
      "review_r3": t_r3();
      "review_r4": t_r4();
      "review_r5": t_r5();
      "review_r6": t_r6();
      "review_r7": t_r7();
      "review_r8": t_r8();
      "review_r9": t_r9();
      "review_r10": t_isolation(1);
      "review_s1": t_s1();
      "review_s2": t_s2();
      "review_s3": t_s3();
      "review_s4": t_s4();
      "review_s5": t_s5();
      "review_s6": t_s6();
      "review_p1": t_p1();
      "review_p2": t_p2();
      "review_p3": t_p3();
      "perf_hit_throughput": t_perf_hit_throughput();
      "perf_hit_latency": t_perf_hit_latency();
      "perf_miss_random": t_perf_miss_random();
      "perf_stream": t_perf_stream();
      "perf_isolation": t_isolation(0);
      "prefetch_stream": t_prefetch_stream();
      "way_masks": t_way_masks();
      "throttle": t_throttle();
      "maintenance": t_maintenance();
      "ce_writeback": t_ce_writeback();
      "wbb_forward": t_wbb_forward();
      "random_config_a", "random_config_b", "random_config_c", "random_config_large": t_random_config(0);
      "random_config_errors": t_random_config(1);
      "fill_victim_merge": t_fill_victim_merge();
      "range_prefetch_race": t_range_prefetch_race();
      "retained_poison": t_retained_poison();
      "scrub_errors": t_scrub_errors();
      "rstate_errors": t_rstate_errors();
      "poison_takeover": t_poison_takeover();
      "scrub_walk_progress": t_scrub_walk_progress();
      "reset_all_work": t_reset_all_work();
      "line_collisions": t_line_collisions();
      "line_collisions_deep": begin
        lc_deep = 1;
        t_line_collisions();
      end
      "held_entry_write": t_held_entry_write();
      "quota_wait": t_quota_wait();
      "pf_token_share": t_pf_token_share();
      "wb_quota_wait": t_wb_quota_wait();
      "quota_wait_share": t_quota_wait_share(0);
      "quota_wait_isolation": t_quota_wait_share(1);
      "pfe_dup_sent": t_pfe_dup_sent();
      "probe_release_drop": t_probe_release_drop();
      "read_grant_probe": t_read_grant_probe();
      "mshr_max_one_probe": t_mshr_max_one_probe();
      "token_one_window": t_token_one_window();
      "fill_merge_sweep": t_fill_merge_sweep();
      "same_line_masters": t_same_line_masters();
      "quota_one_isolation": t_quota_one_isolation();
      "wake_wbb_gap": t_wake_wbb_gap();
      "hold_wait_pair": t_hold_wait_pair();
      "held_write_lower": t_held_write_lower();
      "pf_token_drop": t_pf_token_drop();
      "quota_hot": t_quota_hot(40000);
      "held_promise_lower": t_held_promise_lower();
      "slave_rules": t_slave_rules();
      "stream_share": t_stream_share();
      default: env.error($sformatf("unknown test %s", name));
    endcase
    env.finish();
  endtask

  function int seed_offset(string t);
    case (t)
      "random_config_a": return 1000;
      "random_config_b": return 2000;
      "random_config_c": return 3000;
      "random_config_errors": return 4000;
      "random_config_large": return 5000;
      default: return 0;
    endcase
  endfunction

  // the examples of the specification
  function void hash_selfcheck();
    fl_build big = new(0);
    if (big.slice_of(48'h1234_5678_9AC0) != 1) env.error("slice hash disagrees with the specification example");
    if (big.set_of(48'h1234_5678_9AC0) != 'h236) env.error("set hash disagrees with the specification example");
  endfunction

  function bit [11:0] rand_id(int range = 4096);
    return 12'($urandom_range(range - 1));
  endfunction

  task cnt(int s, int p, bit [15:0] offset, output bit [31:0] value);
    env.apb.rd(cnt_reg(s, p, offset), value);
  endtask

  // partition setup helpers
  task pf_fixed(int p, int level);
    env.part_write(p, PREG_PF, 32'h1 | (32'(level) << 4));
  endtask

  task all_pf_fixed(int level);
    for (int p = 0; p < cfg.parts; p++) pf_fixed(p, level);
  endtask

  task settle();
    env.tick(8);
  endtask

  // single read/write per slice
  task t_smoke();
    fl_burst b[$];
    for (int s = 0; s < cfg.slices; s++) begin
      addr_t a = cfg.rand_line(s);
      addr_t c = cfg.rand_line(s);
      fl_burst w;
      fl_burst r;
      w = env.write(a, 0, 6, INCR, rand_id(), 0);
      w.expect_resp = OKAY;
      env.wait_done(w);
      r = env.read(a, 0, 6, INCR, rand_id(), 0);
      r.expect_resp = OKAY;
      env.wait_done(r);
      r = env.read(c, 0, 6, INCR, rand_id(), 0);
      r.expect_resp = OKAY;
      env.wait_done(r);
      w = env.write(c, 0, 6, INCR, rand_id(), 0);
      w.wstrb[0] = 64'h0000_FFFF_0000_00F0;
      w.compute();
      env.wait_done(w);
      r = env.read(c, 0, 6, INCR, rand_id(), 0);
      env.wait_done(r);
    end
    env.drain();
  endtask

  // every WRAP and INCR length with narrow and full sizes; writes drain
  // before the reads of the same bytes, so every read has one answer
  fl_burst later[$];

  function void read_later(addr_t a, int len, int size, int kind, int part);
    fl_burst r = new(0, a, len, size, kind, rand_id(16), 4'(part));
    r.expect_resp = OKAY;
    later.push_back(r);
  endfunction

  task t_bursts();
    int sizes[] = '{6, 5, 4, 3, 2, 1, 0};
    int lens[] = '{1, 3, 7, 15};
    env.set_backpressure(70, 70);
    env.set_memory(10, 60, 80);
    later.delete();
    for (int s = 0; s < cfg.slices; s++) begin
      foreach (lens[li])
        foreach (sizes[si]) begin
          for (int kind = INCR; kind <= WRAP; kind++) begin
            addr_t page = cfg.rand_line(s) & ~48'hFFF;
            int nb = 1 << sizes[si];
            int total = nb * (lens[li] + 1);
            int part = $urandom_range(cfg.parts - 1);
            addr_t a;
            fl_burst w;
            if (kind == WRAP) a = page + addr_t'($urandom_range(4095 / nb) * nb);
            else a = page + addr_t'(($urandom_range(4096 - total) / nb) * nb);
            w = env.burst_full(1, a, lens[li], sizes[si], kind, rand_id(16), part);
            w.expect_resp = OKAY;
            read_later(a, lens[li], sizes[si], kind, part);
          end
        end

      // unaligned INCR starts and long INCR bursts
      repeat (16) begin
        int sz = $urandom_range(6);
        int nb = 1 << sz;
        int len = $urandom_range(31);
        addr_t a = (cfg.rand_line(s) & ~48'hFFF) + addr_t'($urandom_range(4095 - nb * (len + 1)));
        fl_burst w = env.write(a, len, sz, INCR, rand_id(16), 0);
        w.expect_resp = OKAY;
        read_later(a, len, sz, INCR, 0);
      end
      begin
        addr_t a = cfg.rand_line(s) & ~48'hFFF;
        void'(env.write(a, 63, 6, INCR, rand_id(16), 1));
        read_later(a, 63, 6, INCR, 1);
        read_later(a, 255, 4, INCR, 1);
      end

      // R5 case: four 32-byte beats at 0x20 make three line requests
      begin
        addr_t a = (cfg.rand_line(s) & ~48'hFFF) | 48'h20;
        fl_burst w = env.burst_full(1, a, 3, 5, WRAP, 12'h5, 0);
        if (w.nreq() != 3) env.error("testbench split of the 0x20 WRAP is not three line requests");
        read_later(a, 3, 5, WRAP, 0);
      end

      // unsupported bursts
      begin
        addr_t a = cfg.rand_line(s);
        void'(env.read(a, 3, 6, FIXED, rand_id(), 0));
        void'(env.write(a, 3, 6, FIXED, rand_id(), 0));
        void'(env.read(a, 1, 6, 3, rand_id(), 0));
        void'(env.write(a, 0, 7, INCR, rand_id(), 0));
        void'(env.read(a, 2, 6, WRAP, rand_id(), 0));
        void'(env.read(a | 48'h4, 3, 3, WRAP, rand_id(), 0));
        void'(env.read((a & ~48'hFFF) | 48'hFC0, 1, 6, INCR, rand_id(), 0));
        void'(env.write((a & ~48'hFFF) | 48'hFF0, 3, 3, INCR, rand_id(), 0));
      end

      // exclusive accesses are normal and answered OKAY
      begin
        addr_t a = cfg.rand_line(s);
        fl_burst r = new(0, a, 0, 6, INCR, rand_id(), 0);
        fl_burst w = new(1, a, 0, 6, INCR, rand_id(), 0);
        r.lock = 1;
        w.lock = 1;
        r.expect_resp = OKAY;
        w.expect_resp = OKAY;
        env.send(w);
        env.wait_done(w);
        env.send(r);
      end
    end
    env.drain(200000);
    foreach (later[i]) env.send(later[i]);
    env.drain(200000);
`ifdef FL_NETLIST
    netlist_reached(0);
`endif
  endtask

  // misrouted bursts answer DECERR and leave the cache alone
  task t_misroute();
    bit [31:0] miss_before[int];
    int home_reads[int];
    bit [31:0] after;
    bit [31:0] status;
    if (cfg.slices < 2) begin
      env.error("misroute needs a build with two or more slices");
      return;
    end
    for (int s = 0; s < cfg.slices; s++) begin
      cnt(s, 0, CNT_MISS, miss_before[s]);
      home_reads[s] = 0;
    end
    for (int s = 0; s < cfg.slices; s++) begin
      int other = (s + 1 + $urandom_range(cfg.slices - 2)) % cfg.slices;
      addr_t a = cfg.rand_line(other);
      fl_burst w = new(1, a, $urandom_range(3), 6, INCR, rand_id(), 0);
      fl_burst r;
      env.send(w, s);
      env.wait_done(w);
      r = new(0, a, 7, 3, WRAP, rand_id(), 0);
      env.send(r, s);
      env.wait_done(r);
      // the home slice must still see memory data
      r = env.read(a, 0, 6, INCR, rand_id(), 0);
      r.expect_resp = OKAY;
      env.wait_done(r);
      home_reads[other]++;
    end
    env.drain();
    // only the reads at home count, one miss each
    for (int s = 0; s < cfg.slices; s++) begin
      cnt(s, 0, CNT_MISS, after);
      if (after != miss_before[s] + home_reads[s])
        env.error($sformatf("slice %0d: MISS counter moved by %0d, expected %0d", s, after - miss_before[s],
                            home_reads[s]));
    end
    env.apb.rd(REG_INT_STATUS, status);
    if (!status[6]) env.error("INT_STATUS.MISROUTE not set after misrouted bursts");
  endtask

  // line pools for random traffic
  addr_t conflict_lines[int][$];
  addr_t pages[int][$];

  function void make_pools(int region);
    conflict_lines.delete();
    pages.delete();
    for (int s = 0; s < cfg.slices; s++) begin
      for (int k = 0; k < 12; k++) begin
        int st = $urandom_range(cfg.sets - 1);
        for (int w = 0; w < cfg.ways + 4; w++) conflict_lines[s].push_back(cfg.line_in_set(s, st, region));
      end
      for (int k = 0; k < 8; k++) pages[s].push_back(cfg.rand_line(s, region) & ~48'hFFF);
    end
  endfunction

  function fl_burst random_burst(int s, int parts_used);
    int kind = $urandom_range(99);
    bit write = $urandom_range(1);
    fl_burst b;
    int part = $urandom_range(parts_used - 1);
    bit [11:0] id = ($urandom_range(3) == 0) ? rand_id() : rand_id(8);
    if (kind < 50) begin
      addr_t a = conflict_lines[s][$urandom_range(conflict_lines[s].size() - 1)];
      b = new(write, a, 0, 6, INCR, id, 4'(part));
      if (write && $urandom_range(1)) b.wstrb[0] = {$urandom, $urandom};
    end else begin
      addr_t page = pages[s][$urandom_range(pages[s].size() - 1)];
      int sz = ($urandom_range(2) == 0) ? $urandom_range(5) : 6;
      int nb = 1 << sz;
      int len;
      addr_t a;
      int bt = ($urandom_range(3) == 0) ? WRAP : INCR;
      if (bt == WRAP) begin
        int lens[] = '{1, 3, 7, 15};
        len = lens[$urandom_range(3)];
        a = page + addr_t'($urandom_range(4095 / nb) * nb);
      end else begin
        len = $urandom_range(sz == 6 ? 15 : 31);
        a = page + addr_t'($urandom_range(4096 - nb * (len + 1)) & ~(nb - 1));
      end
      b = new(write, a, len, sz, bt, id, 4'(part));
      if (write && $urandom_range(2) == 0) foreach (b.wstrb[i]) b.wstrb[i] = {$urandom, $urandom};
    end
    return b;
  endfunction

  // mixed traffic over every slice until the given number of line requests
  bit random_stop;

  task run_random(int lines, int parts_used, int region);
    int issued = 0;
    make_pools(region);
    random_stop = 0;
    while (issued < lines && !random_stop) begin
      int s = $urandom_range(cfg.slices - 1);
      if (env.mst[s].outstanding() < 48) begin
        fl_burst b = random_burst(s, parts_used);
        env.send(b);
        issued += b.cached() ? b.nreq() : 1;
      end else begin
        env.tick();
      end
    end
  endtask

  task t_random(int lines);
    int n = lines;
    void'($value$plusargs("lines=%d", n));
    env.set_backpressure(80, 80);
    foreach (env.mem[s]) begin
      env.mem[s].lat_min = 20;
      env.mem[s].lat_max = 250;
      env.mem[s].ar_pct = 70;
      env.mem[s].aw_pct = 70;
      env.mem[s].w_pct = 80;
    end
    foreach (env.mst[s]) begin
      env.mst[s].addr_gap_pct = 10;
      env.mst[s].w_gap_pct = 10;
    end
    run_random(n, cfg.parts, 0);
    env.drain(200000);
    env.maint(MOP_FLUSH_ALL);
    env.drain();
`ifdef FL_NETLIST
    netlist_reached(1);
`endif
  endtask

`ifdef FL_NETLIST
  // without commits the concurrent cases are counted at the ports and by the model's versions
  task netlist_reached(bit mixed);
    longint reads_behind = 0;
    longint writes_behind = 0;
    longint mem_writes = 0;
    foreach (env.mst[s]) begin
      reads_behind += env.mst[s].reads_behind_fill;
      writes_behind += env.mst[s].writes_behind_fill;
      mem_writes += env.mem[s].writes;
    end
    $display("netlist: %0d read and %0d write line requests accepted while a memory read of their line was outstanding, %0d memory writes",
             reads_behind, writes_behind, mem_writes);
    if (mem_writes == 0) env.error("no memory write");
    if (!mixed) return;
    if (reads_behind == 0) env.error("no read line request met a fill of its line in flight");
    if (writes_behind == 0) env.error("no write line request met a fill of its line in flight");
    if (env.model.netlist_reads_newer == 0) env.error("no read was answered with a write that had no B at its AR");
    if (env.model.netlist_mem_older == 0) env.error("no memory write was passed by a newer write of its line");
  endtask
`endif

  // slave ports stay closed from reset until initialization, then take an
  // access in their first ready cycle
  task reset_check(int region);
    longint first_ready[int];
    longint first_arready[int];
    longint first_awready[int];
    fl_burst early_r[$];
    fl_burst early_w[$];
    env.replace_model();
    for (int s = 0; s < cfg.slices; s++) begin
      early_r.push_back(env.read(cfg.rand_line(s, region), 0, 6, INCR, rand_id(), 0));
      early_w.push_back(env.write(cfg.rand_line(s, region), 0, 6, INCR, rand_id(), 0));
    end
    while (first_arready.num() < cfg.slices && cycle - env.rst_release < cfg.init_bound + 8) begin
      @(posedge apb_vif.clk);
      for (int s = 0; s < cfg.slices; s++) begin
        if (!first_ready.exists(s) && (env.mst[s].vif.arready === 1'b1 || env.mst[s].vif.awready === 1'b1 ||
                                       env.mst[s].vif.wready === 1'b1))
          first_ready[s] = cycle;
        if (!first_arready.exists(s) && env.mst[s].vif.arready === 1'b1) first_arready[s] = cycle;
        if (!first_awready.exists(s) && env.mst[s].vif.awready === 1'b1) first_awready[s] = cycle;
      end
    end
    for (int s = 0; s < cfg.slices; s++) begin
      if (!first_ready.exists(s))
        env.error($sformatf("slice %0d: no READY within %0d cycles of reset release", s, cfg.init_bound));
      else if (first_ready[s] - env.rst_release > cfg.init_bound)
        env.error($sformatf("slice %0d: READY %0d cycles after reset release, bound %0d", s,
                            first_ready[s] - env.rst_release, cfg.init_bound));
      else env.note($sformatf("slice %0d: ready %0d cycles after reset release", s, first_ready[s] - env.rst_release));
    end
    foreach (early_r[i]) begin
      int s = early_r[i].slice;
      env.wait_done(early_r[i]);
      if (first_arready.exists(s) && early_r[i].t_addr != first_arready[s])
        env.error($sformatf("slice %0d: AR waiting since reset accepted at %0d, ARREADY first high at %0d", s,
                            early_r[i].t_addr, first_arready[s]));
    end
    foreach (early_w[i]) begin
      int s = early_w[i].slice;
      env.wait_done(early_w[i]);
      if (first_awready.exists(s) && early_w[i].t_addr != first_awready[s])
        env.error($sformatf("slice %0d: AW waiting since reset accepted at %0d, AWREADY first high at %0d", s,
                            early_w[i].t_addr, first_awready[s]));
    end
    if (env.probe_id != cfg.id_value)
      env.error($sformatf("ID read in the first cycle after reset gave 0x%08h", env.probe_id));
    if (env.probe_err) env.error("PSLVERR on the ID read in the first cycle after reset");
  endtask

  task t_reset_mid_traffic();
    env.set_backpressure(80, 80);
    env.set_memory(20, 200, 70);
    reset_check(1);
    for (int round = 0; round < 3; round++) begin
      int lines = 300 + $urandom_range(1500);
      fork
        run_random(100000, cfg.parts, 2 + round);
      join_none
      env.tick(lines);
      random_stop = 1;
      env.note($sformatf("reset in mid-traffic, round %0d", round));
      env.reset_dut($urandom_range(20, 2));
      reset_check(10 + round);
    end
    run_random(800, cfg.parts, 20);
    env.drain(100000);
  endtask

  // fills answered SLVERR or DECERR fail every merged target
  task t_mem_errors();
    addr_t bad[$];
    bit [1:0] code[$];
    bit [31:0] status;
    env.set_memory(150, 150, 100);
    all_pf_fixed(0);
    settle();
    for (int s = 0; s < cfg.slices; s++)
      for (int k = 0; k < 4; k++) begin
        addr_t a = cfg.rand_line(s);
        bit [1:0] c = (k % 2) ? DECERR : SLVERR;
        env.mem[s].rd_err[a >> 6] = c;
        bad.push_back(a);
        code.push_back(c);
      end
    foreach (bad[i]) begin
      fl_burst b;
      for (int t = 0; t < 3; t++) begin
        b = env.read(bad[i], 0, 6, INCR, 12'(16 * i + t), 0);
        b.expect_resp = code[i];
      end
      b = env.write(bad[i], 0, 6, INCR, 12'(16 * i + 8), 0);
      b.wstrb[0] = 64'h0F0F;
      b.compute();
      b.expect_resp = code[i];
      b = env.read(bad[i], 0, 6, INCR, 12'(16 * i + 9), 0);
      b.expect_resp = code[i];
    end
    env.drain();
    env.apb.rd(REG_INT_STATUS, status);
    if (!status[2]) env.error("INT_STATUS.FILL_ERR not set after fill errors");

    // the failed writes changed nothing
    foreach (bad[i]) env.mem[cfg.slice_of(bad[i])].rd_err.delete(bad[i] >> 6);
    foreach (bad[i]) begin
      fl_burst b = env.read(bad[i], 0, 6, INCR, rand_id(), 0);
      b.expect_resp = OKAY;
    end
    env.drain();
    env.maint(MOP_FLUSH_ALL);
    foreach (bad[i]) begin
      int s = cfg.slice_of(bad[i]);
      if (env.mem[s].peek(bad[i] >> 6) != fl_mem_init_line(bad[i] >> 6))
        env.error($sformatf("memory line 0x%0h changed by a write that failed", bad[i]));
    end

    // write-back errors
    env.apb.wr(REG_INT_STATUS, 32'h7F);
    for (int s = 0; s < cfg.slices; s++) begin
      addr_t a = cfg.rand_line(s);
      env.mem[s].wr_err[a >> 6] = SLVERR;
      void'(env.write(a, 0, 6, INCR, rand_id(), 0));
    end
    env.drain();
    env.maint(MOP_FLUSH_ALL);
    env.apb.rd(REG_MAINT_STATUS, status);
    if (!status[1]) env.error("MAINT_STATUS.WB_ERR not set after a failed write-back");
    env.apb.rd(REG_INT_STATUS, status);
    if (!status[3]) env.error("INT_STATUS.WRITE_ERR not set after a failed write-back");
    env.tick(2);
    if (apb_vif.irq_error !== 1'b1) env.error("irq_error low with WRITE_ERR set and enabled");
    env.apb.wr(REG_INT_STATUS, 32'h7F);
    env.tick(3);
    if (apb_vif.irq_error !== 1'b0) env.error("irq_error high after INT_STATUS was cleared");
  endtask

  // identification, build and reset values
  task t_registers();
    bit [31:0] v;
    bit err;
    env.apb.rd(REG_ID, v);
    if (v != cfg.id_value) env.error($sformatf("ID 0x%08h", v));
    for (int i = 0; i < 3; i++) begin
      env.apb.rd(REG_BUILD0 + 16'(4 * i), v);
      if (v != cfg.build_regs[i]) env.error($sformatf("BUILD%0d 0x%08h, expected 0x%08h", i, v, cfg.build_regs[i]));
    end
    env.apb.read(16'h0FF0, v, err);
    if (!err || v != 0) env.error("unmapped global address not answered PSLVERR with 0");
    env.apb.read(part_reg(cfg.parts, PREG_WAYS), v, err);
    if (cfg.parts < 16 && (!err || v != 0)) env.error("unmapped partition window not answered PSLVERR");
    env.apb.rd(part_reg(0, PREG_WAYS), v);
    if (v != (32'h1 << cfg.ways) - 1) env.error($sformatf("PART[0].WAYS reset 0x%0h", v));
    env.apb.write(REG_MAINT_CMD, 32'h0, err);
    if (!err) env.error("reserved MAINT_CMD.OP accepted");
    registers_readback();
  endtask

  // R1: writes to one line keep AW order across quota refusal and retry
  task t_r1();
    env.set_memory(400, 400, 100);
    env.part_write(1, PREG_MSHR_MAX, 1);
    all_pf_fixed(0);
    settle();
    for (int s = 0; s < cfg.slices; s++)
      for (int round = 0; round < 4; round++) begin
        addr_t hold = cfg.rand_line(s);
        addr_t y = cfg.rand_line(s);
        fl_burst w[4];
        // the partition's only MSHR is busy with another line
        void'(env.read(hold, 0, 6, INCR, 12'h100, 1));
        env.tick(20);
        for (int k = 0; k < 4; k++) begin
          w[k] = new(1, y, 0, 6, INCR, (k < 2) ? 12'h7 : 12'(8 + k), 1);
          w[k].wstrb[0] = 64'h00FF_00FF_FFFF_0000 >> (4 * k);
          env.send(w[k]);
        end
        for (int k = 0; k < 4; k++) env.wait_done(w[k]);
        void'(env.read(y, 0, 6, INCR, 12'h200, 0));
        void'(env.read(y, 0, 6, INCR, 12'h201, 1));
      end
    env.drain();
  endtask

  // R2: a dirty line taken back from the write-back buffer and evicted again
  task t_r2();
    addr_t touched[$];
    foreach (env.mem[s]) begin
      env.mem[s].lat_min = 20;
      env.mem[s].lat_max = 600;
      env.mem[s].aw_pct = 20;
      env.mem[s].out_of_order = 1;
    end
    env.part_write(1, PREG_WAYS, 32'h1);
    all_pf_fixed(0);
    settle();
    for (int s = 0; s < cfg.slices; s++)
      for (int round = 0; round < 6; round++) begin
        int st = $urandom_range(cfg.sets - 1);
        addr_t x = cfg.line_in_set(s, st);
        addr_t z = cfg.line_in_set(s, st);
        fl_burst b;
        touched.push_back(x);
        touched.push_back(z);
        b = env.write(x, 0, 6, INCR, 12'h10, 1);
        env.wait_done(b);
        b = env.write(z, 0, 6, INCR, 12'h11, 1);
        env.wait_done(b);
        if (round % 2 == 0) begin
          // miss on x served from its buffered write-back
          b = env.read(x, 0, 6, INCR, 12'h12, 1);
          env.wait_done(b);
          b = env.write(x, 0, 6, INCR, 12'h13, 1);
        end else begin
          // full-line write allocating while x's write-back is outstanding
          b = env.write(x, 0, 6, INCR, 12'h13, 1);
        end
        env.wait_done(b);
        b = env.write(z, 0, 6, INCR, 12'h14, 1);
        env.wait_done(b);
      end
    env.drain();
    env.maint(MOP_FLUSH_ALL);
    for (int s = 0; s < cfg.slices; s++) env.mem[s].aw_pct = 100;
    // everything is in memory now; read it back through the cache
    foreach (touched[i]) void'(env.read(touched[i], 0, 6, INCR, rand_id(), 0));
    env.drain();
  endtask

  // R3: a same-line request arriving as the fill returns, swept over the window
  task t_r3();
    env.set_memory(100, 100, 100);
    env.mem[0].out_of_order = 0;
    all_pf_fixed(0);
    settle();
    for (int s = 0; s < cfg.slices; s++)
      for (int d = -6; d <= 12; d++)
        for (int kind = 0; kind < 2; kind++) begin
          addr_t x = cfg.rand_line(s);
          fl_burst first;
          fl_burst second;
          fl_burst noise[$];
          longint t_fill;
          first = env.read(x, 0, 6, INCR, 12'h31, 0);
          while (first.t_addr == 0 && !first.done) env.tick();
          // keep MSHRs turning over so a freed one is reused at once
          for (int k = 0; k < 6; k++) noise.push_back(env.read(cfg.rand_line(s), 0, 6, INCR, 12'(64 + k), 0));
          t_fill = first.t_addr + 100;
          while (cycle < t_fill + d) env.tick();
          if (kind == 0) second = env.read(x, 0, 6, INCR, 12'h32, 0);
          else begin
            second = env.write(x, 0, 6, INCR, 12'h33, 0);
            second.wstrb[0] = 64'hFF00_0000_0000_00FF;
            second.compute();
          end
          env.wait_done(second, 2000);
          env.wait_done(first, 2000);
          foreach (noise[k]) env.wait_done(noise[k], 2000);
        end
    env.drain();
  endtask

  // Stop flag of the background traffic loops. It is a member because Verilator
  // forks a join_none block with a copy of the automatic variables it reads, so
  // the loop would never see a local flag change.
  bit load_stop;

  // R4: a partial line of a no-allocate partition drains while another streams
  task t_r4();
    env.set_memory(100, 100, 100, 1);
    env.part_write(1, PREG_WAYS, 32'h0);
    all_pf_fixed(0);
    pf_fixed(0, 5);
    settle();
    load_stop = 0;
    fork
      while (!load_stop) begin
        for (int s = 0; s < cfg.slices; s++)
          if (env.mst[s].outstanding() < 100) void'(env.read(cfg.rand_line(s), 0, 6, INCR, rand_id(64), 0));
        env.tick();
      end
    join_none
    env.tick(600);
    for (int s = 0; s < cfg.slices; s++)
      for (int k = 0; k < 4; k++) begin
        addr_t y = cfg.rand_line(s);
        fl_burst w = env.write(y, 0, 6, INCR, 12'h800, 1);
        fl_burst r;
        w.wstrb[0] = 64'h0000_0000_FFFF_0000;
        w.compute();
        env.tick(2);
        r = env.read(y, 0, 6, INCR, 12'h801, 1);
        env.wait_done(r, 3000);
        env.wait_done(w, 3000);
      end
    load_stop = 1;
    env.drain();
  endtask

  // R5: every WRAP length with narrow and full sizes, beat order checked per line request
  task t_r5();
    env.set_backpressure(60, 100);
    env.set_memory(10, 60, 100);
    later.delete();
    for (int s = 0; s < cfg.slices; s++)
      for (int sz = 0; sz <= 6; sz++)
        for (int li = 0; li < 4; li++) begin
          int len = (2 << li) - 1;
          int nb = 1 << sz;
          int total = nb * (len + 1);
          addr_t page = cfg.rand_line(s) & ~48'hFFF;
          addr_t container = page + addr_t'($urandom_range(4096 / total - 1) * total);
          for (int k = 0; k < 3; k++) begin
            addr_t a = container + addr_t'($urandom_range(len) * nb);
            fl_burst w = env.burst_full(1, a, len, sz, WRAP, 12'h55, 0);
            w.expect_resp = OKAY;
            env.wait_done(w);
            read_later(a, len, sz, WRAP, 0);
          end
        end
    env.drain();
    foreach (later[i]) begin
      later[i].id = 12'h56;
      env.send(later[i]);
    end
    env.drain();
  endtask

  task need_injector(output bit ok);
    ok = (err_injector != null);
    if (!ok) env.error("no error injector is registered, so the injected-error case cannot run");
  endtask

  // The model hears of a flip only once it has landed in the array, because
  // commits before that still read the good row.
  task wait_landed();
    longint t0 = cycle;
    while (!err_injector.idle() && cycle - t0 < 200) env.tick();
    if (!err_injector.idle()) env.error("injected error did not land within 200 cycles");
  endtask

  task inject_tag(int s, int st, int way, int bits);
    if (!err_injector.tag_error(s, st, way, bits)) begin
      env.error($sformatf("tag error injection into slice %0d set %0d way %0d failed", s, st, way));
      return;
    end
    wait_landed();
    if (!err_injector.tell_model) env.model.tag_error(s, st, way, bits);
  endtask

  task inject_data(int s, addr_t la, int word, int bits);
    if (!err_injector.data_error(s, la, word, bits)) begin
      env.error($sformatf("data error injection into slice %0d line 0x%0h failed", s, la << 6));
      return;
    end
    wait_landed();
    if (!err_injector.tell_model) env.model.data_error(s, la, word, bits);
  endtask

  // R6: double-bit tag error on a dirty line, then read, write and maintenance
  task t_r6();
    bit ok;
    int s = 0;
    int st;
    addr_t l;
    fl_burst b;
    need_injector(ok);
    if (!ok) return;
    st = $urandom_range(cfg.sets - 1);
    l = cfg.line_in_set(s, st);
    b = env.write(l, 0, 6, INCR, 1, 0);
    env.wait_done(b);
    inject_tag(s, st, 0, 2);
    b = env.read(l, 0, 6, INCR, 2, 0);
    b.to_model = 0;
    b.expect_resp = SLVERR;
    env.wait_done(b);
    b = env.write(cfg.line_in_set(s, st), 0, 6, INCR, 3, 0);
    b.to_model = 0;
    b.expect_resp = SLVERR;
    env.wait_done(b);
    env.maint(MOP_INV_WAY, 0, 0, st);
    env.drain();
  endtask

  // R7: double-bit data error, partial write, immediate eviction
  task t_r7();
    bit ok;
    bit [31:0] v;
    int s = 0;
    int st;
    addr_t l;
    fl_burst b;
    need_injector(ok);
    if (!ok) return;
    env.part_write(1, PREG_WAYS, 32'h1);
    settle();
    st = $urandom_range(cfg.sets - 1);
    l = cfg.line_in_set(s, st);
    b = env.write(l, 0, 6, INCR, 1, 1);
    env.wait_done(b);
    inject_data(s, l >> 6, 3, 2);
    b = env.write(l, 0, 6, INCR, 2, 1);
    b.wstrb[0] = 64'hFF;
    b.compute();
    env.wait_done(b);
    b = env.write(cfg.line_in_set(s, st), 0, 6, INCR, 3, 1);
    env.wait_done(b);
    env.drain();
    env.tick(200);
    env.apb.rd(slice_reg(s, SREG_PQ_STATUS), v);
    if (v[3:0] == 0) env.error("poisoned dirty victim not pushed to the poisoned-address queue");
  endtask

  // R8: reads of a set blocked behind a tag write while write hits keep its bank busy
  task t_r8();
    int bound = 400;
    env.set_memory(100, 100, 100);
    all_pf_fixed(0);
    settle();
    for (int s = 0; s < cfg.slices; s++) begin
      addr_t hot[$];
      int st_base = $urandom_range(cfg.sets / 4 - 1) * 4;
      // warm lines in sets of one tag bank
      for (int k = 0; k < 16; k++) hot.push_back(cfg.line_in_set(s, (st_base + 4 * k) % cfg.sets));
      foreach (hot[k]) void'(env.write(hot[k], 0, 6, INCR, 12'h20, 0));
      env.drain();
      load_stop = 0;
      fork
        while (!load_stop) begin
          if (env.mst[s].wr_out < 16) void'(env.write(hot[$urandom_range(hot.size() - 1)], 0, 6, INCR, 12'h21, 0));
          env.tick();
        end
      join_none
      for (int k = 0; k < 20; k++) begin
        int st = (st_base + 4 * $urandom_range(15)) % cfg.sets;
        fl_burst miss = env.read(cfg.line_in_set(s, st), 0, 6, INCR, 12'h22, 0);
        fl_burst blocked;
        env.tick(1);
        blocked = env.read(hot[$urandom_range(hot.size() - 1)], 0, 6, INCR, 12'h23, 0);
        env.wait_done(blocked, 5000);
        if (blocked.done && blocked.t_done - blocked.t_addr > bound)
          env.error($sformatf("slice %0d: read behind a same-bank tag write took %0d cycles, bound %0d", s,
                              blocked.t_done - blocked.t_addr, bound));
        env.wait_done(miss, 5000);
      end
      load_stop = 1;
      env.drain();
    end
  endtask

  // R9: a saturated MSHR pool keeps memory busy
  task t_r9();
    real rate;
    real need;
    int window = (cfg.mshrs < 8) ? 20000 : 2000;
    // misses hold an MSHR for the memory latency plus at most the 12-cycle fill window
    need = real'(cfg.mshrs) / real'(100 + 12 + 4);
    if (need > 0.75) need = 0.75;
    all_pf_fixed(0);
    settle();
    // Four MSHRs answer together, so a 2,000-cycle window can count a whole round less than the rate, which is more
    // than the margin over the need. The formal build measures for ten times as long.
    miss_bandwidth_run(0, window, rate);
    $display("review_r9: %.3f lines per cycle per slice with the MSHR pool saturated, need %.3f", rate, need);
    if (rate < need) env.error($sformatf("miss bandwidth %.3f below %.3f", rate, need));
  endtask

  // S1: a no-allocate read copies a buffered dirty line and leaves it
  task t_s1();
    int no_ways_part = (cfg.parts > 2) ? 2 : 0;
    foreach (env.mem[s]) begin
      env.mem[s].aw_pct = 5;
      env.mem[s].lat_min = 200;
      env.mem[s].lat_max = 400;
    end
    env.part_write(1, PREG_WAYS, 32'h1);
    env.part_write(no_ways_part, PREG_WAYS, 32'h0);
    all_pf_fixed(0);
    settle();
    for (int s = 0; s < cfg.slices; s++)
      for (int k = 0; k < 4; k++) begin
        int st = $urandom_range(cfg.sets - 1);
        addr_t x = cfg.line_in_set(s, st);
        fl_burst b;
        b = env.write(x, 0, 6, INCR, 1, 1);
        env.wait_done(b);
        b = env.write(cfg.line_in_set(s, st), 0, 6, INCR, 2, 1);
        env.wait_done(b);
        b = env.read(x, 0, 6, INCR, 3, no_ways_part);
        env.wait_done(b);
        b = env.write(x, 0, 6, INCR, 4, no_ways_part);
        b.wstrb[0] = 64'hF0;
        b.compute();
        b = env.read(x, 0, 6, INCR, 5, no_ways_part);
      end
    env.drain();
    foreach (env.mem[s]) env.mem[s].aw_pct = 100;
    env.maint(MOP_FLUSH_ALL);
    env.drain();
  endtask

  // S2: a demand read joining an unsent prefetch is not starved by demand reads
  task t_s2();
    env.set_memory(100, 100, 30, 1);
    all_pf_fixed(0);
    pf_fixed(1, 5);
    settle();
    load_stop = 0;
    fork
      while (!load_stop) begin
        for (int s = 0; s < cfg.slices; s++)
          if (env.mst[s].outstanding() < 100) void'(env.read(cfg.rand_line(s), 0, 6, INCR, rand_id(32), 0));
        env.tick();
      end
    join_none
    env.tick(500);
    for (int s = 0; s < cfg.slices; s++)
      for (int k = 0; k < 6; k++) begin
        addr_t page = cfg.rand_line(s) & ~48'hFFF;
        fl_burst trigger = env.read(page, 0, 6, INCR, 12'h900, 1);
        fl_burst r[$];
        env.wait_done(trigger, 5000);
        for (int i = 1; i < 8; i++) r.push_back(env.read(page + addr_t'(64 * i * 4), 0, 6, INCR, 12'(12'h901 + i), 1));
        foreach (r[i]) env.wait_done(r[i], 5000);
      end
    load_stop = 1;
    env.drain();
  endtask

  // S3: DONE waits for every write-back to reach memory
  task t_s3();
    line_t expect_data[addr_t];
    foreach (env.mem[s]) begin
      env.mem[s].lat_min = 300;
      env.mem[s].lat_max = 600;
    end
    for (int s = 0; s < cfg.slices; s++)
      for (int k = 0; k < 40; k++) begin
        addr_t a = cfg.rand_line(s);
        fl_burst w = env.write(a, 0, 6, INCR, rand_id(16), 0);
        expect_data[a >> 6] = w.wdata[0];
      end
    env.drain();
    env.maint(MOP_CLEAN_ALL);
    foreach (expect_data[la]) begin
      int s = cfg.slice_of(la << 6);
      if (env.mem[s].peek(la) != expect_data[la])
        env.error($sformatf("line 0x%0h not in memory at MAINT DONE", la << 6));
    end
    foreach (env.mem[s])
      if (env.mem[s].wr_id.num() != 0) env.error($sformatf("memory %0d: writes outstanding at MAINT DONE", s));
    env.reset_dut(4);
    env.replace_model();
    env.wait_init();
    env.set_memory(20, 40, 100);
    foreach (expect_data[la]) begin
      fl_burst r = env.read(la << 6, 0, 6, INCR, rand_id(16), 0);
      r.to_model = 0;
      r.expect_resp = OKAY;
      env.wait_done(r);
      if (r.rdata[0] != expect_data[la]) env.error($sformatf("line 0x%0h lost across reset after clean", la << 6));
    end
  endtask

  // S4: a late poison update never marks a freshly written line
  task t_s4();
    bit ok;
    fl_burst b;
    addr_t l;
    need_injector(ok);
    if (!ok) return;
    l = cfg.rand_line(0);
    b = env.write(l, 0, 6, INCR, 1, 0);
    env.wait_done(b);
    inject_data(0, l >> 6, 1, 2);
    b = env.read(l, 0, 6, INCR, 2, 0);
    b.to_model = 0;
    b.expect_resp = SLVERR;
    b = env.write(l, 0, 6, INCR, 3, 0);
    env.wait_done(b);
    b = env.read(l, 0, 6, INCR, 4, 0);
    b.expect_resp = OKAY;
    env.drain();
  endtask

  // S5: one tenant's write-backs never stall another's
  task t_s5();
    int bound = 1500;
    bit small_pools = (cfg.ways < 8);
    int b_ways = small_pools ? cfg.ways / 2 : 4;
    int b_wbbs = small_pools ? cfg.wbbs / 2 : 4;
    int b_mshrs = small_pools ? cfg.mshrs / 4 : 4;
    int b_lines = (b_wbbs < b_ways) ? b_wbbs : b_ways;
    // the formal build's slave buffers the data of four write line requests, so A keeps two there to leave B room
    int a_writes = small_pools ? 2 : 24;
    load_stop = 0;
    foreach (env.mem[s]) begin
      env.mem[s].lat_min = 3000;
      env.mem[s].lat_max = 3000;
    end
    env.part_write(0, PREG_WAYS, ((32'h1 << b_ways) - 1) << b_ways);
    env.part_write(1, PREG_WAYS, (32'h1 << b_ways) - 1);
    env.part_write(0, PREG_WB_MAX, cfg.wbbs - b_wbbs);
    env.part_write(1, PREG_WB_MAX, b_wbbs);
    env.part_write(0, PREG_MSHR_MAX, cfg.mshrs - b_mshrs);
    env.part_write(1, PREG_MSHR_MAX, b_mshrs);
    all_pf_fixed(0);
    settle();
    for (int s = 0; s < cfg.slices; s++) begin
      int st = $urandom_range(cfg.sets - 1);
      addr_t bl[$];
      // B's ways in one set hold dirty lines
      for (int k = 0; k < b_lines; k++) bl.push_back(cfg.line_in_set(s, st));
      foreach (bl[k]) void'(env.write(bl[k], 0, 6, INCR, 12'h40, 1));
      env.tick(50);
      // A fills the write-back buffer with its own dirty evictions
      fork
        begin
          int sa = s;
          int n = 0;
          while (!load_stop && n < 400) begin
            if (env.mst[sa].wr_out < a_writes) begin
              void'(env.write(cfg.rand_line(sa), 0, 6, INCR, 12'h41, 0));
              n++;
            end
            env.tick();
          end
        end
      join_none
      env.tick(800);
      // B's full-line write misses each evict one of its dirty lines
      for (int k = 0; k < b_lines; k++) begin
        fl_burst w = env.write(cfg.line_in_set(s, st), 0, 6, INCR, 12'h42, 1);
        env.wait_done(w, 6000);
        if (w.done && w.t_done - w.t_addr > bound)
          env.error($sformatf("slice %0d: B's write took %0d cycles behind A's write-backs, bound %0d", s,
                              w.t_done - w.t_addr, bound));
      end
      load_stop = 1;
      env.drain(100000);
      load_stop = 0;
    end
  endtask

  // S6: poisoned lines stay candidates
  task t_s6();
    bit ok;
    int st;
    addr_t l;
    fl_burst b;
    need_injector(ok);
    if (!ok) return;
    env.part_write(1, PREG_WAYS, 32'h1);
    settle();
    st = $urandom_range(cfg.sets - 1);
    l = cfg.line_in_set(0, st);
    b = env.read(l, 0, 6, INCR, 1, 1);
    env.wait_done(b);
    inject_data(0, l >> 6, 0, 2);
    b = env.read(cfg.line_in_set(0, st), 0, 6, INCR, 2, 1);
    b.expect_resp = OKAY;
    env.drain();
  endtask

  // memory AW handshakes by line address, seen at the memory ports
  int mem_aw_count[addr_t];
  longint mem_aw_cycle[addr_t];
  bit mem_aw_watched;

  task watch_mem_aw(int s);
    forever begin
      @(posedge env.mem[s].vif.clk);
      if (env.mem[s].vif.rst_n === 1'b1 && env.mem[s].vif.awvalid === 1'b1 && env.mem[s].vif.awready === 1'b1) begin
        addr_t la = addr_t'(env.mem[s].vif.awaddr) >> 6;
        mem_aw_count[la] = mem_aw_count.exists(la) ? mem_aw_count[la] + 1 : 1;
        mem_aw_cycle[la] = cycle;
      end
    end
  endtask

  task start_aw_watch();
    if (mem_aw_watched) return;
    mem_aw_watched = 1;
    for (int s = 0; s < cfg.slices; s++) begin
      int ss = s;
      fork
        watch_mem_aw(ss);
      join_none
    end
  endtask

  function int aw_count(addr_t a);
    return mem_aw_count.exists(a >> 6) ? mem_aw_count[a>>6] : 0;
  endfunction

  // the line as the model has it after every committed write
  function line_t model_line(addr_t a);
    fl_line l = env.model.line(a >> 6);
    line_t d;
    strb_t unknown;
    l.value_at(l.head(), d, unknown);
    if (unknown != 0) env.error($sformatf("model holds unknown bytes %016h of line 0x%0h", unknown, a));
    return d;
  endfunction

  // memory has taken every write it accepted
  task wait_mem_quiet(int s, int timeout = 5000);
    longint t0 = cycle;
    while ((env.mem[s].wr_id.num() != 0 || env.mem[s].aw_q.size() != 0) && cycle - t0 < timeout) env.tick();
    if (env.mem[s].wr_id.num() != 0) env.error($sformatf("memory %0d: writes still outstanding after %0d cycles", s,
                                                          timeout));
  endtask

  // Memory stops taking reads and writes, and a read of partition 0 waits at
  // the memory port, so fl_mem keeps non-urgent write-backs in the buffer.
  task hold_memory(int s, output fl_burst parked);
    env.mem[s].ar_pct = 0;
    env.mem[s].aw_pct = 0;
    parked = env.read(cfg.rand_line(s), 0, 6, INCR, 12'h7F0, 0);
    parked.expect_resp = OKAY;
    env.tick(30);
  endtask

  function void release_memory(int s);
    env.mem[s].ar_pct = 100;
    env.mem[s].aw_pct = 100;
  endfunction

  // single-line read misses of one partition, kept at a fixed depth per slice
  fl_burst stream_reads[int][$];
  bit stream_stop;

  task keep_reads(int s, int depth, int part);
    stream_reads[s] = {};
    while (!stream_stop) begin
      for (int i = stream_reads[s].size() - 1; i >= 0; i--) if (stream_reads[s][i].done) stream_reads[s].delete(i);
      while (stream_reads[s].size() < depth) stream_reads[s].push_back(env.read(cfg.rand_line(s), 0, 6, INCR,
                                                                                   rand_id(64), part));
      env.tick();
    end
  endtask

  // line protocol models, P1: a refusal on the write-back quota can wait forever
  task t_p1();
    int bound = 1500;
    int held = 0;
    int rounds = 0;
    foreach (env.mem[s]) begin
      env.mem[s].lat_min = 100;
      env.mem[s].lat_max = 100;
      // With four MSHRs the stream's reads would mostly sit in memory with none waiting at the port, so memory
      // takes reads more slowly there.
      env.mem[s].ar_pct = (cfg.mshrs < 8) ? 2 : 20;
    end
    env.part_write(1, PREG_WAYS, 32'h0);
    env.part_write(1, PREG_WB_MAX, 1);
    all_pf_fixed(0);
    settle();
    start_aw_watch();

    // reads of partition 0 keep a read waiting at every memory port
    stream_stop = 0;
    for (int s = 0; s < cfg.slices; s++) begin
      int ss = s;
      fork
        keep_reads(ss, 32, 0);
      join_none
    end
    env.tick(600);

    for (int s = 0; s < cfg.slices; s++)
      for (int round = 0; round < 3; round++) begin
        addr_t x = cfg.rand_line(s);
        addr_t y = cfg.rand_line(s);
        fl_burst wx;
        fl_burst wy1;
        fl_burst wy0;
        fl_burst r;
        wx = env.write(x, 0, 6, INCR, 12'h700, 1);
        wx.wstrb[0] = 64'h0000_0000_FFFF_0000;
        wx.compute();
        env.wait_done(wx, 3000);
        wy1 = env.write(y, 0, 6, INCR, 12'h701, 1);
        wy1.wstrb[0] = 64'h0000_FFFF_0000_0000;
        wy1.compute();
        env.tick(4);
        wy0 = env.write(y, 0, 6, INCR, 12'h702, 0);
        env.wait_done(wy1, 4 * bound);
        env.wait_done(wy0, 4 * bound);
        rounds++;
        for (int k = 0; k < 2; k++) begin
          fl_burst w = k ? wy0 : wy1;
          if (w.done && w.t_done - w.t_queued > bound)
            env.error($sformatf("slice %0d: write of 0x%0h by partition %0d took %0d cycles, bound %0d", s, y, 1 - k,
                                w.t_done - w.t_queued, bound));
        end

        // the case is reached only when x's write-back was still unsent as
        // partition 1's write to y arrived
        if (wy1.t_addr != 0 && (aw_count(x) == 0 || mem_aw_cycle[x>>6] > wy1.t_addr)) held++;
        r = env.read(y, 0, 6, INCR, 12'h703, 0);
        r.expect_resp = OKAY;
        env.wait_done(r, 4 * bound);
      end
    env.note($sformatf("review_p1: %0d of %0d rounds had x's write-back unsent when partition 1 wrote y", held,
                       rounds));
    if (held == 0) env.error("the read stream never held a write-back back, so the refusal was not reached");
    stream_stop = 1;
    env.drain();
  endtask

  // Fills the memory write tracker with no-allocate writes of the given
  // partition, whose B comes back only after `hold` cycles, and leaves two more
  // entries behind them, or one where the buffer holds only two. The first of
  // those sits in the send offer, which fl_mem cannot take while the tracker is
  // full, so every later entry stays unsent and live in the buffer until the
  // first B. t_free is the earliest cycle at which a B may arrive.
  task automatic block_write_port(int s, int part, int hold, output longint t_free);
    longint t0 = cycle;
    fl_burst last;
    int behind = (cfg.wbbs > 2) ? 2 : 1;
    env.mem[s].lat_min = hold;
    env.mem[s].lat_max = hold;
    env.mem[s].aw_pct = 100;
    for (int k = 0; k < cfg.mwrs + behind; k++) last = full_write(cfg.rand_line(s), 12'h6E0, part);
    env.wait_done(last, 2000);
    while (env.mem[s].wr_id.num() < cfg.mwrs && cycle - t0 < 2000) env.tick();
    t_free = t0 + hold;
    if (env.mem[s].wr_id.num() < cfg.mwrs)
      env.error($sformatf("slice %0d: %0d of %0d memory writes outstanding, the write tracker did not fill", s,
                          env.mem[s].wr_id.num(), cfg.mwrs));
    env.mem[s].lat_min = 100;
    env.mem[s].lat_max = 100;
  endtask

  // every write of slice s has its B
  task automatic wait_writes_done(int s, int timeout);
    longint t0 = cycle;
    while ((env.mem[s].wr_id.num() != 0 || env.mem[s].aw_q.size() != 0 || env.mem[s].wr_done_q.size() != 0) &&
           cycle - t0 < timeout)
      env.tick();
    if (env.mem[s].wr_id.num() != 0)
      env.error($sformatf("memory %0d: %0d writes still outstanding after %0d cycles", s, env.mem[s].wr_id.num(),
                          timeout));
  endtask

  // line protocol models, P2: a buffer entry cancelled by ownership transfer wakes nobody
  task t_p2();
    int bound = 400;
    int hold = 3000;
    int taken = 0;
    int rounds = 0;
    int per_slice = (cfg.slices > 2) ? 1 : 3;
    bit [31:0] all_ways = (cfg.ways == 16) ? 32'hFFFF : (32'h1 << cfg.ways) - 1;
    env.set_memory(100, 100, 100);
    env.part_write(0, PREG_WAYS, all_ways & ~32'h1);
    env.part_write(1, PREG_WAYS, 32'h1);
    env.part_write(1, PREG_WB_MAX, 1);
    env.part_write(2, PREG_WAYS, 32'h0);
    all_pf_fixed(0);
    settle();
    start_aw_watch();
    start_ar_watch();
    for (int s = 0; s < cfg.slices; s++)
      for (int round = 0; round < per_slice; round++) begin
        int st = $urandom_range(cfg.sets - 1);
        addr_t x = cfg.line_in_set(s, st);
        addr_t z = cfg.line_in_set(s, st);
        addr_t y = cfg.line_in_set(s, st);
        int d = $urandom_range(40);
        fl_burst w;
        fl_burst wy;
        fl_burst rx;
        fl_burst r;
        longint t_free;
        bit reached;

        // x, dirty in partition 1's way, is evicted by z into the buffer
        // while the write port is blocked, which takes the partition's only
        // write-back room
        w = full_write(x, 12'h710, 1);
        env.wait_done(w, 2000);
        block_write_port(s, 2, hold, t_free);
        w = full_write(z, 12'h711, 1);
        env.wait_done(w, 2000);

        // y would evict dirty z, so it is refused on the write-back room
        wy = env.write(y, 0, 6, INCR, 12'h712, 1);
        wy.wstrb[0] = 64'h00FF_FF00_0000_0000;
        wy.compute();
        wy.expect_resp = OKAY;
        while (wy.t_addr == 0 && cycle < t_free) env.tick();
        env.tick(d);

        // partition 0 takes x over from the buffer, which must free the room
        rx = env.read(x, 0, 6, INCR, 12'h713, 0);
        rx.expect_resp = OKAY;
        env.wait_done(rx, 2000);
        while (!wy.done && cycle < rx.t_done + bound && cycle < t_free) env.tick();
        // y was refused when its fill read left only after x's takeover
        reached = rx.done && rx.t_done < t_free && wy.t_addr != 0 && wy.t_addr < rx.t_addr && ar_count(x) == 0 &&
            aw_count(x) == 0 && (!mem_ar_cycle.exists(y >> 6) || mem_ar_cycle[y>>6] > rx.t_addr);
        if (wy.done && wy.t_done < rx.t_addr)
          env.error($sformatf("slice %0d: partition 1 had two write-backs in flight with WB_MAX 1 (0x%0h, 0x%0h)", s,
                              x, z));
        if (reached) begin
          taken++;
          if (!wy.done)
            env.error($sformatf(
                "slice %0d: x 0x%0h was taken over with the write port blocked, and partition 1's write of 0x%0h still waited %0d cycles later",
                s, x, y, bound));
        end
        env.note($sformatf("review_p2: slice %0d round %0d, delay %0d: %s, write of y %s", s, round, d,
                           reached ? "x taken over unsent" : "x not taken over unsent",
                           wy.done ? $sformatf("done %0d cycles after the takeover", wy.t_done - rx.t_done) :
                                     "still waiting"));

        // z reaches memory once, x never from partition 1's entry
        env.wait_done(wy, hold + 3000);
        wait_writes_done(s, hold + 3000);
        rounds++;
        if (aw_count(z) != 1)
          env.error($sformatf("slice %0d: memory got %0d writes of 0x%0h, expected one", s, aw_count(z), z));
        else if (env.mem[s].peek(z >> 6) != model_line(z))
          env.error($sformatf("slice %0d: memory line 0x%0h does not hold partition 1's data", s, z));
        if (reached && aw_count(x) != 0)
          env.error($sformatf("slice %0d: x 0x%0h reached memory after partition 0 took it over", s, x));
        r = env.read(x, 0, 6, INCR, 12'h714, 1);
        r.expect_resp = OKAY;
        r = env.read(y, 0, 6, INCR, 12'h715, 0);
        r.expect_resp = OKAY;
        env.drain();
      end
    env.note($sformatf("review_p2: x's entry was taken over unsent in %0d of %0d rounds", taken, rounds));
    if (taken == 0)
      env.error("x's entry was never taken over unsent while partition 1's write waited on its room, so the case was not reached");
  endtask

  // line protocol models, P3: clean-invalidate can report done while memory is stale
  task t_p3();
    bit [31:0] status;
    int hold = 2000;
    int found_held = 0;
    int rounds = 0;
    int per_slice = (cfg.slices > 2) ? 2 : 6;
    int block_part = (cfg.parts > 2) ? 2 : 1;
    env.set_memory(60, 60, 100);
    env.part_write(1, PREG_WAYS, 32'h0);
    env.part_write(block_part, PREG_WAYS, 32'h0);
    all_pf_fixed(0);
    settle();
    start_aw_watch();
    for (int s = 0; s < cfg.slices; s++)
      for (int round = 0; round < per_slice; round++) begin
        addr_t x = cfg.rand_line(s);
        addr_t base = x & ~48'hFF;
        int k = 20 * round;
        fl_burst w;
        fl_burst r;
        longint t_cmd = 0;
        longint t_done = 0;
        longint t_free;

        // x waits unsent in the buffer behind a full write tracker
        block_write_port(s, block_part, hold, t_free);
        w = full_write(x, 12'h720, 1);
        env.wait_done(w, 2000);
        env.apb.wr(REG_MAINT_ADDR_LO, 32'(base) & 32'hFFFF_FFC0);
        env.apb.wr(REG_MAINT_ADDR_HI, 32'(base >> 32));
        env.apb.wr(REG_MAINT_SIZE, 256);
        fork
          begin
            longint t0;
            env.apb.wr(REG_MAINT_CMD, 32'(MOP_CINV_RANGE));
            t_cmd = cycle;
            t0 = cycle;
            do env.apb.rd(REG_MAINT_STATUS, status); while (status[0] !== 1'b1 && cycle - t0 < 20000);
            t_done = cycle;
            if (status[0] !== 1'b1) env.error($sformatf("slice %0d: clean-invalidate not done", s));
          end
          begin
            // an allocating read of x after the walk has passed it
            while (t_cmd == 0) env.tick();
            env.tick(k);
            r = env.read(x, 0, 6, INCR, 12'h721, 0);
            r.expect_resp = OKAY;
            while (r.t_addr == 0) env.tick();
          end
        join

        // memory holds x at DONE, and nothing written before DONE is still outstanding
        if (env.mem[s].wr_id.num() != 0)
          env.error($sformatf("slice %0d: MAINT DONE with %0d memory writes outstanding", s, env.mem[s].wr_id.num()));
        if (env.mem[s].peek(x >> 6) != model_line(x))
          env.error($sformatf(
              "slice %0d: MAINT DONE with memory line 0x%0h stale, read issued %0d cycles after the command (%0d memory writes of it)",
              s, x, r.t_addr - t_cmd, aw_count(x)));
        env.wait_done(r, 5000);
        rounds++;

        // the read met the walked entry when it came after the command and
        // was answered only after x's write had left for memory
        if (r.done && r.t_addr > t_cmd && mem_aw_cycle.exists(x >> 6) && mem_aw_cycle[x>>6] > r.t_addr &&
            r.t_done > mem_aw_cycle[x>>6])
          found_held++;
        env.note($sformatf("review_p3: slice %0d round %0d, read %0d cycles after the command and answered at %0d, x written at %0d, DONE at %0d",
                           s, round, r.t_addr - t_cmd, r.t_done - t_cmd,
                           mem_aw_cycle.exists(x >> 6) ? mem_aw_cycle[x>>6] - t_cmd : -1, t_done - t_cmd));
        env.drain();
      end
    env.note($sformatf("review_p3: the read of x found its unsent, walked entry in %0d of %0d rounds", found_held, rounds));
    if (found_held == 0) env.error("no read of x met its write-back unsent after the walk had passed it, so the case was not reached");
  endtask

  // warms a working set of hits in partition 0
  task warm(ref addr_t ws[int][$], input int lines);
    for (int s = 0; s < cfg.slices; s++) begin
      ws[s] = {};
      // a set at a time where random lines would not fit
      if (lines > cfg.sets * cfg.ways / 4)
        for (int k = 0; k < lines && k < cfg.sets * cfg.ways; k++) ws[s].push_back(cfg.line_in_set(s, k % cfg.sets));
      else
        for (int k = 0; k < lines; k++) ws[s].push_back(cfg.rand_line(s));
      for (int k = 0; k < ws[s].size(); k++) void'(env.read(ws[s][k], 0, 6, INCR, rand_id(64), 0));
    end
    env.drain();
  endtask

  task t_perf_hit_throughput();
    addr_t ws[int][$];
    int n = 4000;
    real worst = 1.0;
    bit [31:0] miss0[int];
    bit [31:0] miss1;
    all_pf_fixed(0);
    settle();
    warm(ws, 512);
    env.set_backpressure(100, 100);
    for (int s = 0; s < cfg.slices; s++) cnt(s, 0, CNT_MISS, miss0[s]);
    foreach (env.mst[s]) env.mst[s].max_rd = 128;
    begin
      longint l0[int];
      longint l1[int];
      longint t0;
      longint t1;
      for (int s = 0; s < cfg.slices; s++)
        repeat (n) void'(env.read(ws[s][$urandom_range(ws[s].size() - 1)], 0, 6, INCR, rand_id(256), 0));
      env.tick(200);
      t0 = cycle;
      foreach (env.mst[s]) l0[s] = env.mst[s].r_lines;
      env.tick(2000);
      t1 = cycle;
      foreach (env.mst[s]) l1[s] = env.mst[s].r_lines;
      foreach (env.mst[s]) begin
        real rate = real'(l1[s] - l0[s]) / real'(t1 - t0);
        $display("perf_hit_throughput: slice %0d %.3f line requests per cycle, target 0.95", s, rate);
        if (rate < worst) worst = rate;
      end
    end
    env.drain();
    for (int s = 0; s < cfg.slices; s++) begin
      cnt(s, 0, CNT_MISS, miss1);
      if (miss1 != miss0[s]) env.error($sformatf("slice %0d: %0d misses in the all-hit phase", s, miss1 - miss0[s]));
    end
    $display("perf_hit_throughput: %.3f line requests per cycle per slice (worst slice), target 0.95", worst);
    if (worst < 0.95) env.error($sformatf("hit throughput %.3f below 0.95", worst));
  endtask

  task t_perf_hit_latency();
    addr_t ws[int][$];
    int worst = 0;
    longint sum = 0;
    int n = 0;
    all_pf_fixed(0);
    settle();
    warm(ws, 64);
    env.set_backpressure(100, 100);
    for (int s = 0; s < cfg.slices; s++)
      repeat (100) begin
        fl_burst r = env.read(ws[s][$urandom_range(ws[s].size() - 1)], 0, 6, INCR, rand_id(), 0);
        int lat;
        env.wait_done(r);
        lat = int'(r.t_first - r.t_addr);
        sum += lat;
        n++;
        if (lat > worst) worst = lat;
        env.tick($urandom_range(3));
      end
    $display("perf_hit_latency: AR to first R %0d cycles worst, %.2f mean, target at most 10", worst,
             real'(sum) / real'(n));
    if (worst > 10) env.error($sformatf("read hit latency %0d cycles above 10", worst));
  endtask

  // random demand misses to fresh lines with the reorder buffer kept full
  function real miss_rate_of(longint l0[int], longint l1[int], longint t0, longint t1);
    real worst = 10.0;
    foreach (l0[s]) begin
      real rate = real'(l1[s] - l0[s]) / real'(t1 - t0);
      $display("  slice %0d: %.3f lines per cycle", s, rate);
      if (rate < worst) worst = rate;
    end
    return worst;
  endfunction

  // Next stream line per slice. It is a member because Verilator cannot write
  // an automatic associative array from inside a fork.
  addr_t next[int];

  // slice 0's reads and samples of its memory port over the window, for the occupancy report
  fl_burst occ_reads[$];
  bit occ_on;
  longint occ_at_memory;
  longint occ_samples;

  // Where slice 0's MSHRs spend their time: mean live entries and reads at memory over the window,
  // the allocations in each span of three cycles, and for each read of the window the cycles from its AR to its first commit, from a demand
  // allocation to the memory AR, from the memory AR to the R handshake and from there to the first
  // R beat at the slave. Commit records carry the cycle after the commit.
  task occupancy_report(longint t0, longint t1);
    real sum[5] = '{default: 0.0};
    int n[5] = '{default: 0};
    int outcomes[int];
    longint first_commit[addr_t];
    int out_of[addr_t];
    longint live_sum = 0;
    int live_n = 0;
    int live_max = 0;
    int allocs = 0;
    int per_cycle[longint];
    int spans[int];
    string span_text = "";
    string text = "";
    foreach (env.model.commit_log[i]) begin
      fl_mon_ev e = env.model.commit_log[i];
      addr_t la = e.addr & (cfg.pa_mask() >> 6);
      if (e.slice != 0) continue;
      if (e.out == MOUT_ALLOC && e.cycle - 1 >= t0 && e.cycle - 1 < t1) begin
        allocs++;
        per_cycle[e.cycle - 1] = per_cycle.exists(e.cycle - 1) ? per_cycle[e.cycle - 1] + 1 : 1;
      end
      if (e.src != MSRC_READ || e.out == MOUT_REFUSE || first_commit.exists(la)) continue;
      first_commit[la] = e.cycle - 1;
      out_of[la] = e.out;
    end
    for (longint c = t0; c < t1; c++)
      if (fl_tb_pkg::live_count.exists(0) && fl_tb_pkg::live_count[0].exists(c)) begin
        live_sum += fl_tb_pkg::live_count[0][c];
        live_n++;
        if (fl_tb_pkg::live_count[0][c] > live_max) live_max = fl_tb_pkg::live_count[0][c];
      end

    // allocations in every span of three cycles, which shows a limit on the allocation rate
    for (longint c = t0; c + 2 < t1; c++) begin
      int k = 0;
      for (longint d = c; d < c + 3; d++) if (per_cycle.exists(d)) k += per_cycle[d];
      spans[k] = spans.exists(k) ? spans[k] + 1 : 1;
    end
    foreach (spans[k]) span_text = {span_text, $sformatf(" %0d:%0d", k, spans[k])};

    foreach (occ_reads[i]) begin
      fl_burst r = occ_reads[i];
      addr_t la = r.req_la[0] & (cfg.pa_mask() >> 6);
      if (!r.done || r.t_addr < t0 || r.t_addr >= t1 - 400 || !first_commit.exists(la)) continue;
      outcomes[out_of[la]] = outcomes.exists(out_of[la]) ? outcomes[out_of[la]] + 1 : 1;
      sum[0] += first_commit[la] - r.t_addr;
      n[0]++;
      if ((out_of[la] == MOUT_ALLOC || out_of[la] == MOUT_MERGE) && mem_ar_cycle.exists(la) && mem_r_cycle.exists(la) &&
          mem_r_cycle[la] > mem_ar_cycle[la] && mem_ar_cycle[la] >= r.t_addr - 400) begin
        if (out_of[la] == MOUT_ALLOC) begin
          sum[1] += mem_ar_cycle[la] - first_commit[la];
          n[1]++;
        end
        sum[2] += mem_r_cycle[la] - mem_ar_cycle[la];
        n[2]++;
        if (r.t_first > mem_r_cycle[la]) begin
          sum[3] += r.t_first - mem_r_cycle[la];
          n[3]++;
        end
      end
      sum[4] += r.t_first - r.t_addr;
      n[4]++;
    end
    foreach (outcomes[o]) text = {text, $sformatf(" %s %0d", outcome_name(o), outcomes[o])};
    $display("  occupancy of slice 0: %.1f live MSHRs on average (at most %0d), %.1f reads at memory on average, %0d allocations in %0d cycles, so an MSHR is held %.1f cycles",
             real'(live_sum) / real'(live_n > 0 ? live_n : 1), live_max,
             real'(occ_at_memory) / real'(occ_samples > 0 ? occ_samples : 1), allocs, t1 - t0,
             real'(live_sum) / real'(allocs > 0 ? allocs : 1));
    $display("  allocations of slice 0 in each span of three cycles (allocations:spans)%s", span_text);
    $display("  reads of slice 0 by their first commit:%s; mean cycles AR to commit %.1f, demand allocation to memory AR %.1f, memory AR to R %.1f, memory R to first R beat %.1f, AR to first R beat %.1f",
             text, sum[0] / (n[0] > 0 ? n[0] : 1), sum[1] / (n[1] > 0 ? n[1] : 1), sum[2] / (n[2] > 0 ? n[2] : 1),
             sum[3] / (n[3] > 0 ? n[3] : 1), sum[4] / (n[4] > 0 ? n[4] : 1));
  endtask

  task automatic miss_bandwidth_run(int pattern, int window, output real worst);
    longint l0[int];
    longint l1[int];
    longint t0;
    longint t1;
    start_ar_watch();
    occ_reads.delete();
    occ_on = 0;
    occ_at_memory = 0;
    occ_samples = 0;
    env.set_memory(100, 100, 100, 1);
    foreach (env.mem[s]) env.mem[s].out_of_order = 0;
    env.set_backpressure(100, 100);
    foreach (env.mst[s]) env.mst[s].max_rd = cfg.robs;
    for (int s = 0; s < cfg.slices; s++) next[s] = cfg.rand_line(s, 3) & ~48'hFFF;
    load_stop = 0;
    fork
      while (!load_stop) begin
        for (int s = 0; s < cfg.slices; s++)
          while (env.mst[s].ar_q.size() < 4) begin
            addr_t a;
            fl_burst r;
            if (pattern == 0) a = cfg.rand_line(s, 5);
            else begin
              a = next[s];
              next[s] += 64;
              if (next[s][11:0] == 0)
                do next[s] += 48'h1000; while (cfg.slice_of(next[s]) != s);
            end
            r = env.read(a, 0, 6, INCR, rand_id(cfg.robs), 0);
            if (s == 0 && occ_on) occ_reads.push_back(r);
          end
        if (occ_on) begin
          occ_at_memory += env.mem[0].rd_id.num();
          occ_samples++;
        end
        env.tick();
      end
    join_none
    env.tick(1000);
    t0 = cycle;
    occ_on = 1;
    env.model.commit_log.delete();
    env.model.log_commits = 1;
    fl_tb_pkg::live_count.delete();
    fl_tb_pkg::log_releases = 1;
    foreach (env.mst[s]) l0[s] = env.mst[s].r_lines;
    env.tick(window);
    t1 = cycle;
    foreach (env.mst[s]) l1[s] = env.mst[s].r_lines;
    occ_on = 0;
    fl_tb_pkg::log_releases = 0;
    env.tick(600);
    env.model.log_commits = 0;
    load_stop = 1;
    worst = miss_rate_of(l0, l1, t0, t1);
    foreach (env.mem[s])
      $display("  memory %0d: at most %0d reads outstanding", s, env.mem[s].rd_out_max);
    occupancy_report(t0, t1);
    env.model.commit_log.delete();
    fl_tb_pkg::live_count.delete();
    fl_tb_pkg::releases.delete();
    occ_reads.delete();
    env.drain(100000);
  endtask

  task t_perf_miss_random();
    real rate;
    if (cfg.build != 0) env.error("the miss bandwidth target is set for the large build (96 MSHRs)");
    all_pf_fixed(0);
    settle();
    miss_bandwidth_run(0, 3000, rate);
    $display("perf_miss_random: %.3f lines per cycle per slice (worst slice), target 0.75", rate);
    if (rate < 0.75) env.error($sformatf("random miss bandwidth %.3f below 0.75", rate));
  endtask

  task t_perf_stream();
    real rate;
    if (cfg.build != 0) env.error("the stream bandwidth target is set for the large build (96 MSHRs)");
    all_pf_fixed(0);
    pf_fixed(0, 5);
    settle();
    miss_bandwidth_run(1, 3000, rate);
    $display("perf_stream: %.3f lines per cycle per slice (worst slice) at level 5, target 0.85", rate);
    if (rate < 0.85) env.error($sformatf("stream bandwidth %.3f below 0.85", rate));
  endtask

  // B's hit rate and latency alone and beside A's level-5 stream in disjoint ways
  task automatic isolation_phase(int s, addr_t ws[$], bit with_a, input int reads, output real hit_rate,
                                 output real mean_lat);
    bit [31:0] h0;
    bit [31:0] m0;
    bit [31:0] h1;
    bit [31:0] m1;
    longint lat_sum = 0;
    int done = 0;
    fl_burst pend[$];
    addr_t next = cfg.rand_line(s, 7) & ~48'hFFF;
    int a_out_bound = 4;
    int b_out_bound = 4;
    cnt(s, 1, CNT_HIT, h0);
    cnt(s, 1, CNT_MISS, m0);
    load_stop = 0;
    if (with_a)
      fork
        begin
          fl_burst a_pend[$];
          while (!load_stop) begin
            while (a_pend.size() > 0 && a_pend[0].done) void'(a_pend.pop_front());
            if (a_pend.size() < a_out_bound) begin
              a_pend.push_back(env.read(next, 15, 6, INCR, 12'(12'h100 + a_pend.size()), 0));
              next += 64 * 16;
              if (next[11:0] == 0)
                do next += 48'h1000; while (cfg.slice_of(next) != s);
            end
            env.tick();
          end
        end
      join_none
    env.tick(with_a ? 500 : 0);
    while (done < reads) begin
      while (pend.size() > 0 && pend[0].done) begin
        fl_burst b = pend.pop_front();
        lat_sum += b.t_done - b.t_addr;
        done++;
      end
      if (pend.size() < b_out_bound) pend.push_back(env.read(ws[$urandom_range(ws.size() - 1)], 0, 6, INCR,
                                                             12'(12'h200 + $urandom_range(7)), 1));
      env.tick();
    end
    load_stop = 1;
    foreach (pend[i]) env.wait_done(pend[i]);
    cnt(s, 1, CNT_HIT, h1);
    cnt(s, 1, CNT_MISS, m1);
    hit_rate = real'(h1 - h0) / real'((h1 - h0) + (m1 - m0) + 1e-9);
    mean_lat = real'(lat_sum) / real'(done);
    env.drain(100000);
  endtask

  task t_isolation(bit r10);
    addr_t ws[int][$];
    string tag = r10 ? "review_r10" : "perf_isolation";
    // A and B split the ways, MSHRs and write-backs
    env.part_write(0, PREG_WAYS, (32'h1 << cfg.ways) - (32'h1 << (cfg.ways / 2)));
    env.part_write(1, PREG_WAYS, (32'h1 << (cfg.ways / 2)) - 1);
    env.part_write(0, PREG_MSHR_MAX, cfg.mshrs - cfg.mshrs / 4);
    env.part_write(1, PREG_MSHR_MAX, cfg.mshrs / 4);
    env.part_write(0, PREG_WB_MAX, cfg.wbbs - 4);
    env.part_write(1, PREG_WB_MAX, 4);
    all_pf_fixed(0);
    pf_fixed(0, 5);
    settle();
    env.set_memory(100, 100, 100, 1);
    env.set_backpressure(100, 100);
    $display("%s: A streams 16-line bursts with at most 4 outstanding, B reads single lines with at most 4 outstanding",
             tag);
    for (int s = 0; s < cfg.slices; s++) begin
      real solo_hit;
      real solo_lat;
      real hit;
      real lat;
      ws[s] = {};
      for (int k = 0; k < 256; k++) ws[s].push_back(cfg.rand_line(s, 6));
      for (int k = 0; k < ws[s].size(); k++) void'(env.read(ws[s][k], 0, 6, INCR, rand_id(16), 1));
      env.drain();
      isolation_phase(s, ws[s], 0, 1000, solo_hit, solo_lat);
      isolation_phase(s, ws[s], 1, 1000, hit, lat);
      $display("%s: slice %0d B alone hit rate %.4f mean latency %.2f; beside A hit rate %.4f (%.1f%% of alone, target 98%%) mean latency %.2f (+%.1f%%, target at most 15%%)",
               tag, s, solo_hit, solo_lat, hit, 100.0 * hit / solo_hit, lat, 100.0 * (lat / solo_lat - 1.0));
      if (hit < 0.98 * solo_hit) env.error($sformatf("slice %0d: B's hit rate fell to %.4f of %.4f", s, hit, solo_hit));
      if (lat > 1.15 * solo_lat) env.error($sformatf("slice %0d: B's mean latency rose from %.2f to %.2f", s, solo_lat, lat));
    end
    full_rate_isolation(tag);
  endtask

  // B beside A's stream at the full rate that the slave takes, every slice at once
  localparam int FULL_RATE_SOLO_CYCLES = 1000;
  localparam int FULL_RATE_CYCLES = 3000;
  localparam int FULL_RATE_A_PART = 1;
  localparam int FULL_RATE_B_PART = 2;
  localparam int FULL_RATE_WARM_OPEN = 24;

  bit full_rate_stop;
  fl_burst full_rate_a_reads[int][$];
  fl_burst full_rate_b_reads[int][$];
  int full_rate_a_peak[int];

  // A keeps two ARs waiting, because the master starts the next AR in the cycle of a handshake only when
  // that AR is already queued
  task automatic full_rate_a(int s, int reads_max);
    fl_burst out[$];
    addr_t page = cfg.rand_line(s, 8) & ~addr_t'('hFFF);
    int line = 0;
    int issued = 0;
    full_rate_a_peak[s] = 0;
    while (!full_rate_stop) begin
      int waiting = 0;
      for (int i = out.size() - 1; i >= 0; i--)
        if (out[i].done || out[i].aborted) out.delete(i);
        else if (out[i].tag < 0) waiting++;
      if (out.size() - waiting > full_rate_a_peak[s]) full_rate_a_peak[s] = out.size() - waiting;
      if (waiting < 2 && out.size() < reads_max) begin
        fl_burst r = env.read(page + addr_t'(64 * line), 0, 6, INCR, 12'h500 + 12'(issued++ % 64),
                              FULL_RATE_A_PART);
        r.expect_resp = OKAY;
        out.push_back(r);
        full_rate_a_reads[s].push_back(r);
        line++;
        if (line == 64) begin
          page = cfg.rand_line(s, 8) & ~addr_t'('hFFF);
          line = 0;
        end
      end
      env.tick();
    end
  endtask

  // B's read overtakes A's queued ARs and waits only for the AR already presented
  task automatic full_rate_b(int s, addr_t lines[$], int reads_max);
    fl_burst out[$];
    while (!full_rate_stop) begin
      for (int i = out.size() - 1; i >= 0; i--)
        if (out[i].done || out[i].aborted) out.delete(i);
      if ($urandom_range(3) == 0 && out.size() < reads_max) begin
        fl_burst r = new(0, lines[$urandom_range(lines.size() - 1)], 0, 6, INCR, 12'h600 + 12'($urandom_range(31)),
                         4'(FULL_RATE_B_PART));
        env.route(r);
        r.expect_resp = OKAY;
        env.mst[r.slice].push_ahead(r);
        out.push_back(r);
        full_rate_b_reads[s].push_back(r);
      end
      env.tick();
    end
  endtask

  // B reads its working set once, every slice at once with at most FULL_RATE_WARM_OPEN reads open
  task automatic full_rate_warm(addr_t lines[int][$]);
    fl_burst pending[int][$];
    int next[int];
    bit busy = 1;
    for (int s = 0; s < cfg.slices; s++) begin
      pending[s] = {};
      next[s] = 0;
    end
    while (busy) begin
      busy = 0;
      for (int s = 0; s < cfg.slices; s++) begin
        for (int i = pending[s].size() - 1; i >= 0; i--)
          if (pending[s][i].done || pending[s][i].aborted) pending[s].delete(i);
        while (pending[s].size() < FULL_RATE_WARM_OPEN && next[s] < lines[s].size()) begin
          fl_burst r = env.read(lines[s][next[s]], 0, 6, INCR, 12'h600 + 12'(next[s] % 32), FULL_RATE_B_PART);
          r.expect_resp = OKAY;
          pending[s].push_back(r);
          next[s]++;
        end
        if (pending[s].size() > 0 || next[s] < lines[s].size()) busy = 1;
      end
      env.tick();
    end
    env.drain();
  endtask

  task automatic full_rate_phase(bit with_a, int cycles, addr_t lines[int][$], int a_reads, int b_reads,
                                 output real hit_rate[], output real mean_lat[], output real all_lat,
                                 output real a_rate[], output int a_peak[]);
    bit [31:0] h0[] = new[cfg.slices];
    bit [31:0] m0[] = new[cfg.slices];
    longint sum_all = 0;
    int n_all = 0;
    longint t0;
    hit_rate = new[cfg.slices];
    mean_lat = new[cfg.slices];
    a_rate = new[cfg.slices];
    a_peak = new[cfg.slices];
    for (int s = 0; s < cfg.slices; s++) begin
      cnt(s, FULL_RATE_B_PART, CNT_HIT, h0[s]);
      cnt(s, FULL_RATE_B_PART, CNT_MISS, m0[s]);
      full_rate_a_reads[s] = {};
      full_rate_b_reads[s] = {};
    end

    full_rate_stop = 0;
    t0 = cycle;
    for (int s = 0; s < cfg.slices; s++) begin
      automatic int k = s;
      fork
        full_rate_b(k, lines[k], b_reads);
      join_none
      if (with_a)
        fork
          full_rate_a(k, a_reads);
        join_none
    end
    env.tick(cycles);
    full_rate_stop = 1;
    env.drain(100000);

    for (int s = 0; s < cfg.slices; s++) begin
      bit [31:0] h1;
      bit [31:0] m1;
      longint sum = 0;
      int n = 0;
      cnt(s, FULL_RATE_B_PART, CNT_HIT, h1);
      cnt(s, FULL_RATE_B_PART, CNT_MISS, m1);
      hit_rate[s] = real'(h1 - h0[s]) / real'((h1 - h0[s]) + (m1 - m0[s]) + 1e-9);
      for (int i = 0; i < full_rate_b_reads[s].size(); i++) begin
        fl_burst b = full_rate_b_reads[s][i];
        if (!b.done) continue;
        sum += b.t_first - b.t_addr;
        n++;
      end
      if (n == 0) env.error($sformatf("full rate, slice %0d: no read of B answered", s));
      mean_lat[s] = real'(sum) / real'(n > 0 ? n : 1);
      sum_all += sum;
      n_all += n;

      a_rate[s] = 0.0;
      for (int i = 0; i < full_rate_a_reads[s].size(); i++)
        if (full_rate_a_reads[s][i].t_addr < t0 + cycles) a_rate[s] += 1.0 / real'(cycles);
      a_peak[s] = with_a ? full_rate_a_peak[s] : 0;
    end
    all_lat = real'(sum_all) / real'(n_all > 0 ? n_all : 1);
  endtask

  task full_rate_isolation(string tag);
    addr_t lines[int][$];
    int a_reads = cfg.robs * 3 / 4;
    int b_reads = cfg.robs / 4;
    int writes = cfg.wdbs / 2;
    real solo_hit[];
    real solo_lat[];
    real solo_all;
    real hit[];
    real lat[];
    real all;
    real a_rate[];
    int a_peak[];

    // Reset before the phase to clear the burst phase's registers, lines and prefetch streams. The burst
    // phase's counters are compared first, because the reset clears them.
    env.check_registers("end of the burst phase");
    env.reset_dut(4);
    env.replace_model();
    env.wait_init();

    // A and B at the shares of the stimulus, the only partitions that send
    all_pf_fixed(0);
    pf_fixed(FULL_RATE_A_PART, 5);
    env.part_write(FULL_RATE_A_PART, PREG_WAYS, (32'h1 << cfg.ways) - (32'h1 << (cfg.ways / 2)));
    env.part_write(FULL_RATE_B_PART, PREG_WAYS, (32'h1 << (cfg.ways / 2)) - 1);
    env.part_write(FULL_RATE_A_PART, PREG_MSHR_MAX, cfg.mshrs * 2 / 3);
    env.part_write(FULL_RATE_B_PART, PREG_MSHR_MAX, cfg.mshrs / 3);
    env.part_write(FULL_RATE_A_PART, PREG_WB_MAX, cfg.wbbs / 2);
    env.part_write(FULL_RATE_B_PART, PREG_WB_MAX, cfg.wbbs / 2);
    env.part_write(FULL_RATE_A_PART, PREG_ENTRIES, (32'(writes) << 16) | 32'(a_reads));
    env.part_write(FULL_RATE_B_PART, PREG_ENTRIES, (32'(writes) << 16) | 32'(b_reads));
    settle();

    // memory at 100 cycles, one line per cycle, answers in order
    env.set_memory(100, 100, 100, 1);
    foreach (env.mem[s]) env.mem[s].out_of_order = 0;
    env.set_backpressure(100, 100);
    foreach (env.mst[s]) env.mst[s].max_rd = cfg.robs;
    $display("%s: A (partition %0d) streams single-line reads back to back, at most %0d outstanding, B (partition %0d) reads single lines in one cycle of four, at most %0d outstanding, every slice at once after a reset",
             tag, FULL_RATE_A_PART, a_reads, FULL_RATE_B_PART, b_reads);

    // B's working set: two pages per slice
    for (int s = 0; s < cfg.slices; s++) begin
      lines[s] = {};
      for (int pg = 0; pg < 2; pg++) begin
        addr_t page = cfg.rand_line(s, 9) & ~addr_t'('hFFF);
        for (int k = 0; k < 64; k++) lines[s].push_back(page + addr_t'(64 * k));
      end
    end
    full_rate_warm(lines);

    full_rate_phase(0, FULL_RATE_SOLO_CYCLES, lines, a_reads, b_reads, solo_hit, solo_lat, solo_all, a_rate, a_peak);
    full_rate_phase(1, FULL_RATE_CYCLES, lines, a_reads, b_reads, hit, lat, all, a_rate, a_peak);

    for (int s = 0; s < cfg.slices; s++) begin
      $display("%s: full rate, slice %0d B alone hit rate %.4f mean latency %.2f; beside A hit rate %.4f (%.1f%% of alone, target 98%%) mean latency %.2f (%s%.1f%%); A took %.3f reads per cycle, at most %0d open",
               tag, s, solo_hit[s], solo_lat[s], hit[s], 100.0 * hit[s] / solo_hit[s], lat[s],
               (lat[s] >= solo_lat[s]) ? "+" : "", 100.0 * (lat[s] / solo_lat[s] - 1.0), a_rate[s], a_peak[s]);
      if (hit[s] < 0.98 * solo_hit[s])
        env.error($sformatf("full rate, slice %0d: B's hit rate fell to %.4f of %.4f", s, hit[s], solo_hit[s]));
    end
    $display("%s: full rate, all slices B's mean latency %.2f alone, %.2f beside A (%s%.1f%%, target at most 15%%, limit %.2f)",
             tag, solo_all, all, (all >= solo_all) ? "+" : "", 100.0 * (all / solo_all - 1.0), 1.15 * solo_all);
    if (all > 1.15 * solo_all)
      env.error($sformatf("full rate: B's mean latency rose from %.2f to %.2f over all slices", solo_all, all));
  endtask

  // prefetch streams in quiet traffic: one partition, one read outstanding
  task automatic stream_page(addr_t base, int part, bit [11:0] id);
    for (int i = 0; i < 64; i++) begin
      fl_burst r = env.read(base + addr_t'(64 * i), 0, 6, INCR, id, part);
      r.expect_resp = OKAY;
      env.wait_done(r);
    end
  endtask

  task automatic stat_check(int p, string tag);
    bit [31:0] v;
    bit [15:0] offs[5] = '{CNT_HIT, CNT_MISS, CNT_PF_ISSUED, CNT_PF_USED, CNT_EVICT_UNUSED};
    string names[5] = '{"HIT", "MISS", "PF_ISSUED", "PF_USED", "EVICT_UNUSED"};
    for (int s = 0; s < cfg.slices; s++)
      foreach (offs[k]) begin
        longint want = env.model.counter(s, p, offs[k]);
        cnt(s, p, offs[k], v);
        if (v != 32'(want))
          env.error($sformatf("%s: slice %0d partition %0d %s reads %0d, model counts %0d", tag, s, p, names[k], v,
                              want));
      end
  endtask

  // prefetch and demand allocations of one page in the log, from entry first on
  function void page_allocs(addr_t page, int first, output bit [63:0] pf, output bit [63:0] dem, output int twice);
    pf = 0;
    dem = 0;
    twice = 0;
    for (int j = first; j < env.model.alloc_log.size(); j++) begin
      alloc_rec_t r = env.model.alloc_log[j];
      int y = int'(r.la & 63);
      if ((r.la >> 6) != page) continue;
      if (pf[y] || dem[y]) twice++;
      if (r.prefetch) pf[y] = 1'b1;
      else dem[y] = 1'b1;
    end
  endfunction

  task t_prefetch_stream();
    int p = $urandom_range(cfg.parts - 1);
    int per_slice = (cfg.slices > 2) ? 1 : 2;
    env.set_memory(40, 40, 100);
    env.set_backpressure(100, 100);
    all_pf_fixed(0);
    settle();
    env.model.pf_quiet = 1;
    env.model.log_allocs = 1;
    $display("prefetch_stream: partition %0d, %0d fresh pages per slice and level", p, per_slice);

    for (int level = 0; level <= 5; level++) begin
      addr_t pages_read[$];
      int first = env.model.alloc_log.size();
      bit [31:0] iss0[int];
      bit [31:0] use0[int];
      int pred_count[int];
      pf_fixed(p, level);
      settle();
      for (int s = 0; s < cfg.slices; s++) begin
        cnt(s, p, CNT_PF_ISSUED, iss0[s]);
        cnt(s, p, CNT_PF_USED, use0[s]);
        pred_count[s] = 0;
      end

      for (int s = 0; s < cfg.slices; s++)
        for (int k = 0; k < per_slice; k++) begin
          addr_t base = cfg.rand_line(s, 9) & ~48'hFFF;
          pages_read.push_back(base);
          stream_page(base, p, 12'(12'h300 + level));
        end
      env.tick(400);
      env.drain();
      if (env.model.pf_check() != 0) env.error($sformatf("level %0d: the streams left lines unallocated", level));

      // prefetched lines against the prediction, page by page
      foreach (pages_read[i]) begin
        addr_t page = pages_read[i] >> 12;
        int s = cfg.slice_of(pages_read[i]);
        bit [63:0] pred = env.model.pf_predicted(page);
        bit [63:0] pf;
        bit [63:0] dem;
        int twice;
        page_allocs(page, first, pf, dem, twice);
        pred_count[s] += $countones(pred);
        if (pf != pred)
          env.error($sformatf("level %0d slice %0d page 0x%0h: prefetched lines %016h, model predicts %016h", level, s,
                              page, pf, pred));
        if (twice != 0) env.error($sformatf("level %0d page 0x%0h: %0d lines allocated twice", level, page, twice));
        if ((pf | dem) != '1)
          env.error($sformatf("level %0d page 0x%0h: lines %016h never allocated", level, page, ~(pf | dem)));
        if (level == 0 && pf != 0) env.error($sformatf("level 0 page 0x%0h: prefetched lines %016h", page, pf));
        if (level > 0 && pf == 0) env.error($sformatf("level %0d page 0x%0h: nothing prefetched", level, page));
        if (i == 0)
          $display("prefetch_stream: level %0d page 0x%0h %0d lines prefetched, %0d by demand misses", level, page,
                   $countones(pf), $countones(dem));
      end
      for (int j = first; j < env.model.alloc_log.size(); j++) begin
        bit hit = 0;
        foreach (pages_read[i]) if ((env.model.alloc_log[j].la >> 6) == (pages_read[i] >> 12)) hit = 1;
        if (!hit && env.model.alloc_log[j].prefetch)
          env.error($sformatf("level %0d: prefetch of line 0x%0h outside the pages read", level,
                              env.model.alloc_log[j].la));
      end

      // counters; every prefetched line is read once after it was filled
      stat_check(p, $sformatf("level %0d", level));
      for (int s = 0; s < cfg.slices; s++) begin
        bit [31:0] iss1;
        bit [31:0] use1;
        bit [31:0] lv;
        cnt(s, p, CNT_PF_ISSUED, iss1);
        cnt(s, p, CNT_PF_USED, use1);
        cnt(s, p, CNT_THR_LEVEL, lv);
        if (iss1 - iss0[s] != 32'(pred_count[s]))
          env.error($sformatf("level %0d slice %0d: PF_ISSUED rose by %0d, %0d lines predicted", level, s,
                              iss1 - iss0[s], pred_count[s]));
        if (use1 - use0[s] != iss1 - iss0[s])
          env.error($sformatf("level %0d slice %0d: PF_USED rose by %0d, PF_ISSUED by %0d", level, s, use1 - use0[s],
                              iss1 - iss0[s]));
        if (lv[2:0] != 3'(level)) env.error($sformatf("slice %0d THR_LEVEL %0d under fixed level %0d", s, lv[2:0], level));
      end
    end
    prefetch_tokens(p);
    stat_check(p, "end");
  endtask

  // tokens: N small and P long, so the stream runs over many windows
  task automatic prefetch_tokens(int p);
    int n_tok = 3;
    int per = 256;
    longint t_write;
    pf_fixed(p, 5);
    env.part_write(p, PREG_PF_TOKENS, (32'(per) << 16) | 32'(n_tok));
    t_write = cycle;
    settle();
    for (int s = 0; s < ((cfg.slices > 2) ? 2 : cfg.slices); s++) begin
      addr_t base = cfg.rand_line(s, 10) & ~48'hFFF;
      addr_t page = base >> 12;
      int first = env.model.alloc_log.size();
      longint t[$];
      longint t0;
      int best = 1 << 30;
      int best_phase = 0;
      fl_burst r = env.read(base, 0, 6, INCR, 12'h3F0, p);
      r.expect_resp = OKAY;
      env.wait_done(r);
      t0 = cycle;
      do begin
        env.tick(64);
        t.delete();
        for (int j = first; j < env.model.alloc_log.size(); j++)
          if (env.model.alloc_log[j].prefetch && (env.model.alloc_log[j].la >> 6) == page)
            t.push_back(env.model.alloc_log[j].cycle);
      end while (t.size() < 63 && cycle - t0 < (63 / n_tok + 4) * per);
      env.tick(per);
      t.delete();
      for (int j = first; j < env.model.alloc_log.size(); j++)
        if (env.model.alloc_log[j].prefetch && (env.model.alloc_log[j].la >> 6) == page)
          t.push_back(env.model.alloc_log[j].cycle);
      if (t.size() != 63)
        env.error($sformatf("slice %0d: %0d prefetch allocations of page 0x%0h under tokens, 63 expected", s, t.size(),
                            page));
      if (t.size() == 0) continue;

      // windows start the cycle after the write; the phase search covers
      // the monitor's cycle offset and the probe's way to its commit
      for (int ph = -2; ph <= 16; ph++) begin
        int count[longint];
        int worst = 0;
        foreach (t[i]) begin
          longint w = (t[i] - (t_write + 1 + ph)) / per;
          count[w] = count.exists(w) ? count[w] + 1 : 1;
          if (count[w] > worst) worst = count[w];
        end
        if (worst < best) begin
          best = worst;
          best_phase = ph;
        end
      end
      $display("prefetch_stream: slice %0d tokens N %0d P %0d, %0d allocations over %0d cycles, at most %0d per window (phase %0d)",
               s, n_tok, per, t.size(), t[$] - t[0], best, best_phase);
      if (best > n_tok)
        env.error($sformatf("slice %0d: %0d prefetch allocations in one window of %0d cycles, PF_TOKENS N %0d", s, best,
                            per, n_tok));
      // 63 allocations need 21 windows, and the first may land in the last cycle of its window
      if (t.size() == 63 && t[$] - t[0] < longint'(63 / n_tok - 2) * per + 1)
        env.error($sformatf("slice %0d: 63 prefetches in %0d cycles, the tokens did not pace the stream", s,
                            t[$] - t[0]));
    end
    if (env.model.pf_check() != 0) env.error("the stream under tokens left lines unallocated");
    env.part_write(p, PREG_PF_TOKENS, {16'd64, 16'd64});
    settle();
  endtask

  // two partitions in disjoint ways under random traffic, then both masks
  // moved under traffic so each takes ways holding the other's lines
  bit [31:0] mask_old[2];
  bit [31:0] mask_new[2];
  longint mask_cycle[2];
  int mask_phase_start;

  // prefetch probes go on after the masters are idle
  task automatic wait_commits_quiet();
    longint c;
    do begin
      c = env.model.commits;
      env.tick(200);
    end while (env.model.commits != c);
  endtask

  task automatic occupancy_check(string tag);
    bit [31:0] v;
    int own[int];
    longint occupied[] = new[cfg.slices];
    wait_commits_quiet();
    foreach (env.model.sets[k]) begin
      fl_set st = env.model.sets[k];
      for (int w = 0; w < st.ways; w++)
        if (st.valid[w] && !st.lost[w]) begin
          int key = (k / cfg.sets) * cfg.parts + st.owner[w];
          own[key] = own.exists(key) ? own[key] + 1 : 1;
        end
    end
    for (int s = 0; s < cfg.slices; s++)
      for (int p = 0; p < cfg.parts; p++) begin
        longint want = env.model.counter(s, p, CNT_OCCUPANCY);
        int lines = own.exists(s * cfg.parts + p) ? own[s*cfg.parts+p] : 0;
        cnt(s, p, CNT_OCCUPANCY, v);
        occupied[s] += v[15:0];
        if (v[15:0] != 16'(want))
          env.error($sformatf("%s: slice %0d partition %0d OCCUPANCY %0d, model %0d", tag, s, p, v[15:0], want));
        if (want != lines)
          env.error($sformatf("%s: slice %0d partition %0d model occupancy %0d, model sets hold %0d lines", tag, s, p,
                              want, lines));
        if (p < 2 && s == 0) $display("way_masks: %s slice 0 partition %0d holds %0d lines", tag, p, v[15:0]);
      end
    foreach (occupied[s]) env.check_occupancy_bound(s, occupied[s], tag);
  endtask

  task automatic mask_writer(int after);
    while (env.model.alloc_log.size() < mask_phase_start + after) env.tick();
    env.part_write(0, PREG_WAYS, mask_new[0]);
    mask_cycle[0] = cycle;
    env.part_write(1, PREG_WAYS, mask_new[1]);
    mask_cycle[1] = cycle;
  endtask

  task t_way_masks();
    int n = 1500 * cfg.slices;
    bit [31:0] full = (32'h1 << cfg.ways) - 1;
    int q = (cfg.ways < 4) ? 1 : cfg.ways / 4;
    int moved[2];
    int taken[2];
    int count[2];
    int window = 0;
    void'($value$plusargs("lines=%d", n));
    mask_old[0] = (32'h1 << (cfg.ways / 2)) - 1;
    mask_old[1] = full & ~mask_old[0];
    mask_new[0] = ((mask_old[0] << q) | (mask_old[0] >> (cfg.ways - q))) & full;
    mask_new[1] = full & ~mask_new[0];
    $display("way_masks: partition 0 ways %0h then %0h, partition 1 ways %0h then %0h", mask_old[0], mask_new[0],
             mask_old[1], mask_new[1]);
    env.model.log_allocs = 1;
    env.set_backpressure(80, 80);
    foreach (env.mem[s]) begin
      env.mem[s].lat_min = 20;
      env.mem[s].lat_max = 200;
      env.mem[s].ar_pct = 80;
      env.mem[s].aw_pct = 80;
      env.mem[s].w_pct = 80;
    end
    env.part_write(0, PREG_WAYS, mask_old[0]);
    env.part_write(1, PREG_WAYS, mask_old[1]);
    all_pf_fixed(2);
    settle();

    mask_phase_start = env.model.alloc_log.size();
    run_random(n, 2, 4);
    env.drain(200000);
    occupancy_check("disjoint masks");
    env.check_registers("way_masks, disjoint masks");

    mask_phase_start = env.model.alloc_log.size();
    mask_cycle = '{0, 0};
    fork
      run_random(n, 2, 5);
      mask_writer(n / 4);
    join
    env.drain(200000);
    occupancy_check("after the move");
    env.check_registers("way_masks, after the move");
    if (mask_cycle[1] == 0) env.error("the masks were never moved under traffic");
    $display("way_masks: WAYS writes completed at cycles %0d and %0d", mask_cycle[0], mask_cycle[1]);

    // every allocation lies in the mask in force at its commit
    moved = '{0, 0};
    taken = '{0, 0};
    count = '{0, 0};
    for (int j = 0; j < env.model.alloc_log.size(); j++) begin
      alloc_rec_t r = env.model.alloc_log[j];
      bit [31:0] allowed;
      if (r.part > 1) begin
        env.error($sformatf("allocation by partition %0d, which sent nothing", r.part));
        continue;
      end
      count[r.part]++;
      if (j < mask_phase_start || r.cycle < mask_cycle[r.part] - 1) allowed = mask_old[r.part];
      else if (r.cycle <= mask_cycle[r.part] + 4 + 2) begin
        allowed = mask_old[r.part] | mask_new[r.part];
        window++;
      end else begin
        allowed = mask_new[r.part];
        if (!mask_old[r.part][r.way]) begin
          moved[r.part]++;
          if (r.vvalid && r.vpart != r.part) taken[r.part]++;
        end
      end
      if (!allowed[r.way])
        env.error($sformatf("slice %0d cycle %0d: partition %0d allocated line 0x%0h in way %0d, mask %0h", r.slice,
                            r.cycle, r.part, r.la, r.way, allowed));
    end
    $display("way_masks: %0d and %0d allocations; after the move %0d and %0d in the new ways, %0d and %0d of them evicting the other partition's line, %0d in the register window",
             count[0], count[1], moved[0], moved[1], taken[0], taken[1], window);
    for (int p = 0; p < 2; p++)
      if (taken[p] == 0)
        env.error($sformatf("partition %0d never evicted the other's line from its new ways, so the move was not exercised",
                            p));
    stat_check(0, "way_masks");
    stat_check(1, "way_masks");
  endtask

  // register read-back against the register tables
  bit [31:0] last_read;

  task expect_reg(bit [15:0] addr, bit [31:0] want, string what);
    bit [31:0] v;
    env.apb.rd(addr, v);
    last_read = v;
    if (v !== want) env.error($sformatf("%s (0x%04h) reads 0x%08h, expected 0x%08h", what, addr, v, want));
  endtask

  task expect_unmapped(bit [15:0] addr);
    bit [31:0] v;
    bit err;
    env.apb.read(addr, v, err);
    if (!err || v != 0) env.error($sformatf("read of unmapped 0x%04h gave 0x%08h, PSLVERR %0b", addr, v, err));
    env.apb.write(addr, 32'hFFFF_FFFF, err);
    if (!err) env.error($sformatf("write to unmapped 0x%04h not answered PSLVERR", addr));
  endtask

  // a register of the given fields, written all ones, then a pattern, then its reset value
  task rw_field(bit [15:0] addr, bit [31:0] mask, bit [31:0] reset_value, string what);
    bit [31:0] pattern = 32'hA5C3_5A3C;
    expect_reg(addr, reset_value, {what, " reset"});
    env.apb.wr(addr, 32'hFFFF_FFFF);
    expect_reg(addr, mask, {what, " all ones"});
    env.apb.wr(addr, pattern);
    expect_reg(addr, pattern & mask, {what, " pattern"});
    env.apb.wr(addr, reset_value);
    expect_reg(addr, reset_value, {what, " restored"});
  endtask

  // a read-only register keeps its value under a write
  task ro_reg(bit [15:0] addr, bit [31:0] want, string what);
    bit err;
    expect_reg(addr, want, what);
    env.apb.write(addr, ~want, err);
    if (err) env.error($sformatf("write to read-only %s answered PSLVERR", what));
    expect_reg(addr, want, {what, " after a write"});
  endtask

  // every counter register of every slice against the model
  task check_counters(string when);
    bit [15:0] offsets[] = '{CNT_HIT, CNT_MISS, CNT_PF_ISSUED, CNT_PF_USED, CNT_EVICT_UNUSED, CNT_OCCUPANCY};
    longint occupied[] = new[cfg.slices];
    for (int s = 0; s < cfg.slices; s++)
      for (int p = 0; p < cfg.parts; p++) begin
        fl_thr_state t = env.model.thr[s][p];
        foreach (offsets[i]) begin
          expect_reg(cnt_reg(s, p, offsets[i]), 32'(env.model.counter(s, p, offsets[i])),
                     $sformatf("%s: slice %0d part %0d counter 0x%02h", when, s, p, offsets[i]));
          if (offsets[i] == CNT_OCCUPANCY) occupied[s] += last_read[15:0];
        end
        expect_reg(cnt_reg(s, p, 16'h18), {16'(t.closes), 13'h0, 3'(t.level)},
                   $sformatf("%s: slice %0d part %0d THR_LEVEL", when, s, p));
        expect_reg(cnt_reg(s, p, 16'h1C), {16'(t.max), 16'(t.prev)},
                   $sformatf("%s: slice %0d part %0d THR_AVG", when, s, p));
        expect_reg(cnt_reg(s, p, 16'h24), {16'(t.cnt[1]), 16'(t.cnt[0])},
                   $sformatf("%s: slice %0d part %0d THR_CNT0", when, s, p));
        expect_reg(cnt_reg(s, p, 16'h28), 32'(16'(t.cnt[2])), $sformatf("%s: slice %0d part %0d THR_CNT1", when, s, p));
        expect_reg(cnt_reg(s, p, 16'h2C), {16'(t.cnt[4]), 16'(t.cnt[3])},
                   $sformatf("%s: slice %0d part %0d THR_CNT2", when, s, p));
      end
    foreach (occupied[s]) env.check_occupancy_bound(s, occupied[s], when);
  endtask

  task registers_readback();
    bit [31:0] all_ways = (cfg.ways == 16) ? 32'hFFFF : (32'h1 << cfg.ways) - 1;
    bit [31:0] v;
    bit err;

    // global
    ro_reg(REG_ID, cfg.id_value, "ID");
    for (int i = 0; i < 3; i++) ro_reg(REG_BUILD0 + 16'(4 * i), cfg.build_regs[i], $sformatf("BUILD%0d", i));
    env.apb.wr(REG_CTRL, 32'hFFFF_FFFE);
    expect_reg(REG_CTRL, 0, "CTRL");
    ro_reg(REG_STATUS, 32'h1, "STATUS");
    rw_field(REG_MAINT_ADDR_LO, 32'hFFFF_FFC0, 0, "MAINT_ADDR_LO");
    rw_field(REG_MAINT_ADDR_HI, 32'h0000_FFFF, 0, "MAINT_ADDR_HI");
    rw_field(REG_MAINT_SIZE, 32'hFFFF_FFFF, 0, "MAINT_SIZE");
    ro_reg(REG_MAINT_STATUS, 32'h1, "MAINT_STATUS");
    expect_reg(REG_INT_STATUS, 0, "INT_STATUS reset");
    env.apb.wr(REG_INT_STATUS, 32'hFFFF_FFFF);
    expect_reg(REG_INT_STATUS, 0, "INT_STATUS after clearing nothing");
    rw_field(REG_INT_ENABLE, 32'h7F, 32'h0A, "INT_ENABLE");
    rw_field(REG_DRAIN, 32'h1F1F, 32'h040C, "DRAIN");
    expect_reg(REG_SCRUB, 0, "SCRUB reset");
    env.apb.wr(REG_SCRUB, 32'hFFFF_FFFF);
    expect_reg(REG_SCRUB, 32'h00FF_FFFF, "SCRUB all ones");
    env.apb.wr(REG_SCRUB, 0);
    expect_reg(REG_SCRUB, 0, "SCRUB off");

    // byte lanes without a strobe keep their bytes
    env.apb.write(REG_DRAIN, 32'hFFFF_FFFF, err, 4'h1);
    expect_reg(REG_DRAIN, 32'h041F, "DRAIN after a byte-0 write");
    env.apb.wr(REG_DRAIN, 32'h040C);
    env.apb.write(REG_MAINT_SIZE, 32'h1234_5678, err, 4'hA);
    expect_reg(REG_MAINT_SIZE, 32'h1200_5600, "MAINT_SIZE after a write of bytes 1 and 3");
    env.apb.wr(REG_MAINT_SIZE, 0);

    // seeds and LFSR state, with a zero seed loading 1
    expect_reg(REG_LFSR_SEED, 32'h1D2B_ACE1, "LFSR_SEED reset");
    for (int s = 0; s < cfg.slices; s++) ro_reg(slice_reg(s, SREG_LFSR_STATE), 32'h1D2B_ACE1, "LFSR_STATE reset");
    env.apb.wr(REG_LFSR_SEED, 32'h1234_5678);
    expect_reg(REG_LFSR_SEED, 32'h1234_5678, "LFSR_SEED");
    for (int s = 0; s < cfg.slices; s++) expect_reg(slice_reg(s, SREG_LFSR_STATE), 32'h1234_5678, "LFSR_STATE");
    env.apb.wr(REG_LFSR_SEED, 0);
    expect_reg(REG_LFSR_SEED, 0, "LFSR_SEED zero");
    for (int s = 0; s < cfg.slices; s++)
      expect_reg(slice_reg(s, SREG_LFSR_STATE), 32'h0001_0001, "LFSR_STATE from zero seeds");
    env.apb.wr(REG_LFSR_SEED, 32'h1D2B_ACE1);

    // MAINT_CMD keeps a refused write
    env.apb.write(REG_MAINT_CMD, 32'hFFFF_FFF0, err);
    if (!err) env.error("MAINT_CMD write of reserved OP 0 not answered PSLVERR");
    expect_reg(REG_MAINT_CMD, 32'h0FFF_0FF0, "MAINT_CMD after a refused write");
    ro_reg(REG_MAINT_STATUS, 32'h1, "MAINT_STATUS after a refused command");

    // partitions
    for (int p = 0; p < cfg.parts; p++) begin
      string n = $sformatf("PART[%0d].", p);
      rw_field(part_reg(p, PREG_WAYS), all_ways, all_ways, {n, "WAYS"});
      rw_field(part_reg(p, PREG_MSHR_MAX), 32'h7F, cfg.mshrs, {n, "MSHR_MAX"});
      rw_field(part_reg(p, PREG_PF_TOKENS), 32'hFFFF_00FF, 32'h0040_0040, {n, "PF_TOKENS"});
      rw_field(part_reg(p, PREG_RETAIN), 32'h33, 0, {n, "RETAIN"});
      rw_field(part_reg(p, PREG_PF_REUSE), 32'h7F7F_FFFF, 32'h0519_0800, {n, "PF_REUSE"});
      rw_field(part_reg(p, PREG_PF_ACC), 32'h7F, 32'd80, {n, "PF_ACC"});
      rw_field(part_reg(p, PREG_WB_MAX), 32'h3F, cfg.wbbs + cfg.mwrs, {n, "WB_MAX"});
      rw_field(part_reg(p, PREG_ENTRIES), 32'h003F_00FF, (32'(cfg.wdbs) << 16) | 32'(cfg.robs), {n, "ENTRIES"});
      // a level above 5 loads 5 into every slice's throttle
      expect_reg(part_reg(p, PREG_PF), 32'h30, {n, "PF reset"});
      env.apb.wr(part_reg(p, PREG_PF), 32'hFFFF_FFFF);
      expect_reg(part_reg(p, PREG_PF), 32'h173, {n, "PF all ones"});
      settle();
      for (int s = 0; s < cfg.slices; s++)
        expect_reg(cnt_reg(s, p, CNT_THR_LEVEL), 32'd5, $sformatf("slice %0d %sTHR_LEVEL at PF.LEVEL 7", s, n));
      env.apb.wr(part_reg(p, PREG_PF), 32'h30);
      expect_reg(part_reg(p, PREG_PF), 32'h30, {n, "PF restored"});
      settle();
      expect_unmapped(part_reg(p, 16'h24));
      expect_unmapped(part_reg(p, 16'hFC));
    end
    if (cfg.parts < 16) expect_unmapped(part_reg(cfg.parts, PREG_PF));

    // slices
    for (int s = 0; s < cfg.slices; s++) begin
      string n = $sformatf("slice %0d ", s);
      ro_reg(slice_reg(s, SREG_STATUS), 32'h1, {n, "SLICE_STATUS"});
      ro_reg(slice_reg(s, SREG_ERR_COUNT), 0, {n, "ERR_COUNT"});
      ro_reg(slice_reg(s, SREG_ERR_INFO), 0, {n, "ERR_INFO"});
      ro_reg(slice_reg(s, SREG_ERR_ADDR_LO), 0, {n, "ERR_ADDR_LO"});
      ro_reg(slice_reg(s, SREG_ERR_ADDR_HI), 0, {n, "ERR_ADDR_HI"});
      ro_reg(slice_reg(s, SREG_PQ_HEAD_HI), 0, {n, "PQ_HEAD_HI"});
      ro_reg(slice_reg(s, SREG_PQ_STATUS), 0, {n, "PQ_STATUS"});
      expect_reg(slice_reg(s, SREG_PQ_POP), 0, {n, "PQ_POP of an empty queue"});
      expect_unmapped(slice_reg(s, 16'h004));
      if (cfg.parts < 16) expect_unmapped(cnt_reg(s, cfg.parts, CNT_HIT));
    end
    if (cfg.slices < 8) expect_unmapped(slice_reg(cfg.slices, SREG_STATUS));
    check_counters("after reset");

    // traffic, then the counters and STAT_CLEAR
    all_pf_fixed(0);
    settle();
    for (int s = 0; s < cfg.slices; s++)
      for (int k = 0; k < 24; k++) begin
        addr_t a = cfg.rand_line(s);
        fl_burst w = env.write(a, 0, 6, INCR, rand_id(16), k % cfg.parts);
        if (k % 3 == 0) void'(env.read(a, 0, 6, INCR, rand_id(16), (k + 1) % cfg.parts));
      end
    env.drain();
    env.tick(28 * cfg.parts);
    check_counters("after traffic");
    env.apb.wr(REG_CTRL, 32'h1);
    check_counters("after STAT_CLEAR");

    // W1C and the error interrupt, by a misrouted read
    if (cfg.slices > 1) begin
      fl_burst r = new(0, cfg.rand_line(1), 0, 6, INCR, rand_id(), 0);
      env.send(r, 0);
      env.wait_done(r);
      expect_reg(REG_INT_STATUS, 32'h40, "INT_STATUS after a misrouted read");
      env.apb.wr(REG_INT_STATUS, 32'h3F);
      expect_reg(REG_INT_STATUS, 32'h40, "INT_STATUS after clearing other bits");
      if (apb_vif.irq_error !== 1'b0) env.error("irq_error high with MISROUTE disabled");
      env.apb.wr(REG_INT_ENABLE, 32'h4A);
      env.tick(2);
      if (apb_vif.irq_error !== 1'b1) env.error("irq_error low with MISROUTE set and enabled");
      env.apb.wr(REG_INT_STATUS, 32'h40);
      expect_reg(REG_INT_STATUS, 0, "INT_STATUS after clearing MISROUTE");
      env.tick(2);
      if (apb_vif.irq_error !== 1'b0) env.error("irq_error high after MISROUTE was cleared");
      env.apb.wr(REG_INT_ENABLE, 32'h0A);
    end
  endtask

  // throttle: intervals at the floor under the reuse and accuracy policies
  int level_seen[8][16];
  int closes_seen[8][16];
  int max_seen[8][16];
  int rises[8][16];
  int falls[8][16];
  int phases[8][16];
  bit thr_watch_stop;
  int traffic_done;

  task watch_throttle(int p);
    for (int s = 0; s < cfg.slices; s++) begin
      level_seen[s][p] = env.model.level(s, p);
      closes_seen[s][p] = env.model.closes(s, p);
      max_seen[s][p] = env.model.thr[s][p].max;
    end
    while (!thr_watch_stop) begin
      env.tick();
      for (int s = 0; s < cfg.slices; s++)
        if (env.model.closes(s, p) != closes_seen[s][p]) begin
          int lv = env.model.level(s, p);
          if (lv > level_seen[s][p]) rises[s][p]++;
          if (lv < level_seen[s][p]) falls[s][p]++;
          if (env.model.thr[s][p].max < max_seen[s][p]) phases[s][p]++;
          level_seen[s][p] = lv;
          closes_seen[s][p] = env.model.closes(s, p);
          max_seen[s][p] = env.model.thr[s][p].max;
        end
    end
  endtask

  // In an address space too small for regions, the reuse partition's stream walks the upper half in order and
  // the accuracy partition keeps to the lower half. Random fresh lines there meet resident lines often enough
  // to keep the stream's reuse from falling to a phase reset.
  bit thr_halves;

  function addr_t lower_half(addr_t a);
    if (thr_halves) a[cfg.pa_w-1] = 1'b0;
    return a;
  endfunction

  // full-line writes and some reads over a few sets per slice; fresh lines only when streaming
  task reuse_traffic(int s, int part, addr_t pool[$], int requests, bit stream, int sets_of[$], addr_t walk[$]);
    int sent = 0;
    int step = 0;
    while (sent < requests) begin
      if (env.mst[s].outstanding() < 24) begin
        addr_t a;
        if (stream && walk.size() > 0) begin
          a = walk[step];
          step = (step + 1) % walk.size();
        end else if (stream) a = cfg.line_in_set(s, sets_of[$urandom_range(sets_of.size() - 1)], 8);
        else a = pool[$urandom_range(pool.size() - 1)];
        if ($urandom_range(3) == 0) void'(env.read(a, 0, 6, INCR, rand_id(32), part));
        else void'(env.write(a, 0, 6, INCR, rand_id(32), part));
        sent++;
      end else env.tick();
    end
  endtask

  // reads through whole pages in order, or single reads of fresh lines
  task accuracy_traffic(int s, int part, int lines, bit sequential);
    int sent = 0;
    addr_t page = lower_half(cfg.rand_line(s, 9) & ~48'hFFF);
    int index = 0;
    while (sent < lines) begin
      if (env.mst[s].outstanding() < 8) begin
        addr_t a;
        if (sequential) begin
          a = page + addr_t'(64 * index);
          index++;
          if (index == 64) begin
            index = 0;
            page = lower_half(cfg.rand_line(s, 9) & ~48'hFFF);
          end
        end else a = lower_half(cfg.rand_line(s, 10));
        void'(env.read(a, 0, 6, INCR, rand_id(32), part));
        sent++;
      end else env.tick();
    end
  endtask

  task t_throttle();
    int floor = 64 * cfg.parts;
    bit two_parts = (cfg.parts == 2);
    int reuse_part = two_parts ? 0 : 1;
    int acc_part = two_parts ? 1 : 2;
    int reuse_ways = two_parts ? cfg.ways / 2 : 2;
    int pool_sets = (cfg.sets < 16) ? cfg.sets : 16;
    int requests = 4 * floor;
    thr_halves = (cfg.pa_w < 48);
    env.set_memory(10, 40, 100);
    env.set_backpressure(100, 100);
    all_pf_fixed(0);
    if (!two_parts) begin
      env.part_write(0, PREG_WAYS, 32'h0);
      env.part_write(3, PREG_WAYS, 32'h0);
    end
    env.part_write(reuse_part, PREG_WAYS, (32'h1 << reuse_ways) - 1);
    env.part_write(acc_part, PREG_WAYS, 32'h1 << reuse_ways);
    // the reuse partition prefetches nothing, so its hits are its own
    env.part_write(reuse_part, PREG_PF_TOKENS, 32'h0040_0000);
    env.part_write(reuse_part, PREG_PF_REUSE, {1'b0, 7'd5, 1'b0, 7'd25, 16'(floor)});
    env.part_write(acc_part, PREG_PF_REUSE, {1'b0, 7'd5, 1'b0, 7'd25, 16'd1});
    env.part_write(acc_part, PREG_PF_ACC, 32'd80);
    env.part_write(reuse_part, PREG_PF, 32'h30);
    env.part_write(acc_part, PREG_PF, 32'h32);
    settle();
    thr_watch_stop = 0;
    traffic_done = 0;
    fork
      watch_throttle(reuse_part);
      watch_throttle(acc_part);
    join_none

    for (int s = 0; s < cfg.slices; s++) begin
      int ss = s;
      fork
        begin
          addr_t pool[$];
          int sets_of[$];
          addr_t walk[$];
          for (int k = 0; k < pool_sets; k++) begin
            int st = (pool_sets < 16) ? k : $urandom_range(cfg.sets - 1);
            sets_of.push_back(st);
            for (int i = 0; i < 2 * reuse_ways; i++) pool.push_back(cfg.line_in_set(ss, st, 8));
          end
          if (thr_halves)
            for (addr_t a = addr_t'(1) << (cfg.pa_w - 1); a < (addr_t'(1) << cfg.pa_w); a += 64)
              if (cfg.slice_of(a) == ss && !(a inside {pool})) walk.push_back(a);
          // reuse: a pool of twice the partition's ways per set, then a stream of fresh lines
          reuse_traffic(ss, reuse_part, pool, 3 * requests / 2, 0, sets_of, walk);
          reuse_traffic(ss, reuse_part, pool, 3 * requests, 1, sets_of, walk);
          reuse_traffic(ss, reuse_part, pool, requests, 0, sets_of, walk);
          traffic_done++;
        end
        begin
          // accuracy: pages read in order, then fresh single lines
          accuracy_traffic(ss, acc_part, cfg.sets + 3 * floor, 1);
          accuracy_traffic(ss, acc_part, 3 * floor, 0);
          accuracy_traffic(ss, acc_part, 2 * floor, 1);
          traffic_done++;
        end
      join_none
    end
    while (traffic_done < 2 * cfg.slices) env.tick();
    env.drain(200000);
    // prefetch streams run out and the last computations finish
    env.tick(2000);
    thr_watch_stop = 1;
    env.tick(2);

    for (int s = 0; s < cfg.slices; s++)
      for (int i = 0; i < 2; i++) begin
        int p = (i == 0) ? reuse_part : acc_part;
        env.note($sformatf("throttle: slice %0d part %0d closed %0d intervals, %0d rises, %0d falls, %0d phase resets, level %0d",
                           s, p, env.model.closes(s, p), rises[s][p], falls[s][p], phases[s][p], env.model.level(s, p)));
        if (env.model.closes(s, p) < 4)
          env.error($sformatf("slice %0d part %0d: %0d intervals closed, expected at least 4", s, p, env.model.closes(s, p)));
        if (rises[s][p] == 0) env.error($sformatf("slice %0d part %0d: the level never rose", s, p));
        if (falls[s][p] == 0) env.error($sformatf("slice %0d part %0d: the level never fell", s, p));
      end
    for (int s = 0; s < cfg.slices; s++)
      if (phases[s][reuse_part] == 0) env.error($sformatf("slice %0d: no phase reset under the reuse policy", s));
    if (env.model.thr_checked == 0) env.error("no throttle computation was compared with the model");
    check_counters("after the throttle traffic");
    env.check_registers("after the throttle traffic");
  endtask

  // maintenance: every scope, retained release, refusal while running, and scrub
  task expect_in_memory(addr_t lines[$], string what);
    foreach (lines[i]) begin
      int s = cfg.slice_of(lines[i]);
      if (env.mem[s].peek(lines[i] >> 6) != model_line(lines[i]))
        env.error($sformatf("%s: memory line 0x%0h is stale at DONE", what, lines[i]));
    end
  endtask

  task read_all(addr_t lines[$], int part);
    foreach (lines[i]) begin
      fl_burst r = env.read(lines[i], 0, 6, INCR, rand_id(16), part);
      r.expect_resp = OKAY;
    end
    env.drain();
  endtask

  function addr_t write_line(addr_t a, int part, bit partial = 0);
    fl_burst w = env.write(a, 0, 6, INCR, rand_id(16), part);
    if (partial) begin
      w.wstrb[0] = {$urandom, $urandom};
      w.compute();
    end
    w.expect_resp = OKAY;
    return a;
  endfunction

  task maint_done_irq(string what);
    bit [31:0] v;
    env.apb.rd(REG_INT_STATUS, v);
    if (!v[5]) env.error($sformatf("%s: INT_STATUS.MAINT_DONE not set at DONE", what));
    env.tick(2);
    if (apb_vif.irq_maint !== 1'b1) env.error($sformatf("%s: irq_maint low with MAINT_DONE set and enabled", what));
    env.apb.wr(REG_INT_STATUS, 32'h20);
    env.tick(2);
    if (apb_vif.irq_maint !== 1'b0) env.error($sformatf("%s: irq_maint high after MAINT_DONE was cleared", what));
  endtask

  task t_maintenance();
    bit [31:0] all_ways = (cfg.ways == 16) ? 32'hFFFF : (32'h1 << cfg.ways) - 1;
    bit [31:0] v;
    bit err;
    int st;
    addr_t set_lines[$];
    addr_t part_lines[4][$];
    addr_t some[$];
    env.set_memory(10, 40, 100);
    all_pf_fixed(0);
    env.part_write(1, PREG_WAYS, 32'h0F);
    env.part_write(1, PREG_RETAIN, 32'h02);
    env.part_write(2, PREG_WAYS, all_ways & ~32'h0F);
    env.part_write(3, PREG_WAYS, all_ways & ~32'h0F);
    env.apb.wr(REG_INT_ENABLE, 32'h2A);
    settle();

    // set/way: clean, invalidate and clean-invalidate one way each, in every slice
    st = $urandom_range(cfg.sets - 1);
    for (int s = 0; s < cfg.slices; s++)
      for (int k = 0; k < 3; k++) set_lines.push_back(write_line(cfg.line_in_set(s, st), 2));
    env.drain();
    for (int k = 0; k < 3; k++) begin
      bit [3:0] op = (k == 0) ? MOP_CLEAN_WAY : (k == 1) ? MOP_INV_WAY : MOP_CINV_WAY;
      int way = env.model.get_set(0, st).find(set_lines[k] >> 6);
      if (way < 0) env.error($sformatf("set/way: line 0x%0h is not cached in the model", set_lines[k]));
      env.maint(op, 0, way, st);
      maint_done_irq($sformatf("set/way op 0x%0h", op));
      if (op != MOP_INV_WAY) begin
        addr_t one[$];
        one.push_back(set_lines[k]);
        expect_in_memory(one, $sformatf("set/way op 0x%0h", op));
      end
    end
    read_all(set_lines, 2);

    // partition: clean part 2, invalidate part 3, clean-invalidate part 2
    for (int s = 0; s < cfg.slices; s++)
      for (int k = 0; k < 8; k++) begin
        part_lines[2].push_back(write_line(cfg.rand_line(s), 2, k % 4 == 0));
        part_lines[3].push_back(write_line(cfg.rand_line(s), 3, k % 4 == 1));
      end
    env.drain();
    env.maint(MOP_CLEAN_PART, 2);
    expect_in_memory(part_lines[2], "clean by partition");
    for (int i = 0; i < part_lines[2].size(); i++) void'(write_line(part_lines[2][i], 2));
    env.drain();
    env.maint(MOP_INV_PART, 3);
    env.maint(MOP_CINV_PART, 2);
    expect_in_memory(part_lines[2], "clean-invalidate by partition");
    read_all(part_lines[2], 2);
    read_all(part_lines[3], 3);
    env.check_registers("maintenance, after the partition operations");

    // retention: two of partition 1's ways per set adopt, release, then replacement may take them
    st = $urandom_range(cfg.sets - 1);
    for (int round = 0; round < 2; round++) begin
      for (int s = 0; s < cfg.slices; s++)
        for (int k = 0; k < 8; k++) part_lines[1].push_back(write_line(cfg.line_in_set(s, st), 1));
      env.drain();
      for (int s = 0; s < cfg.slices; s++) begin
        fl_set ms = env.model.get_set(s, st);
        int held = 0;
        for (int w = 0; w < ms.ways; w++) if (ms.valid[w] && ms.retained[w]) held++;
        if (round == 0 && held != 2)
          env.error($sformatf("slice %0d set %0d: %0d retained lines in the model, expected 2", s, st, held));
      end
      if (round == 0) begin
        env.maint(MOP_RELEASE_PART, 1);
        env.part_write(1, PREG_RETAIN, 32'h0);
        settle();
      end
    end

    // whole cache: clean all, invalidate all, flush all, and a range
    for (int s = 0; s < cfg.slices; s++) for (int k = 0; k < 16; k++) some.push_back(write_line(cfg.rand_line(s), 2 + k % 2));
    env.drain();
    env.maint(MOP_CLEAN_ALL);
    expect_in_memory(some, "clean all");
    expect_in_memory(part_lines[1], "clean all");
    foreach (some[i]) if (i % 2 == 0) void'(write_line(some[i], 2, 1));
    env.drain();
    env.maint(MOP_INV_ALL);
    read_all(some, 3);
    foreach (some[i]) void'(write_line(some[i], 3));
    env.drain();
    env.maint(MOP_FLUSH_ALL);
    expect_in_memory(some, "flush all");
    read_all(some, 2);
    env.check_registers("maintenance, after flush all");
    begin
      addr_t page = cfg.rand_line(0) & ~48'hFFF;
      addr_t in_page[$];
      for (int k = 0; k < 8; k++) in_page.push_back(write_line(page + addr_t'(64 * 8 * k), 2));
      env.drain();
      env.maint(MOP_CINV_RANGE, 0, 0, 0, page, 4096);
      expect_in_memory(in_page, "clean-invalidate by range");
      read_all(in_page, 2);
    end

    // a write-back answered DECERR sets WB_ERR, and the next command clears it
    begin
      addr_t a = cfg.rand_line(0);
      void'(write_line(a, 2));
      env.drain();
      env.mem[0].wr_err[a>>6] = DECERR;
      env.apb.wr(REG_INT_STATUS, 32'h7F);
      env.maint(MOP_CLEAN_RANGE, 0, 0, 0, a, 64);
      env.apb.rd(REG_MAINT_STATUS, v);
      if (!v[1]) env.error("MAINT_STATUS.WB_ERR not set after a write-back answered DECERR");
      env.apb.rd(REG_INT_STATUS, v);
      if (!v[3]) env.error("INT_STATUS.WRITE_ERR not set after a write-back answered DECERR");
      env.mem[0].wr_err.delete(a >> 6);
      env.apb.wr(REG_INT_STATUS, 32'h7F);
      env.maint(MOP_CLEAN_RANGE, 0, 0, 0, a, 0);
      env.apb.rd(REG_MAINT_STATUS, v);
      if (v[1]) env.error("MAINT_STATUS.WB_ERR not cleared by the next command");
    end

    // a command while one runs is refused and read back; DONE rises once the walk has ended
    env.set_memory(300, 500, 100);
    for (int s = 0; s < cfg.slices; s++) for (int k = 0; k < 24; k++) void'(write_line(cfg.rand_line(s), 2));
    env.drain();
    env.apb.wr(REG_MAINT_CMD, 32'(MOP_CLEAN_ALL));
    env.apb.rd(REG_MAINT_STATUS, v);
    if (v[0]) env.error("MAINT_STATUS.DONE high right after a clean-all command");
    env.apb.rd(slice_reg(0, SREG_STATUS), v);
    if (!v[1]) env.error("slice 0 SLICE_STATUS.MAINT_BUSY low while clean all runs");
    env.apb.write(REG_MAINT_CMD, 32'h0123_0A5D, err);
    if (!err) env.error("MAINT_CMD write while DONE is 0 not answered PSLVERR");
    expect_reg(REG_MAINT_CMD, 32'h0123_0A5D, "MAINT_CMD after a refused write");
    begin
      longint t0 = cycle;
      do env.apb.rd(REG_MAINT_STATUS, v); while (v[0] !== 1'b1 && cycle - t0 < 200000);
      if (v[0] !== 1'b1) env.error("clean all not done");
      if (v[1]) env.error("MAINT_STATUS.WB_ERR set with no write-back error");
      foreach (env.mem[s])
        if (env.mem[s].wr_id.num() != 0) env.error($sformatf("memory %0d: writes outstanding at DONE", s));
    end
    maint_done_irq("clean all");
    env.set_memory(10, 40, 100);

    // scrub finds a correctable error in a clean line without any request
    if (err_injector != null) begin
      addr_t a = cfg.rand_line(0);
      bit [31:0] count0;
      fl_burst r = env.read(a, 0, 6, INCR, rand_id(16), 2);
      env.wait_done(r);
      env.apb.wr(slice_reg(0, SREG_ERR_INFO), 32'h3);
      env.apb.rd(slice_reg(0, SREG_ERR_COUNT), count0);
      inject_data(0, a >> 6, 5, 1);
      env.apb.wr(REG_SCRUB, 32'd1);
      // a pass may check one way of a set per step, so allow two passes over every way
      env.tick(2 * cfg.sets * cfg.ways + 1000);
      env.apb.wr(REG_SCRUB, 32'd0);
      expect_reg(slice_reg(0, SREG_ERR_COUNT), count0 + 1, "ERR_COUNT after a scrub pass over one correctable error");
      env.apb.rd(slice_reg(0, SREG_ERR_INFO), v);
      if (!v[0] || v[6:4] != 3'd2)
        env.error($sformatf("ERR_INFO 0x%08h after the scrubber met a data CE, expected VALID and TYPE 2", v));
      r = env.read(a, 0, 6, INCR, rand_id(16), 2);
      r.expect_resp = OKAY;
      env.wait_done(r);
    end else env.error("no error injector is registered, so the scrub case cannot run");

    // the model checks the last invalidation when the next command starts
    env.maint(MOP_CLEAN_RANGE, 0, 0, 0, 0, 0);
    env.drain();
  endtask

  // a corrected data error is written back: a second single flip stays correctable
  task t_ce_writeback();
    bit ok;
    need_injector(ok);
    if (!ok) return;
    all_pf_fixed(0);
    settle();
    for (int s = 0; s < cfg.slices; s++) begin
      addr_t a = cfg.rand_line(s);
      int word = $urandom_range(7);
      int st = cfg.set_of(a);
      int way;
      bit [31:0] count0;
      bit [31:0] v;
      fl_burst b = env.write(a, 0, 6, INCR, 1, 0);
      env.wait_done(b);
      way = env.model.get_set(s, st).find(a >> 6);
      env.apb.wr(slice_reg(s, SREG_ERR_INFO), 32'h3);
      env.apb.wr(REG_INT_STATUS, 32'h7F);
      env.apb.rd(slice_reg(s, SREG_ERR_COUNT), count0);

      inject_data(s, a >> 6, word, 1);
      b = env.read(a, 0, 6, INCR, 2, 0);
      b.expect_resp = OKAY;
      env.wait_done(b);
      env.tick(20);
      expect_reg(slice_reg(s, SREG_ERR_COUNT), count0 + 1, $sformatf("slice %0d ERR_COUNT after a data CE", s));
      expect_reg(slice_reg(s, SREG_ERR_INFO), {4'h0, 12'(st), 4'h0, 4'(way), 1'b0, 3'd2, 4'h1},
                 $sformatf("slice %0d ERR_INFO after a data CE", s));
      expect_reg(slice_reg(s, SREG_ERR_ADDR_LO), 32'(a) & 32'hFFFF_FFC0, $sformatf("slice %0d ERR_ADDR_LO", s));
      expect_reg(slice_reg(s, SREG_ERR_ADDR_HI), 32'(a >> 32), $sformatf("slice %0d ERR_ADDR_HI", s));
      env.apb.rd(REG_INT_STATUS, v);
      if (!v[0]) env.error("INT_STATUS.CE not set after a data CE");

      // the row holds corrected data now, so a read finds nothing
      b = env.read(a, 0, 6, INCR, 3, 0);
      b.expect_resp = OKAY;
      env.wait_done(b);
      env.tick(20);
      expect_reg(slice_reg(s, SREG_ERR_COUNT), count0 + 1, $sformatf("slice %0d ERR_COUNT after a clean re-read", s));

      // without the write-back this would be a double error
      inject_data(s, a >> 6, word, 1);
      b = env.read(a, 0, 6, INCR, 4, 0);
      b.expect_resp = OKAY;
      env.wait_done(b);
      env.tick(20);
      expect_reg(slice_reg(s, SREG_ERR_COUNT), count0 + 2, $sformatf("slice %0d ERR_COUNT after a second data CE", s));
    end
    env.drain();
  endtask

  // memory AR handshakes by line address, seen at the memory ports
  int mem_ar_count[addr_t];
  longint mem_ar_cycle[addr_t];
  longint mem_r_cycle[addr_t];
  addr_t mem_ar_line[int];
  bit mem_ar_watched;

  task watch_mem_ar(int s);
    forever begin
      @(posedge env.mem[s].vif.clk);
      if (env.mem[s].vif.rst_n === 1'b1 && env.mem[s].vif.arvalid === 1'b1 && env.mem[s].vif.arready === 1'b1) begin
        addr_t la = addr_t'(env.mem[s].vif.araddr) >> 6;
        mem_ar_count[la] = mem_ar_count.exists(la) ? mem_ar_count[la] + 1 : 1;
        mem_ar_cycle[la] = cycle;
        mem_ar_line[s*4096+int'(env.mem[s].vif.arid)] = la;
      end
      if (env.mem[s].vif.rst_n === 1'b1 && env.mem[s].vif.rvalid === 1'b1 && env.mem[s].vif.rready === 1'b1) begin
        int key = s * 4096 + int'(env.mem[s].vif.rid);
        if (mem_ar_line.exists(key)) mem_r_cycle[mem_ar_line[key]] = cycle;
      end
    end
  endtask

  task start_ar_watch();
    if (mem_ar_watched) return;
    mem_ar_watched = 1;
    for (int s = 0; s < cfg.slices; s++) begin
      int ss = s;
      fork
        watch_mem_ar(ss);
      join_none
    end
  endtask

  function int ar_count(addr_t a);
    return mem_ar_count.exists(a >> 6) ? mem_ar_count[a>>6] : 0;
  endfunction

  function fl_burst full_write(addr_t a, bit [11:0] id, int part);
    fl_burst w = env.write(a, 0, 6, INCR, id, part);
    w.expect_resp = OKAY;
    return w;
  endfunction

  // Full unsent write-back entries met by misses. Memory takes no read while a
  // stream of partition 0 keeps reads waiting at the memory port, and DRAIN.HIGH
  // is above the buffer size, so fl_mem sends no write that is not urgent. A
  // read that completes in that window with no memory AR of its line was served
  // from the buffer: by TAKE for partition 3 (way 1, never dirty there), by COPY
  // for partition 2 (no ways). Partition 1 makes the entries in way 0.
  addr_t fwd_taken[$];
  addr_t fwd_copied[$];
  line_t fwd_taken_data[$];
  addr_t fwd_dropped[$];
  line_t fwd_dropped_data[$];
  line_t fwd_copied_data[$];

  task t_wbb_forward();
    int window = 300;
    int rounds = 0;
    bit [31:0] all_ways = (cfg.ways == 16) ? 32'hFFFF : (32'h1 << cfg.ways) - 1;
    foreach (env.mem[s]) begin
      env.mem[s].lat_min = 30;
      env.mem[s].lat_max = 90;
      env.mem[s].out_of_order = 1;
    end
    env.part_write(0, PREG_WAYS, all_ways & ~32'h3);
    env.part_write(1, PREG_WAYS, 32'h1);
    env.part_write(2, PREG_WAYS, 32'h0);
    env.part_write(3, PREG_WAYS, 32'h2);
    all_pf_fixed(0);
    env.apb.wr(REG_DRAIN, 32'h0000_041F);
    settle();
    start_aw_watch();
    start_ar_watch();
    fwd_taken = {};
    fwd_copied = {};
    fwd_taken_data = {};
    fwd_dropped = {};
    fwd_dropped_data = {};
    fwd_copied_data = {};

    stream_stop = 0;
    for (int s = 0; s < cfg.slices; s++) begin
      int ss = s;
      fork
        keep_reads(ss, 8, 0);
      join_none
    end
    env.tick(300);

    for (int s = 0; s < cfg.slices; s++)
      for (int round = 0; round < 4; round++) begin
        int sa = $urandom_range(cfg.sets - 1);
        int sx = (sa + 1 + $urandom_range(cfg.sets / 2)) % cfg.sets;
        int sy = (sx + 1 + $urandom_range(cfg.sets / 4)) % cfg.sets;
        int sd = (sy + 1 + $urandom_range(cfg.sets / 4)) % cfg.sets;
        addr_t d = cfg.line_in_set(s, sd);
        addr_t d2 = cfg.line_in_set(s, sd);
        addr_t d3 = cfg.line_in_set(s, sd);
        fl_burst wd;
        fl_burst wdrop;
        bit d_dropped;
        addr_t lead0 = cfg.line_in_set(s, sa);
        addr_t lead1 = cfg.line_in_set(s, sa);
        addr_t x = cfg.line_in_set(s, sx);
        addr_t z = cfg.line_in_set(s, sx);
        addr_t z2 = cfg.line_in_set(s, sx);
        addr_t y = cfg.line_in_set(s, sy);
        addr_t y2 = cfg.line_in_set(s, sy);
        fl_burst wl;
        fl_burst wx;
        fl_burst wy;
        fl_burst w;
        fl_burst rx;
        fl_burst ry;
        bit x_served;
        bit y_served;

        // dirty lines in way 0 of three sets
        wl = full_write(lead0, 12'h7A0, 1);
        wx = full_write(x, 12'h7A1, 1);
        wy = full_write(y, 12'h7A2, 1);
        wd = full_write(d, 12'h7A8, 1);
        env.wait_done(wl, 3000);
        env.wait_done(wx, 3000);
        env.wait_done(wy, 3000);
        env.wait_done(wd, 3000);

        // reads wait at memory from here on
        env.mem[s].ar_pct = 0;
        begin
          longint t0 = cycle;
          while ((env.mem[s].vif.arvalid !== 1'b1 || env.mem[s].rd_id.num() != 0) && cycle - t0 < 500) env.tick();
        end
        if (env.mem[s].vif.arvalid !== 1'b1) env.error($sformatf("slice %0d: no read waiting at the memory port", s));

        // The first eviction fills the send offer, so x and y sit behind it.
        w = full_write(lead1, 12'h7A3, 1);
        env.wait_done(w, 3000);
        w = full_write(z, 12'h7A4, 1);
        env.wait_done(w, 3000);
        w = full_write(y2, 12'h7A5, 1);
        env.wait_done(w, 3000);
        w = full_write(d2, 12'h7A9, 1);
        env.wait_done(w, 3000);

        // a full-line write of d by partition 3 replaces the buffered copy, which must never reach memory
        wdrop = full_write(d, 12'h7B2, 3);
        env.wait_done(wdrop, 3000);
        env.tick($urandom_range(3));
        rx = env.read(x, 0, 6, INCR, 12'h7B0, 3);
        rx.expect_resp = OKAY;
        env.tick($urandom_range(2));
        ry = env.read(y, 0, 6, INCR, 12'h7B1, 2);
        ry.expect_resp = OKAY;
        env.tick(window);
        x_served = rx.done && ar_count(x) == 0;
        y_served = ry.done && ar_count(y) == 0;
        d_dropped = wdrop.done && aw_count(d) == 0;
        if (x_served && aw_count(x) != 0)
          env.error($sformatf("slice %0d: x 0x%0h was read from the buffer and also written to memory", s, x));
        if (x_served && rx.rdata[0] != wx.wdata[0])
          env.error($sformatf("slice %0d: read of x 0x%0h from the buffer did not return partition 1's data", s, x));
        if (y_served && ry.rdata[0] != wy.wdata[0])
          env.error($sformatf("slice %0d: no-allocate read of y 0x%0h did not return the buffered data", s, y));
        env.note($sformatf("wbb_forward: slice %0d round %0d x 0x%0h %s, y 0x%0h %s", s, round, x,
                           x_served ? "taken from the buffer" : "not served in the window", y,
                           y_served ? "copied from the buffer" : "not served in the window"));
        env.mem[s].ar_pct = 100;
        env.wait_done(rx, 5000);
        env.wait_done(ry, 5000);

        // partition 3 evicts its dirty d from way 1
        w = full_write(d3, 12'h7B3, 3);
        env.wait_done(w, 3000);
        if (d_dropped) begin
          fwd_dropped.push_back(d);
          fwd_dropped_data.push_back(wdrop.wdata[0]);
        end

        // newer data for x, then partition 3 evicts it from way 1
        wx = full_write(x, 12'h7A6, 1);
        env.wait_done(wx, 3000);
        w = full_write(z2, 12'h7A7, 3);
        env.wait_done(w, 3000);
        rounds++;
        if (x_served) begin
          fwd_taken.push_back(x);
          fwd_taken_data.push_back(wx.wdata[0]);
        end
        if (y_served) begin
          fwd_copied.push_back(y);
          fwd_copied_data.push_back(wy.wdata[0]);
        end
      end

    // with no read waiting every entry goes to memory
    stream_stop = 1;
    env.drain();
    begin
      longint t0 = cycle;
      bit missing = 1;
      while (missing && cycle - t0 < 5000) begin
        missing = 0;
        foreach (fwd_taken[i]) if (aw_count(fwd_taken[i]) == 0) missing = 1;
        foreach (fwd_copied[i]) if (aw_count(fwd_copied[i]) == 0) missing = 1;
        foreach (fwd_dropped[i]) if (aw_count(fwd_dropped[i]) == 0) missing = 1;
        env.tick();
      end
    end
    for (int s = 0; s < cfg.slices; s++) wait_mem_quiet(s);
    foreach (fwd_taken[i]) begin
      addr_t a = fwd_taken[i];
      int s = cfg.slice_of(a);
      if (aw_count(a) != 1)
        env.error($sformatf("slice %0d: taken line 0x%0h reached memory %0d times, expected once at its last eviction",
                            s, a, aw_count(a)));
      if (env.mem[s].peek(a >> 6) != fwd_taken_data[i] || env.mem[s].peek(a >> 6) != model_line(a))
        env.error($sformatf("slice %0d: memory line 0x%0h does not hold the newest data of the taken line", s, a));
    end
    foreach (fwd_copied[i]) begin
      addr_t a = fwd_copied[i];
      int s = cfg.slice_of(a);
      if (aw_count(a) != 1)
        env.error($sformatf("slice %0d: copied line 0x%0h reached memory %0d times, expected once", s, a, aw_count(a)));
      if (env.mem[s].peek(a >> 6) != fwd_copied_data[i] || env.mem[s].peek(a >> 6) != model_line(a))
        env.error($sformatf("slice %0d: memory line 0x%0h lost the entry that a no-allocate read copied", s, a));
    end
    foreach (fwd_dropped[i]) begin
      addr_t a = fwd_dropped[i];
      int s = cfg.slice_of(a);
      if (aw_count(a) != 1)
        env.error($sformatf("slice %0d: dropped line 0x%0h reached memory %0d times, expected once at its eviction", s,
                            a, aw_count(a)));
      if (env.mem[s].peek(a >> 6) != fwd_dropped_data[i] || env.mem[s].peek(a >> 6) != model_line(a))
        env.error($sformatf("slice %0d: memory line 0x%0h does not hold the full write that replaced its buffered copy",
                            s, a));
    end
    env.note($sformatf("wbb_forward: %0d of %0d rounds took x from the buffer, %0d copied y, %0d dropped d",
                       fwd_taken.size(), rounds, fwd_copied.size(), fwd_dropped.size()));
    if (fwd_dropped.size() == 0)
      env.error("no full-line write replaced a buffered line, so DROP was not reached");
    if (fwd_taken.size() == 0) env.error("no allocating read took its line from the buffer, so TAKE was not reached");
    if (fwd_copied.size() == 0)
      env.error("no no-allocate read copied its line from the buffer, so COPY was not reached");
    env.apb.wr(REG_DRAIN, 32'h0000_040C);
  endtask

  `include "fl_tb_tests_random.svh"
  `include "fl_tb_tests_corner.svh"
  `include "fl_tb_tests_reset.svh"
  `include "fl_tb_tests_collisions.svh"
  `include "fl_tb_tests_held.svh"
  `include "fl_tb_tests_errors.svh"
  `include "fl_tb_tests_registers.svh"
  `include "fl_tb_tests_back_to_back.svh"
  `include "fl_tb_tests_quota.svh"
  `include "fl_tb_tests_token_share.svh"
  `include "fl_tb_tests_waits.svh"
  `include "fl_tb_tests_pf_claim.svh"
  `include "fl_tb_tests_release.svh"
  `include "fl_tb_tests_grant.svh"
  `include "fl_tb_tests_commit.svh"
  `include "fl_tb_tests_wake.svh"
  `include "fl_tb_tests_holdwait.svh"
  `include "fl_tb_tests_pf_token.svh"
  `include "fl_tb_tests_quota_hot.svh"
  `include "fl_tb_tests_held_promise.svh"
  `include "fl_tb_tests_slave_rules.svh"
  `include "fl_tb_tests_stream_share.svh"
endclass
