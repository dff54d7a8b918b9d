class fl_env;
  fl_build cfg;
  fl_ref_model model;
  fl_axi_master mst[];
  fl_mem_slave mem[];
  fl_apb_master apb;

  int errors;
  int max_messages = 30;

  // end-of-test checks a test may leave out, each set to its reason
  string skip_register_check;
  string skip_memory_check;
  string skip_error_check;
  longint rst_release;
  bit started;
  bit trace;

  function new(int build);
    cfg = new(build);
    model = new(build);
    mst = new[cfg.slices];
    mem = new[cfg.slices];
    foreach (mst[s]) begin
      mst[s] = new(this, s, axi_vif[s]);
      mem[s] = new(this, s, mem_vif[s]);
    end
    apb = new(this, apb_vif);
    trace = $test$plusargs("trace");
`ifdef FL_NETLIST
    skip_register_check = "a netlist reports no commits, so no counter or throttle result is predicted";
    skip_error_check = "a netlist reports no commits, so no error log or interrupt is predicted";
`endif
  endfunction

  function void error(string msg);
    errors++;
    if (errors <= max_messages) $display("[%0d] ERROR %s", cycle, msg);
    else if (errors == max_messages + 1) $display("[%0d] ERROR further messages suppressed", cycle);
  endfunction

  function void note(string msg);
    $display("[%0d] %s", cycle, msg);
  endfunction

  task tick(int n = 1);
    repeat (n) @(posedge apb_vif.clk);
  endtask

  task start();
    if (started) return;
    started = 1;
    apb.idle();
    foreach (mst[s]) begin
      mst[s].run();
      mem[s].run();
    end
  endtask

  // asserts reset at a random point inside a cycle, drops every transaction in
  // flight on both sides and releases it after the given number of cycles
  // an ID read starts in the first cycle after the release
  bit [31:0] probe_id;
  bit probe_err;

  task reset_dut(int cycles);
    #($urandom_range(2000, 1));
    rst_vif.rst_n = 1'b0;
    foreach (mst[s]) begin
      mst[s].abandon();
      mem[s].abandon();
    end
    apb.busy = 0;
    apb.idle();
    probe_id = 0;
    probe_err = 1;
    repeat (cycles) @(posedge apb_vif.clk);
    fork
      apb.read(REG_ID, probe_id, probe_err);
    join_none
    @(posedge apb_vif.clk);
    rst_vif.rst_n <= 1'b1;
    rst_release = cycle + 1;
    @(posedge apb_vif.clk);
  endtask

  // initialization ends within the bound of the specification
  task wait_init(int bound = -1);
    bit [31:0] status;
    if (bound < 0) bound = cfg.init_bound;
    do apb.rd(REG_STATUS, status); while (status[0] !== 1'b1 && cycle - rst_release <= bound + 8);
    if (status[0] !== 1'b1) error($sformatf("STATUS.INIT_DONE low %0d cycles after reset, bound %0d", cycle - rst_release, bound));
  endtask

  // interconnect: route by slice hash, or to a given slice on purpose
  function void route(fl_burst b, int force_slice = -1);
    int home = cfg.slice_of(b.addr);
    b.addr &= cfg.pa_mask();
    b.compute();
    b.slice = (force_slice >= 0) ? force_slice : home;
    b.misrouted = (b.slice != home);
  endfunction

  function void send(fl_burst b, int force_slice = -1);
    route(b, force_slice);
    mst[b.slice].push(b);
  endfunction

  function fl_burst read(addr_t addr, int len = 0, int size = 6, int burst = INCR, bit [11:0] id = 0, int part = 0);
    fl_burst b = new(0, addr, len, size, burst, id, 4'(part));
    send(b);
    return b;
  endfunction

  function fl_burst write(addr_t addr, int len = 0, int size = 6, int burst = INCR, bit [11:0] id = 0,
                          int part = 0);
    fl_burst b = new(1, addr, len, size, burst, id, 4'(part));
    send(b);
    return b;
  endfunction

  // burst of any kind with strobes on exactly its active lanes
  function fl_burst burst_full(bit write, addr_t addr, int len, int size, int burst, bit [11:0] id, int part);
    fl_burst b = new(write, addr, len, size, burst, id, 4'(part));
    route(b);
    if (write && b.cached()) begin
      b.full_strobes();
      b.compute();
    end
    mst[b.slice].push(b);
    return b;
  endfunction

  task wait_done(fl_burst b, int timeout = 20000);
    longint t0 = cycle;
    while (!b.done && !b.aborted && cycle - t0 < timeout) @(posedge apb_vif.clk);
    if (!b.done && !b.aborted) error($sformatf("no answer after %0d cycles to %s", timeout, b.describe()));
  endtask

  function bit quiet();
    foreach (mst[s]) if (!mst[s].idle()) return 0;
    return 1;
  endfunction

  task drain(int timeout = 50000);
    longint t0 = cycle;
    while (!quiet() && cycle - t0 < timeout) @(posedge apb_vif.clk);
    if (!quiet()) begin
      foreach (mst[s])
        if (!mst[s].idle())
          error($sformatf("slice %0d: %0d reads and %0d writes unanswered after %0d cycles", s,
                          mst[s].rd_pend.size() + mst[s].ar_q.size(), mst[s].wr_pend.size() + mst[s].aw_q.size(),
                          timeout));
      foreach (mst[s]) begin
        if (mst[s].rd_pend.size() > 0)
          note($sformatf("  oldest read %s, %0d beats in", mst[s].rd_pend[0].describe(), mst[s].rd_pend[0].beats_done));
        if (mst[s].wr_pend.size() > 0)
          note($sformatf("  oldest write %s, W done %0b", mst[s].wr_pend[0].describe(), mst[s].wr_pend[0].w_done));
        note($sformatf("  memory %0d: %0d reads queued, %0d writes short of data, %0d writes due, %0d early W beats", s,
                       mem[s].rd_q.size(), mem[s].aw_q.size(), mem[s].wr_done_q.size(), mem[s].w_early.size()));
        if (mem[s].wr_done_q.size() > 0) note($sformatf("  due %0d id %0h b_cur %0b bvalid %0b bready %0b", mem[s].wr_done_q[0].due, mem[s].wr_done_q[0].id, mem[s].b_cur != null, mem[s].vif.bvalid, mem[s].vif.bready));
      end
    end
  endtask

  function void set_backpressure(int rready_pct, int bready_pct);
    foreach (mst[s]) begin
      mst[s].rready_pct = rready_pct;
      mst[s].bready_pct = bready_pct;
    end
  endfunction

  function void set_memory(int lat_min, int lat_max, int ready_pct, bit one_line = 0);
    foreach (mem[s]) begin
      mem[s].lat_min = lat_min;
      mem[s].lat_max = lat_max;
      mem[s].ar_pct = ready_pct;
      mem[s].aw_pct = ready_pct;
      mem[s].w_pct = ready_pct;
      mem[s].one_line = one_line;
    end
  endfunction

  task part_write(int p, bit [15:0] offset, bit [31:0] data);
    apb.wr(part_reg(p, offset), data);
  endtask

  task maint(bit [3:0] op, int part = 0, int way = 0, int set = 0, addr_t base = 0, bit [31:0] size = 0,
             int timeout = 200000);
    bit [31:0] status;
    longint t0;
    if (op[3:2] == 2'b00) begin
      apb.wr(REG_MAINT_ADDR_LO, 32'(base) & 32'hFFFF_FFC0);
      apb.wr(REG_MAINT_ADDR_HI, 32'(base >> 32));
      apb.wr(REG_MAINT_SIZE, size);
    end
    apb.wr(REG_MAINT_CMD, {4'h0, 12'(set), 4'h0, 4'(way), 4'(part), op});
    t0 = cycle;
    do begin
      apb.rd(REG_MAINT_STATUS, status);
    end while (status[0] !== 1'b1 && cycle - t0 < timeout);
    if (status[0] !== 1'b1) error($sformatf("maintenance op 0x%0h not done after %0d cycles", op, timeout));
  endtask

  // a fresh model after a reset; the errors of the old one still count
  int retired_model_errors;

  // after a reset memory holds every line's value, so the new model starts from it
  function void replace_model();
    model.report();
    retired_model_errors += model.errors();
    model = new(cfg.build);
    foreach (mem[s]) foreach (mem[s].img[la]) model.preset[la] = mem[s].img[la];
  endfunction

  // prefetch streams run on after the last demand request
  task wait_commits_quiet(int quiet = 200, int timeout = 200000);
    longint c;
    longint t0 = cycle;
    do begin
      c = model.commits;
      tick(quiet);
    end while (model.commits != c && cycle - t0 < timeout);
    if (model.commits != c) error($sformatf("commits still arrive %0d cycles after the traffic ended", timeout));
  endtask

  // interval results are due within 28 cycles per partition of their close
  // A stream paced by a long token window can commit long after the last demand request, and a counter
  // read just before such a commit lags the model by one, so a sweep that differs while a commit arrived
  // is read again after the next quiet span.
  task check_registers(string where, bit occupancy_only = 0);
    bit [15:0] offsets[] = '{CNT_HIT, CNT_MISS, CNT_PF_ISSUED, CNT_PF_USED, CNT_EVICT_UNUSED, CNT_OCCUPANCY,
                             CNT_THR_LEVEL, CNT_THR_AVG, CNT_THR_RAW, CNT_THR_CNT0, CNT_THR_CNT1, CNT_THR_CNT2};
    string names[] = '{"HIT", "MISS", "PF_ISSUED", "PF_USED", "EVICT_UNUSED", "OCCUPANCY", "THR_LEVEL", "THR_AVG",
                       "THR_RAW", "THR_CNT0", "THR_CNT1", "THR_CNT2"};
    int compared;
    int sweeps = 0;
    bit raced;
    string differ[$];
    longint occupied[] = new[cfg.slices];

    do begin
      longint commits_before;
      wait_commits_quiet();
      tick(28 * cfg.parts + 16);
      if (!model.throttle_settled()) error($sformatf("%s: interval results still pending", where));
      commits_before = model.commits;
      differ.delete();
      compared = 0;
      foreach (occupied[s]) occupied[s] = 0;
      for (int s = 0; s < cfg.slices; s++)
        for (int p = 0; p < cfg.parts; p++)
          foreach (offsets[i]) begin
            bit [31:0] v;
            longint lo;
            longint hi;
            longint lo2;
            longint hi2;
            bit known;
            bit ok = 1;
            if (occupancy_only && offsets[i] != CNT_OCCUPANCY) continue;
            apb.rd(cnt_reg(s, p, offsets[i]), v);
            if (offsets[i] == CNT_OCCUPANCY) occupied[s] += v[15:0];
            model.reg_range(s, p, offsets[i], lo, hi, lo2, hi2, known);
            if (!known) continue;
            compared++;
            case (offsets[i])
              CNT_HIT, CNT_MISS, CNT_PF_ISSUED, CNT_PF_USED, CNT_EVICT_UNUSED:
                ok = (32'(hi) - v) <= 32'(hi - lo);
              CNT_OCCUPANCY: ok = v == 32'(16'(lo));
              CNT_THR_LEVEL: ok = v[15:0] == {13'h0, 3'(lo)} && v[31:16] >= lo2 && v[31:16] <= hi2;
              CNT_THR_AVG: ok = v == {16'(lo2), 16'(lo)};
              CNT_THR_RAW: ok = v == 32'(16'(lo));
              CNT_THR_CNT1: ok = v[31:16] == 0 && v[15:0] >= lo && v[15:0] <= hi;
              default: ok = v[15:0] >= lo && v[15:0] <= hi && v[31:16] >= lo2 && v[31:16] <= hi2;
            endcase
            if (!ok)
              differ.push_back($sformatf("%s: slice %0d partition %0d %s reads 0x%08h, model expects %s", where, s, p,
                                         names[i], v, (lo == hi && lo2 == hi2) ? $sformatf("0x%0h and 0x%0h", lo, lo2) :
                                         $sformatf("%0d to %0d and %0d to %0d", lo, hi, lo2, hi2)));
          end
      // a commit just after the last read still reaches the model a cycle later
      if (differ.size() > 0) tick(8);
      sweeps++;
      raced = model.commits != commits_before;
      if (raced && differ.size() > 0 && sweeps < 8)
        note($sformatf("%s: %0d registers differ in a sweep during which commits arrived, read again", where,
                       differ.size()));
    end while (raced && differ.size() > 0 && sweeps < 8);
    foreach (differ[i]) error(differ[i]);
    foreach (occupied[s]) check_occupancy_bound(s, occupied[s], where);
    note($sformatf("%s: %0d partition registers compared, %0d differ, %0d throttle registers not predicted",
                   where, compared, differ.size(),
                   cfg.slices * cfg.parts * (occupancy_only ? 1 : offsets.size()) - compared));
  endtask

  // A slice holds at most SETS x WAYS valid lines. A way lost to a tag UE stays
  // counted for its old owner, and once cleared it can be refilled and counted
  // again, so each tag UE can add one more. ERR_COUNT.UE does not tell tag UEs
  // from the other UEs, so all of them are allowed for, and it is read after
  // the counts because it only grows. The counts must come from one sweep with
  // no traffic running.
  task check_occupancy_bound(int s, longint occupied, string where);
    bit [31:0] count;
    longint bound;
    apb.rd(slice_reg(s, SREG_ERR_COUNT), count);
    bound = longint'(cfg.sets) * cfg.ways + count[31:16];
    if (occupied > bound)
      error($sformatf("%s: slice %0d OCCUPANCY adds up to %0d lines, above %0d sets x %0d ways plus %0d UEs", where, s,
                      occupied, cfg.sets, cfg.ways, count[31:16]));
  endtask

  // the poisoned-address queues are emptied when pop is set
  task check_errors(string where, bit pop = 1);
    bit [31:0] v[5];
    bit [15:0] regs[5] = '{SREG_ERR_COUNT, SREG_ERR_INFO, SREG_ERR_ADDR_LO, SREG_ERR_ADDR_HI, SREG_PQ_STATUS};
    bit irq_error;
    bit irq_maint;
    wait_commits_quiet();
    tick(2 * LOG_SKEW);
    for (int s = 0; s < cfg.slices; s++) begin
      foreach (regs[i]) apb.rd(slice_reg(s, regs[i]), v[i]);
      model.check_slice_errors(s, v[0], v[1], v[2], v[3], v[4], where);
      if (pop) begin
        la_t popped[$];
        bit [31:0] head;
        bit [31:0] entry;
        for (int k = 0; k <= PQ_DEPTH; k++) begin
          apb.rd(slice_reg(s, SREG_PQ_HEAD_HI), head);
          if (!head[31]) break;
          apb.rd(slice_reg(s, SREG_PQ_POP), entry);
          if (!entry[0]) error($sformatf("%s: slice %0d PQ_POP not valid with PQ_HEAD_HI valid", where, s));
          popped.push_back(la_t'({head[15:0], entry[31:6]}));
        end
        apb.rd(slice_reg(s, SREG_PQ_POP), entry);
        if (entry != 0) error($sformatf("%s: slice %0d PQ_POP of an empty queue reads 0x%08h", where, s, entry));
        model.check_popped(s, popped, where);
      end
    end
    apb.rd(REG_INT_STATUS, v[0]);
    tick(3);
    irq_error = apb_vif.irq_error;
    irq_maint = apb_vif.irq_maint;
    model.check_int_status(v[0], irq_error, irq_maint, where);
    note($sformatf("%s: error registers of %0d slices and INT_STATUS 0x%02h compared, %s", where, cfg.slices, v[0],
                   model.error_summary()));
  endtask

  // flush every line to memory, then every memory image against the model's
  // value of every line that was ever written
  task check_memory(string where);
    bit seen[addr_t];
    int lines = 0;
    int differ = 0;
    maint(MOP_FLUSH_ALL);
    tick(8);
    foreach (mem[s])
      if (mem[s].wr_id.num() != 0) error($sformatf("%s: memory %0d has %0d writes outstanding at DONE of a flush", where,
                                                   s, mem[s].wr_id.num()));
    foreach (model.lines[la]) if (model.line_written(la)) seen[la] = 1;
    foreach (model.preset[la]) seen[la] = 1;
    foreach (mem[s])
      foreach (mem[s].img[la]) begin
        seen[la] = 1;
        if (cfg.slice_of(la << 6) != s) error($sformatf("%s: line 0x%0h was written to memory %0d", where, la, s));
      end
    foreach (seen[la]) begin
      line_t want;
      line_t have;
      strb_t unknown;
      int s = cfg.slice_of(la << 6);
      model.line_value(la, want, unknown);
      have = mem[s].peek(la);
      lines++;
      for (int b = 0; b < 64; b++)
        if (!unknown[b] && want[b*8+:8] != have[b*8+:8]) begin
          differ++;
          error($sformatf("%s: memory line 0x%0h byte %0d is 0x%02h, model expects 0x%02h after the flush", where, la,
                          b, have[b*8+:8], want[b*8+:8]));
          break;
        end
    end
    note($sformatf("%s: %0d written lines compared with memory after a flush, %0d differ, %0d memory writes checked",
                   where, lines, differ, model.mem_writes_checked));
  endtask

  // result line, the last line printed by every test; the checks before it get
  // their own cycle budget, because a flush walks every set
  task finish();
    int model_errors;
    int chk_errors;
    longint budget = 400000 + 8 * cfg.sets * cfg.ways;
    if (max_cycles != 0 && max_cycles < cycle + budget) max_cycles = cycle + budget;
    if (skip_register_check == "") check_registers("end of test");
    else note($sformatf("register check left out: %s", skip_register_check));
    if (skip_memory_check == "") begin
      check_memory("end of test");
      if (skip_register_check == "") check_registers("after the final flush", 1);
    end else note($sformatf("memory check left out: %s", skip_memory_check));
    if (skip_error_check == "") check_errors("end of test");
    else note($sformatf("error check left out: %s", skip_error_check));
    model.report();
    model_errors = model.errors() + retired_model_errors;
    chk_errors = fl_chk_pkg::chk_errors;
    if (model_errors > 0) $display("reference model: %0d errors", model_errors);
    if (chk_errors > 0) $display("protocol checkers: %0d failures", chk_errors);
    if (errors > 0) $display("testbench: %0d errors", errors);
    if (errors + model_errors + chk_errors == 0) begin
      $display("TEST PASSED");
      $finish;
    end else begin
      $display("TEST FAILED");
      $fatal(1, "TEST FAILED");
    end
  endtask
endclass
