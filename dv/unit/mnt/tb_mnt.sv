`timescale 1ns / 1ps
`ifndef FL_BUILD
`define FL_BUILD 1
`endif

module tb_mnt;
  parameter integer BUILD = `FL_BUILD;

  `include "fl_params.vh"
  `include "fl_defs.vh"

  localparam integer SLICE = SLICES - 1;
  localparam int WATCHDOG = 400000;
  localparam int INIT_CYCLES = 40;
  localparam logic [LA_W-1:0] LA_MAX = '1;

  localparam logic [3:0] FL_OP_CLEAN_RANGE = 4'h1;
  localparam logic [3:0] FL_OP_INV_RANGE = 4'h2;
  localparam logic [3:0] FL_OP_CINV_RANGE = 4'h3;
  localparam logic [3:0] FL_OP_CLEAN_SETWAY = 4'h5;
  localparam logic [3:0] FL_OP_INV_SETWAY = 4'h6;
  localparam logic [3:0] FL_OP_RELEASE_PART = 4'h8;
  localparam logic [3:0] FL_OP_CLEAN_PART = 4'h9;
  localparam logic [3:0] FL_OP_FLUSH_ALL = 4'hF;

  logic clk = 1'b0;
  logic rst_n = 1'b0;
  always #1 clk = ~clk;

  logic mnt_init_start;
  logic [PIPES-1:0] tag_init_done;
  logic mnt_ready;
  logic csr_mnt_start;
  logic [REG_W-1:0] csr_mnt_cmd;
  logic [REG_W-1:0] csr_mnt_arg0;
  logic [REG_W-1:0] csr_mnt_arg1;
  logic [REG_W-1:0] csr_mnt_arg2;
  logic [REG_W-1:0] csr_scrub_cfg;
  logic mnt_busy;
  logic mnt_done;
  logic mnt_csr_busy;
  logic mnt_csr_done;
  logic mnt_wb_err;
  logic mem_err_valid;
  logic [PIPES-1:0] mnt_req_valid;
  logic [PIPES-1:0] tag_mreq_ready;
  logic [MOP_W-1:0] mnt_req_op;
  logic [LA_W-1:0] mnt_req_addr;
  logic [SET_W-1:0] mnt_req_set;
  logic [WAY_W-1:0] mnt_req_way;
  logic [PART_W-1:0] mnt_req_part;
  logic mnt_req_part_only;
  logic [PIPES-1:0] tag_mans_valid;
  logic [PIPES-1:0] tag_mans_retry;
  logic mnt_drain;
  logic mnt_snap;
  logic mnt_hold;
  logic wbb_snap_busy;
  logic mem_snap_busy;
  logic mnt_rng_active;
  logic [LA_W-1:0] mnt_rng_base;
  logic [LA_W-1:0] mnt_rng_limit;

  // the other slices finish other_lag cycles after this one
  logic top_maint_done;
  int other_lag;
  int done_run;
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      top_maint_done <= 1'b1;
      done_run <= 0;
    end else begin
      done_run <= mnt_done ? done_run + 1 : 0;
      top_maint_done <= mnt_done && done_run >= other_lag;
    end
  end

  fl_mnt #(
      .BUILD(BUILD),
      .SLICE(SLICE)
  ) dut (
      .clk(clk),
      .rst_n(rst_n),
      .mnt_init_start(mnt_init_start),
      .tag_init_done(tag_init_done),
      .mnt_ready(mnt_ready),
      .csr_mnt_start(csr_mnt_start),
      .csr_mnt_cmd(csr_mnt_cmd),
      .csr_mnt_arg0(csr_mnt_arg0),
      .csr_mnt_arg1(csr_mnt_arg1),
      .csr_mnt_arg2(csr_mnt_arg2),
      .csr_scrub_cfg(csr_scrub_cfg),
      .mnt_busy(mnt_busy),
      .mnt_done(mnt_done),
      .mnt_csr_busy(mnt_csr_busy),
      .mnt_csr_done(mnt_csr_done),
      .top_maint_done(top_maint_done),
      .mnt_wb_err(mnt_wb_err),
      .mem_err_valid(mem_err_valid),
      .mnt_req_valid(mnt_req_valid),
      .tag_mreq_ready(tag_mreq_ready),
      .mnt_req_op(mnt_req_op),
      .mnt_req_addr(mnt_req_addr),
      .mnt_req_set(mnt_req_set),
      .mnt_req_way(mnt_req_way),
      .mnt_req_part(mnt_req_part),
      .mnt_req_part_only(mnt_req_part_only),
      .tag_mans_valid(tag_mans_valid),
      .tag_mans_retry(tag_mans_retry),
      .mnt_drain(mnt_drain),
      .mnt_snap(mnt_snap),
      .mnt_hold(mnt_hold),
      .wbb_snap_busy(wbb_snap_busy),
      .mem_snap_busy(mem_snap_busy),
      .mnt_rng_active(mnt_rng_active),
      .mnt_rng_base(mnt_rng_base),
      .mnt_rng_limit(mnt_rng_limit)
  );

  int cycle;
  int errors;
  int csr_part_expect;

  function automatic void fail(string msg);
    $error("cycle %0d: %s", cycle, msg);
    errors++;
  endfunction

  // hashes as the specification writes them
  function automatic int ref_slice(logic [LA_W-1:0] la);
    logic [PA_W-1:0] pa;
    int bits;
    int s;
    pa = {la, 6'd0};
    bits = $clog2(SLICES);
    s = 0;
    if (SLICES == 1) return 0;
    for (int b = PAGE_W; b < PA_W; b++) s ^= pa[b] << ((b - PAGE_W) % bits);
    return s;
  endfunction

  function automatic logic [SET_W-1:0] ref_set(logic [LA_W-1:0] la);
    logic [SET_W-1:0] s;
    s = la[SET_W-1:0];
    for (int b = SET_W; b < LA_W; b++) s[(b-SET_W)%SET_W] ^= la[b];
    return s;
  endfunction

  // tag pipe model: random ready, in-order answers after a few cycles, random retries
  typedef struct {
    logic [MOP_W-1:0] op;
    logic [LA_W-1:0] addr;
    logic [SET_W-1:0] set;
    logic [WAY_W-1:0] way;
    int due;
  } req_t;

  req_t pipe_q[PIPES][$];
  int ready_pct;
  int retry_pct;
  int done_count[string];
  int scrub_sets[$];
  int scrub_cycles[$];
  int n_retries;
  int n_fires;
  int max_in_flight;

  function automatic string key_of(logic [MOP_W-1:0] op, logic [LA_W-1:0] addr,
                                   logic [SET_W-1:0] set, logic [WAY_W-1:0] way);
    return $sformatf("%0d:%0h:%0h:%0h", op, addr, set, way);
  endfunction

  always @(negedge clk) begin
    for (int p = 0; p < PIPES; p++) tag_mreq_ready[p] <= ($urandom_range(99) < ready_pct);
  end

  always @(posedge clk) begin
    if (rst_n) begin
      cycle <= cycle + 1;
      if (cycle > WATCHDOG) begin
        fail("watchdog");
        $display("TEST FAILED: watchdog");
        $finish;
      end

      // answers of the previous cycle
      for (int p = 0; p < PIPES; p++) begin
        if (tag_mans_valid[p]) begin
          automatic req_t r = pipe_q[p].pop_front();
          if (tag_mans_retry[p]) n_retries++;
          else if (r.op == MOP_SCRUB_SET) begin
            scrub_sets.push_back(r.set);
            scrub_cycles.push_back(cycle);
          end else begin
            automatic string key = key_of(r.op, r.addr, r.set, r.way);
            if (done_count.exists(key)) done_count[key]++;
            else done_count[key] = 1;
          end
        end
      end

      // new requests
      for (int p = 0; p < PIPES; p++) begin
        if (mnt_req_valid[p] && tag_mreq_ready[p]) begin
          req_t r;
          r.op   = mnt_req_op;
          r.addr = mnt_req_addr;
          r.set  = mnt_req_set;
          r.way  = mnt_req_way;
          r.due  = cycle + $urandom_range(6, 4);
          n_fires++;
          if (r.op <= MOP_CINV_ADDR) begin
            if (mnt_req_set != ref_set(mnt_req_addr)) fail("set of a line request is not its hash");
            if (ref_slice(mnt_req_addr) != SLICE)
              fail($sformatf("line %h of another slice", mnt_req_addr));
          end
          if (p != mnt_req_set[0]) fail("request on the wrong pipe");
          if (!mnt_ready) fail("request before initialization finished");
          pipe_q[p].push_back(r);
          if (pipe_q[p].size() > max_in_flight) max_in_flight = pipe_q[p].size();
        end
      end
    end
  end

  // answer driver: the oldest request of each pipe once it is due
  always @(negedge clk) begin
    for (int p = 0; p < PIPES; p++) begin
      tag_mans_valid[p] <= 1'b0;
      tag_mans_retry[p] <= 1'b0;
      if (rst_n && pipe_q[p].size() > 0 && pipe_q[p][0].due <= cycle) begin
        tag_mans_valid[p] <= 1'b1;
        tag_mans_retry[p] <= ($urandom_range(99) < retry_pct);
      end
    end
  end

  // an answer given at a negedge is seen at the next posedge, so the due cycle keeps it single
  always @(posedge clk) begin
    for (int p = 0; p < PIPES; p++) begin
      if (tag_mans_valid[p] && pipe_q[p].size() > 1)
        pipe_q[p][1].due = (pipe_q[p][1].due > cycle + 1) ? pipe_q[p][1].due : cycle + 1;
    end
  end

  // write-back model: the snapshot flags a few entries in the buffer and a few writes at memory;
  // they drain only after the test releases them, entries passing to memory one at a time
  logic wbb_hold;
  int   drain_rise;
  int   drained_at;
  int   snap_at;
  int   snaps_in_op;
  int   flagged_buf;
  int   flagged_mem;
  int   n_flagged;
  bit   snap_seen;
  bit   flag_none;
  bit   hold_expect;
  int   hold_cycles;

  // cleans that find buffered lines by no lookup hold the whole buffer while they run
  always @(posedge clk) begin
    if (rst_n && mnt_hold != (mnt_busy && hold_expect))
      fail($sformatf(
           "buffer hold %b while busy %b, expected for this operation %b",
           mnt_hold,
           mnt_busy,
           hold_expect
           ));
    if (rst_n && mnt_hold) hold_cycles++;
  end

  always @(posedge clk) begin
    snap_seen <= rst_n && mnt_snap;
    if (rst_n && mnt_snap) begin
      snaps_in_op++;
      snap_at = cycle;
      if (!mnt_drain) fail("snapshot outside the drain");
    end
  end

  always @(negedge clk) begin
    if (snap_seen && flag_none) begin
      flagged_buf = 0;
      flagged_mem = 0;
    end else if (snap_seen) begin
      flagged_buf = $urandom_range(3, 1);
      flagged_mem = $urandom_range(2);
      n_flagged += flagged_buf + flagged_mem;
    end else if (!wbb_hold) begin
      if (flagged_mem > 0 && $urandom_range(2) == 0) flagged_mem--;
      if (flagged_buf > 0 && $urandom_range(1) == 0) begin
        flagged_buf--;
        flagged_mem++;
      end
    end
    wbb_snap_busy <= flagged_buf != 0;
    mem_snap_busy <= flagged_mem != 0;
  end

  logic done_d;
  always @(posedge clk) begin
    done_d <= mnt_done;
    if (rst_n && mnt_drain && drain_rise < 0) drain_rise = cycle;
    if (rst_n && mnt_done && !done_d) begin
      if ($past(wbb_snap_busy) || $past(mem_snap_busy) || $past(mnt_snap))
        fail("done while flagged write-backs are outstanding");
    end
    if (rst_n && !wbb_snap_busy && !mem_snap_busy && !mnt_snap && snap_at >= 0 && cycle > snap_at &&
        drained_at < 0)
      drained_at = cycle;
  end

  // expected requests of an operation
  int expect_count[string];

  function automatic logic [41:0] owned_from(logic [41:0] base);
    logic [41:0] la = base;
    while (ref_slice(la[LA_W-1:0]) != SLICE) la += 64;
    return la;
  endfunction

  task automatic expect_range(logic [3:0] op, logic [LA_W-1:0] first, logic [31:0] size);
    longint unsigned lines;
    logic [MOP_W-1:0] mop;
    longint unsigned last;
    lines = (longint'(size) + 63) / 64;
    mop   = (op[1:0] == 2'd1) ? MOP_CLEAN_ADDR : (op[1:0] == 2'd2) ? MOP_INV_ADDR : MOP_CINV_ADDR;
    last  = longint'(first) + lines - 1;
    if (last > longint'(LA_MAX)) last = LA_MAX;
    if (size == 0) return;
    for (longint unsigned la = first; la <= last; la++) begin
      logic [LA_W-1:0] line = la[LA_W-1:0];
      if (ref_slice(line) == SLICE) expect_count[key_of(mop, line, ref_set(line), '0)] = 1;
    end
  endtask

  task automatic expect_ways(logic [MOP_W-1:0] mop);
    for (int w = 0; w < WAYS; w++)
      for (int s = 0; s < SETS; s++) expect_count[key_of(mop, '0, SET_W'(s), WAY_W'(w))] = 1;
  endtask

  function automatic logic [MOP_W-1:0] way_mop(logic [3:0] op);
    case (op[1:0])
      2'd0: return MOP_RELEASE_WAY;
      2'd1: return MOP_CLEAN_WAY;
      2'd2: return MOP_INV_WAY;
      default: return MOP_CINV_WAY;
    endcase
  endfunction

  // run one operation and compare what reached the pipes
  task automatic run_op(string name, logic [3:0] op, logic [31:0] cmd_rest, logic [41:0] base,
                        logic [31:0] size, bit inject_err, bit early = 0);
    int start_cycle;
    int walk_end;
    expect_count.delete();
    done_count.delete();
    drain_rise = -1;
    drained_at = -1;
    snap_at = -1;
    snaps_in_op = 0;
    other_lag = $urandom_range(3);
    csr_mnt_cmd  <= cmd_rest | op;
    csr_mnt_arg0 <= {base[25:0], 6'h15};
    csr_mnt_arg1 <= {16'hBEEF, base[41:26]};
    csr_mnt_arg2 <= size;
    case (op[3:2])
      2'd0: expect_range(op, base[LA_W-1:0], size);
      2'd1: expect_count[key_of(way_mop(op), '0, cmd_rest[16+:SET_W], cmd_rest[8+:WAY_W])] = 1;
      default: expect_ways(way_mop(op));
    endcase
    wbb_hold <= 1'b1;
    @(negedge clk);
    if (!early && !mnt_done) fail($sformatf("%s: started while not done", name));
    hold_expect = (op[3:2] != 2'd0) && (op[1:0] == 2'd1 || op[1:0] == 2'd3);
    csr_mnt_start <= 1'b1;
    @(negedge clk);
    csr_mnt_start <= 1'b0;
    csr_mnt_cmd   <= $urandom;
    csr_mnt_arg0  <= $urandom;
    csr_mnt_arg2  <= $urandom;
    start_cycle = cycle;
    @(negedge clk);
    if (!mnt_busy || mnt_done) fail($sformatf("%s: not busy after the start", name));
    if (op[3:2] == 2'd0 && size != 0 && mnt_ready) begin
      logic [LA_W-1:0] first = base[LA_W-1:0];
      longint unsigned last = longint'(first) + (longint'(size) + 63) / 64 - 1;
      if (last > longint'(LA_MAX)) last = LA_MAX;
      if (!mnt_rng_active || mnt_rng_base != first || mnt_rng_limit != last[LA_W-1:0])
        fail($sformatf("%s: range %h..%h not shown to the prefetcher", name, first, last));
    end

    // the walk ends, then the write-backs are held for a while
    while (drain_rise < 0) begin
      @(negedge clk);
      if (mnt_done) begin
        fail($sformatf("%s: done before the drain", name));
        break;
      end
    end
    walk_end = cycle;
    repeat ($urandom_range(
        30, 5
    )) begin
      @(negedge clk);
      if (flag_none) break;
      if (mnt_done) fail($sformatf("%s: done while write-backs were held", name));
      if (!mnt_drain) fail($sformatf("%s: drain dropped early", name));
    end
    if (inject_err) begin
      mem_err_valid <= 1'b1;
      @(negedge clk);
      mem_err_valid <= 1'b0;
    end
    wbb_hold <= 1'b0;
    while (!mnt_done) @(negedge clk);
    if (drained_at < 0 || cycle - drained_at > 3)
      fail($sformatf("%s: done late after the drain", name));
    if (mnt_drain) fail($sformatf("%s: drain still asserted at done", name));

    // the range stays until the cycle after every slice is done, and one more because the
    // unit registers top_maint_done
    for (int k = 0; k <= other_lag + 2; k++) begin
      if (mnt_rng_active != (op[3:2] == 2'd0 && size != 0 && k <= other_lag + 1))
        fail($sformatf("%s: range %s %0d cycles after done, the others done after %0d", name,
                       mnt_rng_active ? "active" : "inactive", k, other_lag));
      @(negedge clk);
    end
    if (mnt_wb_err != inject_err)
      fail($sformatf("%s: write-back error flag %0b", name, mnt_wb_err));
    if (snaps_in_op != 1 || snap_at != drain_rise)
      fail($sformatf(
           "%s: %0d snapshots, at cycle %0d, drain from %0d", name, snaps_in_op, snap_at, drain_rise
           ));

    foreach (expect_count[key])
      if (!done_count.exists(key)) fail($sformatf("%s: request %s never performed", name, key));
      else if (done_count[key] != 1)
        fail($sformatf("%s: request %s performed %0d times", name, key, done_count[key]));
    foreach (done_count[key])
      if (!expect_count.exists(key)) fail($sformatf("%s: unexpected request %s", name, key));
    $display("%s: %0d requests, walk %0d cycles, %0d retries so far", name, expect_count.size(),
             walk_end - start_cycle, n_retries);
  endtask

  // part and part_only are fixed for an operation
  always @(posedge clk) begin
    if (rst_n && |mnt_req_valid && mnt_req_op != MOP_SCRUB_SET) begin
      if (mnt_req_part_only != (csr_part_expect >= 0)) fail("partition filter flag");
      if (csr_part_expect >= 0 && mnt_req_part != PART_W'(csr_part_expect))
        fail("partition of the request");
    end
  end
  int init_pulses;
  always @(posedge clk) if (mnt_init_start) init_pulses++;

  initial begin
    logic [41:0] base;
    errors = 0;
    cycle = 0;
    ready_pct = 70;
    retry_pct = 15;
    tag_init_done = '0;
    csr_mnt_start = 1'b0;
    csr_mnt_cmd = '0;
    csr_mnt_arg0 = '0;
    csr_mnt_arg1 = '0;
    csr_mnt_arg2 = '0;
    csr_scrub_cfg = '0;
    mem_err_valid = 1'b0;
    wbb_snap_busy = 1'b0;
    mem_snap_busy = 1'b0;
    flagged_buf = 0;
    flagged_mem = 0;
    n_flagged = 0;
    flag_none = 0;
    hold_expect = 0;
    hold_cycles = 0;
    wbb_hold = 1'b0;
    tag_mans_valid = '0;
    tag_mans_retry = '0;
    csr_part_expect = -1;
    repeat (3) @(negedge clk);
    rst_n = 1'b1;

    // initialization, with a command written while it runs
    fork
      begin
        wait (mnt_init_start);
        repeat (INIT_CYCLES) @(negedge clk);
        tag_init_done = '1;
      end
      begin
        repeat (5) @(negedge clk);
        if (mnt_ready) fail("ready before initialization");
        base = 42'h00000001234 & {LA_W{1'b1}};
        run_op("range during init", FL_OP_CINV_RANGE, 0, base, 32'd9000, 0, 1);
      end
    join
    if (init_pulses != 1) fail($sformatf("%0d initialization pulses", init_pulses));
    if (!mnt_ready) fail("not ready");

    // range operations: a few pages from an odd line, an empty range, the top of the space
    base = 42'h0000_0ABC_DE3 & {LA_W{1'b1}};
    run_op("clean range", FL_OP_CLEAN_RANGE, 0, base, 32'd20000, 0);
    run_op("invalidate range", FL_OP_INV_RANGE, 0, owned_from(base + 7), 32'd130, 1);
    run_op("empty range", FL_OP_CINV_RANGE, 0, base, 32'd0, 0);
    run_op("range at the top", FL_OP_CINV_RANGE, 0, {42{1'b1}} - 150, 32'h0010_0000, 0);
    run_op("one byte", FL_OP_CLEAN_RANGE, 0, owned_from(base + 64), 32'd1, 0);
    flag_none = 1;
    run_op("nothing to wait for", FL_OP_CLEAN_RANGE, 0, owned_from(base + 64), 32'd1, 0);
    flag_none = 0;

    // set/way operations, arguments taken modulo the geometry
    run_op("clean set/way", FL_OP_CLEAN_SETWAY, 32'h0FFF_0F00, 0, 0, 0);
    run_op("invalidate set/way", FL_OP_INV_SETWAY, 32'h0003_0100, 0, 0, 0);

    // partition and whole-cache walks, with the partition filter
    csr_part_expect = 5 % PARTS;
    run_op("release part", FL_OP_RELEASE_PART, 32'h50, 0, 0, 0);
    ready_pct = 100;
    retry_pct = 0;
    run_op("clean part", FL_OP_CLEAN_PART, 32'h50, 0, 0, 0);
    csr_part_expect = -1;
    ready_pct = 60;
    retry_pct = 25;
    run_op("flush all", FL_OP_FLUSH_ALL, 0, 0, 0, 1);

    // scrub: one set every interval, in order, also while an operation runs
    scrub_sets.delete();
    scrub_cycles.delete();
    ready_pct = 80;
    retry_pct = 10;
    csr_scrub_cfg = 40;
    repeat (4000) @(negedge clk);
    csr_scrub_cfg = 0;
    repeat (20) @(negedge clk);
    if (scrub_sets.size() < 4000 / 40 - 3 || scrub_sets.size() > 4000 / 40 + 1)
      fail($sformatf("%0d scrub steps in 4000 cycles at interval 40", scrub_sets.size()));
    foreach (scrub_sets[i])
    if (scrub_sets[i] != i % SETS) fail($sformatf("scrub step %0d on set %0d", i, scrub_sets[i]));
    begin
      int n;
      n = scrub_sets.size();
      repeat (400) @(negedge clk);
      if (scrub_sets.size() != n) fail("scrub steps after it was turned off");
    end
    csr_scrub_cfg = 3;
    base = 42'h0000_0777_000 & {LA_W{1'b1}};
    run_op("range with scrub", FL_OP_INV_RANGE, 0, base, 32'd40000, 0);
    csr_scrub_cfg = 0;

    if (n_retries == 0) fail("no retry was exercised");
    if (n_flagged < 10) fail("too few flagged write-backs");
    if (hold_cycles < 100) fail("the buffer hold was hardly exercised");
    $display("fires %0d retries %0d deepest pipe queue %0d", n_fires, n_retries, max_in_flight);
    if (errors == 0) $display("TEST PASSED");
    else $display("TEST FAILED: %0d errors", errors);
    $finish;
  end

endmodule
