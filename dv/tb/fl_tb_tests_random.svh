  // random partition configuration, drawn at the start and again under traffic
  int rc_phases;
  int rc_lines;
  bit rc_errors;
  bit rc_stop;
  int rc_sent;
  int rc_maint_ops[16];
  int rc_draws;
  int rc_injected[4];
  int rc_mem_errors;
  addr_t rc_streams[int][$];

  // a mask of the given number of ways at a random rotation
  function bit [31:0] rotated_mask(int width, int first);
    bit [31:0] m = 0;
    for (int k = 0; k < width; k++) m[(first+k)%cfg.ways] = 1'b1;
    return m;
  endfunction

  // values slightly outside each field's range are legal and act as the clamp
  task draw_config(string when);
    bit [31:0] all_ways = (cfg.ways == 16) ? 32'hFFFF : (32'h1 << cfg.ways) - 1;
    bit disjoint = $urandom_range(1);
    int share = cfg.ways / cfg.parts;
    int floor = 64 * cfg.parts;
    string text = "";
    rc_draws++;
    for (int p = 0; p < cfg.parts; p++) begin
      bit [31:0] ways;
      int quota = $urandom_range(3);
      int mode = $urandom_range(3);
      int policy = $urandom_range(3);
      int level = $urandom_range(7);
      bit near = $urandom_range(1);
      int interval = ($urandom_range(3) == 0) ? $urandom_range(floor - 1) : $urandom_range(3 * floor, floor);
      int drop = $urandom_range(3) == 0 ? $urandom_range(120) : $urandom_range(40, 10);
      int phase = $urandom_range(3) == 0 ? $urandom_range(120) : $urandom_range(20);
      int threshold = $urandom_range(110);
      int mshr_max = ($urandom_range(2) == 0) ? $urandom_range(cfg.mshrs + 8) : $urandom_range(cfg.mshrs, 2);
      int wb_max = ($urandom_range(2) == 0) ? $urandom_range(63) : $urandom_range(cfg.wbbs + cfg.mwrs, 2);
      int tokens = ($urandom_range(3) == 0) ? $urandom_range(8) : $urandom_range(64, 8);
      int window = ($urandom_range(3) == 0) ? $urandom_range(8) : $urandom_range(256, 16);
      if (disjoint) ways = (share > 0) ? rotated_mask(share, p * share) : rotated_mask(1, p);
      else if ($urandom_range(7) == 0) ways = 0;
      else ways = rotated_mask($urandom_range(cfg.ways, 1), $urandom_range(cfg.ways - 1));
      ways &= all_ways;
      env.part_write(p, PREG_WAYS, ways);
      env.part_write(p, PREG_MSHR_MAX, 32'(mshr_max));
      env.part_write(p, PREG_WB_MAX, 32'(wb_max));
      env.part_write(p, PREG_PF_TOKENS, (32'(window) << 16) | 32'(tokens));
      env.part_write(p, PREG_RETAIN, (32'(mode) << 4) | 32'(quota));
      env.part_write(p, PREG_PF_REUSE, (32'(phase) << 24) | (32'(drop) << 16) | 32'(interval));
      env.part_write(p, PREG_PF_ACC, 32'(threshold));
      env.part_write(p, PREG_PF, (32'(near) << 8) | (32'(level) << 4) | 32'(policy));
      text = {text, $sformatf(" p%0d ways %0h mshr %0d wb %0d tokens %0d/%0d retain %0d/%0d pf %0d level %0d near %0d interval %0d drop %0d phase %0d acc %0d;",
                              p, ways, mshr_max, wb_max, tokens, window, quota, mode, policy, level, near, interval,
                              drop, phase, threshold)};
    end
    env.apb.wr(REG_LFSR_SEED, {16'($urandom), 16'($urandom)});
    begin
      int high = $urandom_range(cfg.wbbs + 2, 1);
      env.apb.wr(REG_DRAIN, (32'($urandom_range(high)) << 8) | 32'(high));
    end
    env.note($sformatf("random_config: %s draw, %s masks:%s", when, disjoint ? "disjoint" : "overlapping", text));
  endtask

  // one random maintenance operation, waited on while traffic goes on
  task random_maint();
    int s = $urandom_range(cfg.slices - 1);
    int pick = $urandom_range(99);
    bit [3:0] op;

    // A walk over every set takes tens of thousands of cycles under traffic,
    // so a phase gets at most one, after eight shorter operations, and the
    // large build none.
    if (pick >= 80 && (rc_walked || rc_phase_ops < 8 || cfg.slices > 2)) pick = pick % 80;
    if (pick >= 80) rc_walked = 1;
    rc_phase_ops++;
    if (pick < 50) begin
      addr_t base = pages[s][$urandom_range(pages[s].size() - 1)] + addr_t'(64 * $urandom_range(63));
      bit [3:0] range_ops[3] = '{MOP_CLEAN_RANGE, MOP_INV_RANGE, MOP_CINV_RANGE};
      op = range_ops[$urandom_range(2)];
      env.maint(op, 0, 0, 0, base, 32'($urandom_range(8192)));
    end else if (pick < 80) begin
      bit [3:0] way_ops[3] = '{MOP_CLEAN_WAY, MOP_INV_WAY, MOP_CINV_WAY};
      addr_t a = conflict_lines[s][$urandom_range(conflict_lines[s].size() - 1)];
      op = way_ops[$urandom_range(2)];
      env.maint(op, 0, $urandom_range(cfg.ways - 1), cfg.set_of(a));
    end else if (pick < 88) begin
      bit [3:0] part_ops[3] = '{MOP_CLEAN_PART, MOP_INV_PART, MOP_CINV_PART};
      op = part_ops[$urandom_range(2)];
      env.maint(op, $urandom_range(cfg.parts - 1));
    end else if (pick < 94) begin
      op = MOP_RELEASE_PART;
      env.maint(op, $urandom_range(cfg.parts - 1));
    end else begin
      bit [3:0] all_ops[3] = '{MOP_CLEAN_ALL, MOP_INV_ALL, MOP_FLUSH_ALL};
      op = all_ops[$urandom_range(2)];
      env.maint(op);
    end
    rc_maint_ops[op]++;
    env.note($sformatf("random_config: maintenance op 0x%0h done", op));
  endtask

  // maintenance about every 800 cycles until the phase stops
  bit rc_maint_busy;
  bit rc_walked;
  int rc_phase_ops;

  task random_maint_loop();
    rc_maint_busy = 1;
    rc_walked = 0;
    rc_phase_ops = 0;
    while (!rc_stop) begin
      env.tick($urandom_range(600, 200));
      // a large-build phase can end within a few waits, so its first chance always takes an op
      if (!rc_stop && (rc_phase_ops == 0 || $urandom_range(1) == 0)) random_maint();
    end
    rc_maint_busy = 0;
  endtask

  // sequential reads through a page, as a stream the prefetcher follows
  function void stream_step(int s, int part);
    addr_t a;
    if (!rc_streams.exists(s) || rc_streams[s].size() == 0 || $urandom_range(15) == 0) begin
      addr_t page = pages[s][$urandom_range(pages[s].size() - 1)];
      rc_streams[s] = {};
      for (int i = $urandom_range(40); i < 64; i++) rc_streams[s].push_back(page + addr_t'(64 * i));
    end
    a = rc_streams[s].pop_front();
    void'(env.read(a, 0, 6, INCR, rand_id(16), part));
  endfunction

  // sets under heavy replacement, so intervals close, and pages for streams
  function void make_config_pools();
    conflict_lines.delete();
    pages.delete();
    rc_streams.delete();
    for (int s = 0; s < cfg.slices; s++) begin
      for (int k = 0; k < 16; k++) begin
        int st = $urandom_range(cfg.sets - 1);
        for (int w = 0; w < 3 * cfg.ways; w++) conflict_lines[s].push_back(cfg.line_in_set(s, st));
      end
      for (int k = 0; k < 12; k++) pages[s].push_back(cfg.rand_line(s) & ~48'hFFF);
    end
  endfunction

  // single lines of the conflict sets, streams and random bursts
  task random_config_traffic(int target);
    while (!rc_stop && rc_sent < target) begin
      int s = $urandom_range(cfg.slices - 1);
      if (env.mst[s].outstanding() < 40) begin
        int part = $urandom_range(cfg.parts - 1);
        int kind = $urandom_range(9);
        if (kind < 6) begin
          addr_t a = conflict_lines[s][$urandom_range(conflict_lines[s].size() - 1)];
          fl_burst b = new($urandom_range(1), a, 0, 6, INCR, rand_id(16), 4'(part));
          if (b.write && $urandom_range(1)) b.wstrb[0] = {$urandom, $urandom};
          env.send(b);
          rc_sent++;
        end else if (kind < 8) begin
          stream_step(s, part);
          rc_sent++;
        end else begin
          fl_burst b = random_burst(s, cfg.parts);
          env.send(b);
          rc_sent += b.cached() ? b.nreq() : 1;
        end
      end else env.tick();
    end
  endtask

  // a valid, not lost line of the model in slice s, or 0
  function addr_t model_line_in(int s, output int set, output int way);
    for (int tries = 0; tries < 200; tries++) begin
      addr_t a = conflict_lines[s][$urandom_range(conflict_lines[s].size() - 1)];
      fl_set st = env.model.get_set(s, cfg.set_of(a));
      int w = st.find(a >> 6);
      if (w >= 0 && !st.lost[w]) begin
        set = cfg.set_of(a);
        way = w;
        return a;
      end
    end
    return 0;
  endfunction

  // tag and data errors in cached lines, and memory errors on pool lines
  task random_errors();
    while (!rc_stop) begin
      int s = $urandom_range(cfg.slices - 1);
      int kind = $urandom_range(5);
      int set;
      int way;
      addr_t a;
      env.tick($urandom_range(3000, 800));
      if (rc_stop) break;
      if (kind < 4) begin
        a = model_line_in(s, set, way);
        if (a == 0) continue;
        if (kind < 2) begin
          if (err_injector.tag_error(s, set, way, kind + 1)) rc_injected[kind]++;
        end else begin
          if (err_injector.data_error(s, a >> 6, $urandom_range(7), kind - 1)) rc_injected[kind]++;
        end
      end else begin
        addr_t b = conflict_lines[s][$urandom_range(conflict_lines[s].size() - 1)];
        bit [1:0] code = $urandom_range(1) ? SLVERR : DECERR;
        if (kind == 4) env.mem[s].rd_err[b>>6] = code;
        else env.mem[s].wr_err[b>>6] = code;
        rc_mem_errors++;
      end
    end
  endtask

  // every pipe's LFSR state is one of the sequences the model follows
  task lfsr_check();
    wait_commits_quiet();
    for (int s = 0; s < cfg.slices; s++) begin
      bit [31:0] v;
      env.apb.rd(slice_reg(s, SREG_LFSR_STATE), v);
      for (int p = 0; p < 2; p++) begin
        bit [15:0] state = p ? v[31:16] : v[15:0];
        bit known = 0;
        foreach (env.model.lfsr[s][p].state[i]) if (env.model.lfsr[s][p].state[i] == state) known = 1;
        if (!known)
          env.error($sformatf("slice %0d pipe %0d: LFSR_STATE 0x%04h, model has 0x%04h", s, p, state,
                              env.model.lfsr[s][p].state[0]));
      end
    end
  endtask

  task t_random_config(bit errors);
    int per_phase;
    rc_errors = errors;
    rc_phases = (cfg.slices > 2) ? 2 : 3;
    rc_lines = (cfg.slices > 2) ? 4000 : 24000;
    void'($value$plusargs("lines=%d", rc_lines));
    rc_maint_ops = '{default: 0};
    rc_injected = '{default: 0};
    rc_mem_errors = 0;
    rc_draws = 0;
    per_phase = rc_lines / rc_phases;
    if (errors) begin
      bit ok;
      need_injector(ok);
      if (!ok) return;
      err_injector.tell_model = 1;
    end

    env.set_backpressure($urandom_range(100, 60), $urandom_range(100, 60));
    foreach (env.mem[s]) begin
      env.mem[s].lat_min = $urandom_range(60, 10);
      env.mem[s].lat_max = env.mem[s].lat_min + $urandom_range(300);
      env.mem[s].ar_pct = $urandom_range(100, 50);
      env.mem[s].aw_pct = $urandom_range(100, 50);
      env.mem[s].w_pct = $urandom_range(100, 50);
    end
    foreach (env.mst[s]) begin
      env.mst[s].addr_gap_pct = $urandom_range(20);
      env.mst[s].w_gap_pct = $urandom_range(20);
    end
    make_config_pools();
    draw_config("first");
    settle();

    for (int phase = 0; phase < rc_phases; phase++) begin
      int target = per_phase;
      rc_stop = 0;
      rc_sent = 0;
      fork
        random_config_traffic(target);
      join_none
      if (errors) begin
        fork
          random_errors();
        join_none
      end

      fork
        random_maint_loop();
      join_none

      // a new configuration halfway, under traffic
      while (rc_sent < target / 2) env.tick(50);
      draw_config("mid-run");
      while (rc_sent < target) env.tick(50);
      rc_stop = 1;
      while (rc_maint_busy) env.tick();
      env.drain(200000);
      env.note($sformatf("random_config: phase %0d done, %0d line requests", phase, rc_sent));
      env.check_registers($sformatf("random_config phase %0d", phase));
      if (phase + 1 < rc_phases) draw_config("phase");
    end

    // lost ways are cleared before the end-of-test checks
    foreach (env.mem[s]) begin
      env.mem[s].rd_err.delete();
      env.mem[s].wr_err.delete();
    end
    env.maint(MOP_FLUSH_ALL);
    env.drain();
    if (errors) err_injector.tell_model = 0;
    lfsr_check();
    $display("random_config: %0d draws, maintenance ops by code %p", rc_draws, rc_maint_ops);
    if (errors)
      $display("random_config: tag errors %0d single, %0d double; data errors %0d single, %0d double; %0d memory errors",
               rc_injected[0], rc_injected[1], rc_injected[2], rc_injected[3], rc_mem_errors);
    if (rc_draws < 2 * rc_phases) env.error($sformatf("only %0d configuration draws", rc_draws));
    begin
      int ops = 0;
      foreach (rc_maint_ops[i]) ops += rc_maint_ops[i];
      if (ops < rc_phases) env.error($sformatf("only %0d maintenance operations under traffic", ops));
    end
  endtask
