`timescale 1ns / 1ps
`ifndef FL_BUILD
`define FL_BUILD 1
`endif

module tb_thr;
  parameter integer BUILD = `FL_BUILD;

  `include "fl_params.vh"
  `include "fl_defs.vh"

  localparam int WATCHDOG = 400000;
  localparam logic [REG_W-1:0] PF_RESET = 32'h0000_0030;
  localparam logic [REG_W-1:0] REUSE_RESET = 32'h0519_0800;
  localparam logic [REG_W-1:0] ACC_RESET = 32'h0000_0050;

  logic clk = 1'b0;
  logic rst_n = 1'b0;
  always #1 clk = ~clk;

  logic [PARTS*REG_W-1:0] csr_part_pf;
  logic [PARTS*REG_W-1:0] csr_part_pf_reuse;
  logic [PARTS*REG_W-1:0] csr_part_pf_acc;
  logic [PIPES-1:0] tag_ev_valid;
  logic [PIPES*PART_W-1:0] tag_ev_part;
  logic [PIPES-1:0] tag_ev_hit;
  logic [PIPES-1:0] tag_ev_pf_issue;
  logic [PIPES-1:0] tag_ev_pf_used;
  logic [PIPES-1:0] tag_ev_alloc;
  logic [PIPES-1:0] tag_ev_evict;
  logic [PIPES*PART_W-1:0] tag_ev_vpart;
  logic [PIPES-1:0] tag_ev_vtouched;
  logic [PARTS*LEVEL_W-1:0] thr_level;
  logic [PARTS*REG_W-1:0] thr_stat_level;
  logic [PARTS*REG_W-1:0] thr_stat_avg;
  logic [PARTS*REG_W-1:0] thr_stat_raw;
  logic [PARTS*REG_W-1:0] thr_stat_cnt0;
  logic [PARTS*REG_W-1:0] thr_stat_cnt1;
  logic [PARTS*REG_W-1:0] thr_stat_cnt2;
  logic thr_mon_valid;
  logic [PART_W-1:0] thr_mon_part;
  logic [LEVEL_W-1:0] thr_mon_level;
  logic [CNT16_W-1:0] thr_mon_reuse;
  logic [CNT16_W-1:0] thr_mon_avg;
  logic [CNT16_W-1:0] thr_mon_max;
  logic thr_mon_phase;

  fl_thr #(
      .BUILD(BUILD)
  ) dut (
      .clk(clk),
      .rst_n(rst_n),
      .csr_part_pf(csr_part_pf),
      .csr_part_pf_reuse(csr_part_pf_reuse),
      .csr_part_pf_acc(csr_part_pf_acc),
      .tag_ev_valid(tag_ev_valid),
      .tag_ev_part(tag_ev_part),
      .tag_ev_hit(tag_ev_hit),
      .tag_ev_pf_issue(tag_ev_pf_issue),
      .tag_ev_pf_used(tag_ev_pf_used),
      .tag_ev_alloc(tag_ev_alloc),
      .tag_ev_evict(tag_ev_evict),
      .tag_ev_vpart(tag_ev_vpart),
      .tag_ev_vtouched(tag_ev_vtouched),
      .thr_level(thr_level),
      .thr_stat_level(thr_stat_level),
      .thr_stat_avg(thr_stat_avg),
      .thr_stat_raw(thr_stat_raw),
      .thr_stat_cnt0(thr_stat_cnt0),
      .thr_stat_cnt1(thr_stat_cnt1),
      .thr_stat_cnt2(thr_stat_cnt2),
      .thr_mon_valid(thr_mon_valid),
      .thr_mon_part(thr_mon_part),
      .thr_mon_level(thr_mon_level),
      .thr_mon_reuse(thr_mon_reuse),
      .thr_mon_avg(thr_mon_avg),
      .thr_mon_max(thr_mon_max),
      .thr_mon_phase(thr_mon_phase)
  );

  int cycle;
  int errors;

  function automatic void fail(string msg);
    $error("cycle %0d: %s", cycle, msg);
    errors++;
  endfunction

  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (cycle > WATCHDOG) begin
      $display("TEST FAILED: watchdog at cycle %0d", cycle);
      $fatal(1, "watchdog");
    end
  end

  // reference model of the spec's throttle
  typedef struct {
    int level;
    int prev;
    int max;
    int raw;
    int closes;
    int repl, hits, touched, issued, used;
    logic [REG_W-1:0] cfg_seen;
  } part_t;

  typedef struct {
    int level;
    int raw;
    int avg;
    int max;
    bit phase;
    int prev;
  } result_t;

  part_t model[PARTS];
  result_t expect_q[PARTS][$];
  int computed[PARTS];
  int phase_seen;
  int restarts;
  int policy_count[3];

  function automatic int field(logic [REG_W-1:0] reg_value, int lsb, int width);
    return int'((reg_value >> lsb) & ((1 << width) - 1));
  endfunction

  function automatic int pct(int value);
    return (value > 100) ? 100 : value;
  endfunction

  function automatic int start_level(logic [REG_W-1:0] pf);
    int level = field(pf, 4, 3);
    return (level > 5) ? 5 : level;
  endfunction

  function automatic int policy_class(logic [REG_W-1:0] pf);
    int policy = field(pf, 0, 2);
    return (policy == 0) ? 0 : (policy == 2) ? 2 : 1;
  endfunction

  // the computation, written from the specification's pseudo code
  function automatic result_t compute(ref part_t m, input int h, t, i, u, logic [REG_W-1:0] pf,
                                      logic [REG_W-1:0] reuse, logic [REG_W-1:0] acc);
    result_t r;
    longint  quotient;
    int avg, drop, phase, threshold, cls;
    cls = policy_class(pf);
    if (t == 0) r.raw = (h == 0) ? 0 : 'hFFFF;
    else begin
      quotient = (longint'(h) * 256) / t;
      r.raw = (quotient > 'hFFFF) ? 'hFFFF : int'(quotient);
    end
    r.phase = 0;
    r.level = m.level;
    if (cls == 0) begin
      drop  = pct(field(reuse, 16, 7));
      phase = pct(field(reuse, 24, 7));
      avg   = (r.raw + m.prev) >> 1;
      r.avg = avg;
      if (longint'(avg) * 100 <= longint'(m.max) * phase) begin
        r.phase = 1;
        m.level = (m.level == 5) ? 5 : m.level + 1;
        m.prev  = r.raw;
        m.max   = r.raw;
      end else begin
        if (longint'(avg) * 100 < longint'(m.prev) * (100 - drop))
          m.level = (m.level == 0) ? 0 : m.level - 1;
        else m.level = (m.level == 5) ? 5 : m.level + 1;
        m.prev = avg;
        m.max  = (avg > m.max) ? avg : m.max;
      end
    end else if (cls == 2) begin
      threshold = pct(field(acc, 0, 7));
      if (longint'(u) * 100 >= longint'(threshold) * i) m.level = (m.level == 5) ? 5 : m.level + 1;
      else m.level = (m.level == 0) ? 0 : m.level - 1;
      r.avg = m.prev;
    end else begin
      r.avg = m.prev;
    end
    r.level = m.level;
    r.max   = m.max;
    r.prev  = m.prev;
    policy_count[cls]++;
    return r;
  endfunction

  // committed state, as the registers should show it
  int shown_level[PARTS];
  int shown_prev [PARTS];
  int shown_max  [PARTS];
  int shown_raw  [PARTS];
  int shown_avg  [PARTS];
  bit shown_phase[PARTS];

  function automatic int sat16(int value);
    return (value > 'hFFFF) ? 'hFFFF : value;
  endfunction

  // sampled at each rising edge: values of the cycle that ends there
  always @(posedge clk) begin
    if (rst_n) begin
      // computations first
      if (thr_mon_valid) begin
        int p;
        result_t r;
        p = thr_mon_part;
        if (expect_q[p].size() == 0) fail($sformatf("part %0d: computation with no close", p));
        else begin
          r = expect_q[p].pop_front();
          if (thr_mon_level != r.level || thr_mon_reuse != r.raw || thr_mon_avg != r.avg || thr_mon_max != r.max ||
              thr_mon_phase != r.phase)
            fail($sformatf(
                 "part %0d: got level %0d raw %0d avg %0d max %0d phase %0d, expected %0d %0d %0d %0d %0d",
                 p,
                 thr_mon_level,
                 thr_mon_reuse,
                 thr_mon_avg,
                 thr_mon_max,
                 thr_mon_phase,
                 r.level,
                 r.raw,
                 r.avg,
                 r.max,
                 r.phase
                 ));
          shown_level[p] = r.level;
          shown_prev[p]  = r.prev;
          shown_max[p]   = r.max;
          shown_raw[p]   = r.raw;
          shown_avg[p]   = r.avg;
          shown_phase[p] = r.phase;
          computed[p]++;
          if (r.phase) phase_seen++;
        end
      end

      for (int p = 0; p < PARTS; p++) begin
        logic [REG_W-1:0] pf;
        int limit;
        int repl_inc, hit_inc, touch_inc, issue_inc, used_inc;

        // registers against the model; an unknown bit would pass the comparisons below
        if ($isunknown(
                {
                  thr_level[p*LEVEL_W+:LEVEL_W],
                  thr_stat_level[p*REG_W+:REG_W],
                  thr_stat_avg[p*REG_W+:REG_W],
                  thr_stat_raw[p*REG_W+:REG_W]
                }
            ))
          fail($sformatf("part %0d level or statistics unknown", p));
        if (thr_level[p*LEVEL_W+:LEVEL_W] != shown_level[p])
          fail($sformatf(
               "part %0d level %0d, expected %0d", p, thr_level[p*LEVEL_W+:LEVEL_W], shown_level[p]
               ));
        if (thr_stat_level[p*REG_W+:REG_W] != {16'(model[p].closes), 13'd0, 3'(shown_level[p])})
          fail($sformatf("part %0d THR_LEVEL %h", p, thr_stat_level[p*REG_W+:REG_W]));
        if (thr_stat_avg[p*REG_W+:REG_W] != {16'(shown_max[p]), 16'(shown_prev[p])})
          fail($sformatf("part %0d THR_AVG %h", p, thr_stat_avg[p*REG_W+:REG_W]));
        if (thr_stat_raw[p*REG_W+:REG_W] != 32'(shown_raw[p]))
          fail($sformatf("part %0d THR_RAW", p));
        if (thr_stat_cnt0[p*REG_W+:REG_W] != {16'(model[p].hits), 16'(model[p].repl)} ||
            thr_stat_cnt1[p*REG_W+:REG_W] != 32'(model[p].touched) ||
            thr_stat_cnt2[p*REG_W+:REG_W] != {16'(model[p].used), 16'(model[p].issued)})
          fail($sformatf("part %0d interval counters", p));

        // restart on a change of policy or level
        pf = csr_part_pf[p*REG_W+:REG_W];
        if (field(
                pf, 0, 2
            ) != field(
                model[p].cfg_seen, 0, 2
            ) || field(
                pf, 4, 3
            ) != field(
                model[p].cfg_seen, 4, 3
            )) begin
          model[p].level = start_level(pf);
          model[p].prev = 0;
          model[p].max = 0;
          model[p].repl = 0;
          model[p].hits = 0;
          model[p].touched = 0;
          model[p].issued = 0;
          model[p].used = 0;
          expect_q[p].delete();
          shown_level[p] = model[p].level;
          shown_prev[p] = 0;
          shown_max[p] = 0;
          model[p].cfg_seen = pf;
          restarts++;
          continue;
        end
        model[p].cfg_seen = pf;

        // this cycle's events
        repl_inc = 0;
        hit_inc = 0;
        touch_inc = 0;
        issue_inc = 0;
        used_inc = 0;
        for (int q = 0; q < PIPES; q++) begin
          if (!tag_ev_valid[q]) continue;
          if (tag_ev_part[q*PART_W+:PART_W] == p) begin
            if (tag_ev_alloc[q] && tag_ev_evict[q]) repl_inc++;
            if (tag_ev_hit[q]) hit_inc++;
            if (tag_ev_pf_issue[q]) issue_inc++;
          end
          if (tag_ev_vpart[q*PART_W+:PART_W] == p) begin
            if (tag_ev_alloc[q] && tag_ev_evict[q] && tag_ev_vtouched[q]) touch_inc++;
            if (tag_ev_pf_used[q]) used_inc++;
          end
        end
        model[p].repl = sat16(model[p].repl + repl_inc);
        model[p].hits = sat16(model[p].hits + hit_inc);
        model[p].touched = sat16(model[p].touched + touch_inc);
        model[p].issued = sat16(model[p].issued + issue_inc);
        model[p].used = sat16(model[p].used + used_inc);

        limit = field(csr_part_pf_reuse[p*REG_W+:REG_W], 0, 16);
        if (limit < 64 * PARTS) limit = 64 * PARTS;
        if (model[p].repl >= limit) begin
          if (expect_q[p].size() != 0)
            fail($sformatf("part %0d closed again before its computation", p));
          expect_q[p].push_back(compute(
                                model[p],
                                model[p].hits,
                                model[p].touched,
                                model[p].issued,
                                model[p].used,
                                pf,
                                csr_part_pf_reuse[p*REG_W+:REG_W],
                                csr_part_pf_acc[p*REG_W+:REG_W]
                                ));
          model[p].closes = (model[p].closes + 1) & 'hFFFF;
          model[p].repl = 0;
          model[p].hits = 0;
          model[p].touched = 0;
          model[p].issued = 0;
          model[p].used = 0;
        end
      end
    end
  end

  // event drivers
  task automatic idle_events();
    tag_ev_valid = '0;
    tag_ev_part = '0;
    tag_ev_hit = '0;
    tag_ev_pf_issue = '0;
    tag_ev_pf_used = '0;
    tag_ev_alloc = '0;
    tag_ev_evict = '0;
    tag_ev_vpart = '0;
    tag_ev_vtouched = '0;
  endtask

  // one pipe's event bundle
  task automatic put_event(int q, int part, int vpart, bit hit, bit alloc, bit evict, bit touched,
                           bit issue, bit used);
    tag_ev_valid[q] = 1'b1;
    tag_ev_part[q*PART_W+:PART_W] = part[PART_W-1:0];
    tag_ev_vpart[q*PART_W+:PART_W] = vpart[PART_W-1:0];
    tag_ev_hit[q] = hit;
    tag_ev_alloc[q] = alloc;
    tag_ev_evict[q] = evict;
    tag_ev_vtouched[q] = touched;
    tag_ev_pf_issue[q] = issue;
    tag_ev_pf_used[q] = used;
  endtask

  // an interval of partition p with h hits and t touched evictions, closed by replacements
  task automatic run_interval(int p, int h, int t, int other);
    int limit;
    limit = field(csr_part_pf_reuse[p*REG_W+:REG_W], 0, 16);
    if (limit < 64 * PARTS) limit = 64 * PARTS;
    while (h > 0 || t > 0) begin
      @(negedge clk);
      idle_events();
      for (int q = 0; q < PIPES; q++) begin
        if (h > 0) begin
          put_event(q, p, other, 1, 0, 0, 0, 0, 0);
          h--;
        end else if (t > 0) begin
          put_event(q, other, p, 0, 1, 1, 1, 0, 0);
          t--;
        end
      end
    end
    for (int n = 0; n < limit; n++) begin
      @(negedge clk);
      idle_events();
      put_event(0, p, other, 0, 1, 1, 0, 0, 0);
    end
    @(negedge clk);
    idle_events();
    repeat (40) @(negedge clk);
  endtask

  task automatic wait_quiet();
    int quiet = 0;
    while (quiet < 40) begin
      @(negedge clk);
      quiet = 1;
      for (int p = 0; p < PARTS; p++) if (expect_q[p].size() != 0) quiet = 0;
      quiet = quiet ? 40 : 0;
    end
  endtask

  // the worked example of the specification, defaults from reset
  int example_h[7] = '{3000, 3400, 500, 10, 0, 0, 0};
  int example_raw[7] = '{768, 870, 128, 2, 0, 0, 0};
  int example_avg[7] = '{384, 627, 377, 189, 94, 47, 23};
  bit example_phase[7] = '{0, 0, 0, 0, 0, 0, 1};
  int example_level[7] = '{4, 5, 4, 3, 2, 1, 2};
  int example_prev[7] = '{384, 627, 377, 189, 94, 47, 0};
  int example_max[7] = '{384, 627, 627, 627, 627, 627, 0};

  task automatic worked_example();
    for (int row = 0; row < 7; row++) begin
      int count_before = computed[0];
      run_interval(0, example_h[row], 1000, 1);
      if (computed[0] != count_before + 1) fail($sformatf("example row %0d: no computation", row));
      if (shown_raw[0] != example_raw[row] || shown_avg[0] != example_avg[row] || shown_level[0] != example_level[row] ||
          shown_prev[0] != example_prev[row] || shown_max[0] != example_max[row] || shown_phase[0] != example_phase[row])
        fail($sformatf(
             "example row %0d: raw %0d avg %0d level %0d prev %0d max %0d phase %0d",
             row,
             shown_raw[0],
             shown_avg[0],
             shown_level[0],
             shown_prev[0],
             shown_max[0],
             shown_phase[0]
             ));
    end
  endtask

  // accuracy policy: the level follows used*100 >= threshold*issued
  task automatic accuracy_case(int p, int issued, int used, int expect_step);
    int limit;
    int level_before;
    int count_before = computed[p];
    level_before = shown_level[p];
    limit = field(csr_part_pf_reuse[p*REG_W+:REG_W], 0, 16);
    if (limit < 64 * PARTS) limit = 64 * PARTS;
    for (int n = 0; n < issued || n < used; n++) begin
      @(negedge clk);
      idle_events();
      if (n < issued) put_event(0, p, p, 0, 0, 0, 0, 1, 0);
      if (n < used) put_event(1, (p + 1) % PARTS, p, 1, 0, 0, 0, 0, 1);
    end
    for (int n = 0; n < limit; n++) begin
      @(negedge clk);
      idle_events();
      put_event(0, p, p, 0, 1, 1, 0, 0, 0);
    end
    @(negedge clk);
    idle_events();
    repeat (40) @(negedge clk);
    if (computed[p] != count_before + 1)
      fail($sformatf("accuracy %0d/%0d: no computation", used, issued));
    else if (shown_level[p] != level_before + expect_step)
      fail($sformatf(
           "accuracy %0d/%0d: level %0d from %0d", used, issued, shown_level[p], level_before));
  endtask

  task automatic set_pf(int p, int policy, int level);
    @(negedge clk);
    csr_part_pf[p*REG_W+:REG_W] = (level << 4) | policy;
  endtask

  // random events over every partition, with register changes under way
  task automatic random_phase(int cycles);
    for (int n = 0; n < cycles; n++) begin
      @(negedge clk);
      idle_events();
      for (int q = 0; q < PIPES; q++) begin
        int kind;
        if ($urandom_range(99) < 15) continue;
        kind = $urandom_range(9);
        put_event(q, $urandom_range(PARTS - 1), $urandom_range(PARTS - 1), kind < 3,
                  kind >= 3 && kind < 8, kind >= 3 && kind < 8 && $urandom_range(9) < 8,
                  $urandom_range(1), kind == 8, kind == 9 || (kind < 3 && $urandom_range(3) == 0));
      end
      if ($urandom_range(2999) == 0) begin
        int p = $urandom_range(PARTS - 1);
        csr_part_pf[p*REG_W+:REG_W] = ($urandom_range(7) << 4) | $urandom_range(3) |
            ($urandom_range(1) << 8);
      end
      if ($urandom_range(999) == 0) begin
        int p = $urandom_range(PARTS - 1);
        csr_part_pf_reuse[p*REG_W+:REG_W] = ($urandom_range(127) << 24) |
            ($urandom_range(127) << 16) | ($urandom_range(1) ? $urandom_range(4 * 64 * PARTS) : 0);
        csr_part_pf_acc[p*REG_W+:REG_W] = $urandom_range(127);
      end
    end
    idle_events();
  endtask

  initial begin
    int seed;
    if ($value$plusargs("seed=%d", seed)) void'($urandom(seed));
    cycle  = 0;
    errors = 0;
    for (int p = 0; p < PARTS; p++) begin
      csr_part_pf[p*REG_W+:REG_W] = PF_RESET;
      csr_part_pf_reuse[p*REG_W+:REG_W] = REUSE_RESET;
      csr_part_pf_acc[p*REG_W+:REG_W] = ACC_RESET;
      model[p] = '{level: 3, cfg_seen: PF_RESET, default: 0};
      shown_level[p] = 3;
    end
    idle_events();
    repeat (3) @(negedge clk);
    rst_n = 1'b1;

    // every partition leaves reset at level 3
    @(negedge clk);
    for (int p = 0; p < PARTS; p++)
    if (thr_level[p*LEVEL_W+:LEVEL_W] !== 3'd3)
      fail($sformatf("part %0d level %b after reset, expected 3", p, thr_level[p*LEVEL_W+:LEVEL_W]
           ));

    worked_example();

    // the drop test at equality keeps rising, and a wide divisor
    set_pf(0, 0, 2);
    set_pf(0, 0, 3);
    repeat (3) @(negedge clk);
    run_interval(0, 3125, 1000, 1);
    run_interval(0, 782, 1000, 1);
    if (shown_avg[0] != 300 || shown_level[0] != 5)
      fail($sformatf("drop at equality: avg %0d level %0d", shown_avg[0], shown_level[0]));
    run_interval(0, 60000, 65000, 1);
    if (shown_raw[0] != 236) fail($sformatf("wide divisor: raw %0d", shown_raw[0]));

    // accuracy: at and below the threshold, then with nothing issued
    set_pf(PARTS - 1, 2, 2);
    repeat (3) @(negedge clk);
    accuracy_case(PARTS - 1, 100, 80, 1);
    accuracy_case(PARTS - 1, 100, 79, -1);
    accuracy_case(PARTS - 1, 0, 0, 1);
    csr_part_pf_acc[(PARTS-1)*REG_W+:REG_W] = 120;
    accuracy_case(PARTS - 1, 10, 10, 1);
    accuracy_case(PARTS - 1, 10, 9, -1);

    // fixed: closes leave the level alone, a level write moves it
    set_pf(1, 1, 4);
    repeat (3) @(negedge clk);
    run_interval(1, 100, 10, 0);
    if (shown_level[1] != 4 || thr_level[1*LEVEL_W+:LEVEL_W] != 4)
      fail("fixed policy moved the level");
    set_pf(1, 3, 7);
    repeat (3) @(negedge clk);
    if (thr_level[1*LEVEL_W+:LEVEL_W] != 5) fail("level 7 does not act as 5");

    // a policy write while closes wait for the divider discards them
    for (int p = 0; p < PARTS; p++) set_pf(p, 0, 3);
    @(negedge clk);
    for (int p = 0; p < PARTS; p++) csr_part_pf_reuse[p*REG_W+:REG_W] = REUSE_RESET & 32'hFFFF_0000;
    for (int p = 0; p < PARTS; p++) begin
      for (int n = 0; n < 64 * PARTS - 1; n++) begin
        @(negedge clk);
        idle_events();
        put_event(0, p, p, 0, 1, 1, 0, 0, 0);
      end
    end
    for (int p = 0; p < PARTS; p += PIPES) begin
      @(negedge clk);
      idle_events();
      for (int q = 0; q < PIPES && p + q < PARTS; q++) put_event(q, p + q, 0, 0, 1, 1, 0, 0, 0);
    end
    @(negedge clk);
    idle_events();
    csr_part_pf[(PARTS-1)*REG_W+:REG_W] = 32'h0000_0010;
    begin
      automatic int count_before = computed[PARTS-1];
      wait_quiet();
      if (computed[PARTS-1] != count_before) fail("a discarded close was computed");
      if (computed[0] == 0) fail("queued closes were not computed");
    end

    random_phase(120000);
    wait_quiet();

    for (int p = 0; p < PARTS; p++)
    if (expect_q[p].size() != 0) fail($sformatf("part %0d: close never computed", p));
    if (phase_seen == 0) fail("no phase change seen");
    if (policy_count[0] < 20 || policy_count[1] < 2 || policy_count[2] < 5)
      fail("too few computations per policy");
    if (restarts < 5) fail("too few restarts");
    $display("cycles %0d", cycle);
    $display("computations reuse %0d fixed %0d accuracy %0d, phase changes %0d, restarts %0d",
             policy_count[0], policy_count[1], policy_count[2], phase_seen, restarts);
    if (errors == 0) $display("TEST PASSED");
    else $display("TEST FAILED: %0d errors", errors);
    $finish;
  end
endmodule
