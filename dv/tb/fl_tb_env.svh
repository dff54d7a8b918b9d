class fl_env;
  fl_build cfg;
  fl_ref_model model;
  fl_axi_master mst[];
  fl_mem_slave mem[];
  fl_apb_master apb;

  int errors;
  int max_messages = 30;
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

  function void replace_model();
    model.report();
    retired_model_errors += model.errors();
    model = new(cfg.build);
  endfunction

  // result line; the last line printed by every test
  task finish();
    int model_errors;
    int chk_errors;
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
