  // A read alone in the slice has its first line request granted by its pipe within the slice checker's
  // bound (a_read_grant). Partition A's stream is paced to one probe per token window, so its probes
  // reach the pipe at a steady offset into each window, and a lone read
  // of partition B to the set of the next probe is started at an offset that moves by one cycle per
  // window. Some read then arrives just behind the probe of its set. B's lines are cached in ways of
  // its own first, so its reads hit and start no stream that would take A's entry of the stream table.
  localparam int GRANT_WINDOW = 64;
  localparam int GRANT_OFFSETS = 16;

  task t_read_grant_probe();
    int pages = (cfg.build == 2) ? 2 : 4;
    int part_a = 0;
    int part_b = 1;
    int held[int];
    int reads = 0;
    int blocked = 0;
    int half = cfg.ways / 2;
    longint start;
    void'($value$plusargs("pages=%d", pages));

    all_pf_fixed(0);
    pf_fixed(part_a, 5);
    env.part_write(part_a, PREG_WAYS, (32'h1 << half) - 1);
    env.part_write(part_b, PREG_WAYS, ((32'h1 << half) - 1) << half);
    env.part_write(part_a, PREG_PF_TOKENS, (32'(GRANT_WINDOW) << 16) | 32'd0);
    settle();
    env.set_memory(12, 20, 100);
    env.set_backpressure(100, 100);
    fl_tb_pkg::read_waits.delete();
    fl_tb_pkg::wait_report = 0;

    for (int k = 0; k < pages; k++) begin
      addr_t page = cfg.rand_line(0, 13) & ~addr_t'('hFFF);
      int s = cfg.slice_of(page);
      addr_t b_line[int];
      fl_burst r;

      // the stream waits for tokens until its page's trigger has been answered
      env.part_write(part_a, PREG_PF_TOKENS, (32'(GRANT_WINDOW) << 16) | 32'd0);
      for (int i = 1; i < 64; i++) begin
        int set = cfg.set_of(page + addr_t'(64 * i));
        if (b_line.exists(set)) continue;
        b_line[set] = cfg.line_in_set(s, set, 14);
        r = env.read(b_line[set], 0, 6, INCR, 12'h620, part_b);
        r.expect_resp = OKAY;
        env.wait_done(r);
      end
      r = env.read(page, 0, 6, INCR, 12'h610, part_a);
      r.expect_resp = OKAY;
      env.wait_done(r);
      env.tick(20);
      env.part_write(part_a, PREG_PF_TOKENS, (32'(GRANT_WINDOW) << 16) | 32'd1);
      start = cycle + 1;

      // line i is probed in window i - 1, and B's read of its set starts one cycle later per window
      for (int i = 2; i < 64; i++) begin
        longint at = start + longint'(i - 1) * GRANT_WINDOW - GRANT_OFFSETS / 2 + (i % GRANT_OFFSETS);
        int set = cfg.set_of(page + addr_t'(64 * i));
        while (cycle < at) env.tick();
        r = env.read(b_line[set], 0, 6, INCR, 12'h620, part_b);
        r.expect_resp = OKAY;
        env.wait_done(r);
        reads++;
      end
      env.wait_commits_quiet();
    end
    env.part_write(part_a, PREG_PF_TOKENS, {16'd64, 16'd64});
    fl_tb_pkg::wait_report = 1000;

    foreach (fl_tb_pkg::read_waits[i]) begin
      int c = int'(fl_tb_pkg::read_waits[i].cycles);
      held[c] = held.exists(c) ? held[c] + 1 : 1;
    end
    $display("read_grant_probe: %0d lone reads behind a paced stream, first line requests held at the pipe for %p cycles",
             reads, held);
    foreach (held[c]) if (c >= 4) blocked += held[c];
    if (blocked == 0)
      env.error("read_grant_probe: not reached, no lone read was held four or more cycles at its pipe");
  endtask
