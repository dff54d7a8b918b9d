  bit [15:0] rw_addr[$];
  bit [31:0] rw_mask[$];
  bit [31:0] rw_reset[$];
  string rw_name[$];
  int directed_reads;

  function void add_rw(bit [15:0] addr, bit [31:0] mask, bit [31:0] reset_value, string name);
    rw_addr.push_back(addr);
    rw_mask.push_back(mask);
    rw_reset.push_back(reset_value);
    rw_name.push_back(name);
  endfunction

  // every RW register but MAINT_CMD, whose writes start operations
  function void collect_rw();
    bit [31:0] all_ways = (cfg.ways == 16) ? 32'hFFFF : (32'h1 << cfg.ways) - 1;
    add_rw(REG_MAINT_ADDR_LO, 32'hFFFF_FFC0, 0, "MAINT_ADDR_LO");
    add_rw(REG_MAINT_ADDR_HI, 32'h0000_FFFF, 0, "MAINT_ADDR_HI");
    add_rw(REG_MAINT_SIZE, 32'hFFFF_FFFF, 0, "MAINT_SIZE");
    add_rw(REG_INT_ENABLE, 32'h7F, 32'h0A, "INT_ENABLE");
    add_rw(REG_SCRUB, 32'h00FF_FFFF, 0, "SCRUB");
    add_rw(REG_DRAIN, 32'h1F1F, 32'h040C, "DRAIN");
    add_rw(REG_LFSR_SEED, 32'hFFFF_FFFF, 32'h1D2B_ACE1, "LFSR_SEED");
    for (int p = 0; p < cfg.parts; p++) begin
      string n = $sformatf("PART[%0d].", p);
      add_rw(part_reg(p, PREG_WAYS), all_ways, all_ways, {n, "WAYS"});
      add_rw(part_reg(p, PREG_MSHR_MAX), 32'h7F, cfg.mshrs, {n, "MSHR_MAX"});
      add_rw(part_reg(p, PREG_PF_TOKENS), 32'hFFFF_00FF, 32'h0040_0040, {n, "PF_TOKENS"});
      add_rw(part_reg(p, PREG_RETAIN), 32'h33, 0, {n, "RETAIN"});
      add_rw(part_reg(p, PREG_PF), 32'h173, 32'h30, {n, "PF"});
      add_rw(part_reg(p, PREG_PF_REUSE), 32'h7F7F_FFFF, 32'h0519_0800, {n, "PF_REUSE"});
      add_rw(part_reg(p, PREG_PF_ACC), 32'h7F, 32'd80, {n, "PF_ACC"});
      add_rw(part_reg(p, PREG_WB_MAX), 32'h3F, cfg.wbbs + cfg.mwrs, {n, "WB_MAX"});
      add_rw(part_reg(p, PREG_ENTRIES), 32'h003F_00FF, (32'(cfg.wdbs) << 16) | 32'(cfg.robs), {n, "ENTRIES"});
    end
  endfunction

  task directed_expect(bit [15:0] addr, bit [31:0] want, string what);
    directed_reads++;
    expect_reg(addr, want, what);
  endtask

  // SCRUB.INTERVAL keeps bit 23 set, so the scrubber, once on, waits millions of cycles for its first step
  function bit [31:0] rw_value(int i);
    bit [31:0] v = $urandom;
    if (rw_addr[i] == REG_SCRUB) v[23] = 1'b1;
    return v;
  endfunction

  task strobe_write(bit [15:0] addr, bit [31:0] data, bit [3:0] strobe, string what);
    bit err;
    env.apb.write(addr, data, err, strobe);
    if (err) env.error($sformatf("%s write with strobes 0x%0h answered PSLVERR", what, strobe));
  endtask

  function bit [31:0] lane_mask(bit [3:0] strobe);
    return {{8{strobe[3]}}, {8{strobe[2]}}, {8{strobe[1]}}, {8{strobe[0]}}};
  endfunction

  // throttle level after PF, LFSR state after LFSR_SEED
  task rw_followers(int i, bit [31:0] value);
    int p = (rw_addr[i] - PART_BASE) / PART_STRIDE;
    if (rw_addr[i] >= PART_BASE && p < cfg.parts && rw_addr[i] == part_reg(p, PREG_PF)) begin
      int level = (value[6:4] > 5) ? 5 : value[6:4];
      env.tick(8);
      for (int s = 0; s < cfg.slices; s++)
        directed_expect(cnt_reg(s, p, CNT_THR_LEVEL), 32'(level),
                        $sformatf("slice %0d THR_LEVEL after %s 0x%03h", s, rw_name[i], value));
    end
    if (rw_addr[i] == REG_LFSR_SEED) begin
      bit [31:0] state = value;
      if (state[15:0] == 0) state[15:0] = 16'h1;
      if (state[31:16] == 0) state[31:16] = 16'h1;
      for (int s = 0; s < cfg.slices; s++)
        directed_expect(slice_reg(s, SREG_LFSR_STATE), state, $sformatf("slice %0d LFSR_STATE after LFSR_SEED", s));
    end
  endtask

  // every strobe pattern, with complementary data
  task strobe_walk();
    foreach (rw_addr[i]) begin
      directed_expect(rw_addr[i], rw_reset[i], {rw_name[i], " reset"});
      for (int strobe = 0; strobe < 16; strobe++) begin
        bit [31:0] old_value = rw_value(i);
        bit [31:0] new_value = ~old_value;
        bit [31:0] lanes = lane_mask(4'(strobe));
        bit [31:0] want;
        if (rw_addr[i] == REG_SCRUB) new_value[23] = 1'b1;
        env.apb.wr(rw_addr[i], old_value);
        directed_expect(rw_addr[i], old_value & rw_mask[i], {rw_name[i], " full write"});
        strobe_write(rw_addr[i], new_value, 4'(strobe), rw_name[i]);
        want = ((new_value & lanes) | (old_value & ~lanes)) & rw_mask[i];
        directed_expect(rw_addr[i], want, $sformatf("%s after a write with strobes 0x%0h", rw_name[i], strobe));
        rw_followers(i, want);
      end
      env.apb.wr(rw_addr[i], rw_reset[i]);
      rw_followers(i, rw_reset[i]);
    end
  endtask

  // MAINT_CMD keeps the last command written
  bit [31:0] last_cmd;

  task set_way_clean();
    bit [11:0] set = 12'($urandom);
    bit [3:0] way = 4'($urandom);
    bit [3:0] part = 4'($urandom);
    last_cmd = {4'h0, set, 4'h0, way, part, MOP_CLEAN_WAY};
    env.maint(MOP_CLEAN_WAY, part, way, set);
    directed_expect(REG_MAINT_CMD, last_cmd, "MAINT_CMD after a set/way clean");
  endtask

  // every register written before any is read back
  task cross_writes();
    bit [31:0] value[$];
    set_way_clean();
    foreach (rw_addr[i]) begin
      value.push_back(rw_value(i));
      env.apb.wr(rw_addr[i], value[i]);
    end
    foreach (rw_addr[i]) directed_expect(rw_addr[i], value[i] & rw_mask[i], {rw_name[i], " after every write"});
    directed_expect(REG_MAINT_CMD, last_cmd, "MAINT_CMD after every write");
    set_way_clean();
    for (int i = rw_addr.size() - 1; i >= 0; i--) env.apb.wr(rw_addr[i], rw_reset[i]);
    foreach (rw_addr[i]) begin
      directed_expect(rw_addr[i], rw_reset[i], {rw_name[i], " restored"});
      rw_followers(i, rw_reset[i]);
    end
    directed_expect(REG_MAINT_CMD, last_cmd, "MAINT_CMD after the restore");
  endtask

  function addr_t other_line(int s, int st, addr_t used[$]);
    addr_t a;
    do a = cfg.line_in_set(s, st); while (a inside {used});
    return a;
  endfunction

  task directed_wait(fl_burst b, bit [1:0] resp);
    b.expect_resp = resp;
    env.wait_done(b);
  endtask

  // the dirty victim reaches memory before the line is written again, because on a netlist the model
  // applies a write when its AW is accepted and checks every memory write against that value
  task wait_write_back(int s, addr_t a, line_t data);
    longint t0 = cycle;
    while (env.mem[s].peek(a >> 6) != data && cycle - t0 < 4000) env.tick();
    if (env.mem[s].peek(a >> 6) != data) env.error($sformatf("dirty victim 0x%0h not in memory after 4000 cycles", a));
  endtask

  // each partition allocates in one way of its own set, so every miss after the first evicts the line
  // before it; with the read of a by the next partition, every partition ends with 4 hits, 4 misses,
  // 3 replacements, 1 touched eviction (a) and 1 line
  task counted_traffic(int s);
    addr_t keep[] = new[cfg.parts];
    for (int p = 0; p < cfg.parts; p++) begin
      int st = p % cfg.sets;
      addr_t used[$];
      addr_t a;
      addr_t b;
      addr_t c;
      fl_burst full;
      fl_burst part_write;
      a = other_line(s, st, used);
      used.push_back(a);
      b = other_line(s, st, used);
      used.push_back(b);
      c = other_line(s, st, used);

      directed_wait(env.read(a, 0, 6, INCR, rand_id(), p), OKAY);
      directed_wait(env.read(a, 0, 6, INCR, rand_id(), p), OKAY);
      full = env.write(a, 0, 6, INCR, rand_id(), p);
      directed_wait(full, OKAY);
      directed_wait(env.read(b, 0, 6, INCR, rand_id(), p), OKAY);
      wait_write_back(s, a, full.wdata[0]);
      directed_wait(env.read(c, 0, 6, INCR, rand_id(), p), OKAY);
      part_write = env.write(a, 0, 6, INCR, rand_id(), p);
      part_write.wstrb[0] = {$urandom, $urandom} & 64'h7FFF_FFFF_FFFF_FFFE | 64'h0000_0100_0000_0002;
      part_write.compute();
      directed_wait(part_write, OKAY);
      directed_wait(env.read(a, 0, 6, INCR, rand_id(), p), OKAY);
      keep[p] = a;
    end
    for (int p = 0; p < cfg.parts; p++)
      directed_wait(env.read(keep[p], 0, 6, INCR, rand_id(), (p + 1) % cfg.parts), OKAY);
  endtask

  // counters after counted_traffic
  task expect_counts(int s, int hits, int misses, int lines, string when);
    for (int p = 0; p < cfg.parts; p++) begin
      string n = $sformatf("%s: slice %0d partition %0d ", when, s, p);
      directed_expect(cnt_reg(s, p, CNT_HIT), 32'(hits), {n, "HIT"});
      directed_expect(cnt_reg(s, p, CNT_MISS), 32'(misses), {n, "MISS"});
      directed_expect(cnt_reg(s, p, CNT_PF_ISSUED), 0, {n, "PF_ISSUED"});
      directed_expect(cnt_reg(s, p, CNT_PF_USED), 0, {n, "PF_USED"});
      directed_expect(cnt_reg(s, p, CNT_EVICT_UNUSED), 0, {n, "EVICT_UNUSED"});
      directed_expect(cnt_reg(s, p, CNT_OCCUPANCY), 32'(lines), {n, "OCCUPANCY"});
      directed_expect(cnt_reg(s, p, CNT_THR_LEVEL), 0, {n, "THR_LEVEL"});
      directed_expect(cnt_reg(s, p, CNT_THR_AVG), 0, {n, "THR_AVG"});
      directed_expect(cnt_reg(s, p, CNT_THR_RAW), 0, {n, "THR_RAW"});
      directed_expect(cnt_reg(s, p, CNT_THR_CNT0), {16'd4, 16'd3}, {n, "THR_CNT0"});
      directed_expect(cnt_reg(s, p, CNT_THR_CNT1), 32'd1, {n, "THR_CNT1"});
      directed_expect(cnt_reg(s, p, CNT_THR_CNT2), 0, {n, "THR_CNT2"});
    end
  endtask

  task counts_and_clear();
    // fixed level 0 prefetches nothing, and each partition allocates in one way
    all_pf_fixed(0);
    for (int p = 0; p < cfg.parts; p++) env.part_write(p, PREG_WAYS, 32'h1 << (p % cfg.ways));
    settle();
    for (int s = 0; s < cfg.slices; s++) counted_traffic(s);
    for (int s = 0; s < cfg.slices; s++) expect_counts(s, 4, 4, 1, "after the traffic");

    // the flush invalidates without evicting, and changes no count but occupancy
    env.maint(MOP_FLUSH_ALL);
    for (int s = 0; s < cfg.slices; s++) expect_counts(s, 4, 4, 0, "after a flush");

    // STAT_CLEAR acts only with bit 0 written as 1 on an enabled lane, and leaves the interval counts
    env.apb.wr(REG_CTRL, 32'hFFFF_FFFE);
    strobe_write(REG_CTRL, 32'h0000_0001, 4'hE, "CTRL");
    for (int s = 0; s < cfg.slices; s++) expect_counts(s, 4, 4, 0, "after CTRL writes without STAT_CLEAR");
    env.apb.wr(REG_CTRL, 32'h0000_0001);
    for (int s = 0; s < cfg.slices; s++) expect_counts(s, 0, 0, 0, "after STAT_CLEAR");
  endtask

  task expect_irq(bit error_level, bit maint_level, string when);
    env.tick(3);
    if (apb_vif.irq_error !== error_level) env.error($sformatf("irq_error is %b %s", apb_vif.irq_error, when));
    if (apb_vif.irq_maint !== maint_level) env.error($sformatf("irq_maint is %b %s", apb_vif.irq_maint, when));
  endtask

  function bit [31:0] err_info(int code, bit overflow);
    return 32'(code << 4) | 32'(overflow) << 1 | 32'h1;
  endfunction

  task expect_error_log(int s, bit [31:0] count, bit [31:0] info, addr_t a, string when);
    string n = $sformatf("slice %0d ", s);
    env.tick(2 * LOG_SKEW);
    directed_expect(slice_reg(s, SREG_ERR_COUNT), count, {n, "ERR_COUNT ", when});
    directed_expect(slice_reg(s, SREG_ERR_INFO), info, {n, "ERR_INFO ", when});
    directed_expect(slice_reg(s, SREG_ERR_ADDR_LO), 32'(a) & 32'hFFFF_FFC0, {n, "ERR_ADDR_LO ", when});
    directed_expect(slice_reg(s, SREG_ERR_ADDR_HI), 32'(16'(a >> 32)), {n, "ERR_ADDR_HI ", when});
    directed_expect(slice_reg(s, SREG_PQ_STATUS), 0, {n, "PQ_STATUS ", when});
    directed_expect(slice_reg(s, SREG_PQ_HEAD_HI), 0, {n, "PQ_HEAD_HI ", when});
  endtask

  // a netlist model expects every read answered OKAY, so there the response alone is checked
  function fl_burst failing_read(addr_t a, bit [1:0] resp);
    fl_burst r = new(0, a, 0, 6, INCR, rand_id(), 0);
`ifdef FL_NETLIST
    r.to_model = 0;
`endif
    r.expect_resp = resp;
    env.send(r);
    return r;
  endfunction

  // partition 0 allocates only invalid ways here, so its interval counts stay as counted_traffic left them
  task slice_errors(int s);
    addr_t used[$];
    addr_t dirty;
    addr_t fail_dec;
    addr_t fail_slv;
    fl_burst b;
    string n = $sformatf("slice %0d ", s);
    dirty = cfg.rand_line(s);
    used.push_back(dirty);
    do fail_dec = cfg.rand_line(s); while (fail_dec inside {used});
    used.push_back(fail_dec);
    do fail_slv = cfg.rand_line(s); while (fail_slv inside {used});

    env.apb.wr(REG_INT_STATUS, 32'h7F);
    directed_expect(REG_INT_STATUS, 0, {n, "INT_STATUS cleared"});
    expect_irq(0, 0, "with INT_STATUS clear");

    // write-back error
    env.mem[s].wr_err[dirty >> 6] = SLVERR;
    directed_wait(env.write(dirty, 0, 6, INCR, rand_id(), 0), OKAY);
    env.maint(MOP_CINV_RANGE, 0, 0, 0, dirty, 64);
    env.mem[s].wr_err.delete(dirty >> 6);
    expect_error_log(s, 32'h0001_0000, err_info(LOG_MEM_WRITE, 0), dirty, "after a failed write-back");
    directed_expect(REG_MAINT_STATUS, 32'h3, {n, "MAINT_STATUS after a failed write-back"});
    directed_expect(REG_INT_STATUS, 32'h28, {n, "INT_STATUS after a failed write-back"});
    expect_irq(1, 0, "with WRITE_ERR set and enabled");

    // fill error while VALID is set
    env.mem[s].rd_err[fail_dec >> 6] = DECERR;
    b = failing_read(fail_dec, DECERR);
    env.wait_done(b);
    env.mem[s].rd_err.delete(fail_dec >> 6);
    expect_error_log(s, 32'h0002_0000, err_info(LOG_MEM_WRITE, 1), dirty, "after a fill error with VALID set");
    directed_expect(cnt_reg(s, 0, CNT_OCCUPANCY), 0, {n, "partition 0 OCCUPANCY after a fill error"});

    // W1C by lane and by bit
    strobe_write(slice_reg(s, SREG_ERR_INFO), 32'h3, 4'hE, {n, "ERR_INFO"});
    directed_expect(slice_reg(s, SREG_ERR_INFO), err_info(LOG_MEM_WRITE, 1),
                    {n, "ERR_INFO after a W1C without lane 0"});
    env.apb.wr(slice_reg(s, SREG_ERR_INFO), 32'hFFFF_FFFE);
    directed_expect(slice_reg(s, SREG_ERR_INFO), err_info(LOG_MEM_WRITE, 0), {n, "ERR_INFO after clearing OVERFLOW"});
    env.apb.wr(slice_reg(s, SREG_ERR_INFO), 32'h1);
    begin
      bit [31:0] v;
      directed_reads++;
      env.apb.rd(slice_reg(s, SREG_ERR_INFO), v);
      if (v[1:0] != 0) env.error($sformatf("%sERR_INFO reads 0x%08h after clearing VALID", n, v));
    end

    // next capture
    env.mem[s].rd_err[fail_slv >> 6] = SLVERR;
    b = failing_read(fail_slv, SLVERR);
    env.wait_done(b);
    env.mem[s].rd_err.delete(fail_slv >> 6);
    expect_error_log(s, 32'h0003_0000, err_info(LOG_FILL, 0), fail_slv, "after a fill error with VALID clear");

    // the line written again reaches memory
    directed_wait(env.write(dirty, 0, 6, INCR, rand_id(), 0), OKAY);
    env.maint(MOP_CINV_RANGE, 0, 0, 0, dirty, 64);
    directed_expect(REG_MAINT_STATUS, 32'h1, {n, "MAINT_STATUS after a good write-back"});
    directed_expect(slice_reg(s, SREG_ERR_COUNT), 32'h0003_0000, {n, "ERR_COUNT after a good write-back"});
    directed_expect(cnt_reg(s, 0, CNT_MISS), 32'd4, {n, "partition 0 MISS after the error traffic"});
    directed_expect(cnt_reg(s, 0, CNT_OCCUPANCY), 0, {n, "partition 0 OCCUPANCY after the error traffic"});
    directed_expect(cnt_reg(s, 0, CNT_THR_CNT0), {16'd4, 16'd3}, {n, "partition 0 THR_CNT0 after the error traffic"});

    // interrupts
    directed_expect(REG_INT_STATUS, 32'h2C, {n, "INT_STATUS after the fill errors"});
    strobe_write(REG_INT_STATUS, 32'h2C, 4'hE, "INT_STATUS");
    directed_expect(REG_INT_STATUS, 32'h2C, {n, "INT_STATUS after a W1C without lane 0"});
    env.apb.wr(REG_INT_STATUS, 32'hFFFF_FFD3);
    directed_expect(REG_INT_STATUS, 32'h2C, {n, "INT_STATUS after a W1C of clear bits"});
    expect_irq(1, 0, "before WRITE_ERR is cleared");
    env.apb.wr(REG_INT_STATUS, 32'h08);
    directed_expect(REG_INT_STATUS, 32'h24, {n, "INT_STATUS after clearing WRITE_ERR"});
    expect_irq(0, 0, "with FILL_ERR and MAINT_DONE set but not enabled");
    env.apb.wr(REG_INT_ENABLE, 32'h04);
    expect_irq(1, 0, "with FILL_ERR enabled");
    env.apb.wr(REG_INT_ENABLE, 32'h24);
    expect_irq(1, 1, "with FILL_ERR and MAINT_DONE enabled");
    env.apb.wr(REG_INT_STATUS, 32'h04);
    expect_irq(0, 1, "after clearing FILL_ERR");
    env.apb.wr(REG_INT_STATUS, 32'h20);
    expect_irq(0, 0, "after clearing MAINT_DONE");
    directed_expect(REG_INT_STATUS, 0, {n, "INT_STATUS after clearing every bit"});
    env.apb.wr(REG_INT_ENABLE, 32'h0A);
    env.apb.wr(slice_reg(s, SREG_ERR_INFO), 32'h3);
  endtask

  // expected values come from the register map and the test's own traffic, not from the model, so that
  // the test also runs on a netlist, which reports no commits
  task t_registers_directed();
    collect_rw();
    strobe_walk();
    cross_writes();
    counts_and_clear();
    for (int s = 0; s < cfg.slices; s++) slice_errors(s);

    // STAT_CLEAR also clears ERR_COUNT
    env.apb.wr(REG_CTRL, 32'h1);
    for (int s = 0; s < cfg.slices; s++) begin
      directed_expect(slice_reg(s, SREG_ERR_COUNT), 0, $sformatf("slice %0d ERR_COUNT after STAT_CLEAR", s));
      directed_expect(cnt_reg(s, 0, CNT_MISS), 0, $sformatf("slice %0d partition 0 MISS after STAT_CLEAR", s));
    end
    env.note($sformatf("registers_directed: %0d RW registers walked, %0d register reads compared", rw_addr.size(),
                       directed_reads));
  endtask
