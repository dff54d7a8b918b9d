  // back-to-back pairs checked, by kind
  int pairs_checked[string];

  function fl_apb_op write_op(bit [15:0] addr, bit [31:0] data, bit [3:0] strb = 4'hF);
    fl_apb_op op = new(1'b1, addr, data, strb);
    return op;
  endfunction

  function fl_apb_op read_op(bit [15:0] addr);
    fl_apb_op op = new(1'b0, addr);
    return op;
  endfunction

  function void value_expect(fl_apb_op op, bit [31:0] want, bit [31:0] care, bit want_err, string what);
    if (op.err !== want_err)
      env.error($sformatf("%s (0x%04h) answered PSLVERR %0b, expected %0b", what, op.addr, op.err, want_err));
    else if (!op.write && ((op.rdata ^ want) & care) != 0)
      env.error($sformatf("%s (0x%04h) reads 0x%08h, expected 0x%08h in the bits 0x%08h", what, op.addr, op.rdata,
                          want, care));
  endfunction

  // a transfer that must have been set up in the cycle after the access cycle before it
  function void pair_expect(fl_apb_op op, bit [31:0] want, bit [31:0] care, bit want_err, string kind,
                            string what);
    if (!op.follows) begin
      env.error($sformatf("%s: transfer to 0x%04h at cycle %0d did not follow an access cycle", what, op.addr,
                          op.setup_cycle));
      return;
    end
    value_expect(op, want, care, want_err, what);
    if (pairs_checked.exists(kind)) pairs_checked[kind]++;
    else pairs_checked[kind] = 1;
  endfunction

  // PQ_POP of the k-th queued line, 0 past the end
  function bit [31:0] pop_value(la_t queued[$], int k);
    if (k >= queued.size()) return 0;
    return (32'(addr_t'(queued[k]) << 6) & 32'hFFFF_FFC0) | 32'h1;
  endfunction

  function bit [31:0] head_value(la_t queued[$], int k);
    if (k >= queued.size()) return 0;
    return {1'b1, 15'h0, 16'(addr_t'(queued[k]) >> 26)};
  endfunction

  // RW registers: a full write, every strobe pattern over random data, then the reset value, each write read
  // back at once
  task pairs_rw(int part);
    collect_rw();
    foreach (rw_addr[i]) begin
      fl_apb_op ops[$];
      bit [31:0] want[$];
      bit [31:0] held = rw_value(i) & rw_mask[i];
      bit [15:0] a = rw_addr[i];
      if (a >= PART_BASE && a < SLICE_BASE && (a - PART_BASE) / PART_STRIDE != part) continue;
      ops.push_back(write_op(a, held));
      ops.push_back(read_op(a));
      want.push_back(held);
      for (int strobe = 0; strobe < 16; strobe++) begin
        bit [31:0] value = rw_value(i);
        bit [31:0] lanes = lane_mask(4'(strobe));
        held = ((value & lanes) | (held & ~lanes)) & rw_mask[i];
        ops.push_back(write_op(a, value, 4'(strobe)));
        ops.push_back(read_op(a));
        want.push_back(held);
      end
      ops.push_back(write_op(a, rw_reset[i]));
      ops.push_back(read_op(a));
      want.push_back(rw_reset[i]);
      env.apb.chain(ops);
      foreach (want[k]) begin
        value_expect(ops[2*k], 0, 0, 0, $sformatf("%s write %0d", rw_name[i], k));
        pair_expect(ops[2*k+1], want[k], '1, 0, "RW",
                    $sformatf("%s after a write with strobes 0x%0h", rw_name[i], ops[2*k].strb));
      end
    end
  endtask

  // the earlier operation of slice s ends with its write-back answered SLVERR
  task pairs_maint(int s);
    addr_t failing = cfg.rand_line(s);
    addr_t dirty;
    bit [31:0] status;
    bit [31:0] refused;
    bit [31:0] started;
    bit [3:0] reserved[] = '{4'h0, 4'h4, 4'hC};
    fl_apb_op ops[$];
    fl_burst w;
    longint t0;

    do dirty = cfg.rand_line(s); while (dirty == failing);
    w = env.write(failing, 0, 6, INCR, rand_id(), 0);
    env.wait_done(w);
    env.mem[s].wr_err[failing >> 6] = SLVERR;
    env.maint(MOP_CINV_RANGE, 0, 0, 0, failing, 64);
    env.mem[s].wr_err.delete(failing >> 6);
    env.apb.rd(REG_MAINT_STATUS, status);
    if (status != 32'h3)
      env.error($sformatf("slice %0d: MAINT_STATUS reads 0x%08h after a write-back answered SLVERR, so WB_ERR was not 1 before the next command",
                          s, status));

    // a reserved OP is refused and clears nothing
    refused = {4'h0, 12'($urandom), 4'h0, 4'($urandom), 4'($urandom), reserved[$urandom_range(2)]};
    ops.push_back(write_op(REG_MAINT_CMD, refused));
    ops.push_back(read_op(REG_MAINT_STATUS));
    ops.push_back(read_op(REG_MAINT_CMD));
    env.apb.chain(ops);
    value_expect(ops[0], 0, 0, 1, "MAINT_CMD of a reserved OP");
    pair_expect(ops[1], 32'h3, '1, 0, "MAINT", "MAINT_STATUS after a refused MAINT_CMD");
    pair_expect(ops[2], refused, '1, 0, "MAINT", "MAINT_CMD after a refused write");

    // The clean waits for a memory B 100 cycles away, so DONE and WB_ERR must read 0 in every read of this
    // chain.
    w = env.write(dirty, 0, 6, INCR, rand_id(), 0);
    env.wait_done(w);
    started = {4'h0, 12'($urandom), 4'h0, 4'($urandom), 4'($urandom), MOP_CLEAN_RANGE};
    refused = {4'h0, 12'($urandom), 4'h0, 4'($urandom), 4'($urandom), MOP_FLUSH_ALL};
    ops.delete();
    ops.push_back(write_op(REG_MAINT_ADDR_LO, 32'(dirty) & 32'hFFFF_FFC0));
    ops.push_back(write_op(REG_MAINT_ADDR_HI, 32'(dirty >> 32)));
    ops.push_back(write_op(REG_MAINT_SIZE, 64));
    ops.push_back(write_op(REG_MAINT_CMD, started));
    ops.push_back(read_op(REG_MAINT_STATUS));
    ops.push_back(read_op(REG_MAINT_STATUS));
    ops.push_back(write_op(REG_MAINT_CMD, refused));
    ops.push_back(read_op(REG_MAINT_STATUS));
    ops.push_back(read_op(REG_MAINT_CMD));
    env.apb.chain(ops);
    for (int k = 0; k < 4; k++) value_expect(ops[k], 0, 0, 0, "MAINT_CMD of a clean by range and its arguments");
    pair_expect(ops[4], 32'h0, '1, 0, "MAINT", "MAINT_STATUS right after an accepted MAINT_CMD");
    pair_expect(ops[5], 32'h0, '1, 0, "MAINT", "MAINT_STATUS read again");
    value_expect(ops[6], 0, 0, 1, "MAINT_CMD while DONE is 0");
    pair_expect(ops[7], 32'h0, '1, 0, "MAINT", "MAINT_STATUS after a MAINT_CMD refused while DONE is 0");
    pair_expect(ops[8], refused, '1, 0, "MAINT", "MAINT_CMD after a write refused while DONE is 0");

    t0 = cycle;
    do env.apb.rd(REG_MAINT_STATUS, status); while (status[0] !== 1'b1 && cycle - t0 < 20000);
    if (status != 32'h1)
      env.error($sformatf("slice %0d: MAINT_STATUS reads 0x%08h at the end of a clean with a good write-back", s,
                          status));
  endtask

  // INT_STATUS as the model predicts it, with the bits it cannot tell left out of care
  function void int_status_model(output bit [31:0] want, output bit [31:0] care);
    want = 0;
    care = 32'hFFFF_FF80;
    for (int b = 0; b < 7; b++) begin
      bit known;
      want[b] = env.model.int_expected(b, known);
      care[b] = known;
    end
  endfunction

  // W1C of the given bits: first without lane 0, then bit by bit, each write read back at once
  task pairs_int_status(bit [6:0] set_bits, string when);
    bit [31:0] want;
    bit [31:0] care;
    bit [3:0] strobes[$];
    bit [31:0] values[$];
    env.tick(2 * LOG_SKEW);
    int_status_model(want, care);
    if ((want[6:0] & care[6:0] & set_bits) != set_bits)
      env.error($sformatf("%s: the model does not hold INT_STATUS bits 0x%02h set (0x%02h, known 0x%02h)", when,
                          set_bits, want[6:0], care[6:0]));
    strobes.push_back(4'hE);
    values.push_back(32'h7F);
    for (int b = 0; b < 7; b++)
      if (set_bits[b]) begin
        strobes.push_back(4'(1 | ($urandom_range(7) << 1)));
        values.push_back(32'(1 << b) | ($urandom & 32'hFFFF_FF80));
      end
    strobes.push_back(4'hF);
    values.push_back(32'h7F);
    foreach (values[k]) begin
      fl_apb_op ops[$];
      ops.push_back(write_op(REG_INT_STATUS, values[k], strobes[k]));
      ops.push_back(read_op(REG_INT_STATUS));
      env.apb.chain(ops);
      int_status_model(want, care);
      pair_expect(ops[1], want, care, 0, "W1C",
                  $sformatf("INT_STATUS %s after a W1C of 0x%02h with strobes 0x%0h", when, values[k][6:0], strobes[k]));
    end
  endtask

  // a poisoned dirty line of slice s written back by a clean, so its address is pushed
  task poison_push(int s, addr_t a);
    fl_burst w = full_write(a, rand_id(), 0);
    env.wait_done(w);
    inject_data(s, a >> 6, $urandom_range(7), 2);
    env.maint(MOP_CLEAN_RANGE, 0, 0, 0, a, 64);
  endtask

  function bit [31:0] pq_status_model(int s);
    return {23'h0, env.model.pq_over[s], 4'h0, 4'(env.model.pq[s].size())};
  endfunction

  task pairs_queue(int s);
    bit ok;
    addr_t used[$];
    la_t queued[$];
    la_t popped[$];
    bit [31:0] v;
    fl_apb_op ops[$];
    string n = $sformatf("slice %0d ", s);
    need_injector(ok);
    if (!ok) return;

    // nine pushes into eight entries, each line in a region of its own so that PQ_HEAD_HI differs
    for (int k = 0; k <= PQ_DEPTH; k++) begin
      addr_t a;
      do a = cfg.rand_line(s, k + 1); while (a inside {used});
      used.push_back(a);
      poison_push(s, a);
    end
    env.tick(2 * LOG_SKEW);
    if (env.model.pq[s].size() != PQ_DEPTH || !env.model.pq_over[s])
      env.error($sformatf("%squeue holds %0d entries in the model, overflow %0b, after %0d pushes", n,
                          env.model.pq[s].size(), env.model.pq_over[s], PQ_DEPTH + 1));

    // OVERFLOW is kept by a write without lane 1 and cleared by one with it
    ops.delete();
    ops.push_back(write_op(slice_reg(s, SREG_PQ_STATUS), 32'h100, 4'hD));
    ops.push_back(read_op(slice_reg(s, SREG_PQ_STATUS)));
    env.apb.chain(ops);
    pair_expect(ops[1], pq_status_model(s), '1, 0, "W1C", {n, "PQ_STATUS after a W1C without lane 1"});
    ops.delete();
    ops.push_back(write_op(slice_reg(s, SREG_PQ_STATUS), 32'hFFFF_FFFF, 4'h2));
    ops.push_back(read_op(slice_reg(s, SREG_PQ_STATUS)));
    env.apb.chain(ops);
    pair_expect(ops[1], pq_status_model(s), '1, 0, "W1C", {n, "PQ_STATUS after clearing OVERFLOW"});
    if (env.model.pq_over[s]) env.error({n, "the model still holds PQ_STATUS.OVERFLOW after its W1C"});

    // ERR_INFO holds VALID and OVERFLOW from the pushes
    env.apb.rd(slice_reg(s, SREG_ERR_INFO), v);
    if (v[1:0] != 2'b11) env.error($sformatf("%sERR_INFO reads 0x%08h before its W1C, VALID and OVERFLOW expected", n, v));
    ops.delete();
    ops.push_back(write_op(slice_reg(s, SREG_ERR_INFO), 32'h3));
    ops.push_back(read_op(slice_reg(s, SREG_ERR_INFO)));
    ops.push_back(read_op(slice_reg(s, SREG_ERR_COUNT)));
    ops.push_back(read_op(slice_reg(s, SREG_ERR_ADDR_LO)));
    ops.push_back(read_op(slice_reg(s, SREG_ERR_ADDR_HI)));
    ops.push_back(read_op(slice_reg(s, SREG_PQ_STATUS)));
    env.apb.chain(ops);
    pair_expect(ops[1], 0, 32'h3, 0, "W1C", {n, "ERR_INFO after clearing VALID and OVERFLOW"});
    env.model.check_slice_errors(s, ops[2].rdata, ops[1].rdata, ops[3].rdata, ops[4].rdata, ops[5].rdata,
                                 "after the ERR_INFO clear");

    // PQ_HEAD_HI then PQ_POP for each entry, and the empty queue after them
    queued = env.model.pq[s];
    ops.delete();
    for (int k = 0; k <= PQ_DEPTH; k++) begin
      ops.push_back(read_op(slice_reg(s, SREG_PQ_HEAD_HI)));
      ops.push_back(read_op(slice_reg(s, SREG_PQ_POP)));
    end
    ops.push_back(read_op(slice_reg(s, SREG_PQ_STATUS)));
    env.apb.chain(ops);
    value_expect(ops[0], head_value(queued, 0), '1, 0, {n, "PQ_HEAD_HI of the full queue"});
    for (int k = 0; k <= PQ_DEPTH; k++) begin
      if (k > 0)
        pair_expect(ops[2*k], head_value(queued, k), '1, 0, "PQ", $sformatf("%sPQ_HEAD_HI right after pop %0d", n, k));
      pair_expect(ops[2*k+1], pop_value(queued, k), '1, 0, "PQ", $sformatf("%sPQ_POP %0d right after PQ_HEAD_HI", n, k));
      if (ops[2*k+1].rdata[0]) popped.push_back(la_t'({ops[2*k].rdata[15:0], ops[2*k+1].rdata[31:6]}));
    end
    pair_expect(ops[$], 0, '1, 0, "PQ", {n, "PQ_STATUS after the last pop"});
    env.model.check_popped(s, popped, "after PQ_HEAD_HI and PQ_POP read back to back");

    // two pops in a row
    for (int k = 0; k < 2; k++) begin
      addr_t a;
      do a = cfg.rand_line(s, PQ_DEPTH + 2 + k); while (a inside {used});
      used.push_back(a);
      poison_push(s, a);
    end
    env.tick(2 * LOG_SKEW);
    queued = env.model.pq[s];
    if (queued.size() != 2) env.error($sformatf("%squeue holds %0d entries in the model after two pushes", n, queued.size()));
    ops.delete();
    for (int k = 0; k < 3; k++) ops.push_back(read_op(slice_reg(s, SREG_PQ_POP)));
    ops.push_back(read_op(slice_reg(s, SREG_PQ_HEAD_HI)));
    env.apb.chain(ops);
    value_expect(ops[0], pop_value(queued, 0), '1, 0, {n, "first PQ_POP"});
    for (int k = 1; k < 3; k++)
      pair_expect(ops[k], pop_value(queued, k), '1, 0, "PQ", $sformatf("%sPQ_POP %0d right after PQ_POP", n, k));
    pair_expect(ops[3], 0, '1, 0, "PQ", {n, "PQ_HEAD_HI right after popping the empty queue"});
    // each pop was compared with the model's queue in order, so that queue is taken out as it stands
    env.model.check_popped(s, queued, "after PQ_POP read back to back");
  endtask

  // seeds with mixed strobes and zero fields; no commit runs, so the LFSRs never step here
  task pairs_lfsr();
    bit [31:0] seeds = 32'h1D2B_ACE1;
    bit [31:0] values[$];
    bit [3:0] strobes[$];
    env.wait_commits_quiet();
    values = '{$urandom, {16'($urandom), 16'h0}, {16'h0, 16'($urandom)}, 32'h0, $urandom, $urandom, 32'h1D2B_ACE1};
    strobes = '{4'hF, 4'hF, 4'hF, 4'hF, 4'h3, 4'hC, 4'hF};
    for (int s = 0; s < cfg.slices; s++)
      foreach (values[k]) begin
        fl_apb_op ops[$];
        bit [31:0] state;
        bit [31:0] value = (k == values.size() - 1) ? values[k] : values[k] ^ 32'(s);
        seeds = (value & lane_mask(strobes[k])) | (seeds & ~lane_mask(strobes[k]));
        state = seeds;
        if (state[15:0] == 0) state[15:0] = 16'h1;
        if (state[31:16] == 0) state[31:16] = 16'h1;
        ops.push_back(write_op(REG_LFSR_SEED, value, strobes[k]));
        ops.push_back(read_op(slice_reg(s, SREG_LFSR_STATE)));
        ops.push_back(read_op(slice_reg(s, SREG_LFSR_STATE)));
        ops.push_back(read_op(REG_LFSR_SEED));
        env.apb.chain(ops);
        pair_expect(ops[1], state, '1, 0, "LFSR",
                    $sformatf("slice %0d LFSR_STATE right after LFSR_SEED 0x%08h with strobes 0x%0h", s, value,
                              strobes[k]));
        pair_expect(ops[2], state, '1, 0, "read after read", $sformatf("slice %0d LFSR_STATE read again", s));
        pair_expect(ops[3], seeds, '1, 0, "read after read", "LFSR_SEED after LFSR_STATE");
      end
  endtask

  // counters read twice, and unmapped reads among mapped ones
  task pairs_reads();
    bit hits_seen = 0;
    for (int s = 0; s < cfg.slices; s++) begin
      addr_t a = cfg.rand_line(s);
      fl_burst w = full_write(a, rand_id(), 0);
      env.wait_done(w);
      repeat (2) begin
        fl_burst r = env.read(a, 0, 6, INCR, rand_id(), 0);
        r.expect_resp = OKAY;
        env.wait_done(r);
      end
    end
    env.wait_commits_quiet();
    env.tick(28 * cfg.parts + 16);
    for (int s = 0; s < cfg.slices; s++) begin
      bit [15:0] offsets[] = '{CNT_HIT, CNT_HIT, CNT_MISS, CNT_MISS, CNT_OCCUPANCY, CNT_OCCUPANCY};
      string names[] = '{"HIT", "HIT again", "MISS", "MISS again", "OCCUPANCY", "OCCUPANCY again"};
      fl_apb_op ops[$];
      foreach (offsets[i]) ops.push_back(read_op(cnt_reg(s, 0, offsets[i])));
      env.apb.chain(ops);
      foreach (offsets[i]) begin
        longint lo;
        longint hi;
        longint lo2;
        longint hi2;
        bit known;
        string what = $sformatf("slice %0d partition 0 %s", s, names[i]);
        env.model.reg_range(s, 0, offsets[i], lo, hi, lo2, hi2, known);
        if (!known || lo != hi) begin
          env.error($sformatf("%s: the model gives no exact count (%0d to %0d)", what, lo, hi));
          continue;
        end
        if (offsets[i] == CNT_HIT && lo > 0) hits_seen = 1;
        if (i == 0) value_expect(ops[i], 32'(lo), '1, 0, what);
        else pair_expect(ops[i], 32'(lo), '1, 0, "read after read", what);
        if (i % 2 == 1 && ops[i].rdata != ops[i-1].rdata)
          env.error($sformatf("%s reads 0x%08h, the read before it 0x%08h", what, ops[i].rdata, ops[i-1].rdata));
      end
    end
    if (!hits_seen) env.error("no HIT counter was above 0, so no count was read twice");

    // unmapped addresses between mapped ones, and an unmapped write before a read
    begin
      fl_apb_op ops[$];
      bit [31:0] want[$];
      bit unmapped[$];
      bit [15:0] addrs[$];
      addrs = '{16'h0FF0, part_reg(cfg.parts, PREG_WAYS), REG_ID, slice_reg(0, 16'h004), REG_BUILD0,
                cnt_reg(0, cfg.parts, CNT_HIT), part_reg(0, 16'h24), REG_ID};
      want = '{0, 0, cfg.id_value, 0, cfg.build_regs[0], 0, 0, cfg.id_value};
      unmapped = '{1, 1, 0, 1, 0, 1, 1, 0};
      if (cfg.slices < 8) begin
        addrs.push_back(slice_reg(cfg.slices, SREG_STATUS));
        want.push_back(0);
        unmapped.push_back(1);
      end
      foreach (addrs[i]) ops.push_back(read_op(addrs[i]));
      ops.push_back(write_op(16'h0FF0, 32'hFFFF_FFFF));
      ops.push_back(read_op(16'h0FF0));
      ops.push_back(write_op(slice_reg(0, 16'h004), 32'hFFFF_FFFF));
      ops.push_back(read_op(REG_BUILD0));
      env.apb.chain(ops);
      if (ops[0].err !== 1'b1 || ops[0].rdata != 0)
        env.error($sformatf("unmapped 0x0FF0 read 0x%08h with PSLVERR %0b", ops[0].rdata, ops[0].err));
      for (int i = 1; i < addrs.size(); i++)
        pair_expect(ops[i], want[i], '1, unmapped[i], "unmapped",
                    $sformatf("read of %s 0x%04h after %s", unmapped[i] ? "unmapped" : "mapped", addrs[i],
                              unmapped[i-1] ? "an unmapped read" : "a mapped read"));
      pair_expect(ops[addrs.size()], 0, 0, 1, "unmapped", "write of unmapped 0x0FF0");
      pair_expect(ops[addrs.size()+1], 0, '1, 1, "unmapped", "read of unmapped 0x0FF0 after a write to it");
      pair_expect(ops[addrs.size()+2], 0, 0, 1, "unmapped", "write of unmapped slice offset 0x004");
      pair_expect(ops[addrs.size()+3], cfg.build_regs[0], '1, 0, "unmapped", "BUILD0 after an unmapped write");
    end
  endtask

  task t_registers_back_to_back();
    int part = $urandom_range(cfg.parts - 1);
    int total = 0;
    int minimum = 0;
    string counts = "";
    // pairs issued of each kind
    int need[string];
    need["RW"] = 16 * 18;
    need["MAINT"] = 6 * cfg.slices;
    need["W1C"] = 7 * cfg.slices + 5;
    need["PQ"] = 21 * cfg.slices;
    need["LFSR"] = 7 * cfg.slices;
    need["read after read"] = 19 * cfg.slices;
    need["unmapped"] = (cfg.slices < 8) ? 12 : 11;

    env.set_memory(100, 100, 100);
    pairs_rw(part);
    all_pf_fixed(0);
    settle();
    for (int s = 0; s < cfg.slices; s++) begin
      pairs_maint(s);
      pairs_int_status(7'h28, $sformatf("after the failed write-back of slice %0d", s));
    end
    for (int s = 0; s < cfg.slices; s++) pairs_queue(s);
    pairs_int_status(7'h32, "after the poisoned write-backs");
    pairs_lfsr();
    pairs_reads();

    foreach (need[kind]) begin
      int seen = pairs_checked.exists(kind) ? pairs_checked[kind] : 0;
      total += seen;
      minimum += need[kind];
      counts = {counts, $sformatf(", %s %0d of %0d", kind, seen, need[kind])};
      if (seen < need[kind]) env.error($sformatf("%0d back-to-back %s pairs checked, at least %0d needed", seen, kind,
                                                 need[kind]));
    end
    env.note($sformatf("registers_back_to_back: %0d back-to-back pairs checked, minimum %0d%s; %0d transfers set up right after an access cycle",
                       total, minimum, counts, env.apb.back_to_back));
    if (env.apb.back_to_back < total)
      env.error($sformatf("the port showed %0d back-to-back transfers, fewer than the %0d pairs checked",
                          env.apb.back_to_back, total));
  endtask
