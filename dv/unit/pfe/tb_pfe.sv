`timescale 1ns / 1ps
`ifndef FL_BUILD
`define FL_BUILD 1
`endif

module tb_pfe;
  parameter integer BUILD = `FL_BUILD;

  `include "fl_params.vh"
  `include "fl_defs.vh"

  localparam int WATCHDOG = 500000;
  localparam int LINE_W = PAGE_W - OFF_W;
  localparam int PNUM_W = LA_W - LINE_W;

  logic clk = 1'b0;
  logic rst_n = 1'b0;
  always #1 clk = ~clk;

  logic [PIPES-1:0] tag_trig_valid;
  logic [PIPES*LA_W-1:0] tag_trig_addr;
  logic [PIPES*PART_W-1:0] tag_trig_part;
  logic [PARTS*LEVEL_W-1:0] thr_level;
  logic [PARTS-1:0] qos_pf_token;
  logic [MSHR_CNT_W-1:0] msh_free_cnt;
  logic mnt_rng_active;
  logic [LA_W-1:0] mnt_rng_base;
  logic [LA_W-1:0] mnt_rng_limit;
  logic [PIPES-1:0] pfe_prb_valid;
  logic [PIPES-1:0] tag_prb_ready;
  logic [LA_W-1:0] pfe_prb_addr;
  logic [PART_W-1:0] pfe_prb_part;
  logic [PIPES-1:0] tag_prb_done;
  logic [PIPES-1:0] tag_prb_alloc;
  logic [PIPES-1:0] tag_prb_retry;
  logic [PIPES*LA_W-1:0] tag_prb_addr;

  fl_pfe #(
      .BUILD(BUILD)
  ) dut (
      .clk(clk),
      .rst_n(rst_n),
      .tag_trig_valid(tag_trig_valid),
      .tag_trig_addr(tag_trig_addr),
      .tag_trig_part(tag_trig_part),
      .thr_level(thr_level),
      .qos_pf_token(qos_pf_token),
      .msh_free_cnt(msh_free_cnt),
      .mnt_rng_active(mnt_rng_active),
      .mnt_rng_base(mnt_rng_base),
      .mnt_rng_limit(mnt_rng_limit),
      .pfe_prb_valid(pfe_prb_valid),
      .tag_prb_ready(tag_prb_ready),
      .pfe_prb_addr(pfe_prb_addr),
      .pfe_prb_part(pfe_prb_part),
      .tag_prb_done(tag_prb_done),
      .tag_prb_alloc(tag_prb_alloc),
      .tag_prb_retry(tag_prb_retry),
      .tag_prb_addr(tag_prb_addr)
  );

  int cycle;
  int errors;

  function automatic void fail(string msg);
    $error("cycle %0d: %s", cycle, msg);
    errors++;
  endfunction

  // lines recorded for another partition, and lines passed to one
  int claim_cycles;
  int claim_passes;
  always @(posedge clk) begin
    if (dut.pq_claim_q != '0) claim_cycles++;
    claim_passes += $countones(dut.pq_shift | dut.pq_keep);
  end

  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (cycle > WATCHDOG) begin
      $display("TEST FAILED: watchdog at cycle %0d", cycle);
      $fatal(1, "watchdog");
    end
  end

  // set of a line, as the specification folds it
  function automatic int spec_set(logic [LA_W-1:0] line);
    int set = 0;
    for (int bit_index = 0; bit_index < LA_W; bit_index++) begin
      if (line[bit_index]) set ^= 1 << (bit_index % SET_W);
    end
    return set;
  endfunction

  function automatic int depth_of(int level);
    case (level)
      0: return 0;
      1: return 4;
      2: return 8;
      3: return 16;
      4: return 32;
      default: return 64;
    endcase
  endfunction

  function automatic logic [LA_W-1:0] line_addr(longint page, int line);
    return {page[PNUM_W-1:0], line[LINE_W-1:0]};
  endfunction

  // stream table of the specification
  typedef struct {
    bit valid;
    longint page;
    int next;
    int target;
    int high;
    int part;
    longint stamp;
  } stream_t;

  stream_t streams[STREAMS];
  stream_t ghosts[$];
  bit range_seen;
  longint stamp_now;
  int probes_by_page[longint][$];
  // lines a stream has passed that may still be probed (sent back by the pipe, or held for a
  // token), with a mask of the partitions that may own them
  int owed[longint][int];
  // owed lines that the queue may have given up to a stream of a partition with a token, the
  // cycle from which each line of a page could be taken, and the last cycle in which a partition
  // had no token while a stream of another one with a token was active
  bit excused[longint][int];
  int line_since[longint][int];
  int line_parts[longint][int];
  int share_last[PARTS];
  int retry_pct;
  int retry_count;
  int probe_count;
  int part_seen[PARTS];
  int given_up;

  function automatic int find_stream(longint page);
    for (int s = 0; s < STREAMS; s++) if (streams[s].valid && streams[s].page == page) return s;
    return -1;
  endfunction

  function automatic void apply_trigger(longint page, int line, int part, int level);
    int s = find_stream(page);
    int target = line + depth_of(level);
    if (target > 63) target = 63;
    if (s < 0) begin
      for (int k = 0; k < STREAMS; k++) begin
        if (!streams[k].valid) begin
          s = k;
          break;
        end
      end
      if (s < 0) begin
        s = 0;
        for (int k = 1; k < STREAMS; k++) if (streams[k].stamp < streams[s].stamp) s = k;
      end
      streams[s].valid = 1;
      streams[s].page  = page;
      streams[s].next  = line + 1;
      streams[s].high  = target;
      for (int l = line + 1; l <= target; l++) begin
        line_since[page][l] = cycle;
        line_parts[page][l] = 0;
        // the new stream takes the line again
        if (owed.exists(page)) owed[page].delete(l);
      end
    end else begin
      if (line + 1 > streams[s].next) streams[s].next = line + 1;
      for (int l = streams[s].high + 1; l <= target; l++) begin
        line_since[page][l] = cycle;
        line_parts[page][l] = 0;
      end
      if (target > streams[s].high) streams[s].high = target;
    end
    // every partition the stream has while a line waits may own that line's queue entry
    for (int l = streams[s].next; l <= streams[s].high; l++) line_parts[page][l] |= 1 << part;
    streams[s].target = target;
    streams[s].part   = part;
    streams[s].stamp  = stamp_now++;
  endfunction

  // tag pipe stand-in: random ready, completion after a random delay
  int ready_pct;
  typedef struct {
    logic [LA_W-1:0] addr;
    int part;
    int due;
  } done_t;
  done_t done_q[PIPES][$];
  bit range_open;
  int range_cycle;
  int done_min;
  int done_max;

  // token windows of the partitions with a modelled PF_TOKENS (N below 0 for the others), reloaded
  // in the last cycle of a window and taken by each probe that commits
  int token_n[PARTS];
  int token_p[PARTS];
  int token_left[PARTS];
  int token_pos[PARTS];
  int token_allocs[PARTS];

  task automatic set_tokens(int part, int n, int p);
    token_n[part] = n;
    token_p[part] = p;
    token_left[part] = n;
    token_pos[part] = 0;
  endtask

  function automatic bit in_range(logic [LA_W-1:0] addr);
    return addr >= mnt_rng_base && addr <= mnt_rng_limit;
  endfunction

  always @(posedge clk) begin
    if (rst_n) begin
      // probes taken this cycle
      for (int q = 0; q < PIPES; q++) begin
        if (pfe_prb_valid[q] && tag_prb_ready[q]) begin
          automatic longint page = pfe_prb_addr >> LINE_W;
          automatic int line = pfe_prb_addr[LINE_W-1:0];
          automatic int s = find_stream(page);
          automatic int g = -1;
          if ((spec_set(pfe_prb_addr) & 1) != q)
            fail($sformatf("probe %h on pipe %0d", pfe_prb_addr, q));
          if (mnt_rng_active && range_open && cycle > range_cycle && in_range(pfe_prb_addr))
            fail($sformatf("probe %h inside the running range", pfe_prb_addr));
          // lines of a stream killed by a range may still leave the queue
          if (s < 0) begin
            foreach (ghosts[k]) if (ghosts[k].page == page && ghosts[k].next == line) g = k;
            if (g >= 0) ghosts[g].next = line + 1;
            else fail($sformatf("probe %h of a page with no stream", pfe_prb_addr));
          end else begin
            // lines inside a range were dropped, the stream having moved on
            while (range_seen && streams[s].next < line && in_range(
                line_addr(page, streams[s].next)
            ))
            streams[s].next++;
            if (line < streams[s].next && owed.exists(page) && owed[page].exists(line)) begin
              owed[page].delete(line);
              if (excused.exists(page)) excused[page].delete(line);
            end else begin
              if (line < streams[s].next || line > streams[s].high)
                fail($sformatf(
                     "probe %h: expected line %0d up to %0d",
                     pfe_prb_addr,
                     streams[s].next,
                     streams[s].high
                     ));
              // any partition the stream had while the line waited
              if (!(line_parts[page].exists(line) && line_parts[page][line][pfe_prb_part]))
                fail($sformatf("probe %h part %0d", pfe_prb_addr, pfe_prb_part));
              // lines passed over were held back and must still come
              for (int l = streams[s].next; l < line; l++) begin
                if (!(range_seen && in_range(line_addr(page, l)))) begin
                  automatic int since = line_since[page].exists(l) ? line_since[page][l] : cycle;
                  owed[page][l] = line_parts[page].exists(l) ? line_parts[page][l] :
                      1 << pfe_prb_part;
                  for (int p = 0; p < PARTS; p++) begin
                    if (owed[page][l][p] && share_last[p] >= since) excused[page][l] = 1'b1;
                  end
                end
              end
              streams[s].next = line + 1;
            end
          end
          probes_by_page[page].push_back(line);
          probe_count++;
          part_seen[pfe_prb_part]++;
          automatic int due = cycle + $urandom_range(done_min, done_max);
          done_q[q].push_back('{pfe_prb_addr, pfe_prb_part, due});
        end
      end

      // triggers sampled this cycle, pipe 0 first
      for (int q = 0; q < PIPES; q++) begin
        if (tag_trig_valid[q]) begin
          automatic int part = tag_trig_part[q*PART_W+:PART_W];
          apply_trigger(tag_trig_addr[q*LA_W+:LA_W] >> LINE_W, tag_trig_addr[q*LA_W+:LINE_W], part,
                        thr_level[part*LEVEL_W+:LEVEL_W]);
        end
      end

      // an owed line of a partition without a token may be given up while a stream of a partition
      // with a token is active
      begin
        automatic bit wanted = 0;
        for (int s = 0; s < STREAMS; s++)
        if (streams[s].valid && streams[s].next <= streams[s].high && qos_pf_token[streams[s].part])
          wanted = 1;
        if (wanted) begin
          foreach (owed[page, line]) begin
            if ((owed[page][line] & ~int'(qos_pf_token)) != 0) excused[page][line] = 1'b1;
          end
          for (int p = 0; p < PARTS; p++) if (!qos_pf_token[p]) share_last[p] = cycle;
        end
      end

      // streams meeting a starting range are gone
      if (mnt_rng_active && !range_open) begin
        range_open  = 1;
        range_seen  = 1;
        range_cycle = cycle;
        for (int s = 0; s < STREAMS; s++) begin
          if (streams[s].valid && streams[s].page >= (mnt_rng_base >> LINE_W) && streams[s].page <= (mnt_rng_limit >> LINE_W)) begin
            ghosts.push_back(streams[s]);
            streams[s].valid = 0;
          end
        end
      end
      if (!mnt_rng_active) range_open = 0;
    end
  end

  // completions and ready, driven away from the edge
  always @(negedge clk) begin
    for (int q = 0; q < PIPES; q++) begin
      tag_prb_done[q]  <= 1'b0;
      tag_prb_retry[q] <= 1'b0;
      tag_prb_ready[q] <= $urandom_range(99) < ready_pct;
      if (done_q[q].size() != 0 && done_q[q][0].due <= cycle) begin
        automatic done_t d = done_q[q].pop_front();
        automatic bit back = $urandom_range(99) < retry_pct;
        if (token_n[d.part] >= 0) begin
          back = token_left[d.part] == 0;
          if (!back) begin
            token_left[d.part]--;
            token_allocs[d.part]++;
          end
        end
        tag_prb_done[q] <= 1'b1;
        tag_prb_alloc[q] <= back ? 1'b0 : (token_n[d.part] >= 0) ? 1'b1 : 1'($urandom_range(1));
        tag_prb_retry[q] <= back;
        tag_prb_addr[q*LA_W+:LA_W] <= d.addr;
        // the line is owed again, as the pipe sent it back
        if (back) begin
          automatic longint page = d.addr >> LINE_W;
          automatic int line = d.addr[LINE_W-1:0];
          owed[page][line] = 1 << d.part;
          retry_count++;
          if (probes_by_page.exists(page)) begin
            for (int k = 0; k < probes_by_page[page].size(); k++) begin
              if (probes_by_page[page][k] == line) begin
                probes_by_page[page].delete(k);
                break;
              end
            end
          end
        end
      end
    end

    for (int p = 0; p < PARTS; p++) begin
      if (token_n[p] >= 0) begin
        if (token_pos[p] == token_p[p] - 1) begin
          token_pos[p]  = 0;
          token_left[p] = token_n[p];
        end else begin
          token_pos[p]++;
        end
        qos_pf_token[p] = token_left[p] != 0;
      end
    end
  end

  task automatic trigger(int q, longint page, int line, int part);
    tag_trig_valid[q] = 1'b1;
    tag_trig_addr[q*LA_W+:LA_W] = line_addr(page, line);
    tag_trig_part[q*PART_W+:PART_W] = part;
  endtask

  task automatic clear_triggers();
    tag_trig_valid = '0;
  endtask

  task automatic set_level(int part, int level);
    thr_level[part*LEVEL_W+:LEVEL_W] = level;
  endtask

  // wait until no probe is pending anywhere
  task automatic drain();
    int quiet = 0;
    @(negedge clk);
    clear_triggers();
    while (quiet < 60) begin
      @(negedge clk);
      quiet = (pfe_prb_valid == '0 && done_q[0].size() == 0 && done_q[1].size() == 0) ? quiet + 1 : 0;
    end
  endtask

  function automatic int probed_lines(longint page);
    return probes_by_page.exists(page) ? probes_by_page[page].size() : 0;
  endfunction

  // a line its partitions may have lost to another partition's stream since it could be taken
  function automatic bit could_give_up(longint page, int line);
    if (!line_parts.exists(page) || !line_parts[page].exists(line)) return 0;
    for (int p = 0; p < PARTS; p++) begin
      if (line_parts[page][line][p] && share_last[p] >= line_since[page][line]) return 1;
    end
    return 0;
  endfunction

  function automatic bit given_up_line(longint page, int line);
    if (!owed.exists(page) || !excused.exists(page)) return 0;
    return owed[page].exists(line) && excused[page].exists(line);
  endfunction

  // owed lines of a page that nothing allowed the queue to give up
  function automatic int unexcused(longint page);
    int count = 0;
    if (owed.exists(page)) begin
      foreach (owed[page][line]) if (!(excused.exists(page) && excused[page].exists(line))) count++;
    end
    return count;
  endfunction

  function automatic void expect_lines(longint page, int first, int last, string what);
    int got [$];
    int want[$];
    if (probes_by_page.exists(page)) got = probes_by_page[page];
    got.sort();
    // a line given up to another partition's stream is not expected
    for (int l = first; l <= last; l++) begin
      if (!given_up_line(page, l)) want.push_back(l);
    end
    if (unexcused(page) != 0)
      fail($sformatf("%s: page %h has %0d lines never probed again", what, page, unexcused(page)));
    if (got != want)
      fail($sformatf("%s: page %h got %p, expected %0d..%0d", what, page, got, first, last));
  endfunction

  function automatic longint new_page(int n);
    return (longint'(n) * 64'h9E37_79B9 + 64'h1234) & ((64'd1 << PNUM_W) - 1);
  endfunction

  int page_serial;

  // a page that no stream, live or killed, holds
  function automatic longint fresh_page();
    longint page;
    bit taken;
    do begin
      page  = new_page(page_serial++);
      taken = find_stream(page) >= 0;
      foreach (ghosts[k]) if (ghosts[k].page == page) taken = 1;
    end while (taken);
    return page;
  endfunction

  task automatic all_open();
    qos_pf_token = '1;
    msh_free_cnt = MSHRS;
    ready_pct = 100;
  endtask

  initial begin
    int seed;
    longint page_a, page_b, page_c;
    if ($value$plusargs("seed=%d", seed)) void'($urandom(seed));
    cycle = 0;
    errors = 0;
    stamp_now = 0;
    page_serial = 1;
    for (int s = 0; s < STREAMS; s++) streams[s] = '{valid: 0, stamp: -STREAMS + s, default: 0};
    tag_trig_valid = '0;
    tag_trig_addr  = '0;
    tag_trig_part  = '0;
    for (int p = 0; p < PARTS; p++) set_level(p, 3);
    mnt_rng_active = 1'b0;
    mnt_rng_base   = '0;
    mnt_rng_limit  = '0;
    tag_prb_done   = '0;
    tag_prb_retry  = '0;
    retry_pct      = 0;
    retry_count    = 0;
    given_up       = 0;
    for (int p = 0; p < PARTS; p++) share_last[p] = -1;
    done_min = 2;
    done_max = 10;
    for (int p = 0; p < PARTS; p++) set_tokens(p, -1, 1);
    tag_prb_alloc = '0;
    tag_prb_addr  = '0;
    all_open();
    repeat (3) @(negedge clk);
    rst_n = 1'b1;
    repeat (2) @(negedge clk);

    // one stream: a miss at line 10 at level 3 gives lines 11 to 26
    page_a = fresh_page();
    trigger(0, page_a, 10, 0);
    drain();
    expect_lines(page_a, 11, 26, "single stream");

    // a later trigger extends it, and the page end clips
    probes_by_page.delete();
    set_level(0, 5);
    trigger(1, page_a, 20, 0);
    drain();
    expect_lines(page_a, 27, 63, "extended to the page end");

    // two triggers in one cycle on one new page, and on two pages of different partitions
    probes_by_page.delete();
    if (STREAMS >= 4) begin
      page_b = fresh_page();
      page_c = fresh_page();
      set_level(1, 1);
      set_level(PARTS - 1, 2);
      trigger(0, page_b, 60, 1);
      trigger(1, page_b, 61, 1);
      @(negedge clk);
      trigger(0, page_c, 0, PARTS - 1);
      trigger(1, fresh_page(), 63, 1);
      drain();
      expect_lines(page_b, 62, 63, "same page twice in a cycle, clipped at the page end");
      expect_lines(page_c, 1, 8, "second stream");
      set_level(PARTS - 1, 3);
      trigger(1, page_c, 2, PARTS - 1);
      drain();
      expect_lines(page_c, 1, 18, "second stream extended");
    end

    // level 0 allocates a stream but makes no candidate
    probes_by_page.delete();
    set_level(0, 0);
    trigger(0, fresh_page(), 5, 0);
    drain();
    if (probe_count != 0 && probes_by_page.num() != 0) fail("level 0 made a candidate");

    // queue duplicates: lines still waiting are not made twice after the stream is replaced
    probes_by_page.delete();
    if (STREAMS >= 4) begin
      set_level(0, 1);
      ready_pct = 0;
      page_a = fresh_page();
      trigger(0, page_a, 0, 0);
      @(negedge clk);
      clear_triggers();
      repeat (10) @(negedge clk);
      set_level(0, 0);
      for (int s = 0; s < STREAMS; s++) begin
        trigger(0, fresh_page(), 0, 0);
        @(negedge clk);
      end
      set_level(0, 1);
      trigger(0, page_a, 0, 0);
      @(negedge clk);
      clear_triggers();
      repeat (10) @(negedge clk);
      ready_pct = 100;
      drain();
      expect_lines(page_a, 1, 4, "queue duplicates dropped");
    end

    // least recently triggered stream is replaced
    probes_by_page.delete();
    if (STREAMS >= 4) begin
      set_level(0, 1);
      for (int s = 0; s < STREAMS; s++) begin
        trigger(s % PIPES, new_page(1000 + s), 0, 0);
        @(negedge clk);
      end
      clear_triggers();
      drain();
      trigger(0, new_page(1000), 1, 0);
      @(negedge clk);
      trigger(0, new_page(2000), 0, 0);
      @(negedge clk);
      clear_triggers();
      drain();
      probes_by_page.delete();
      for (int s = 0; s < STREAMS; s++) begin
        if (s == 1) continue;
        trigger(0, new_page(1000 + s), 0, 0);
        @(negedge clk);
      end
      trigger(0, new_page(1001), 0, 0);
      drain();
      expect_lines(new_page(1001), 1, 4, "oldest stream replaced");
      for (int s = 0; s < STREAMS; s++)
      if (s != 1 && probes_by_page.exists(new_page(1000 + s))) fail("a newer stream was replaced");
    end

    // a partition without a token and a full mshr pool pause without loss, and lines the pipe
    // sends back are probed again
    probes_by_page.delete();
    set_level(0, 5);
    set_level(1, 5);
    ready_pct = 30;
    retry_pct = 30;
    page_a = fresh_page();
    page_b = fresh_page();
    trigger(0, page_a, 0, 0);
    trigger(1, page_b, 0, 1);
    @(negedge clk);
    clear_triggers();
    repeat (20) @(negedge clk);
    qos_pf_token[0] = 1'b0;
    repeat (200) @(negedge clk);
    begin
      automatic int seen = part_seen[0];
      repeat (200) @(negedge clk);
      if (part_seen[0] != seen) fail("probes for a partition without a token");
      if (part_seen[1] == 0) fail("the other partition stopped too");
    end
    qos_pf_token[0] = 1'b1;
    repeat (20) @(negedge clk);
    msh_free_cnt = MSHR_RSV;
    repeat (2) @(negedge clk);
    begin
      automatic int seen = probe_count;
      repeat (100) @(negedge clk);
      if (probe_count > seen + 1) fail("probes while the mshr pool is at the reserve");
    end
    msh_free_cnt = MSHR_RSV + 1;
    repeat (50) @(negedge clk);
    retry_pct = 0;
    drain();
    expect_lines(page_a, 1, 63, "paused stream of a partition");
    expect_lines(page_b, 1, 63, "paused stream of the other partition");
    if (retry_count == 0) fail("no probe was sent back");

    // a range operation drops queued lines, kills streams in it, and blocks new ones
    probes_by_page.delete();
    all_open();
    ready_pct = 20;
    page_a = fresh_page();
    page_b = fresh_page();
    trigger(0, page_a, 0, 0);
    trigger(1, page_b, 0, 1);
    @(negedge clk);
    clear_triggers();
    repeat (30) @(negedge clk);
    mnt_rng_base   = line_addr(page_a, 5);
    mnt_rng_limit  = line_addr(page_a + 2, 10);
    mnt_rng_active = 1'b1;
    repeat (5) @(negedge clk);
    page_c = page_a + 1;
    if (STREAMS >= 4) begin
      trigger(0, page_c, 0, 0);
      trigger(1, page_a + 2, 0, 1);
      @(negedge clk);
      clear_triggers();
    end
    ready_pct = 100;
    drain();
    mnt_rng_active = 1'b0;
    expect_lines(page_b, 1, 63, "stream outside the range");
    if (STREAMS >= 4) expect_lines(page_a + 2, 11, 63, "stream partly inside the range");
    if (probes_by_page.exists(page_c)) fail("probe of a stream made inside the running range");
    begin
      automatic int s = find_stream(page_c);
      if (s >= 0) streams[s].next = streams[s].target + 1;
    end

    // Lines held for a token of a partition that gets none again (PF_TOKENS.N = 0) are dropped
    // after a whole span with no token, and free their queue entries.
    probes_by_page.delete();
    all_open();
    retry_pct = 0;
    set_level(0, 1);
    ready_pct = 0;
    page_a = fresh_page();
    trigger(0, page_a, 0, 0);
    @(negedge clk);
    clear_triggers();
    repeat (20) @(negedge clk);
    qos_pf_token[0] = 1'b0;
    begin
      automatic int token_gone = cycle;
      automatic int held_most = 0;
      automatic int left_at = -1;
      automatic int queued_last = 0;
      repeat (10) @(negedge clk);
      retry_pct = 100;
      ready_pct = 100;
      repeat (30) @(negedge clk);
      retry_pct = 0;
      while (left_at < 0 && cycle < token_gone + 2 * 65536 + 100) begin
        automatic int held = 0;
        for (int e = 0; e < dut.PQ_DEPTH; e++) if (dut.pq_state_q[e*2+:2] == dut.PQ_HOLD) held++;
        if (held > held_most) held_most = held;
        if (dut.pq_count_q == 0) left_at = cycle;
        else queued_last = dut.pq_count_q;
        @(negedge clk);
      end
      $display("held lines %0d, queue empty %0d cycles after the last token", held_most,
               left_at - token_gone);
      if (held_most != 4) fail($sformatf("%0d lines held for a token, expected 4", held_most));
      if (queued_last != held_most) fail("held lines not dropped in one cycle");
      if (left_at < 0 || left_at - token_gone > 2 * 65536)
        fail("held lines stay too long with no token for their partition");
      else if (left_at - token_gone <= 65536)
        fail("held lines dropped before a whole span without a token");
    end
    if (owed.exists(page_a)) owed.delete(page_a);
    begin
      automatic int s = find_stream(page_a);
      if (s >= 0) streams[s].next = streams[s].target + 1;
    end
    qos_pf_token[0] = 1'b1;
    drain();

    // Partition 0 has one token per 64-cycle window and its streams queue lines beyond it, which
    // come back and wait. A stream of partition 1, which has tokens, then starts and must not
    // wait for those lines.
    probes_by_page.delete();
    all_open();
    retry_pct = 0;
    done_min  = 4;
    done_max  = 6;
    set_level(0, 5);
    set_level(1, 5);
    begin
      automatic int streams_a = (STREAMS >= 8) ? 6 : 1;
      automatic longint pages_a[$];
      automatic int held_most = 0;
      automatic int start_b;
      automatic int end_b = -1;
      automatic int allocs_a;
      automatic int alone_b;

      // partition 1 alone, as the reference for its stream's time
      page_b = fresh_page();
      trigger(0, page_b, 0, 1);
      start_b = cycle;
      @(negedge clk);
      clear_triggers();
      while (probed_lines(page_b) < 63 && cycle < start_b + 4096) @(negedge clk);
      alone_b = cycle - start_b;
      drain();
      expect_lines(page_b, 1, 63, "stream of partition 1 alone");

      // partition 0's streams under one token a window
      probes_by_page.delete();
      set_tokens(0, 1, 64);
      for (int k = 0; k < streams_a; k++) begin
        pages_a.push_back(fresh_page());
        trigger(0, pages_a[k], 0, 0);
        @(negedge clk);
      end
      clear_triggers();
      repeat (8 * 64) begin
        automatic int held = 0;
        for (int e = 0; e < dut.PQ_DEPTH; e++) if (dut.pq_state_q[e*2+:2] == dut.PQ_HOLD) held++;
        if (held > held_most) held_most = held;
        @(negedge clk);
      end
      if (held_most < dut.PQ_DEPTH - 2)
        fail($sformatf(
             "only %0d lines of partition 0 held for a token, the case was not reached", held_most
             ));

      // partition 1's stream beside them
      allocs_a = token_allocs[0];
      page_b   = fresh_page();
      trigger(0, page_b, 0, 1);
      start_b = cycle;
      @(negedge clk);
      clear_triggers();
      while (probed_lines(page_b) < 63 && cycle < start_b + 64 * 64) @(negedge clk);
      end_b = cycle;
      allocs_a = token_allocs[0] - allocs_a;
      $display("token share: %0d held, stream %0d cycles beside them and %0d alone", held_most,
               end_b - start_b, alone_b);
      $display("token share: partition 0 allocated %0d in %0d windows", allocs_a,
               (end_b - start_b) / 64);
      if (end_b - start_b > alone_b + 64)
        fail($sformatf(
             "partition 1's stream took %0d cycles beside partition 0's held lines, %0d alone",
             end_b - start_b,
             alone_b
             ));
      if (allocs_a + 1 < (end_b - start_b) / 64)
        fail($sformatf(
             "partition 0 allocated %0d lines in %0d windows", allocs_a, (end_b - start_b) / 64));

      // partition 0 still spends its token in every window afterwards
      allocs_a = token_allocs[0];
      repeat (4 * 64) @(negedge clk);
      allocs_a = token_allocs[0] - allocs_a;
      if (allocs_a < 3)
        fail($sformatf("partition 0 allocated %0d lines in the next 4 windows", allocs_a));

      // the rest of partition 0's lines with tokens open again
      set_tokens(0, -1, 1);
      qos_pf_token[0] = 1'b1;
      drain();
      expect_lines(page_b, 1, 63, "stream of partition 1 beside held lines");
      foreach (pages_a[k]) begin
        automatic int missing = unexcused(pages_a[k]);
        if (missing != 0)
          fail($sformatf(
               "page %h of partition 0: %0d lines neither probed nor given up", pages_a[k], missing
               ));
        if (owed.exists(pages_a[k])) begin
          given_up += owed[pages_a[k]].num();
          owed.delete(pages_a[k]);
        end
      end
    end
    done_min = 2;
    done_max = 10;

    // Lines of partition 0 held without a token are taken over by a new stream of partition 1 on
    // their page, rather than dropped as its duplicates.
    probes_by_page.delete();
    if (STREAMS >= 4) begin
      automatic int sent_back = retry_count;
      all_open();
      set_level(0, 2);
      set_level(1, 2);
      page_a = fresh_page();
      retry_pct = 100;
      trigger(0, page_a, 0, 0);
      @(negedge clk);
      clear_triggers();
      repeat (30) @(negedge clk);
      qos_pf_token[0] = 1'b0;
      repeat (30) @(negedge clk);
      retry_pct = 0;
      if (retry_count - sent_back < 8) fail("partition 0's lines were not all sent back");
      set_level(0, 0);
      for (int s = 0; s < STREAMS; s++) begin
        trigger(0, fresh_page(), 0, 0);
        @(negedge clk);
      end
      clear_triggers();
      if (find_stream(page_a) >= 0) fail("partition 0's stream still in the table");
      probes_by_page.delete();
      trigger(0, page_a, 0, 1);
      @(negedge clk);
      clear_triggers();
      repeat (60) @(negedge clk);
      expect_lines(page_a, 1, 8, "lines held for partition 0 taken over by partition 1");
      qos_pf_token[0] = 1'b1;
      drain();
    end

    // Lines held for partition 0 in a range, and so dead, give way to partition 1's stream like
    // other held lines, rather than waiting for partition 0's next token.
    probes_by_page.delete();
    begin
      automatic int held_most = 0;
      automatic int start_b;
      all_open();
      set_level(0, 3);
      set_level(1, 5);
      page_a = fresh_page();
      retry_pct = 100;
      trigger(0, page_a, 0, 0);
      @(negedge clk);
      clear_triggers();
      repeat (40) @(negedge clk);
      qos_pf_token[0] = 1'b0;
      repeat (30) @(negedge clk);
      retry_pct = 0;
      for (int e = 0; e < dut.PQ_DEPTH; e++) if (dut.pq_state_q[e*2+:2] == dut.PQ_HOLD) held_most++;
      if (held_most < dut.PQ_DEPTH)
        fail($sformatf("only %0d lines of partition 0 held", held_most));
      mnt_rng_base   = line_addr(page_a, 0);
      mnt_rng_limit  = line_addr(page_a, 63);
      mnt_rng_active = 1'b1;
      probes_by_page.delete();
      repeat (5) @(negedge clk);
      mnt_rng_active = 1'b0;
      done_min = 40;
      done_max = 60;
      page_b = fresh_page();
      trigger(0, page_b, 0, 1);
      start_b = cycle;
      @(negedge clk);
      clear_triggers();
      while (probed_lines(page_b) < 63 && cycle < start_b + 4096) @(negedge clk);
      $display("dead lines: stream of partition 1 took %0d cycles beside %0d dead lines",
               cycle - start_b, held_most);
      // each line needs at most done_max cycles and a few more with the other entries in flight
      if (cycle - start_b > 63 * 70 / (dut.PQ_DEPTH - 1) + 200)
        fail($sformatf(
             "partition 1's stream took %0d cycles beside dead held lines", cycle - start_b));
      done_min = 2;
      done_max = 10;
      qos_pf_token[0] = 1'b1;
      drain();
      expect_lines(page_b, 1, 63, "stream of partition 1 beside dead held lines");
      if (probed_lines(page_a) != 0) fail("a line of the range was probed after its range");
      if (owed.exists(page_a)) begin
        given_up += owed[page_a].num();
        owed.delete(page_a);
      end
    end

    // Partition 1's stream is bound by the MSHRs, so its own lines wait to be sent and the held
    // lines of partition 0 are not in its way. A held line may then be dropped only in a cycle in
    // which nothing is left to send. The formal build's four entries leave too few cycles to tell.
    probes_by_page.delete();
    all_open();
    retry_pct = 0;
    done_min  = 4;
    done_max  = 6;
    set_level(0, 5);
    set_level(1, 5);
    begin : mshr_bound
      automatic longint page_held = fresh_page();
      automatic longint pages_b[$];
      automatic int exposed = 0;
      automatic int guarded = 0;
      automatic int lost;
      if (dut.PQ_DEPTH < 16) begin
        $display("mshr bound: not run with %0d queue entries", dut.PQ_DEPTH);
        disable mshr_bound;
      end
      set_tokens(0, 1, 64);
      trigger(0, page_held, 0, 0);
      @(negedge clk);
      clear_triggers();
      repeat (4 * 64) @(negedge clk);
      msh_free_cnt = MSHR_RSV + 2;
      done_min = 40;
      done_max = 60;
      for (int k = 0; k < ((STREAMS >= 4) ? 2 : 1); k++) begin
        pages_b.push_back(fresh_page());
        trigger(0, pages_b[k], 0, 1);
        @(negedge clk);
      end
      clear_triggers();
      repeat (6 * 64) begin
        automatic bit held = 0;
        for (int e = 0; e < dut.PQ_DEPTH; e++)
        if (dut.pq_state_q[e*2+:2] == dut.PQ_HOLD && dut.pq_part_q[e*PART_W+:PART_W] == 0) held = 1;
        if (held && dut.sendq_count_q == 0) exposed++;
        if (held && dut.sendq_count_q != 0) guarded++;
        @(negedge clk);
      end
      set_tokens(0, -1, 1);
      qos_pf_token[0] = 1'b1;
      msh_free_cnt = MSHRS;
      done_min = 2;
      done_max = 10;
      drain();
      lost = 63 - probed_lines(page_held);
      $display(
          "mshr bound: held lines beside a busy send order %0d cycles, beside an empty one %0d",
          guarded, exposed);
      $display("mshr bound: partition 0 lost %0d lines", lost);
      if (guarded < 64)
        fail("partition 1's lines did not wait beside partition 0's, the case was not reached");
      if (lost > exposed)
        fail($sformatf(
             "partition 0 lost %0d lines in %0d cycles with nothing to send", lost, exposed));
      foreach (pages_b[k]) expect_lines(pages_b[k], 1, 63, "mshr-bound stream of partition 1");
      if (owed.exists(page_held)) begin
        given_up += owed[page_held].num();
        owed.delete(page_held);
      end
    end
    done_min = 2;
    done_max = 10;

    // a stream of partition 1 takes lines that partition 0 has in flight with its last token; the
    // stream of partition 0 is pushed out of the table by triggers at level 0, which take no line.
    // Partition 0's first line takes the token, its later lines come back without one, and each
    // is then probed for partition 1, which recorded a claim on it
    // the formal build's four queue entries would all hold partition 0's lines, and partition 1's
    // stream could not issue a line until one left, so there its stream starts three lines before
    // the end of the page; it has two partitions, so partition 1 does the pushing at level 0
    begin
      automatic longint page_claim = fresh_page();
      automatic int claims_before = claim_passes;
      automatic int second[int];
      automatic int pusher = (PARTS > 2) ? 2 : 1;
      automatic int first = (dut.PQ_DEPTH > depth_of(1)) ? 1 : 64 - depth_of(1) + 1;
      automatic int last = (first + depth_of(1) - 1 > 63) ? 63 : first + depth_of(1) - 1;
      automatic int passed = 0;
      all_open();
      retry_pct = 0;
      set_level(0, 1);
      set_level(1, 1);
      set_level(pusher, 0);
      set_tokens(0, 1, 1000000);
      done_min = 120;
      done_max = 120;
      @(negedge clk);
      trigger(0, page_claim, first - 1, 0);
      @(negedge clk);
      clear_triggers();
      repeat (12) @(negedge clk);
      for (int k = 0; k < STREAMS; k++) begin
        trigger(0, fresh_page(), 10, pusher);
        @(negedge clk);
      end
      clear_triggers();
      @(negedge clk);
      set_level(1, 1);
      trigger(1, page_claim, first - 1, 1);
      @(negedge clk);
      clear_triggers();
      drain();
      foreach (probes_by_page[page_claim][k]) begin
        automatic int line = probes_by_page[page_claim][k];
        second[line] = second.exists(line) ? second[line] + 1 : 1;
      end
      for (int line = first + 1; line <= last; line++) passed += (second.exists(line) && second[line] == 1);
      $display("claims: %0d lines passed to partition 1, %0d of lines %0d to %0d probed once after they came back",
               claim_passes - claims_before, passed, first + 1, last);
      if (claim_passes - claims_before != last - first)
        fail($sformatf("partition 1's claims did not pass %0d held lines to it", last - first));
      for (int line = first + 1; line <= last; line++)
        if (!second.exists(line) || second[line] != 1)
          fail($sformatf("line %0d of the claimed page not probed once after it came back", line));
      set_tokens(0, -1, 1);
      qos_pf_token[0] = 1'b1;
      set_level(0, 3);
      set_level(1, 3);
      set_level(pusher, 3);
      done_min = 2;
      done_max = 10;
    end

    // random triggers over many streams, with pauses and backpressure; the queue has drained, so
    // no line is dropped for the earlier range any more
    probes_by_page.delete();
    ghosts.delete();
    range_seen = 0;
    for (int n = 0; n < 40000; n++) begin
      @(negedge clk);
      clear_triggers();
      retry_pct = (n < 39000) ? 10 : 0;
      ready_pct = (n / 3000) % 2 ? 40 : 95;
      msh_free_cnt = ($urandom_range(99) < 5) ? MSHR_RSV : MSHRS;
      if ($urandom_range(99) < 2) qos_pf_token = $urandom;
      if ($urandom_range(99) < 3) set_level($urandom_range(PARTS - 1), $urandom_range(7));
      for (int q = 0; q < PIPES; q++) begin
        automatic int s = $urandom_range(STREAMS - 1);
        if ($urandom_range(99) >= 20) continue;
        if (streams[s].valid && streams[s].next > 0 && $urandom_range(3) != 0) begin
          automatic int lo = streams[s].next > 8 ? streams[s].next - 8 : 0;
          trigger(q, streams[s].page, $urandom_range(streams[s].next - 1, lo), streams[s].part);
        end else if (!streams[s].valid || (streams[s].next > streams[s].high && find_stream(
                streams[s].page
            ) == s && n % 500 == 0)) begin
          automatic bit pending = 0;
          for (int k = 0; k < STREAMS; k++)
          if (streams[k].valid && streams[k].next <= streams[k].high) pending = 1;
          if (!pending || !streams[s].valid)
            trigger(q, fresh_page(), $urandom_range(63), $urandom_range(PARTS - 1));
        end
      end
      // both pipes on one page now and then
      if (tag_trig_valid == 2'b11 && $urandom_range(3) == 0)
        tag_trig_addr[LA_W+:LA_W] = tag_trig_addr[0+:LA_W];
    end
    all_open();
    drain();
    // the last lines of a stream may have been given up with no later probe to show it
    for (int s = 0; s < STREAMS; s++) begin
      automatic int tail = streams[s].next;
      while (streams[s].valid && tail <= streams[s].target && could_give_up(
          streams[s].page, tail
      ))
      tail++;
      if (streams[s].valid && tail <= streams[s].target)
        fail($sformatf(
             "stream %0d page %h stopped at %0d before %0d",
             s,
             streams[s].page,
             streams[s].next,
             streams[s].target
             ));
    end
    if (dut.pq_count_q != 0) fail("prefetch queue not empty at the end");
    foreach (owed[page]) begin
      if (unexcused(page) != 0) fail($sformatf("page %h: lines sent back never came again", page));
      given_up += owed[page].num();
    end

    $display("cycles %0d probes %0d sent back %0d given up %0d", cycle, probe_count, retry_count,
             given_up);
    $display("claims recorded in %0d cycles, %0d lines passed to a claimer", claim_cycles, claim_passes);
    if (probe_count < ((STREAMS >= 4) ? 2000 : 300)) fail("too few probes");
    if (errors == 0) $display("TEST PASSED");
    else $display("TEST FAILED: %0d errors", errors);
    $finish;
  end
endmodule
