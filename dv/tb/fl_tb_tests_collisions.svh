  // collision kinds counted by line_collisions
  localparam int LC_CLEAN_WRITE = 0;
  localparam int LC_EVICT_HELD = 1;
  localparam int LC_SECOND_WB = 2;
  localparam int LC_NOALLOC_HELD = 3;
  localparam int LC_MISS_HELD = 4;
  localparam int LC_MAINT_FILL = 5;
  localparam int LC_PF_RANGE = 6;
  localparam int LC_MERGE_VICTIM = 7;
  localparam int LC_FILL_ERROR = 8;
  localparam int LC_DEMAND_PF = 9;
  localparam int LC_KINDS = 10;

  string lc_names[LC_KINDS] = '{
      "write while a clean's write-back of the line was unsent",
      "eviction of a line with a write-back not yet completed",
      "second write-back of a line pushed before the first completed",
      "no-allocate read of a line with an unsent write-back",
      "allocating miss of a line with an unsent write-back",
      "maintenance step on a way whose fill was in flight",
      "range operation meeting a stream into its range",
      "write merged into a fill whose dirty victim was unsent",
      "fill answered SLVERR",
      "demand request joined a prefetch fill in flight"
  };
  longint lc_count[LC_KINDS];

  // hot lines: an aligned group of four lines in each of a few pages of a
  // slice, all in the same four sets
  addr_t lc_hot[int][$];
  addr_t lc_pages[int][$];
  int lc_group[int][$];
  int lc_hot_sets[int][$];

  // write-backs of each line as seen from the commits and the memory port
  bit lc_wbq[addr_t][$];
  int lc_at_mem[addr_t];
  addr_t lc_aw_line[int];
  addr_t lc_fill_victim[addr_t];
  fl_burst lc_unaccepted[$];

  bit lc_stop;
  bit lc_traffic_stop;
  bit lc_monitor_on;
  bit lc_maint_busy;
  int lc_sent;
  int lc_phase;
  int lc_walks;
  int lc_walks_run;
  int lc_phase_ops;
  int lc_maint_ops[16];
  int lc_stalls[6];
  int lc_issued[8];
  bit [31:0] lc_all_ways;

  // stalls and maintenance operations with their cycles, and the commits of each pipe, to explain long waits
  bit lc_deep;
  int lc_stall_slice[$];
  int lc_stall_channel[$];
  longint lc_stall_from[$];
  longint lc_stall_to[$];
  bit [3:0] lc_op_code[$];
  longint lc_op_from[$];
  longint lc_op_to[$];
  fl_mon_ev lc_commits[int][$];

  // memory reads and writes outstanding or offered at each slice's memory port, kept where they change
  longint lc_port_cycle[int][$];
  int lc_port_reads[int][$];
  int lc_port_writes[int][$];

  // write-backs from their commit to their memory B, as the commits and the memory port show them
  int lc_wb_live[int];
  int lc_port_wbs[int][$];

  // memory and master settings of the phase, which every stall returns to
  int lc_ar_pct;
  int lc_aw_pct;
  int lc_w_pct;
  int lc_rready_pct;
  int lc_bready_pct;

  function void lc_make_pools();
    int pages = (cfg.build == 2) ? 3 : cfg.ways + 3;
    lc_hot.delete();
    lc_pages.delete();
    lc_group.delete();
    lc_hot_sets.delete();
    for (int s = 0; s < cfg.slices; s++) begin
      int base_set = $urandom_range(cfg.sets - 1);
      for (int k = 0; k < pages; k++) begin
        addr_t a = cfg.line_in_set(s, base_set, 20 + k % 4);
        addr_t page = a & ~48'hFFF;
        int group = int'((a >> 6) & 63) & ~3;
        lc_pages[s].push_back(page);
        lc_group[s].push_back(group);
        for (int i = 0; i < 4; i++) begin
          addr_t line = page + addr_t'(64 * (group + i));
          int st = cfg.set_of(line);
          bit known = 0;
          lc_hot[s].push_back(line);
          if (lc_hot_sets.exists(s)) for (int j = 0; j < lc_hot_sets[s].size(); j++) if (lc_hot_sets[s][j] == st) known = 1;
          if (!known) lc_hot_sets[s].push_back(st);
        end
      end
    end
  endfunction

  function bit lc_clean_unsent(addr_t la);
    bit entries[$];
    if (!lc_wbq.exists(la)) return 0;
    entries = lc_wbq[la];
    foreach (entries[i]) if (entries[i]) return 1;
    return 0;
  endfunction

  function bit lc_unsent(addr_t la);
    return lc_wbq.exists(la) && lc_wbq[la].size() > 0;
  endfunction

  function bit lc_incomplete(addr_t la);
    return lc_unsent(la) || (lc_at_mem.exists(la) && lc_at_mem[la] > 0);
  endfunction

  function void lc_push(addr_t la, bit clean);
    if (lc_incomplete(la)) lc_count[LC_SECOND_WB]++;
    lc_wbq[la].push_back(clean);
    lc_wb_live[cfg.slice_of(la << 6)]++;
  endfunction

  // A miss may take a full unsent entry from the buffer, and the commit does
  // not say which one, so the line's entries are no longer counted as unsent.
  function void lc_forget(addr_t la);
    if (!lc_wbq.exists(la)) return;
    lc_wb_live[cfg.slice_of(la << 6)] -= lc_wbq[la].size();
    lc_wbq[la].delete();
  endfunction

  function bit lc_fill_in_flight(int slice, addr_t la);
    fl_line l;
    if (!env.model.lines.exists(la)) return 0;
    l = env.model.lines[la];
    return l.miss != null && l.miss.slice == slice && !l.miss.complete && !l.miss.r_seen && l.miss.status == 0;
  endfunction

  // +watch=<line address> prints the commits and memory transfers of one line
  addr_t lc_watch;

  function void lc_commit(fl_mon_ev e);
    addr_t la = e.addr & env.model.cfg.la_mask();
    addr_t va = e.vaddr & env.model.cfg.la_mask();
    lc_commits[e.slice * 2 + e.pipe].push_back(e);
    if (lc_watch != 0 && (la == lc_watch || va == lc_watch))
      env.note($sformatf("watch: commit at %0d %s %s line 0x%0h part %0d way %0d, victim %0b 0x%0h dirty %0b, busy %0h",
                         e.cycle, source_name(e.src), outcome_name(e.out), la, e.part, e.way, e.vvalid, va, e.vdirty,
                         e.busy));
    if (e.out == MOUT_REFUSE && e.src != MSRC_MAINT) return;
    case (e.src)
      MSRC_READ, MSRC_WRITE: begin
        bit write = (e.src == MSRC_WRITE);
        if (e.out == MOUT_MERGE && lc_fill_in_flight(e.slice, la)) begin
          fl_miss m = env.model.lines[la].miss;
          if (m.prefetch) lc_count[LC_DEMAND_PF]++;
          if (write && lc_fill_victim.exists(la) && lc_unsent(lc_fill_victim[la])) lc_count[LC_MERGE_VICTIM]++;
          // a write joined to a no-allocate read goes to memory itself
          if (write && m.way < 0) lc_push(la, 0);
        end
        if (e.out == MOUT_NOALLOC) begin
          if (!write && lc_unsent(la)) lc_count[LC_NOALLOC_HELD]++;
          if (write) lc_push(la, 0);
        end
        if (e.out == MOUT_ALLOC || e.out == MOUT_FULLWRITE) begin
          if (lc_unsent(la)) lc_count[LC_MISS_HELD]++;
          lc_allocated(e, la, va);
        end
      end
      MSRC_PREFETCH: begin
        if (env.model.maint_active && env.model.maint_op[3:2] == 2'd0 && la >= env.model.maint_first &&
            la < env.model.maint_end)
          lc_count[LC_PF_RANGE]++;
        if (e.out == MOUT_ALLOC) lc_allocated(e, la, va);
      end
      MSRC_MAINT: begin
        bit [3:0] op = env.model.maint_op;
        int way = (op[3:2] == 2'd1) ? env.model.maint_way : e.way;
        fl_set st = env.model.get_set(e.slice, e.set);
        if (!env.model.maint_active) return;
        if (op[3:2] == 2'd0) begin
          if (lc_fill_in_flight(e.slice, la)) lc_count[LC_MAINT_FILL]++;
        end else if (way >= 0 && way < st.ways && e.busy[way] && st.fill[way] != null) begin
          lc_count[LC_MAINT_FILL]++;
        end
        if (e.out == MOUT_MAINT && op != MOP_RELEASE_PART && op[0] && e.vvalid && e.vdirty) lc_push(va, 1);
      end
      default: ;
    endcase
  endfunction

  function void lc_allocated(fl_mon_ev e, addr_t la, addr_t va);
    lc_forget(la);
    if (lc_fill_victim.exists(la)) lc_fill_victim.delete(la);
    if (!e.vvalid) return;
    if (lc_incomplete(va)) lc_count[LC_EVICT_HELD]++;
    if (e.vdirty) begin
      lc_push(va, 0);
      if (e.out == MOUT_ALLOC) lc_fill_victim[la] = va;
    end
  endfunction

  // write line requests are counted against a clean's unsent write-back when
  // their AW is accepted, whatever their commit does later
  function void lc_accepted();
    for (int i = lc_unaccepted.size() - 1; i >= 0; i--) begin
      fl_burst b = lc_unaccepted[i];
      if (b.t_addr == 0 && !b.aborted) continue;
      if (b.t_addr != 0) foreach (b.req_la[r]) if (lc_clean_unsent(b.req_la[r])) lc_count[LC_CLEAN_WRITE]++;
      lc_unaccepted.delete(i);
    end
  endfunction

  function void lc_memory_port(int s);
    virtual fl_axi_if vif = env.mem[s].vif;
    int reads;
    int writes;
    if (vif.rst_n !== 1'b1) return;
    reads = env.mem[s].rd_id.num() + ((vif.arvalid === 1'b1 && vif.arready !== 1'b1) ? 1 : 0);
    writes = env.mem[s].wr_id.num() + ((vif.awvalid === 1'b1 && vif.awready !== 1'b1) ? 1 : 0);
    if (lc_port_reads[s].size() == 0 || lc_port_reads[s][$] != reads || lc_port_writes[s][$] != writes ||
        lc_port_wbs[s][$] != lc_wb_live[s]) begin
      lc_port_cycle[s].push_back(cycle);
      lc_port_reads[s].push_back(reads);
      lc_port_writes[s].push_back(writes);
      lc_port_wbs[s].push_back(lc_wb_live[s]);
    end
    if (lc_watch != 0 && vif.arvalid === 1'b1 && vif.arready === 1'b1 && addr_t'(vif.araddr) >> 6 == lc_watch)
      env.note($sformatf("watch: memory AR id 0x%0h", vif.arid));
    if (lc_watch != 0 && vif.awvalid === 1'b1 && vif.awready === 1'b1 && addr_t'(vif.awaddr) >> 6 == lc_watch)
      env.note($sformatf("watch: memory AW id 0x%0h", vif.awid));
    if (vif.awvalid === 1'b1 && vif.awready === 1'b1) begin
      addr_t la = addr_t'(vif.awaddr) >> 6;
      if (lc_wbq.exists(la) && lc_wbq[la].size() > 0) void'(lc_wbq[la].pop_front());
      else lc_wb_live[s]++;
      lc_at_mem[la] = lc_at_mem.exists(la) ? lc_at_mem[la] + 1 : 1;
      lc_aw_line[s*4096+int'(vif.awid)] = la;
    end
    if (vif.bvalid === 1'b1 && vif.bready === 1'b1) begin
      int key = s * 4096 + int'(vif.bid);
      if (lc_aw_line.exists(key) && lc_at_mem[lc_aw_line[key]] > 0) begin
        lc_at_mem[lc_aw_line[key]]--;
        lc_wb_live[s]--;
      end
    end
    if (vif.rvalid === 1'b1 && vif.rready === 1'b1 && vif.rresp == SLVERR) lc_count[LC_FILL_ERROR]++;
  endfunction

  // the model logs commits at the falling edge, so they are all in by the next rising edge
  task lc_monitor();
    while (lc_monitor_on) begin
      @(posedge apb_vif.clk);
      while (env.model.commit_log.size() > 0) lc_commit(env.model.commit_log.pop_front());
      lc_accepted();
      for (int s = 0; s < cfg.slices; s++) lc_memory_port(s);
    end
  endtask

  // partitions 0 and 1 share ways and retain lines, partition 2 has no ways
  // so its misses never allocate, and partition 3 may use every way
  task lc_draw_partitions();
    string text = "";
    lc_all_ways = (cfg.ways == 16) ? 32'hFFFF : (32'h1 << cfg.ways) - 1;
    for (int p = 0; p < cfg.parts; p++) begin
      int role = p % 4;
      bit [31:0] ways;
      int quota = 0;
      int mode = 0;
      bit [31:0] pf;
      int width = $urandom_range(cfg.ways - 1, (cfg.ways + 1) / 2);
      case (role)
        0: begin
          ways = rotated_mask(width, $urandom_range(cfg.ways - 1));
          quota = $urandom_range(2, 1);
          mode = $urandom_range(1) ? 0 : 1;
          pf = 32'h1 | (32'($urandom_range(3, 2)) << 4);
        end
        1: begin
          ways = rotated_mask(width, $urandom_range(cfg.ways - 1));
          quota = 2;
          mode = $urandom_range(2, 1);
          pf = 32'h101 | (32'($urandom_range(3, 1)) << 4);
        end
        2: begin
          ways = (lc_phase == 1 && cfg.parts > 2) ? rotated_mask(1, $urandom_range(cfg.ways - 1)) : 0;
          pf = 32'h1 | (32'd2 << 4);
        end
        default: begin
          ways = lc_all_ways;
          pf = 32'h0 | (32'd3 << 4);
        end
      endcase

      // with two partitions, partition 1 has no ways in every other phase
      if (cfg.parts == 2 && p == 1 && lc_phase % 2 == 1) ways = 0;
      ways &= lc_all_ways;
      env.part_write(p, PREG_WAYS, ways);
      env.part_write(p, PREG_RETAIN, (32'(mode) << 4) | 32'(quota));
      env.part_write(p, PREG_PF, pf);
      text = {text, $sformatf(" p%0d ways %0h retain %0d/%0d pf %03h;", p, ways, quota, mode, pf)};
    end
    env.note($sformatf("line_collisions: phase %0d partitions:%s", lc_phase, text));
  endtask

  function void lc_set_phase_timing();
    lc_ar_pct = $urandom_range(100, 60);
    lc_aw_pct = $urandom_range(100, 50);
    lc_w_pct = $urandom_range(100, 50);
    lc_rready_pct = $urandom_range(100, 50);
    lc_bready_pct = $urandom_range(100, 50);
    foreach (env.mem[s]) begin
      env.mem[s].lat_min = $urandom_range(60, 10);
      env.mem[s].lat_max = env.mem[s].lat_min + $urandom_range(400, 50);
      env.mem[s].ar_pct = lc_ar_pct;
      env.mem[s].aw_pct = lc_aw_pct;
      env.mem[s].w_pct = lc_w_pct;
    end
    foreach (env.mst[s]) begin
      env.mst[s].rready_pct = lc_rready_pct;
      env.mst[s].bready_pct = lc_bready_pct;
      env.mst[s].addr_gap_pct = $urandom_range(10);
      env.mst[s].w_gap_pct = $urandom_range(10);
    end
  endfunction

  // one channel of one slice closed for a long stretch, then back to the phase setting
  task automatic lc_stall(int s, int channel, int cycles);
    string names[6] = '{"memory AR", "memory AW", "memory W", "slave R", "slave B", "slow memory"};
    int k = lc_stall_from.size();
    lc_stalls[channel]++;
    lc_stall_slice.push_back(s);
    lc_stall_channel.push_back(channel);
    lc_stall_from.push_back(cycle);
    lc_stall_to.push_back(cycle + cycles);
    if (env.trace) env.note($sformatf("line_collisions: slice %0d %s stalled for %0d cycles", s, names[channel], cycles));
    case (channel)
      0: env.mem[s].ar_pct = 0;
      1: env.mem[s].aw_pct = 0;
      2: env.mem[s].w_pct = 0;
      3: env.mst[s].rready_pct = 0;
      4: env.mst[s].bready_pct = 0;
      default: begin
        env.mem[s].lat_min = 600;
        env.mem[s].lat_max = 1200;
      end
    endcase
    env.tick(cycles);
    lc_stall_to[k] = cycle;
    case (channel)
      0: env.mem[s].ar_pct = lc_ar_pct;
      1: env.mem[s].aw_pct = lc_aw_pct;
      2: env.mem[s].w_pct = lc_w_pct;
      3: env.mst[s].rready_pct = lc_rready_pct;
      4: env.mst[s].bready_pct = lc_bready_pct;
      default: begin
        env.mem[s].lat_min = $urandom_range(60, 10);
        env.mem[s].lat_max = env.mem[s].lat_min + $urandom_range(400, 50);
      end
    endcase
  endtask

  task lc_stall_loop();
    while (!lc_stop) begin
      int s = lc_slice();
      int channel = $urandom_range(5);
      int cycles = (channel == 3 || channel == 4) ? $urandom_range(600, 100) : $urandom_range(1500, 200);
      env.tick($urandom_range(800, 100));
      if (lc_stop) break;
      fork
        lc_stall(s, channel, cycles);
      join_none
    end
  endtask

  function addr_t lc_hot_line(int s);
    return lc_hot[s][$urandom_range(lc_hot[s].size() - 1)];
  endfunction

  // the large build sends traffic to two slices only, to keep it as dense there
  int lc_slices[$];
  bit lc_hold[int];

  function int lc_slice();
    return lc_slices[$urandom_range(lc_slices.size() - 1)];
  endfunction

  function int lc_part();
    return $urandom_range(cfg.parts > 4 ? 3 : cfg.parts - 1);
  endfunction

  function void lc_send(fl_burst b, int kind);
    env.send(b);
    lc_issued[kind]++;
    lc_sent += b.cached() ? b.nreq() : 1;
    if (b.write) lc_unaccepted.push_back(b);
  endfunction

  // sequential reads from just below a hot group, which the prefetcher follows into it
  function void lc_stream(int s);
    int k = $urandom_range(lc_pages[s].size() - 1);
    int first = lc_group[s][k] - $urandom_range(4, 1);
    int part = $urandom_range(1);
    int last;
    if (first < 0) first = 0;
    last = first + $urandom_range(8, 2);
    for (int i = first; i < last && i < 64; i++) begin
      fl_burst b = new(0, lc_pages[s][k] + addr_t'(64 * i), 0, 6, INCR, rand_id(16), 4'(part));
      lc_send(b, 5);
    end
  endfunction

  function void lc_request(int s);
    int kind = $urandom_range(99);
    int part = lc_part();
    bit [11:0] id = ($urandom_range(3) == 0) ? rand_id() : rand_id(16);
    addr_t a = lc_hot_line(s);
    fl_burst b;
    if (kind < 18) begin
      b = new(1, a, 0, 6, INCR, id, 4'(part));
      lc_send(b, 0);
    end else if (kind < 38) begin
      b = new(1, a, 0, 6, INCR, id, 4'(part));
      b.wstrb[0] = {$urandom, $urandom} & {$urandom, $urandom};
      lc_send(b, 1);
    end else if (kind < 70) begin
      b = new(0, a, 0, 6, INCR, id, 4'(part));
      lc_send(b, 2);
    end else if (kind < 78) begin
      // narrow beats inside one hot line
      int size = $urandom_range(5, 2);
      int beats = 64 >> size;
      int start = $urandom_range(beats - 1);
      int len = $urandom_range(beats - 1 - start);
      bit write = $urandom_range(1);
      b = new(write, a + addr_t'(start << size), len, size, INCR, id, 4'(part));
      if (write) foreach (b.wstrb[i]) if ($urandom_range(1)) b.wstrb[i] = {$urandom, $urandom};
      lc_send(b, 3);
    end else if (kind < 88) begin
      // a burst across the whole hot group of a page
      int k = $urandom_range(lc_pages[s].size() - 1);
      bit write = $urandom_range(1);
      b = new(write, lc_pages[s][k] + addr_t'(64 * lc_group[s][k]), 3, 6, INCR, id, 4'(part));
      if (write && $urandom_range(1)) foreach (b.wstrb[i]) b.wstrb[i] = {$urandom, $urandom};
      lc_send(b, 4);
    end else begin
      lc_stream(s);
    end
  endfunction

  // past the phase's target the traffic only keeps a walk company, at a
  // quarter of the depth, because the large build's walk takes 33,000 cycles
  task lc_traffic(int target);
    while (!lc_traffic_stop) begin
      int s = lc_slice();
      int depth = (lc_sent < target || lc_deep) ? 32 : 8;
      if (!lc_hold[s] && env.mst[s].outstanding() < depth) lc_request(s);
      else env.tick();
    end
  endtask

  function bit lc_cached(int s, addr_t a);
    return env.model.get_set(s, cfg.set_of(a)).find(a >> 6) >= 0;
  endfunction

  // A demand read miss of the page triggers a stream. The line is picked so
  // that the next line is not cached either, nearest below the hot group.
  task lc_trigger(int s, int k, output addr_t line);
    addr_t page = lc_pages[s][k];
    int index = -1;
    fl_burst b;
    longint t0 = cycle;
    for (int i = 0; i < 63; i++)
      if (!lc_cached(s, page + addr_t'(64 * i)) && !lc_cached(s, page + addr_t'(64 * (i + 1))))
        if (index < 0 || i < lc_group[s][k]) index = i;
    if (index < 0) index = $urandom_range(62);
    b = new(0, page + addr_t'(64 * index), 0, 6, INCR, rand_id(16), 4'($urandom_range(1)));
    lc_send(b, 5);
    line = b.addr >> 6;
    while (b.t_addr == 0 && !b.aborted && cycle - t0 < 400) env.tick();
    env.tick(4);
  endtask

  function bit lc_prefetch_in_flight(int s, addr_t base, int size);
    for (int i = 0; i < size / 64; i++) begin
      addr_t la = (base >> 6) + addr_t'(i);
      if (env.model.lines.exists(la) && env.model.lines[la].miss != null && env.model.lines[la].miss.prefetch &&
          lc_fill_in_flight(s, la))
        return 1;
    end
    return 0;
  endfunction

  // Range operations cover a hot group and its neighbours, or the whole page,
  // and most of them start while a stream into the page is under way.
  task lc_range_op(int s);
    int k = $urandom_range(lc_pages[s].size() - 1);
    bit [3:0] op = lc_pick(MOP_CLEAN_RANGE, MOP_INV_RANGE, MOP_CINV_RANGE);
    bit stream = ($urandom_range(3) != 0);
    addr_t base;
    int size;
    bit [31:0] status;
    longint t0;
    addr_t trigger;
    if (stream || $urandom_range(2) == 0) begin
      base = lc_pages[s][k];
      size = 4096;
    end else begin
      int first = lc_group[s][k] - $urandom_range(2);
      base = lc_pages[s][k] + addr_t'(64 * (first < 0 ? 0 : first));
      size = 64 * $urandom_range(12, 1);
    end
    env.apb.wr(REG_MAINT_ADDR_LO, 32'(base) & 32'hFFFF_FFC0);
    env.apb.wr(REG_MAINT_ADDR_HI, 32'(base >> 32));
    env.apb.wr(REG_MAINT_SIZE, 32'(size));

    // The slice's own traffic is held until its answers are in, so that MSHRs
    // are free for the stream, and memory takes no read until the command is
    // written, so that the stream is pending when the operation starts.
    if (stream) begin
      t0 = cycle;
      lc_hold[s] = 1;
      while (env.mst[s].outstanding() > 0 && cycle - t0 < 3000) env.tick();
      env.mem[s].ar_pct = 0;
      lc_trigger(s, k, trigger);
      t0 = cycle;
      while (!lc_prefetch_in_flight(s, base, size) && cycle - t0 < 100) env.tick();
    end
    env.apb.wr(REG_MAINT_CMD, 32'(op));
    if (lc_prefetch_in_flight(s, base, size) || (stream && lc_fill_in_flight(s, trigger))) lc_count[LC_PF_RANGE]++;
    if (stream) env.mem[s].ar_pct = lc_ar_pct;
    lc_hold[s] = 0;
    t0 = cycle;
    do env.apb.rd(REG_MAINT_STATUS, status); while (status[0] !== 1'b1 && cycle - t0 < 200000);
    if (status[0] !== 1'b1) env.error($sformatf("range op 0x%0h of 0x%0h not done after 200000 cycles", op, base));
    lc_maint_ops[op]++;
  endtask

  // an operation not yet issued goes first; afterwards invalidate, which
  // leaves dirty lines unknown to the model, is drawn less often
  function bit [3:0] lc_pick(bit [3:0] clean, bit [3:0] inv, bit [3:0] cinv);
    if (lc_maint_ops[clean] == 0) return clean;
    if (lc_maint_ops[inv] == 0) return inv;
    if (lc_maint_ops[cinv] == 0) return cinv;
    if ($urandom_range(4) == 0) return inv;
    return $urandom_range(1) ? clean : cinv;
  endfunction

  // An operation that walks every set takes thousands of cycles under
  // traffic, so a phase gets at most two in the small build, and the large
  // build one clean all in its last phase.
  bit [3:0] lc_walk_ops[$];

  task lc_maint_one();
    int s = lc_slice();
    int walk_limit = (cfg.build == 2) ? 6 : (cfg.build == 1) ? 2 : (lc_phase == 3 && lc_walks_run == 0) ? 1 : 0;
    int pick;
    bit [3:0] op;

    // range, set/way and walk in turn, a short operation where no walk is left
    case (lc_phase_ops % 3)
      0: pick = 0;
      1: pick = 45;
      default: pick = (lc_walks < walk_limit) ? 75 : $urandom_range(74);
    endcase
    lc_phase_ops++;
    if (pick < 45) begin
      lc_range_op(s);
      return;
    end
    if (pick < 75) begin
      int st = lc_hot_sets[s][$urandom_range(lc_hot_sets[s].size() - 1)];
      op = lc_pick(MOP_CLEAN_WAY, MOP_INV_WAY, MOP_CINV_WAY);
      env.maint(op, 0, $urandom_range(cfg.ways - 1), st);
    end else begin
      // the kinds not yet issued go first
      bit [3:0] missing[$];
      foreach (lc_walk_ops[i]) if (lc_maint_ops[lc_walk_ops[i]] == 0) missing.push_back(lc_walk_ops[i]);
      op = (missing.size() > 0) ? missing[0] : lc_walk_ops[$urandom_range(lc_walk_ops.size() - 1)];
      lc_walks++;
      lc_walks_run++;
      env.maint(op, lc_part());
    end
    lc_maint_ops[op]++;
  endtask

  task lc_maint_loop();
    lc_maint_busy = 1;
    lc_walks = 0;
    lc_phase_ops = 0;
    while (!lc_stop) begin
      env.tick($urandom_range(200, 20));
      if (!lc_stop) begin
        longint from = cycle;
        lc_maint_one();
        lc_op_code.push_back(env.model.maint_op);
        lc_op_from.push_back(from);
        lc_op_to.push_back(cycle);
      end
    end
    lc_maint_busy = 0;
  endtask

  // reads of these lines fail at memory in the error phase
  function void lc_inject_fill_errors();
    int n = 0;
    for (int s = 0; s < cfg.slices; s++)
      for (int i = 0; i < lc_hot[s].size(); i++)
        if ($urandom_range(3) == 0) begin
          env.mem[s].rd_err[lc_hot[s][i]>>6] = SLVERR;
          n++;
        end

    // one line at least, or the fill-error collision cannot be reached in this run
    if (n == 0) begin
      int s = lc_slices[$urandom_range(lc_slices.size() - 1)];
      env.mem[s].rd_err[lc_hot_line(s) >> 6] = SLVERR;
      n++;
    end
    env.note($sformatf("line_collisions: %0d hot lines answer SLVERR on every memory read in this phase", n));
  endfunction

  function void lc_clear_fill_errors();
    foreach (env.mem[s]) env.mem[s].rd_err.delete();
  endfunction

  // cycles of [from, to) in which the memory port showed every MSHR or every buffer entry in use
  function void lc_port_share(int s, longint from, longint to, output longint reads_full, output longint writes_full,
                             output longint wbs_full);
    reads_full = 0;
    writes_full = 0;
    wbs_full = 0;
    foreach (lc_port_cycle[s][k]) begin
      longint a = lc_port_cycle[s][k];
      longint b = (k + 1 < lc_port_cycle[s].size()) ? lc_port_cycle[s][k+1] : to;
      if (a < from) a = from;
      if (b > to) b = to;
      if (b <= a) continue;
      if (lc_port_reads[s][k] >= cfg.mshrs) reads_full += b - a;
      if (lc_port_writes[s][k] >= cfg.wbbs) writes_full += b - a;
      if (lc_port_wbs[s][k] >= cfg.wbbs) wbs_full += b - a;
    end
  endfunction

  // Each long wait of a demand read for its pipe, with what held the slice meanwhile. The cycles in
  // which stage 5 waited for an MSHR or write-back buffer entry are the Commit rule's own, and the
  // rest must stay under the grant bound.
  function void lc_wait_report();
    string channel_names[6] = '{"memory AR", "memory AW", "memory W", "slave R", "slave B", "slow memory"};
    int explained = 0;
    int shown_full = 0;
    longint outside = 0;
    foreach (read_waits[i]) begin
      read_wait_t w = read_waits[i];
      longint stop = w.start + w.cycles;
      longint reads_full;
      longint writes_full;
      longint wbs_full;
      int kinds[string];
      string held = "";
      string ops = "";
      string seen = "";
      foreach (lc_stall_from[k])
        if (lc_stall_slice[k] == w.slice && lc_stall_from[k] < stop && lc_stall_to[k] > w.start)
          held = {held, $sformatf(" %s %0d-%0d;", channel_names[lc_stall_channel[k]], lc_stall_from[k], lc_stall_to[k])};
      foreach (lc_op_from[k])
        if (lc_op_from[k] < stop && lc_op_to[k] > w.start)
          ops = {ops, $sformatf(" 0x%0h %0d-%0d;", lc_op_code[k], lc_op_from[k], lc_op_to[k])};
      foreach (lc_commits[w.slice * 2 + w.pipe][k]) begin
        fl_mon_ev e = lc_commits[w.slice * 2 + w.pipe][k];
        string key;
        if (e.cycle < w.start || e.cycle > stop) continue;
        key = $sformatf("%s %s", source_name(e.src), outcome_name(e.out));
        kinds[key] = kinds.exists(key) ? kinds[key] + 1 : 1;
      end
      foreach (kinds[key]) seen = {seen, $sformatf(" %s %0d;", key, kinds[key])};
      lc_port_share(w.slice, w.start, stop, reads_full, writes_full, wbs_full);
      $display("line_collisions: read wait slice %0d pipe %0d from cycle %0d, %0d cycles, %0d in stage-5 pool waits, %0d ready, %0d commits in the pipe, %s",
               w.slice, w.pipe, w.start, w.cycles, w.pool, w.ready, w.commits, w.granted ? "granted" : "withdrawn");
      $display("line_collisions:   stalls:%s", held == "" ? " none" : held);
      $display("line_collisions:   maintenance:%s", ops == "" ? " none" : ops);
      $display("line_collisions:   commits:%s", seen == "" ? " none" : seen);
      $display("line_collisions:   memory port: %0d cycles with at least %0d reads and %0d with at least %0d writes outstanding or offered, %0d with at least %0d write-backs between their commit and their B",
               reads_full, cfg.mshrs, writes_full, cfg.wbbs, wbs_full, cfg.wbbs);
      if (w.cycles - w.pool <= wait_report) explained++;
      if (wbs_full >= w.pool || reads_full >= w.pool) shown_full++;
      if (w.cycles - w.pool > outside) outside = w.cycles - w.pool;
    end
    $display("line_collisions: %0d demand read waits over %0d cycles, %0d of them under %0d cycles outside stage-5 pool waits, longest wait %0d cycles, longest part outside pool waits %0d cycles",
             read_waits.size(), wait_report, explained, wait_report, wait_longest, outside);
    $display("line_collisions: %0d of those waits had write-backs filling the buffer or reads taking every MSHR in at least as many cycles as stage 5 waited",
             shown_full);
  endfunction

  task t_line_collisions();
    int phases = 4;
    int lines = (cfg.build == 0) ? 24000 : (cfg.build == 1) ? 40000 : 12000;
    void'($value$plusargs("lines=%d", lines));
    lc_count = '{default: 0};
    lc_maint_ops = '{default: 0};
    lc_stalls = '{default: 0};
    lc_issued = '{default: 0};
    if (!$value$plusargs("watch=%h", lc_watch)) lc_watch = 0;
    lc_walks_run = 0;
    lc_slices.delete();
    for (int s = 0; s < cfg.slices; s++) lc_wb_live[s] = 0;
    for (int s = 0; s < cfg.slices; s++) begin
      lc_slices.push_back(s);
      lc_hold[s] = 0;
    end
    if (cfg.slices > 2) begin
      lc_slices.shuffle();
      lc_slices = lc_slices[0:1];
    end
    if (cfg.build == 0) lc_walk_ops = '{MOP_CLEAN_ALL};
    else lc_walk_ops = '{MOP_RELEASE_PART, MOP_CLEAN_PART, MOP_INV_PART, MOP_CINV_PART, MOP_CLEAN_ALL, MOP_INV_ALL,
                         MOP_FLUSH_ALL};
    lc_make_pools();
    env.note($sformatf("line_collisions: traffic in slices %p", lc_slices));
    foreach (lc_hot[s])
      env.note($sformatf("line_collisions: slice %0d, %0d hot lines in sets %p", s, lc_hot[s].size(),
                         lc_hot_sets[s]));

    env.model.log_commits = 1;
    lc_monitor_on = 1;
    fork
      lc_monitor();
    join_none

    for (lc_phase = 0; lc_phase < phases; lc_phase++) begin
      int target = lines / phases;
      lc_draw_partitions();
      lc_set_phase_timing();

      // Phases 1 and 3 raise the drain watermark above the buffer, so that
      // write-backs stay buffered while reads keep memory busy.
      if (lc_phase % 2 == 1) env.apb.wr(REG_DRAIN, 32'h1C1F);
      else env.apb.wr(REG_DRAIN, 32'h040C);
      if (lc_phase == 2) lc_inject_fill_errors();
      settle();

      // traffic goes on until the last maintenance operation has ended
      lc_stop = 0;
      lc_traffic_stop = 0;
      lc_sent = 0;
      fork
        lc_traffic(target);
        lc_maint_loop();
        lc_stall_loop();
      join_none
      while (lc_sent < target) env.tick(50);
      lc_stop = 1;
      while (lc_maint_busy) env.tick();
      lc_traffic_stop = 1;
      env.tick(1600);
      if (lc_phase == 2) lc_clear_fill_errors();
      env.drain(200000);
      env.note($sformatf("line_collisions: phase %0d done, %0d line requests", lc_phase, lc_sent));
    end

    lc_set_phase_timing();
    foreach (env.mem[s]) begin
      env.mem[s].ar_pct = 100;
      env.mem[s].aw_pct = 100;
      env.mem[s].w_pct = 100;
    end
    env.set_backpressure(100, 100);
    env.apb.wr(REG_DRAIN, 32'h040C);
    env.drain();
    env.tick(200);
    lc_monitor_on = 0;
    env.model.log_commits = 0;

    $display("line_collisions: requests issued: %0d full writes, %0d partial writes, %0d reads, %0d narrow, %0d group bursts, %0d stream reads",
             lc_issued[0], lc_issued[1], lc_issued[2], lc_issued[3], lc_issued[4], lc_issued[5]);
    $display("line_collisions: maintenance ops by code %p", lc_maint_ops);
    $display("line_collisions: stalls of memory AR %0d, AW %0d, W %0d, slave R %0d, slave B %0d, slow memory %0d",
             lc_stalls[0], lc_stalls[1], lc_stalls[2], lc_stalls[3], lc_stalls[4], lc_stalls[5]);
    for (int k = 0; k < LC_KINDS; k++) $display("line_collisions: %8d  %s", lc_count[k], lc_names[k]);
    lc_wait_report();
    for (int k = 0; k < LC_KINDS; k++)
      if (lc_count[k] == 0) env.error($sformatf("collision not reached: %s", lc_names[k]));
    if (cfg.build == 0)
      $display("line_collisions: partition, release, invalidate-all and flush walks left out in the large build, because each walk of 2048 sets takes about 33,000 cycles");
    begin
      bit [3:0] wanted[$] = '{MOP_CLEAN_RANGE, MOP_INV_RANGE, MOP_CINV_RANGE, MOP_CLEAN_WAY, MOP_INV_WAY, MOP_CINV_WAY};
      foreach (lc_walk_ops[i]) wanted.push_back(lc_walk_ops[i]);
      foreach (wanted[i])
        if (lc_maint_ops[wanted[i]] == 0)
          env.error($sformatf("maintenance op 0x%0h was never issued under traffic", wanted[i]));
    end
  endtask
