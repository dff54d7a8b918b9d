`ifndef FL_BUILD
`define FL_BUILD 1
`endif

module tb_model;
  import fl_mem_init_pkg::*;
  import fl_ref_pkg::*;

  fl_ref_model m;
  fl_ref_cfg cfg;
  int fails;
  int checks;
  longint cyc;
  la_t next_tag;
  int burst_count;
  // ways the design would report busy, per slice and set
  bit [15:0] busy_ways[int];

  // helpers

  function automatic void check(bit ok, string what);
    checks++;
    if (!ok) begin
      fails++;
      $display("FAIL %s", what);
    end
  endfunction

  function automatic void fresh(int build);
    m = new(build);
    m.check_tag_events = 0;
    m.max_messages = 0;
    cfg = m.cfg;
    cyc = 100;
    m.now = cyc;
    next_tag = 48'h40;
    busy_ways.delete();
  endfunction

  // commits after a register write see the new value
  function automatic void settle();
    cyc += 20;
    m.now = cyc;
  endfunction

  // a new line of the given slice and set: pick the tag, then the index bits
  function automatic la_t line_in(int slice, int set);
    forever begin
      la_t t = next_tag << cfg.set_w;
      la_t la = t | la_t'(set ^ cfg.set_of(t));
      next_tag++;
      if (cfg.slice_of(la) == slice) return la;
    end
  endfunction

  function automatic void part_reg(int p, int offset, bit [31:0] v);
    m.apb_write(16'h1000 + 16'(p * 'h100) + 16'(offset), v);
  endfunction

  // set defaults to the line's own set, busy to the tracked busy ways; an
  // allocation with a fill leaves its way busy until fill_written
  function automatic void post_commit(int src, int out, la_t la, int part, int way, bit vvalid = 0, la_t vaddr = 0,
                                      int vpart = 0, bit vdirty = 0, bit retained = 0, int slice = 0, int set = -1,
                                      int busy = -1, int mop = 0);
    fl_mon_ev e;
    int key;
    if (set < 0) set = cfg.set_of(la);
    key = slice * cfg.sets + set;
    if (!busy_ways.exists(key)) busy_ways[key] = 0;
    e.kind = EV_COMMIT;
    e.cycle = cyc;
    e.slice = slice;
    e.pipe = set & 1;
    e.src = src;
    e.out = out;
    e.addr = la;
    e.set = set;
    e.part = part;
    e.way = way;
    e.vvalid = vvalid;
    e.vaddr = vaddr;
    e.vpart = vpart;
    e.vdirty = vdirty;
    e.busy = (busy < 0) ? busy_ways[key] : 16'(busy);
    e.retained = retained;
    e.mop = mop;
    m.process(e);
    if (out == MOUT_ALLOC && src != MSRC_MAINT && src != MSRC_FILLUPD) busy_ways[key][way] = 1'b1;
    cyc++;
  endfunction

  // the fill of the way has reached the data bank
  function automatic void fill_written(la_t la, int way, int slice = 0);
    busy_ways[slice*cfg.sets+cfg.set_of(la)][way] = 1'b0;
  endfunction

  function automatic void post_mem(int kind, la_t la, bit [1:0] resp = 0, int slice = 0);
    fl_mon_ev e;
    e.kind  = kind;
    e.cycle = cyc;
    e.slice = slice;
    e.addr  = la;
    e.resp  = resp;
    m.process(e);
    cyc++;
  endfunction

  function automatic void post_thr(int part, int level, int raw, int avg, int max, bit phase, int slice = 0);
    fl_mon_ev e;
    e.kind  = EV_THR;
    e.cycle = cyc;
    e.slice = slice;
    e.part  = part;
    e.level = level;
    e.raw   = raw;
    e.avg   = avg;
    e.max   = max;
    e.phase = phase;
    m.process(e);
    cyc++;
  endfunction

  // every burst here is one line request with a tag of its own
  function automatic int issue_read(la_t la, int part);
    m.read_issued(0, la, part, burst_count, 0);
    return burst_count++;
  endfunction

  function automatic int issue_write(la_t la, line_t d, strb_t strb, int part);
    m.write_issued(0, la, d, strb, part, burst_count, 0);
    return burst_count++;
  endfunction

  // full-line write miss: allocates without a fill, so the way is never busy
  function automatic void full_write(la_t la, int part, int way, bit vvalid = 0, la_t vaddr = 0, int vpart = 0,
                                     bit vdirty = 0, bit retained = 0);
    line_t d;
    for (int i = 0; i < 16; i++) d[i*32+:32] = $urandom;
    void'(issue_write(la, d, '1, part));
    post_commit(MSRC_WRITE, MOUT_FULLWRITE, la, part, way, vvalid, vaddr, vpart, vdirty, retained);
  endfunction

  function automatic bit [31:0] rrpv_of(int slice, int set);
    fl_set st = m.get_set(slice, set);
    return (st.rrpv.size() == 1) ? st.rrpv[0] : 32'hDEAD_BEEF;
  endfunction

  function automatic int rr(int slice, int set, int w);
    return int'(rrpv_of(slice, set) [2*w+:2]);
  endfunction

  // SRRIP

  // the replacement example of the specification, reached by commits only:
  // ways 0 to 3 valid at RRPV 2, 0, 1, 2, a miss raises them to 3, 1, 2, 3,
  // takes way 0 and leaves 2, 1, 2, 3; ways 4 to 7 are not candidates and
  // keep their RRPV
  task automatic t_srrip();
    int s = 6;
    la_t l[12];
    int e0;
    fresh(1);
    part_reg(0, 'h00, 32'h0F);
    part_reg(1, 'h00, 32'hF0);
    settle();
    foreach (l[i]) l[i] = line_in(0, s);

    for (int w = 4; w < 8; w++) full_write(l[w], 1, w);
    post_commit(MSRC_READ, MOUT_HIT, l[4], 1, 4);
    for (int w = 0; w < 4; w++) full_write(l[w], 0, w);
    check(rrpv_of(0, s) == 32'hFFFF_A8AA, $sformatf("srrip: fills leave 2 everywhere, way 4 at 0 (%0h)", rrpv_of(0, s)
          ));

    post_commit(MSRC_READ, MOUT_HIT, l[2], 0, 2);
    full_write(l[8], 0, 0, 1, l[0], 0, 1);
    check(rr(0, s, 0) == 2 && rr(0, s, 1) == 3 && rr(0, s, 2) == 1 && rr(0, s, 3) == 3,
          "srrip: aging by one, lowest RRPV-3 way taken");
    post_commit(MSRC_READ, MOUT_HIT, l[1], 0, 1);
    full_write(l[9], 0, 3, 1, l[3], 0, 1);
    check(rr(0, s, 0) == 2 && rr(0, s, 1) == 0 && rr(0, s, 2) == 1 && rr(0, s, 3) == 2,
          "srrip: no aging when a candidate is already at 3");

    // the specification's example from here
    full_write(l[10], 0, 0, 1, l[8], 0, 1);
    check(rr(0, s, 0) == 2 && rr(0, s, 1) == 1 && rr(0, s, 2) == 2 && rr(0, s, 3) == 3, $sformatf(
          "srrip: example leaves 2, 1, 2, 3 (%0h)", rrpv_of(0, s)));
    check(rr(0, s, 4) == 0 && rr(0, s, 5) == 2 && rr(0, s, 6) == 2 && rr(0, s, 7) == 2,
          "srrip: ways outside the mask keep their RRPV");
    check(m.errors() == 0, $sformatf("srrip: %0d model errors on the correct sequence", m.errors()));

    // a wrong victim is caught: the model expects way 3
    e0 = m.errors();
    full_write(l[11], 0, 1, 1, l[9], 0, 1);
    check(m.errors() > e0, "srrip: wrong victim not flagged");

    // hit on a line outside the mask, and a read of it is a hit, not a miss
    e0 = m.errors();
    post_commit(MSRC_READ, MOUT_ALLOC, l[5], 0, 3, 1, l[9], 0, 1);
    check(m.errors() > e0, "srrip: miss reported for a cached line not flagged");
  endtask

  // retention

  task automatic t_retain();
    int se = 10;
    int se2 = 12;
    int so = 11;
    int sx = 14;
    la_t a[8];
    la_t b[8];
    la_t c[2];
    la_t x[3];
    int e0;
    fresh(1);
    part_reg(2, 'h0C, 32'h12);
    part_reg(3, 'h0C, 32'h22);
    part_reg(1, 'h00, 32'h01);
    part_reg(1, 'h0C, 32'h01);
    settle();
    foreach (a[i]) a[i] = line_in(0, se);
    foreach (b[i]) b[i] = line_in(0, se2);
    foreach (c[i]) c[i] = line_in(0, so);
    foreach (x[i]) x[i] = line_in(0, sx);

    // half mode from 0xACE1: 0x59C3 and 0xB387 adopt, then the quota of 2 is full
    full_write(a[0], 2, 0, 0, 0, 0, 0, 1);
    full_write(a[1], 2, 1, 0, 0, 0, 0, 1);
    check(m.lfsr[0][0].state.size() == 1 && m.lfsr[0][0].state[0] == 16'hB387, "retain: LFSR after two advances");
    full_write(a[2], 2, 2, 0, 0, 0, 0, 0);
    check(m.lfsr[0][0].state[0] == 16'hB387, "retain: LFSR holds when the quota is full");

    // quarter mode continues the pipe-0 sequence: 0x670F adopts, 0xCE1E,
    // 0x9C3C and 0x3879 do not
    full_write(b[0], 3, 0, 0, 0, 0, 0, 1);
    full_write(b[1], 3, 1, 0, 0, 0, 0, 0);
    full_write(b[2], 3, 2, 0, 0, 0, 0, 0);
    full_write(b[3], 3, 3, 0, 0, 0, 0, 0);
    check(m.lfsr[0][0].state[0] == 16'h3879, "retain: quarter mode sequence");

    // the odd-set pipe has its own LFSR from 0x1D2B
    full_write(c[0], 2, 0, 0, 0, 0, 0, (lfsr_next(16'h1D2B) & 1));
    check(m.lfsr[0][1].state[0] == lfsr_next(16'h1D2B) && m.lfsr[0][0].state[0] == 16'h3879,
          "retain: pipes advance independently");

    // no other way in the mask: not a candidate, no advance, not adopted
    full_write(x[0], 1, 0, 0, 0, 0, 0, 0);
    check(m.lfsr[0][0].state[0] == 16'h3879, "retain: single-way mask is no adoption candidate");

    // retained ways 0 and 1 of set se are never victims: fill the set and take
    // the lowest-numbered RRPV-3 candidate among ways 2 to 7
    for (int w = 3; w < 8; w++) full_write(a[w], 0, w);
    full_write(line_in(0, se), 0, 2, 1, a[2], 2, 1);
    check(m.errors() == 0, $sformatf("retain: %0d model errors on the correct sequence", m.errors()));

    e0 = m.errors();
    full_write(b[4], 3, 4, 0, 0, 0, 0, 1);
    check(m.errors() > e0, "retain: wrong adoption not flagged");
  endtask

  // throttle

  // reproduces the worked example of the specification: partition 0 owns way 0
  // of one set, partition 1 evicts its lines there (touched evictions count
  // for the owner) and hits them where partition 0 must not count hits
  task automatic t_throttle();
    int s = 20;
    int rows_h[8] = '{3000, 3400, 500, 10, 0, 0, 0, 3000};
    int rows_t[8] = '{1000, 1000, 1000, 1000, 1000, 1000, 1000, 1000};
    int rows_raw[8] = '{768, 870, 128, 2, 0, 0, 0, 768};
    int rows_avg[8] = '{384, 627, 377, 189, 94, 47, 23, 384};
    int rows_level[8] = '{4, 5, 4, 3, 2, 1, 2, 3};
    int rows_max[8] = '{384, 627, 627, 627, 627, 627, 0, 384};
    bit rows_phase[8] = '{0, 0, 0, 0, 0, 0, 1, 0};
    la_t b;
    la_t prev_a;
    bit have_a = 0;
    int e0;
    fresh(1);
    part_reg(0, 'h00, 32'h01);
    part_reg(1, 'h00, 32'h01);
    part_reg(1, 'h10, 32'h31);
    settle();

    b = line_in(0, s);
    full_write(b, 1, 0);
    foreach (rows_h[k]) begin
      int extra = (rows_h[k] > rows_t[k]) ? rows_h[k] - rows_t[k] : 0;
      for (int j = 0; j < 2048; j++) begin
        la_t a = line_in(0, s);
        full_write(a, 0, 0, 1, b, 1, 1);
        if (j < rows_t[k]) begin
          if (j < rows_h[k]) post_commit(MSRC_READ, MOUT_HIT, a, 0, 0);
          else post_commit(MSRC_READ, MOUT_HIT, a, 1, 0);
        end
        if (j == 0) repeat (extra) post_commit(MSRC_READ, MOUT_HIT, a, 0, 0);
        b = line_in(0, s);
        if (j < 2047) full_write(b, 1, 0, 1, a, 0, 1);
        else prev_a = a;
      end
      // the close happened at the last allocation; the result comes later
      cyc += 30;
      post_thr(0, rows_level[k], rows_raw[k], rows_avg[k], rows_max[k], rows_phase[k]);
      check(m.level(0, 0) == rows_level[k], $sformatf(
            "throttle row %0d: level %0d, table %0d", k, m.level(0, 0), rows_level[k]));
      check(m.thr[0][0].prev == ((k == 6) ? 0 : rows_avg[k]), $sformatf(
            "throttle row %0d: prev %0d", k, m.thr[0][0].prev));
      check(m.thr[0][0].max == rows_max[k], $sformatf("throttle row %0d: max %0d", k, m.thr[0][0].max));
      full_write(b, 1, 0, 1, prev_a, 0, 1);
    end
    check(m.closes(0, 0) == 8, $sformatf("throttle: %0d closes, expected 8", m.closes(0, 0)));
    check(m.errors() == 0, $sformatf("throttle: %0d model errors on the table", m.errors()));

    // a result that disagrees with the arithmetic is flagged
    e0 = m.errors();
    for (int j = 0; j < 2048; j++) begin
      la_t a = line_in(0, s);
      full_write(a, 0, 0, 1, b, 1, 1);
      b = line_in(0, s);
      full_write(b, 1, 0, 1, a, 0, 1);
    end
    cyc += 30;
    post_thr(0, 5, 0, 0, 0, 0);
    check(m.errors() > e0, "throttle: wrong level not flagged");

    // a report with no close behind it is flagged
    e0 = m.errors();
    post_thr(0, 3, 0, 0, 0, 0);
    check(m.errors() > e0, "throttle: result without a close not flagged");
  endtask

  // accuracy policy: the level rises with U * 100 >= THRESHOLD * I
  task automatic t_accuracy();
    int  s = 2;
    la_t b;
    fresh(2);
    part_reg(0, 'h00, 32'h01);
    part_reg(0, 'h10, 32'h32);
    part_reg(0, 'h14, 32'd128);
    settle();
    // 128 replacements with no prefetch issued: the test holds, level 3 to 4
    for (int j = 0; j <= 128; j++) begin
      la_t a = line_in(0, s);
      full_write(a, 0, 0, (j > 0), b, 0, 1);
      b = a;
    end
    cyc += 10;
    post_thr(0, 4, 0, 0, 0, 0);
    check(m.level(0, 0) == 4, "accuracy: no prefetch issued raises the level");
    check(m.errors() == 0, $sformatf("accuracy: %0d model errors", m.errors()));
  endtask

  // a demand read commit that reports the given busy ways
  function automatic void read_busy(la_t la, int out, int way, bit [15:0] busy);
    post_commit(MSRC_READ, out, la, 0, way, 0, 0, 0, 0, 0, 0, -1, int'(busy));
  endfunction

  // busy ways

  // Each planted record below breaks one busy rule and is otherwise correct,
  // so exactly one model error is expected from it.
  task automatic t_busy(int build);
    int  s1 = 1;
    int  s2 = 2;
    la_t x;
    la_t y;
    la_t z;
    la_t a;
    int  e0;
    fresh(build);
    part_reg(0, 'h00, 32'h03);
    settle();
    x = line_in(0, s1);
    y = line_in(0, s1);
    z = line_in(0, s1);

    // x is owed by memory until its R, whether or not its AR was seen
    post_commit(MSRC_READ, MOUT_ALLOC, x, 0, 0);
    e0 = m.errors();
    read_busy(x, MOUT_HIT, 0, 'b00);
    check(m.errors() == e0 + 1, "busy: way reported free before its AR not flagged");
    post_mem(EV_MEM_AR, x);
    e0 = m.errors();
    read_busy(x, MOUT_HIT, 0, 'b00);
    check(m.errors() == e0 + 1, "busy: way reported free between AR and R not flagged");

    // y must pass over the busy way 0
    e0 = m.errors();
    post_commit(MSRC_READ, MOUT_ALLOC, y, 0, 1);
    post_mem(EV_MEM_AR, y);
    post_mem(EV_MEM_R, x, R_OKAY);
    check(m.errors() == e0, $sformatf("busy: %0d model errors allocating past a busy way", m.errors() - e0));

    // after its R, x may stay busy for as long as the design reports it
    e0 = m.errors();
    cyc += 50;
    read_busy(x, MOUT_MERGE, 0, 'b11);
    post_commit(MSRC_READ, MOUT_NOALLOC, z, 0, 0);
    check(m.errors() == e0, $sformatf("busy: %0d model errors while a returned fill is still busy", m.errors() - e0));
    e0 = m.errors();
    read_busy(x, MOUT_MERGE, 0, 'b01);
    check(m.errors() == e0 + 1, "busy: way with an outstanding fill reported free not flagged");

    // x is retired by the first record that reports way 0 free, and cannot
    // be busy again
    fill_written(x, 0);
    e0 = m.errors();
    read_busy(x, MOUT_HIT, 0, 'b10);
    check(m.errors() == e0, $sformatf("busy: %0d model errors on a hit after the fill", m.errors() - e0));
    e0 = m.errors();
    read_busy(x, MOUT_MERGE, 0, 'b11);
    check(m.errors() == e0 + 1, "busy: way reported busy after its fill was retired not flagged");

    // a full-line write starts no fill, and an invalid way has none
    a = line_in(0, s2);
    full_write(a, 0, 0);
    e0 = m.errors();
    read_busy(a, MOUT_HIT, 0, 'b00);
    check(m.errors() == e0, $sformatf("busy: %0d model errors on a full-line write hit", m.errors() - e0));
    e0 = m.errors();
    read_busy(a, MOUT_MERGE, 0, 'b01);
    check(m.errors() == e0 + 1, "busy: full-line write way reported busy not flagged");
    e0 = m.errors();
    read_busy(a, MOUT_HIT, 0, 'b10);
    check(m.errors() == e0 + 1, "busy: invalid way reported busy not flagged");

    // the record names the set of its line
    e0 = m.errors();
    post_commit(MSRC_READ, MOUT_HIT, a, 0, 0, 0, 0, 0, 0, 0, 0, s1, 0);
    check(m.errors() > e0, "set: record naming another set not flagged");
  endtask

  // A miss to a line evicted dirty may be served from the write-back buffer,
  // so its way may be reported free before any AR. After its AR the fill is
  // owed by memory.
  task automatic t_busy_wbb(int build, bit ar);
    int  s = 3;
    la_t a;
    la_t b;
    la_t c;
    int  e0;
    fresh(build);
    part_reg(0, 'h00, 32'h03);
    settle();
    a = line_in(0, s);
    b = line_in(0, s);
    c = line_in(0, s);

    full_write(a, 0, 0);
    full_write(b, 0, 1);
    full_write(c, 0, 0, 1, a, 0, 1);
    post_commit(MSRC_READ, MOUT_ALLOC, a, 0, 1, 1, b, 0, 1);
    check(m.errors() == 0, $sformatf("busy: %0d model errors refetching an evicted dirty line", m.errors()));
    if (ar) post_mem(EV_MEM_AR, a);

    e0 = m.errors();
    read_busy(c, MOUT_HIT, 0, 'b00);
    if (ar) check(m.errors() == e0 + 1, "busy: fill reported free after its AR not flagged");
    else check(m.errors() == e0, "busy: fill from the write-back buffer reported free rejected");
  endtask

  // merged writes and data

  task automatic t_data();
    int s = 30;
    la_t x;
    la_t y;
    la_t z;
    line_t d;
    line_t v;
    string msg;
    int e0;
    int first;
    int merged;
    int later;
    int write;
    fresh(1);
    part_reg(0, 'h00, 32'h03);
    settle();
    x = line_in(0, s);
    y = line_in(0, s);
    z = line_in(0, s);

    // x allocates way 0 and is busy until its fill; y must take way 1
    first = issue_read(x, 0);
    post_commit(MSRC_READ, MOUT_ALLOC, x, 0, 0);
    post_mem(EV_MEM_AR, x);
    void'(issue_read(y, 0));
    post_commit(MSRC_READ, MOUT_ALLOC, y, 0, 1);
    post_mem(EV_MEM_AR, y);

    // a partial write to x merges with its fill, and a later read sees it
    for (int i = 0; i < 16; i++) d[i*32+:32] = $urandom;
    void'(issue_write(x, d, 64'h0000_0000_0000_FF00, 0));
    post_commit(MSRC_WRITE, MOUT_MERGE, x, 0, 0);
    merged = issue_read(x, 0);
    post_commit(MSRC_READ, MOUT_MERGE, x, 0, 0);

    e0 = m.errors();
    post_commit(MSRC_READ, MOUT_HIT, x, 0, 0);
    check(m.errors() > e0, "busy: HIT before the fill returned not flagged");

    // the fill of x returns, both ways are still busy and z cannot allocate
    post_mem(EV_MEM_R, x, R_OKAY);
    cyc += 3;
    e0 = m.errors();
    post_commit(MSRC_READ, MOUT_NOALLOC, z, 0, 0);
    check(m.errors() == e0, "busy: NOALLOC with both ways busy rejected");

    // reads of x: the first saw the fill only, the second the merged write
    fill_written(x, 0);
    v = fl_mem_init_line(x);
    check(m.check_read(0, x, first, 0, v, R_OKAY, msg), {"data: the first read must see the fill only: ", msg});
    later = issue_read(x, 0);
    void'(issue_read(x, 0));
    post_commit(MSRC_READ, MOUT_HIT, x, 0, 0);
    v[127:64] = d[127:64];
    check(m.check_read(0, x, merged, 0, v, R_OKAY, msg), {"data: merged value rejected: ", msg});
    v[127:120] = ~d[127:120];
    check(!m.check_read(0, x, later, 0, v, R_OKAY, msg), "data: wrong byte accepted");
    check(m.errors() == e0 + 1, $sformatf("data: %0d model errors", m.errors() - e0));

    // way 0 is free and way 1 still busy, so z must take way 0
    e0 = m.errors();
    post_commit(MSRC_READ, MOUT_ALLOC, z, 0, 1, 1, y, 0, 0);
    check(m.errors() > e0, "busy: victim in a busy way not flagged");

    // a failed fill fails its merged targets and drops the merged write
    fresh(1);
    part_reg(0, 'h00, 32'h03);
    settle();
    x = line_in(0, s);
    first = issue_read(x, 0);
    post_commit(MSRC_READ, MOUT_ALLOC, x, 0, 0);
    write = issue_write(x, d, 64'hFF, 0);
    post_commit(MSRC_WRITE, MOUT_MERGE, x, 0, 0);
    post_mem(EV_MEM_AR, x);
    post_mem(EV_MEM_R, x, R_DECERR);
    post_commit(MSRC_FILLUPD, MOUT_MAINT, x, 0, 0);
    check(m.check_read(0, x, first, 0, 'x, R_DECERR, msg), {"fill error: read not failed with DECERR: ", msg});
    begin
      la_t q[$];
      q.push_back(x);
      check(m.check_bresp(0, write, q, R_DECERR, msg), {"fill error: write not failed: ", msg});
    end
    fill_written(x, 0);
    later = issue_read(x, 0);
    post_commit(MSRC_READ, MOUT_ALLOC, x, 0, 0);
    post_mem(EV_MEM_R, x, R_OKAY);
    check(m.check_read(0, x, later, 0, fl_mem_init_line(x), R_OKAY, msg), {"fill error: failed write not dropped: ", msg});
    check(m.errors() == 0, $sformatf("fill error: %0d model errors", m.errors()));
  endtask

  // lost ways and maintenance

  task automatic t_lost_and_maint();
    int s = 40;
    la_t a;
    la_t b;
    string msg;
    int e0;
    int read;
    fresh(1);
    settle();
    a = line_in(0, s);
    b = line_in(0, s);
    full_write(a, 0, 0);
    m.tag_error(0, s, 0, 2);
    read = issue_read(b, 0);
    post_commit(MSRC_READ, MOUT_ERROR, b, 0, 0);
    check(m.check_read(0, b, read, 0, 'x, R_SLVERR, msg), {"lost: miss not answered SLVERR: ", msg});
    e0 = m.errors();
    post_commit(MSRC_READ, MOUT_ALLOC, b, 0, 1);
    check(m.errors() > e0, "lost: allocation in a set with a lost way not flagged");

    // set/way invalidate clears the lost way, then misses allocate again
    fresh(1);
    settle();
    full_write(a, 0, 0);
    m.tag_error(0, s, 0, 2);
    m.apb_write(16'h020, {4'h0, 12'(s), 4'h0, 4'h0, 4'h0, 4'h6});
    post_commit(MSRC_MAINT, MOUT_MAINT, a, 0, 0, .mop(MOP_INV_WAY));
    full_write(b, 0, 0);
    check(m.errors() == 0, $sformatf("lost: %0d model errors after set/way invalidate", m.errors()));

    // clean-invalidate by range removes a line, a later miss allocates it again
    fresh(1);
    settle();
    full_write(a, 0, 0);
    m.apb_write(16'h024, 32'(a << 6));
    m.apb_write(16'h028, 32'(a >> 26));
    m.apb_write(16'h02C, 64);
    m.apb_write(16'h020, 32'h3);
    post_commit(MSRC_MAINT, MOUT_MAINT, a, 0, 0, 1, a, 0, 1, .mop(MOP_CINV_ADDR));
    check(m.counter(0, 0, 'h14) == 0, "maint: occupancy after clean-invalidate");
    void'(issue_read(a, 0));
    post_commit(MSRC_READ, MOUT_ALLOC, a, 0, 0);
    check(m.errors() == 0, $sformatf("maint: %0d model errors", m.errors()));
  endtask


  // eviction and no-allocate memory writes

  function automatic line_t random_line();
    line_t d;
    for (int i = 0; i < 16; i++) d[i*32+:32] = $urandom;
    return d;
  endfunction

  task automatic t_mem_writes();
    int s = 50;
    la_t a;
    la_t b;
    la_t c;
    line_t d;
    line_t v;
    strb_t unknown;
    int e0;
    fresh(1);
    part_reg(0, 'h00, 32'h01);
    part_reg(1, 'h00, 32'h00);
    settle();
    a = line_in(0, s);
    b = line_in(0, s);
    c = line_in(0, s + 1);

    // one way, so each full write evicts the dirty line before it
    full_write(a, 0, 0);
    m.line_value(a, v, unknown);
    full_write(b, 0, 0, 1, a, 0, 1);
    e0 = m.errors();
    m.mem_write(0, a, v, '1, cyc);
    check(m.errors() == e0, "memory: eviction write-back with the line's value rejected");
    check(unknown == 0, "memory: written line has unknown bytes");
    full_write(a, 0, 0, 1, b, 0, 1);
    m.line_value(b, v, unknown);
    v[7:0] = ~v[7:0];
    e0 = m.errors();
    m.mem_write(0, b, v, '1, cyc);
    check(m.errors() == e0 + 1, "memory: corrupted write-back byte not flagged");
    e0 = m.errors();
    m.mem_write(0, b, v, '1, cyc);
    check(m.errors() == e0 + 1, "memory: write with no write-back pending not flagged");

    // a no-allocate write carries exactly its own strobes
    d = random_line();
    void'(issue_write(c, d, 64'hFF00, 1));
    post_commit(MSRC_WRITE, MOUT_NOALLOC, c, 1, 0);
    e0 = m.errors();
    m.mem_write(0, c, d, 64'hFFFF, cyc);
    check(m.errors() == e0 + 1, "memory: no-allocate write with extra strobes not flagged");
    void'(issue_write(c, d, 64'hFF00, 1));
    post_commit(MSRC_WRITE, MOUT_NOALLOC, c, 1, 0);
    v = ~d;
    v[127:64] = d[127:64];
    e0 = m.errors();
    m.mem_write(0, c, v, 64'hFF00, cyc);
    check(m.errors() == e0, "memory: no-allocate write with its own bytes rejected");
  endtask

  // error log, poisoned-address queue and interrupts

  function automatic bit [31:0] info(int code, int set, int way, bit over = 0);
    return (32'(set) << 16) | (32'(way) << 8) | (32'(code) << 4) | (32'(over) << 1) | 32'h1;
  endfunction

  function automatic bit slice_errors_flagged(bit [31:0] count, bit [31:0] inf, la_t addr, bit [31:0] pq_status);
    int e0 = m.errors();
    m.check_slice_errors(0, count, inf, 32'(addr << 6), 32'(addr >> 26), pq_status, "unit");
    return m.errors() != e0;
  endfunction

  task automatic t_errors();
    int s = 60;
    la_t a;
    la_t b;
    la_t x;
    string msg;
    int e0;
    int read;
    fresh(1);
    settle();
    a = line_in(0, s);
    b = line_in(0, s);

    // a lost way is logged at the first commit of its set, and maybe again
    full_write(a, 0, 0);
    m.tag_error(0, s, 0, 2);
    void'(issue_read(b, 0));
    post_commit(MSRC_READ, MOUT_ERROR, b, 0, 0);
    check(!slice_errors_flagged({16'd1, 16'd0}, info(LOG_TAG_UE, s, 0), 0, 0), "errors: lost way log rejected");
    check(slice_errors_flagged({16'd0, 16'd0}, info(LOG_TAG_UE, s, 0), 0, 0), "errors: missing UE count accepted");
    check(slice_errors_flagged({16'd1, 16'd0}, 0, 0, 0), "errors: ERR_INFO not valid accepted");
    check(slice_errors_flagged({16'd1, 16'd0}, info(LOG_TAG_CE, s, 0), 0, 0), "errors: wrong type accepted");
    check(slice_errors_flagged({16'd1, 16'd0}, info(LOG_TAG_UE, s, 1), 0, 0), "errors: wrong way accepted");
    check(slice_errors_flagged({16'd1, 16'd0}, info(LOG_TAG_UE, s, 0), 0, 32'h1), "errors: queue entry accepted");
    void'(issue_read(b, 0));
    post_commit(MSRC_READ, MOUT_ERROR, b, 0, 0);
    check(!slice_errors_flagged({16'd2, 16'd0}, info(LOG_TAG_UE, s, 0, 1), 0, 0), "errors: repeated log rejected");
    check(!slice_errors_flagged({16'd1, 16'd0}, info(LOG_TAG_UE, s, 0), 0, 0), "errors: single log rejected");
    check(slice_errors_flagged({16'd3, 16'd0}, info(LOG_TAG_UE, s, 0, 1), 0, 0), "errors: third log accepted");
    e0 = m.errors();
    m.check_int_status(32'h2, 1, 0, "unit");
    check(m.errors() == e0, "errors: INT_STATUS.UE with irq_error rejected");
    m.check_int_status(32'h0, 0, 0, "unit");
    check(m.errors() == e0 + 1, "errors: INT_STATUS without UE accepted");
    m.check_int_status(32'h2, 0, 0, "unit");
    check(m.errors() == e0 + 2, "errors: irq_error low accepted");

    // a poisoned read is logged with the line, a dirty poisoned victim is queued at its write
    fresh(1);
    part_reg(0, 'h00, 32'h01);
    settle();
    x = line_in(0, s);
    a = line_in(0, s);
    full_write(x, 0, 0);
    m.data_error(0, x, 2, 2);
    read = issue_read(x, 0);
    post_commit(MSRC_READ, MOUT_HIT, x, 0, 0);
    check(m.check_read(0, x, read, 0, 'x, R_SLVERR, msg), {"errors: poisoned read not SLVERR: ", msg});
    check(!slice_errors_flagged({16'd1, 16'd0}, info(LOG_DATA_UE, s, 0), x, 0), "errors: data UE log rejected");
    check(slice_errors_flagged({16'd1, 16'd0}, info(LOG_DATA_UE, s, 0), a, 0), "errors: wrong line accepted");
    full_write(a, 0, 0, 1, x, 0, 1);
    begin
      line_t v;
      strb_t unknown;
      la_t popped[$];
      m.line_value(x, v, unknown);
      check(unknown == 64'hFF << 16, "errors: poisoned word not unknown");
      m.mem_write(0, x, v, '1, cyc);
      check(!slice_errors_flagged({16'd2, 16'd0}, info(LOG_DATA_UE, s, 0, 1), x, 1), "errors: queue push rejected");
      check(slice_errors_flagged({16'd2, 16'd0}, info(LOG_DATA_UE, s, 0, 1), x, 0), "errors: lost push accepted");
      e0 = m.errors();
      popped.push_back(a);
      m.check_popped(0, popped, "unit");
      check(m.errors() == e0 + 2, "errors: wrong queue entry accepted");
    end

    // a fill error, then the counters after STAT_CLEAR
    fresh(1);
    settle();
    x = line_in(0, s);
    void'(issue_read(x, 0));
    post_commit(MSRC_READ, MOUT_ALLOC, x, 0, 0);
    post_mem(EV_MEM_AR, x);
    post_mem(EV_MEM_R, x, R_DECERR);
    check(!slice_errors_flagged({16'd1, 16'd0}, info(LOG_FILL, 0, 0) & ~32'h0FFF_0F00, x, 0),
          "errors: fill error log rejected");
    check(slice_errors_flagged({16'd1, 16'd0}, info(LOG_FILL, s, 0), x, 0), "errors: set of a fill error accepted");
    e0 = m.errors();
    m.check_int_status(32'h4, 0, 0, "unit");
    check(m.errors() == e0, "errors: FILL_ERR rejected");
    m.apb_write(16'h040, 32'h4);
    m.check_int_status(32'h0, 0, 0, "unit");
    check(m.errors() == e0, "errors: FILL_ERR cleared rejected");
    m.apb_write(16'h010, 32'h1);
    check(!slice_errors_flagged(0, info(LOG_FILL, 0, 0) & ~32'h0FFF_0F00, x, 0), "errors: cleared count rejected");
  endtask

  // scrub steps

  // a scrub record of the way, which names the line in it
  function automatic void scrub_step(int set, int way, la_t la = 0, bit vvalid = 0, bit vdirty = 0, int busy = -1);
    post_commit(MSRC_MAINT, MOUT_MAINT, la, 0, way, vvalid, la, 0, vdirty, 0, 0, set, busy, MOP_SCRUB_SET);
  endfunction

  task automatic t_scrub();
    int s = 70;
    la_t a;
    la_t b;
    la_t c;
    int e0;
    fresh(1);
    part_reg(0, 'h00, 32'h03);
    m.apb_write(16'h050, 32'd1);
    settle();
    a = line_in(0, s);
    b = line_in(0, s);
    c = line_in(0, s + 2);

    // a correctable word is logged once and written back corrected
    full_write(a, 0, 0);
    m.data_error(0, a, 3, 1);
    scrub_step(s, 0, a, 1, 1);
    check(!slice_errors_flagged({16'd0, 16'd1}, info(LOG_DATA_CE, s, 0), a, 0), "scrub: data CE log rejected");
    check(slice_errors_flagged({16'd0, 16'd0}, info(LOG_DATA_CE, s, 0), a, 0), "scrub: missing CE count accepted");
    scrub_step(s, 0, a, 1, 1);
    check(!slice_errors_flagged({16'd0, 16'd1}, info(LOG_DATA_CE, s, 0), a, 0), "scrub: corrected word logged again");
    check(slice_errors_flagged({16'd0, 16'd2}, info(LOG_DATA_CE, s, 0), a, 0), "scrub: second CE count accepted");

    // a poisoned word is logged at every pass, an empty or busy way is skipped
    m.data_error(0, a, 5, 2);
    scrub_step(s, 0, a, 1, 1);
    check(!slice_errors_flagged({16'd1, 16'd1}, info(LOG_DATA_CE, s, 0, 1), a, 0), "scrub: data UE count rejected");
    scrub_step(s, 1);
    void'(issue_read(b, 0));
    post_commit(MSRC_READ, MOUT_ALLOC, b, 0, 1);
    m.data_error(0, b, 0, 1);
    scrub_step(s, 1, b, 1, 0);
    check(!slice_errors_flagged({16'd1, 16'd1}, info(LOG_DATA_CE, s, 0, 1), a, 0), "scrub: busy way checked");
    check(m.scrub_finds[SCRUB_DATA_CE] == 1 && m.scrub_finds[SCRUB_DATA_UE] == 1,
          $sformatf("scrub: %0d data CE and %0d data UE finds", m.scrub_finds[SCRUB_DATA_CE],
                    m.scrub_finds[SCRUB_DATA_UE]));
    check(m.errors() == 2, $sformatf("scrub: %0d model errors, two planted", m.errors()));

    // a tag find of a scrub step counts as one
    full_write(c, 0, 0);
    m.tag_error(0, s + 2, 0, 1);
    scrub_step(s + 2, 0, c, 1, 1);
    check(m.scrub_finds[SCRUB_TAG_CE] == 1, "scrub: tag CE find not counted");

    // planted: a step out of order, a wrong line, a walk step with no command
    e0 = m.errors();
    scrub_step(s + 6, 0);
    check(m.errors() == e0 + 1, "scrub: step two sets ahead not flagged");
    e0 = m.errors();
    scrub_step(s + 8, 0, b, 1, 0);
    check(m.errors() == e0 + 1, "scrub: line of an empty way not flagged");
    e0 = m.errors();
    post_commit(MSRC_MAINT, MOUT_MAINT, a, 0, 0, 1, a, 0, 1, 0, 0, s, -1, MOP_CLEAN_WAY);
    check(m.errors() == e0 + 1, "scrub: walk step with no command not flagged");

    // a walk step must carry the step type of its command
    m.apb_write(16'h020, {4'h0, 12'(s), 4'h0, 4'h0, 4'h0, 4'h5});
    e0 = m.errors();
    post_commit(MSRC_MAINT, MOUT_MAINT, a, 0, 0, 1, a, 0, 1, 0, 0, s, -1, MOP_CINV_WAY);
    check(m.errors() == e0 + 1, "scrub: set/way clean stepping as clean-invalidate not flagged");
    e0 = m.errors();
    scrub_step(s + 10, 0);
    check(m.errors() == e0, "scrub: scrub step during a set/way command rejected");
  endtask

  // replacement-state parity

  task automatic t_rstate(bit plant);
    int s = 80;
    la_t a;
    la_t b;
    la_t c;
    int e0;
    fresh(1);
    part_reg(0, 'h00, 32'h03);
    settle();
    a = line_in(0, s);
    b = line_in(0, s);
    c = line_in(0, s);
    full_write(a, 0, 0);
    full_write(b, 0, 1);
    void'(issue_read(a, 0));
    post_commit(MSRC_READ, MOUT_HIT, a, 0, 0);

    // every RRPV is 3 after the parity error, so the tie-break takes way 0
    // where aging alone would take way 1
    m.rstate_error(0, s);
    e0 = m.errors();
    post_commit(MSRC_WRITE, MOUT_FULLWRITE, c, 0, plant ? 1 : 0, 1, plant ? b : a, 0, 1);
    if (plant) begin
      check(m.errors() == e0 + 1, "rstate: victim of the aged state not flagged");
      return;
    end
    check(m.errors() == e0, $sformatf("rstate: %0d model errors on the victim after a parity error", m.errors() - e0));
    check(!slice_errors_flagged({16'd0, 16'd1}, info(LOG_RSTATE, s, 0), 0, 0), "rstate: parity log rejected");
    check(slice_errors_flagged({16'd0, 16'd1}, info(LOG_TAG_CE, s, 0), 0, 0), "rstate: wrong type accepted");
    check(slice_errors_flagged({16'd0, 16'd0}, info(LOG_RSTATE, s, 0), 0, 0), "rstate: missing CE count accepted");
    check(m.counter(0, 0, 'h14) == 2, "rstate: occupancy");
  endtask

  // poison carried by a line taken over from the write-back buffer

  task automatic t_takeover();
    int s = 90;
    la_t x;
    la_t y;
    la_t z;
    string msg;
    int read;
    line_t v;
    strb_t unknown;
    la_t popped[$];
    fresh(1);
    part_reg(0, 'h00, 32'h01);
    settle();
    x = line_in(0, s);
    y = line_in(0, s);
    z = line_in(0, s);

    // x is evicted dirty and poisoned, and its read takes it back unsent
    full_write(x, 0, 0);
    m.data_error(0, x, 2, 2);
    full_write(y, 0, 0, 1, x, 0, 1);
    read = issue_read(x, 0);
    post_commit(MSRC_READ, MOUT_ALLOC, x, 0, 0, 1, y, 0, 1);
    check(!m.check_read(0, x, read, 0, fl_mem_init_line(x), R_OKAY, msg), "takeover: OKAY from a poisoned entry accepted");
    read = issue_read(x, 0);
    post_commit(MSRC_READ, MOUT_MERGE, x, 0, 0);
    check(m.check_read(0, x, read, 0, 'x, R_SLVERR, msg), {"takeover: merged read not SLVERR: ", msg});

    // the next commit finds the way free with no memory read, so the line keeps the poison
    fill_written(x, 0);
    read = issue_read(x, 0);
    post_commit(MSRC_READ, MOUT_HIT, x, 0, 0);
    check(m.check_read(0, x, read, 0, 'x, R_SLVERR, msg), {"takeover: hit on the taken line not SLVERR: ", msg});
    check(m.poison_takeovers == 1, "takeover: not counted");

    // y goes to memory, and x only from its second eviction, with a queue push
    m.line_value(y, v, unknown);
    m.mem_write(0, y, v, '1, cyc);
    full_write(z, 0, 0, 1, x, 0, 1);
    m.line_value(x, v, unknown);
    check(unknown == 64'hFF << 16, "takeover: poisoned word of the second write-back not unknown");
    m.mem_write(0, x, v, '1, cyc);
    check(!slice_errors_flagged({16'd2, 16'd0}, info(LOG_DATA_UE, s, 0, 1), x, 1), "takeover: queue push rejected");
    popped.push_back(x);
    m.check_popped(0, popped, "unit");
    check(m.errors() == 1, $sformatf("takeover: %0d model errors, one planted", m.errors()));
  endtask

  // register ranges around STAT_CLEAR

  task automatic t_stat_clear();
    la_t x;
    longint lo;
    longint hi;
    longint lo2;
    longint hi2;
    bit known;
    fresh(1);
    settle();
    x = line_in(0, 70);
    full_write(x, 0, 0);
    void'(issue_read(x, 0));
    post_commit(MSRC_READ, MOUT_HIT, x, 0, 0);
    m.reg_range(0, 0, 'h00, lo, hi, lo2, hi2, known);
    check(lo == 1 && hi == 1, $sformatf("stat: HIT %0d to %0d after one hit", lo, hi));
    m.apb_write(16'h010, 32'h1);
    void'(issue_read(x, 0));
    post_commit(MSRC_READ, MOUT_HIT, x, 0, 0);
    m.reg_range(0, 0, 'h00, lo, hi, lo2, hi2, known);
    check(lo == 0 && hi == 1, $sformatf("stat: HIT %0d to %0d for a hit inside the clear window", lo, hi));
    settle();
    void'(issue_read(x, 0));
    post_commit(MSRC_READ, MOUT_HIT, x, 0, 0);
    m.reg_range(0, 0, 'h00, lo, hi, lo2, hi2, known);
    check(lo == 1 && hi == 2, $sformatf("stat: HIT %0d to %0d after the clear window", lo, hi));
    m.reg_range(0, 0, 'h14, lo, hi, lo2, hi2, known);
    check(lo == 1 && hi == 1, $sformatf("stat: OCCUPANCY %0d", lo));

    // a hit inside the window of a throttle restart leaves the throttle unknown until a quiet restart
    part_reg(0, 'h10, 32'h21);
    void'(issue_read(x, 0));
    post_commit(MSRC_READ, MOUT_HIT, x, 0, 0);
    m.reg_range(0, 0, 'h18, lo, hi, lo2, hi2, known);
    check(!known, "throttle: THR_LEVEL known after a hit inside a restart window");
    settle();
    part_reg(0, 'h10, 32'h30);
    settle();
    m.reg_range(0, 0, 'h18, lo, hi, lo2, hi2, known);
    check(known && lo == 3, $sformatf("throttle: THR_LEVEL known %0b level %0d after a quiet restart", known, lo));
  endtask


  // a prefetch may take a line whose no-allocate read has had its memory R
  task automatic t_noalloc_prefetch();
    la_t x;
    int e0;
    for (int returned = 0; returned < 2; returned++) begin
      fresh(1);
      part_reg(1, 'h00, 32'h00);
      settle();
      x = line_in(0, 80);
      void'(issue_read(x, 1));
      post_commit(MSRC_READ, MOUT_NOALLOC, x, 1, 0);
      post_mem(EV_MEM_AR, x);
      if (returned) post_mem(EV_MEM_R, x, R_OKAY);
      e0 = m.errors();
      post_commit(MSRC_PREFETCH, MOUT_ALLOC, x, 0, 0);
      if (returned) check(m.errors() == e0, "prefetch: ALLOC after the memory R of a no-allocate read rejected");
      else check(m.errors() > e0, "prefetch: ALLOC while a no-allocate read waits for memory not flagged");
    end
  endtask


  // a lower INTERVAL that the count already reaches closes the interval at once
  task automatic t_interval_lowered();
    la_t prev;
    la_t x;
    fresh(1);
    part_reg(0, 'h00, 32'h01);
    part_reg(0, 'h14, {1'b0, 7'd5, 1'b0, 7'd25, 16'd1000});
    settle();
    prev = line_in(0, 90);
    full_write(prev, 0, 0);
    for (int i = 0; i < 300; i++) begin
      x = line_in(0, 90);
      full_write(x, 0, 0, 1, prev, 0, 1);
      prev = x;
    end
    check(m.closes(0, 0) == 0, $sformatf("interval: %0d closes below INTERVAL 1000", m.closes(0, 0)));
    part_reg(0, 'h14, {1'b0, 7'd5, 1'b0, 7'd25, 16'd100});
    check(m.closes(0, 0) == 1, $sformatf("interval: %0d closes after INTERVAL fell below the count", m.closes(0, 0)));
    check(m.errors() == 0, $sformatf("interval: %0d model errors", m.errors()));
  endtask


  // the replacement that completes an interval inside a restart window may close
  // it in the design, and the count of closes keeps that doubt after a quiet restart
  task automatic t_restart_closes();
    la_t prev;
    la_t x;
    longint lo;
    longint hi;
    longint lo2;
    longint hi2;
    bit known;
    fresh(1);
    part_reg(0, 'h00, 32'h01);
    part_reg(0, 'h14, {1'b0, 7'd5, 1'b0, 7'd25, 16'd0});
    settle();
    prev = line_in(0, 91);
    full_write(prev, 0, 0);
    for (int i = 1; i < cfg.interval_floor(); i++) begin
      x = line_in(0, 91);
      full_write(x, 0, 0, 1, prev, 0, 1);
      prev = x;
    end
    m.reg_range(0, 0, 'h18, lo, hi, lo2, hi2, known);
    check(known && lo2 == 0 && hi2 == 0, $sformatf("closes: %0d to %0d one replacement below the floor", lo2, hi2));

    part_reg(0, 'h10, 32'h21);
    x = line_in(0, 91);
    full_write(x, 0, 0, 1, prev, 0, 1);
    settle();
    part_reg(0, 'h10, 32'h30);
    settle();
    m.reg_range(0, 0, 'h18, lo, hi, lo2, hi2, known);
    check(known && lo == 3 && hi == 3,
          $sformatf("closes: level known %0b, %0d to %0d after a quiet restart", known, lo, hi));
    check(lo2 == 0 && hi2 >= 1, $sformatf("closes: %0d to %0d after a close the window may hold", lo2, hi2));
    check(m.errors() == 0, $sformatf("closes: %0d model errors", m.errors()));
  endtask


  // a commit just after a RETAIN write may use the old RETAIN with a WAYS
  // value written long enough before
  task automatic t_register_mix();
    la_t x;
    for (int planted = 0; planted < 2; planted++) begin
      fresh(1);
      part_reg(0, 'h00, 32'h0C);
      settle();
      part_reg(0, 'h0C, 32'h02);
      x = line_in(0, 100);
      full_write(x, 0, planted ? 0 : 2);
      if (planted) check(m.errors() > 0, "registers: victim by a WAYS value past its window accepted");
      else check(m.errors() == 0, $sformatf("registers: new WAYS with old RETAIN rejected, %0d errors", m.errors()));
    end
  endtask

  // answers out of commit order, each tied to its own request
  task automatic t_pairing();
    int s = 100;
    la_t x;
    la_t q[$];
    line_t d;
    line_t v;
    string msg;
    int e0;
    int read;
    int first;
    int second;
    int third;
    int planted;

    // a write merged into a failed fill is answered after a later full write of the line
    fresh(1);
    part_reg(0, 'h00, 32'h03);
    settle();
    x = line_in(0, s);
    q.push_back(x);
    d = random_line();
    read = issue_read(x, 0);
    post_commit(MSRC_READ, MOUT_ALLOC, x, 0, 0);
    post_mem(EV_MEM_AR, x);
    first = issue_write(x, d, 64'hFF, 0);
    post_commit(MSRC_WRITE, MOUT_MERGE, x, 0, 0);
    post_mem(EV_MEM_R, x, R_SLVERR);
    post_commit(MSRC_FILLUPD, MOUT_MAINT, x, 0, 0);
    fill_written(x, 0);
    second = issue_write(x, random_line(), '1, 0);
    post_commit(MSRC_WRITE, MOUT_FULLWRITE, x, 0, 0);
    check(m.check_bresp(0, second, q, R_OKAY, msg), {"pairing: later full write not OKAY: ", msg});
    check(m.check_bresp(0, first, q, R_SLVERR, msg), {"pairing: write merged into the failed fill not SLVERR: ", msg});
    check(m.check_read(0, x, read, 0, 'x, R_SLVERR, msg), {"pairing: read of the failed fill not SLVERR: ", msg});
    check(m.errors() == 0, $sformatf("pairing: %0d model errors after the B swap", m.errors()));

    e0 = m.errors();
    planted = issue_write(x, d, 64'hFF, 0);
    post_commit(MSRC_WRITE, MOUT_HIT, x, 0, 0);
    check(!m.check_bresp(0, planted, q, R_SLVERR, msg), "pairing: SLVERR on a write hit accepted");
    check(!m.check_bresp(0, planted, q, R_OKAY, msg), "pairing: second B of one burst accepted");
    check(m.errors() == e0 + 2, $sformatf("pairing: %0d model errors on planted B", m.errors() - e0));

    // reads of two partitions on a line with unknown bytes, answered out of commit order
    fresh(1);
    part_reg(0, 'h00, 32'h03);
    settle();
    x = line_in(0, s);
    m.make_unknown(x, 64'h3);
    first = issue_read(x, 0);
    post_commit(MSRC_READ, MOUT_ALLOC, x, 0, 0);
    post_mem(EV_MEM_AR, x);
    post_mem(EV_MEM_R, x, R_OKAY);
    cyc += 3;
    fill_written(x, 0);
    d = random_line();
    d[7:0] = 8'h92;
    void'(issue_write(x, d, 64'h1, 0));
    post_commit(MSRC_WRITE, MOUT_HIT, x, 0, 0);
    second = issue_read(x, 1);
    post_commit(MSRC_READ, MOUT_HIT, x, 1, 0);
    third = issue_read(x, 1);
    post_commit(MSRC_READ, MOUT_HIT, x, 1, 0);
    v = fl_mem_init_line(x);
    v[7:0] = 8'h92;
    check(m.check_read(0, x, second, 0, v, R_OKAY, msg), {"pairing: read after the write rejected: ", msg});
    check(m.errors() == 0, $sformatf("pairing: %0d model errors after the read swap", m.errors()));

    // the older read of partition 0 may return any byte 0, a read of partition 1 after the write may not
    v[7:0] = 8'h87;
    e0 = m.errors();
    check(!m.check_read(0, x, third, 0, v, R_OKAY, msg), "pairing: read after the write took the older read's value");
    check(m.errors() == e0 + 1, $sformatf("pairing: %0d model errors on the planted read", m.errors() - e0));
    check(m.check_read(0, x, first, 0, v, R_OKAY, msg), {"pairing: read before the write rejected: ", msg});
    check(m.errors() == e0 + 1, $sformatf("pairing: %0d model errors at the end", m.errors() - e0));
  endtask

  initial begin
    t_srrip();
    t_retain();
    t_throttle();
    t_accuracy();
    t_busy(`FL_BUILD);
    t_busy_wbb(`FL_BUILD, 0);
    t_busy_wbb(`FL_BUILD, 1);
    t_data();
    t_lost_and_maint();
    t_mem_writes();
    t_errors();
    t_stat_clear();
    t_noalloc_prefetch();
    t_interval_lowered();
    t_restart_closes();
    t_register_mix();
    t_scrub();
    t_rstate(0);
    t_rstate(1);
    t_takeover();
    t_pairing();
    $display("%0d checks, %0d failed", checks, fails);
    if (fails == 0) $display("TEST PASSED");
    else begin
      $display("TEST FAILED");
      $fatal(1, "model self-test failed");
    end
    $finish;
  end
endmodule
