`timescale 1ns / 1ps

module tb_wbb;
  parameter integer BUILD = 1;

  `include "fl_params.vh"
  `include "fl_defs.vh"

  localparam int LINES_PER_PIPE = 12;
  localparam int RUN_CYCLES = 30000;
  localparam int WATCHDOG = 4000;

  logic clk = 1'b0;
  logic rst_n = 1'b0;
  always #1 clk = ~clk;

  logic [PIPES-1:0] tag_blk_valid;
  logic [PIPES*LA_W-1:0] tag_blk_addr;
  logic [PIPES-1:0] tag_blk_mnt;
  logic [PIPES-1:0] wbb_blk_hit;
  logic [PIPES*WBB_W-1:0] wbb_blk_idx;
  logic [PIPES-1:0] wbb_blk_full;
  logic [PIPES-1:0] tag_bcmd_valid;
  logic [PIPES*BCMD_W-1:0] tag_bcmd_op;
  logic [PIPES*WBB_W-1:0] tag_bcmd_idx;
  logic [PIPES*LA_W-1:0] tag_bcmd_addr;
  logic [PIPES*PART_W-1:0] tag_bcmd_part;
  logic [PIPES*MSHR_W-1:0] tag_bcmd_mshr;
  logic [PIPES*DATA_W-1:0] tag_bcmd_data;
  logic [PIPES*STRB_W-1:0] tag_bcmd_strb;
  logic [PIPES-1:0] tag_bcmd_mnt;
  logic [PIPES-1:0] tag_bcmd_fire;
  logic [PIPES*NAK_W-1:0] wbb_bcmd_nak;
  logic [PIPES*WBB_W-1:0] wbb_bcmd_alloc_idx;
  logic [PARTS*2-1:0] qos_wb_room;
  logic dat_vic_valid;
  logic [WBB_W-1:0] dat_vic_wbb;
  logic [DATA_W-1:0] dat_vic_data;
  logic [ECC_WORDS-1:0] dat_vic_poison;
  logic wbb_fwd_valid;
  logic [MSHR_W-1:0] wbb_fwd_mshr;
  logic [DATA_W-1:0] wbb_fwd_data;
  logic [ECC_WORDS-1:0] wbb_fwd_poison;
  logic wbb_mwr_valid;
  logic mem_mwr_ready;
  logic [LA_W-1:0] wbb_mwr_addr;
  logic [DATA_W-1:0] wbb_mwr_data;
  logic [STRB_W-1:0] wbb_mwr_strb;
  logic [PART_W-1:0] wbb_mwr_part;
  logic wbb_mwr_urgent;
  logic wbb_mwr_charged;
  logic wbb_mwr_snap;
  logic [WBB_CNT_W-1:0] wbb_count;
  logic mnt_drain;
  logic mnt_snap;
  logic mnt_hold;
  logic wbb_snap_busy;
  logic wbb_free_evt;
  logic [PIPES-1:0] wbb_wb_inc;
  logic [PIPES*PART_W-1:0] wbb_wb_inc_part;
  logic [PIPES-1:0] wbb_wb_dec;
  logic [PIPES*PART_W-1:0] wbb_wb_dec_part;
  logic wbb_perr_valid;
  logic [LA_W-1:0] wbb_perr_addr;

  logic [PIPES-1:0] fire_en;
  always_comb begin
    for (int p = 0; p < PIPES; p++) begin
      tag_bcmd_fire[p] = tag_bcmd_valid[p] && fire_en[p] && wbb_bcmd_nak[p*NAK_W+:NAK_W] == NAK_NONE;
    end
  end

  fl_wbb #(
      .BUILD(BUILD)
  ) dut (
      .clk(clk),
      .rst_n(rst_n),
      .tag_blk_valid(tag_blk_valid),
      .tag_blk_addr(tag_blk_addr),
      .tag_blk_mnt(tag_blk_mnt),
      .wbb_blk_hit(wbb_blk_hit),
      .wbb_blk_idx(wbb_blk_idx),
      .wbb_blk_full(wbb_blk_full),
      .tag_bcmd_valid(tag_bcmd_valid),
      .tag_bcmd_op(tag_bcmd_op),
      .tag_bcmd_idx(tag_bcmd_idx),
      .tag_bcmd_addr(tag_bcmd_addr),
      .tag_bcmd_part(tag_bcmd_part),
      .tag_bcmd_mshr(tag_bcmd_mshr),
      .tag_bcmd_data(tag_bcmd_data),
      .tag_bcmd_strb(tag_bcmd_strb),
      .tag_bcmd_mnt(tag_bcmd_mnt),
      .tag_bcmd_fire(tag_bcmd_fire),
      .wbb_bcmd_nak(wbb_bcmd_nak),
      .wbb_bcmd_alloc_idx(wbb_bcmd_alloc_idx),
      .qos_wb_room(qos_wb_room),
      .dat_vic_valid(dat_vic_valid),
      .dat_vic_wbb(dat_vic_wbb),
      .dat_vic_data(dat_vic_data),
      .dat_vic_poison(dat_vic_poison),
      .wbb_fwd_valid(wbb_fwd_valid),
      .wbb_fwd_mshr(wbb_fwd_mshr),
      .wbb_fwd_data(wbb_fwd_data),
      .wbb_fwd_poison(wbb_fwd_poison),
      .wbb_mwr_valid(wbb_mwr_valid),
      .mem_mwr_ready(mem_mwr_ready),
      .wbb_mwr_addr(wbb_mwr_addr),
      .wbb_mwr_data(wbb_mwr_data),
      .wbb_mwr_strb(wbb_mwr_strb),
      .wbb_mwr_part(wbb_mwr_part),
      .wbb_mwr_urgent(wbb_mwr_urgent),
      .wbb_mwr_charged(wbb_mwr_charged),
      .wbb_mwr_snap(wbb_mwr_snap),
      .wbb_count(wbb_count),
      .mnt_drain(mnt_drain),
      .mnt_snap(mnt_snap),
      .mnt_hold(mnt_hold),
      .wbb_snap_busy(wbb_snap_busy),
      .wbb_free_evt(wbb_free_evt),
      .wbb_wb_inc(wbb_wb_inc),
      .wbb_wb_inc_part(wbb_wb_inc_part),
      .wbb_wb_dec(wbb_wb_dec),
      .wbb_wb_dec_part(wbb_wb_dec_part),
      .wbb_perr_valid(wbb_perr_valid),
      .wbb_perr_addr(wbb_perr_addr)
  );

  int cycle;
  int errors;
  int seed;

  function automatic void fail(string msg);
    $error("cycle %0d: %s", cycle, msg);
    errors++;
  endfunction

  function automatic logic [DATA_W-1:0] rand_line();
    logic [DATA_W-1:0] d;
    for (int i = 0; i < DATA_W / 32; i++) d[i*32+:32] = $urandom;
    return d;
  endfunction

  logic [LA_W-1:0] lines[PIPES][LINES_PER_PIPE];

  // reference entries, indexed by the slot the buffer gave
  typedef struct {
    bit occ;
    bit live;
    bit full;
    bit dat;
    bit urg;
    int grace;
    bit fwd;
    bit hold;
    bit chg;
    bit snap;
    int mshr;
    logic [LA_W-1:0] line;
    int part;
    longint age;
    logic [DATA_W-1:0] data;
    logic [STRB_W-1:0] strb;
    logic [ECC_WORDS-1:0] poison;
  } ent_t;
  ent_t ents[WBBS];
  bit grace_busy[WBBS];
  bit hold_new[WBBS];
  bit urg_before[WBBS];
  // the free event leaves a flop, so it shows the frees of the cycle before
  bit free_due;
  longint age_next;

  // write-back quota per partition, charged from push to memory acceptance plus a delay for B
  int charged[PARTS];
  int wb_max[PARTS];
  int b_due[$];
  int b_part[$];

  typedef struct {
    int idx;
    int due;
    logic [DATA_W-1:0] data;
    logic [ECC_WORDS-1:0] poison;
  } vic_t;
  vic_t vic_q[$];

  int stat_push;
  int stat_partial;
  int stat_take;
  int stat_copy;
  int stat_drop;
  int stat_sent;
  int stat_urgent_sent;
  int stat_pend_wait;
  int stat_pick_cancel;
  int stat_fwd;
  int stat_perr;
  int stat_nak[4];
  int stat_both;
  int stat_mnt_push;
  int stat_mnt_free;
  int stat_held_nak;
  int stat_hold_all_nak;
  int stat_held_copy;
  int stat_held_sent;
  int stat_snap;
  int stat_snap_sent;
  bit generate_on;
  bit directed_on;
  int rdy_pct;
  int last_progress;

  // The partition controls count a charge or release one cycle after the command, so the room
  // they send leaves out the commands of the cycle before.
  int inc_lag[PARTS];
  int dec_lag[PARTS];
  int pend[PARTS];
  bit exp_inc[PIPES];
  bit exp_dec[PIPES];
  int exp_inc_part[PIPES];
  int exp_dec_part[PIPES];
  bit exp_urgent;

  function automatic int room_of(int part);
    int r = wb_max[part] - (charged[part] - inc_lag[part] + dec_lag[part]);
    return (r > 2) ? 2 : (r < 0) ? 0 : r;
  endfunction

  function automatic int live_of(logic [LA_W-1:0] line);
    for (int e = 0; e < WBBS; e++) if (ents[e].live && ents[e].line == line) return e;
    return -1;
  endfunction

  function automatic int occ_count();
    int n = 0;
    for (int e = 0; e < WBBS; e++) n += ents[e].occ;
    return n;
  endfunction

  // the slot the buffer should offer next, from the state before an edge
  function automatic int expected_pick(int staged, bit [WBBS-1:0] skip);
    int best = -1;
    bit any_urg = 0;
    for (int e = 0; e < WBBS; e++) begin
      if (ents[e].live && ents[e].dat && !ents[e].fwd && e != staged && !skip[e] && (ents[e].urg || mnt_drain))
        any_urg = 1;
    end
    for (int e = 0; e < WBBS; e++) begin
      if (!(ents[e].live && ents[e].dat && !ents[e].fwd && e != staged && !skip[e])) continue;
      if (any_urg && !(ents[e].urg || mnt_drain)) continue;
      if (best < 0 || ents[e].age < ents[best].age) best = e;
    end
    return best;
  endfunction

  // lookup expectations
  bit exp_lk_valid[PIPES];
  int exp_lk_entry[PIPES];
  bit exp_lk_mnt[PIPES];
  int staged;
  int exp_pick;
  int next_pick;
  int hold[PIPES];
  int mshr_next;
  bit offer_prev;
  bit offer_taken_prev;
  bit perr_due;
  logic [LA_W-1:0] perr_line;
  bit cmd_fired[PIPES];
  logic [NAK_W-1:0] cmd_nak[PIPES];

  always @(posedge clk) begin
    if (rst_n) begin
      cycle++;

      // registered events and urgency of the cycle before
      for (int p = 0; p < PIPES; p++) begin
        if (wbb_wb_inc[p] != exp_inc[p]) fail("write-back charge event");
        if (exp_inc[p] && wbb_wb_inc_part[p*PART_W+:PART_W] != exp_inc_part[p]) fail("charge partition");
        if (wbb_wb_dec[p] != exp_dec[p]) fail("write-back release event");
        if (exp_dec[p] && wbb_wb_dec_part[p*PART_W+:PART_W] != exp_dec_part[p]) fail("release partition");
        exp_inc[p] = 0;
        exp_dec[p] = 0;
      end
      if (exp_urgent && !wbb_mwr_urgent) fail("urgent entry offered as not urgent");
      exp_urgent = 0;
      for (int q = 0; q < PARTS; q++) begin
        pend[q] = inc_lag[q];
        inc_lag[q] = 0;
        dec_lag[q] = 0;
      end

      // lookup answers for last cycle's lookups
      for (int p = 0; p < PIPES; p++) begin
        if (exp_lk_valid[p]) begin
          if (wbb_blk_hit[p] != (exp_lk_entry[p] >= 0))
            fail($sformatf("pipe %0d lookup hit %b", p, wbb_blk_hit[p]));
          else if (wbb_blk_hit[p] && (wbb_blk_idx[p*WBB_W+:WBB_W] != exp_lk_entry[p] ||
                   wbb_blk_full[p] != ents[exp_lk_entry[p]].full))
            fail($sformatf("pipe %0d lookup idx or full", p));
        end
        exp_lk_valid[p] = tag_blk_valid[p];
        exp_lk_entry[p] = tag_blk_valid[p] ? live_of(tag_blk_addr[p*LA_W+:LA_W]) : -1;
        exp_lk_mnt[p]   = tag_blk_mnt[p];
      end

      // the snapshot: flagged entries still unsent
      begin
        automatic bit busy = 0;
        for (int e = 0; e < WBBS; e++) busy |= ents[e].live && ents[e].snap;
        if (wbb_snap_busy != busy)
          fail($sformatf("snapshot busy %b, model %b", wbb_snap_busy, busy));
      end

      if (wbb_count != occ_count()) fail($sformatf("count %0d, model %0d", wbb_count, occ_count()));
      if (perr_due != wbb_perr_valid || (perr_due && wbb_perr_addr != perr_line))
        fail("poisoned write-back report");
      perr_due = 0;

      // memory write offer
      staged   = -1;
      if (wbb_mwr_valid) begin
        staged = live_of(wbb_mwr_addr);
        if (staged < 0 || !ents[staged].dat || ents[staged].fwd)
          fail("write offered for no sendable entry");
        else begin
          if ((!offer_prev || offer_taken_prev) && staged != exp_pick)
            fail($sformatf("offered entry %0d, oldest urgent-first is %0d", staged, exp_pick));
          if (wbb_mwr_data !== ents[staged].data || wbb_mwr_strb !== ents[staged].strb ||
              wbb_mwr_part != ents[staged].part)
            fail("write data, strobes or partition");
          exp_urgent = ents[staged].urg || mnt_drain;
          if (wbb_mwr_charged != ents[staged].chg) fail("charge of the offered write");
          if (wbb_mwr_snap != ents[staged].snap) fail("snapshot flag of the offered write");
        end
      end
      // forwards
      if (wbb_fwd_valid) begin
        automatic int found = -1;
        for (int e = 0; e < WBBS; e++) begin
          if (ents[e].fwd && ents[e].dat && ents[e].mshr == wbb_fwd_mshr) found = e;
        end
        if (found < 0) fail("forward for no pending take or copy");
        else begin
          if (wbb_fwd_data !== ents[found].data || wbb_fwd_poison !== ents[found].poison)
            fail("forward data or poison");
          ents[found].fwd = 0;
          stat_fwd++;
        end
      end

      offer_prev = wbb_mwr_valid;
      offer_taken_prev = wbb_mwr_valid && mem_mwr_ready;
      begin
        automatic bit [WBBS-1:0] skip = '0;
        for (int p = 0; p < PIPES; p++) begin
          automatic logic [BCMD_W-1:0] op = tag_bcmd_op[p*BCMD_W+:BCMD_W];
          if (tag_bcmd_fire[p] && (op == BCMD_TAKE || op == BCMD_COPY || op == BCMD_DROP))
            skip[tag_bcmd_idx[p*WBB_W+:WBB_W]] = 1;
        end
        // the buffer picks without this cycle's commands, and offers nothing when one hits the pick
        next_pick = expected_pick(staged, '0);
        if (next_pick >= 0 && skip[next_pick]) begin
          next_pick = -2;
          stat_pick_cancel++;
        end
      end

      // lookups mark partial and offered entries urgent at once, and other full entries seven cycles later
      for (int e = 0; e < WBBS; e++) begin
        urg_before[e] = ents[e].urg;
        if (ents[e].grace != 0) begin
          if (ents[e].grace == 1) ents[e].urg = 1;
          ents[e].grace--;
          grace_busy[e] = 1;
        end else grace_busy[e] = 0;
      end
      // a maintenance lookup holds the entry and makes it urgent at once
      for (int p = 0; p < PIPES; p++) begin
        automatic int e = exp_lk_entry[p];
        if (e >= 0 && exp_lk_mnt[p]) begin
          hold_new[e] = 1;
          ents[e].urg = 1;
        end else if (e >= 0 && (!ents[e].full || e == staged)) ents[e].urg = 1;
        else if (e >= 0 && !grace_busy[e] && !urg_before[e]) ents[e].grace = 7;
      end

      // the snapshot flags the entries unsent before this edge
      if (mnt_snap) begin
        for (int e = 0; e < WBBS; e++) ents[e].snap = ents[e].live;
        stat_snap++;
      end

      // reclaim: a slot frees the cycle after its last use, and a forward is seen a cycle after its read
      for (int e = 0; e < WBBS; e++) begin
        if (ents[e].occ && !ents[e].live && ents[e].dat && !ents[e].fwd) ents[e].occ = 0;
      end

      // memory write taken
      if (wbb_mwr_valid && mem_mwr_ready && staged >= 0) begin
        ents[staged].live = 0;
        b_due.push_back(cycle + $urandom_range(2, 30));
        b_part.push_back(ents[staged].chg ? ents[staged].part : -1);
        if (ents[staged].hold) stat_held_sent++;
        if (ents[staged].snap) stat_snap_sent++;
        if (|ents[staged].poison) begin
          perr_due  = 1;
          perr_line = ents[staged].line;
          stat_perr++;
        end
        stat_sent++;
        if (wbb_mwr_urgent) stat_urgent_sent++;
        last_progress = cycle;
      end

      // victim data
      if (dat_vic_valid) begin
        ents[dat_vic_wbb].dat = 1;
        ents[dat_vic_wbb].data = dat_vic_data;
        ents[dat_vic_wbb].poison = dat_vic_poison;
      end

      // partial data reaches the ram when no victim data takes the port, pipe 0 first
      if (hold[0] >= 0 && !dat_vic_valid) begin
        ents[hold[0]].dat = 1;
        hold[0] = -1;
      end else if (hold[1] >= 0 && !dat_vic_valid) begin
        ents[hold[1]].dat = 1;
        hold[1] = -1;
      end

      // commands
      for (int p = 0; p < PIPES; p++) begin
        automatic logic [NAK_W-1:0] nak = wbb_bcmd_nak[p*NAK_W+:NAK_W];
        automatic logic [BCMD_W-1:0] op = tag_bcmd_op[p*BCMD_W+:BCMD_W];
        automatic int part = tag_bcmd_part[p*PART_W+:PART_W];
        automatic int e = tag_bcmd_idx[p*WBB_W+:WBB_W];
        automatic bit push = op == BCMD_PUSH_VICTIM || op == BCMD_PUSH_PARTIAL;
        automatic bit mnt = tag_bcmd_mnt[p];
        cmd_fired[p] = tag_bcmd_fire[p];
        cmd_nak[p]   = nak;
        if (!tag_bcmd_valid[p]) continue;
        stat_nak[nak]++;
        if (push) begin
          automatic int room = qos_wb_room[part*2+:2];
          if (nak == NAK_PART && (room != 0 || mnt))
            fail($sformatf("pipe %0d NAK_PART with room or for maintenance", p));
          if (nak == NAK_NONE && ((room <= pend[part] && !mnt) || occ_count() == WBBS))
            fail($sformatf("pipe %0d push granted without room", p));
          if (nak == NAK_POOL && room != 0 && room <= pend[part] && !mnt) stat_pend_wait++;
          if (mnt && room == 0 && nak == NAK_NONE) stat_mnt_free++;
          if (nak == NAK_LINE) fail("push answered NAK_LINE");
          if (nak == NAK_PART) begin
            for (int x = 0; x < WBBS; x++)
            if (ents[x].live && ents[x].part == part) ents[x].urg = 1;
          end
        end else begin
          automatic
          bit
          ok = ents[e].live && ents[e].line == tag_bcmd_addr[p*LA_W+:LA_W] && e != staged &&
              !ents[e].fwd && (ents[e].full || op == BCMD_DROP) && (!(ents[e].hold || mnt_hold) || op == BCMD_COPY);
          if (ok != (nak == NAK_NONE))
            fail($sformatf("pipe %0d op %0d on entry %0d answered %0d", p, op, e, nak));
          if (ents[e].live && (ents[e].hold || mnt_hold) && ents[e].line == tag_bcmd_addr[p*LA_W+:LA_W]) begin
            if (op == BCMD_COPY && nak == NAK_NONE) stat_held_copy++;
            if (op != BCMD_COPY && nak == NAK_LINE) stat_held_nak++;
            // a take or drop refused while every entry is held makes the entry urgent
            if (op != BCMD_COPY && mnt_hold) begin
              ents[e].urg = 1;
              if (!ents[e].hold) stat_hold_all_nak++;
            end
          end
        end
      end

      // two pushes granted together must fit both the pool and a shared partition's room
      begin
        automatic bit both = 1;
        for (int p = 0; p < PIPES; p++) begin
          automatic logic [BCMD_W-1:0] op = tag_bcmd_op[p*BCMD_W+:BCMD_W];
          if (!tag_bcmd_valid[p] || cmd_nak[p] != NAK_NONE || !(op == BCMD_PUSH_VICTIM || op == BCMD_PUSH_PARTIAL))
            both = 0;
        end
        if (both) begin
          automatic int part0 = tag_bcmd_part[0+:PART_W];
          automatic int part1 = tag_bcmd_part[PART_W+:PART_W];
          stat_both++;
          if (WBBS - occ_count() < 2) fail("two pushes granted for one free entry");
          if (part0 == part1 && qos_wb_room[part0*2+:2] - pend[part0] <= 1 && tag_bcmd_mnt == '0)
            fail($sformatf("two pushes granted on room for one in partition %0d", part0));
        end
      end

      // apply fired commands, pipe 0 first so it is the older push
      for (int p = 0; p < PIPES; p++) begin
        automatic logic [BCMD_W-1:0] op = tag_bcmd_op[p*BCMD_W+:BCMD_W];
        automatic int e = tag_bcmd_idx[p*WBB_W+:WBB_W];
        exp_inc[p] = tag_bcmd_fire[p] && !tag_bcmd_mnt[p] && (op == BCMD_PUSH_VICTIM || op == BCMD_PUSH_PARTIAL);
        exp_inc_part[p] = tag_bcmd_part[p*PART_W+:PART_W];
        exp_dec[p] = tag_bcmd_fire[p] && (op == BCMD_TAKE || op == BCMD_DROP);
        exp_dec_part[p] = ents[e].part;
        if (!tag_bcmd_fire[p]) continue;
        case (op)
          BCMD_PUSH_VICTIM, BCMD_PUSH_PARTIAL: begin
            automatic int n = wbb_bcmd_alloc_idx[p*WBB_W+:WBB_W];
            if (ents[n].occ) fail($sformatf("push into occupied slot %0d", n));
            ents[n].occ = 1;
            ents[n].live = 1;
            ents[n].full = op == BCMD_PUSH_VICTIM;
            ents[n].dat = 0;
            ents[n].urg = 0;
            ents[n].grace = 0;
            ents[n].fwd = 0;
            ents[n].hold = tag_bcmd_mnt[p];
            ents[n].urg = tag_bcmd_mnt[p];
            ents[n].chg = !tag_bcmd_mnt[p];
            ents[n].snap = 0;
            ents[n].line = tag_bcmd_addr[p*LA_W+:LA_W];
            ents[n].part = tag_bcmd_part[p*PART_W+:PART_W];
            ents[n].age = age_next++;
            ents[n].poison = '0;
            if (ents[n].chg) begin
              charged[ents[n].part]++;
              inc_lag[ents[n].part]++;
            end
            else stat_mnt_push++;
            if (op == BCMD_PUSH_PARTIAL) begin
              ents[n].data = tag_bcmd_data[p*DATA_W+:DATA_W];
              ents[n].strb = tag_bcmd_strb[p*STRB_W+:STRB_W];
              hold[p] = n;
              stat_partial++;
            end else begin
              automatic vic_t v;
              ents[n].strb = '1;
              v.idx = n;
              v.due = cycle + $urandom_range(2, 6);
              v.data = rand_line();
              v.poison = ($urandom_range(0, 7) == 0) ? ECC_WORDS'($urandom) : '0;
              vic_q.push_back(v);
              stat_push++;
            end
          end
          BCMD_TAKE, BCMD_DROP: begin
            if (!ents[e].chg) fail("uncharged entry cancelled");
            ents[e].live = 0;
            charged[ents[e].part]--;
            dec_lag[ents[e].part]++;
            if (op == BCMD_TAKE) begin
              ents[e].fwd  = 1;
              ents[e].mshr = tag_bcmd_mshr[p*MSHR_W+:MSHR_W];
              stat_take++;
            end else stat_drop++;
          end
          BCMD_COPY: begin
            ents[e].fwd  = 1;
            ents[e].mshr = tag_bcmd_mshr[p*MSHR_W+:MSHR_W];
            stat_copy++;
          end
          default: fail("unknown op");
        endcase
      end
      if (wbb_free_evt != free_due) fail("free event");
      free_due = (wbb_mwr_valid && mem_mwr_ready) || |(tag_bcmd_fire & {
          tag_bcmd_op[BCMD_W+:BCMD_W] == BCMD_TAKE || tag_bcmd_op[BCMD_W+:BCMD_W] == BCMD_DROP,
          tag_bcmd_op[0+:BCMD_W] == BCMD_TAKE || tag_bcmd_op[0+:BCMD_W] == BCMD_DROP
      });

      // a hold from this cycle's lookup applies to later commands
      for (int e = 0; e < WBBS; e++) begin
        if (hold_new[e]) ents[e].hold = 1;
        hold_new[e] = 0;
      end

      exp_pick = next_pick;
    end
  end

  always @(negedge clk) begin
    if (!rst_n) begin
      tag_blk_valid <= '0;
      tag_bcmd_valid <= '0;
      fire_en <= '0;
      dat_vic_valid <= 1'b0;
      mem_mwr_ready <= 1'b0;
      mnt_drain <= 1'b0;
      mnt_snap <= 1'b0;
      mnt_hold <= 1'b0;
      tag_blk_mnt <= '0;
      tag_bcmd_mnt <= '0;
    end else begin
      // write-back completions free quota
      for (int i = b_due.size() - 1; i >= 0; i--) begin
        if (b_due[i] <= cycle) begin
          if (b_part[i] >= 0) charged[b_part[i]]--;
          b_due.delete(i);
          b_part.delete(i);
        end
      end
      for (int q = 0; q < PARTS; q++) qos_wb_room[q*2+:2] <= 2'(room_of(q));
      mem_mwr_ready <= $urandom_range(0, 99) < rdy_pct;
      if (!directed_on) begin
        if ($urandom_range(0, 499) == 0) mnt_drain <= ~mnt_drain;
        if ($urandom_range(0, 399) == 0) mnt_hold <= ~mnt_hold;
        mnt_snap <= $urandom_range(0, 299) == 0;
      end

      dat_vic_valid <= 1'b0;
      foreach (vic_q[i]) begin
        if (vic_q[i].due <= cycle) begin
          dat_vic_valid <= 1'b1;
          dat_vic_wbb <= WBB_W'(vic_q[i].idx);
          dat_vic_data <= vic_q[i].data;
          dat_vic_poison <= vic_q[i].poison;
          vic_q.delete(i);
          break;
        end
      end

      for (int p = 0; p < PIPES && !directed_on; p++) begin
        // lookups of this pipe's lines
        tag_blk_valid[p] <= $urandom_range(0, 1);
        tag_blk_mnt[p] <= $urandom_range(0, 19) == 0;
        tag_blk_addr[p*LA_W+:LA_W] <= lines[p][$urandom_range(0, LINES_PER_PIPE-1)];

        // a command stays while it waits on the pool or another owner
        if (tag_bcmd_valid[p] && !cmd_fired[p] && (cmd_nak[p] == NAK_POOL || cmd_nak[p] == NAK_NONE) &&
            $urandom_range(
                0, 3
            ) != 0) begin
          fire_en[p] <= $urandom_range(0, 3) != 0;
        end else if (generate_on && $urandom_range(0, 2) != 0) begin
          automatic logic [LA_W-1:0] line = lines[p][$urandom_range(0, LINES_PER_PIPE-1)];
          automatic int e = live_of(line);
          automatic int r = $urandom_range(0, 99);
          tag_bcmd_valid[p] <= 1'b1;
          tag_bcmd_mnt[p] <= $urandom_range(0, 9) == 0;
          tag_bcmd_addr[p*LA_W+:LA_W] <= line;
          tag_bcmd_part[p*PART_W+:PART_W] <= PART_W'($urandom_range(0, PARTS - 1));
          tag_bcmd_mshr[p*MSHR_W+:MSHR_W] <= MSHR_W'(mshr_next);
          mshr_next = (mshr_next + 1) % MSHRS;
          tag_bcmd_data[p*DATA_W+:DATA_W] <= rand_line();
          tag_bcmd_strb[p*STRB_W+:STRB_W] <= {$urandom, $urandom} & {$urandom, $urandom};
          fire_en[p] <= $urandom_range(0, 9) != 0;
          if (e < 0) begin
            // no unsent entry: push, or a stale command on a random slot
            tag_bcmd_op[p*BCMD_W+:BCMD_W] <= (r < 60) ? BCMD_PUSH_VICTIM : (r < 85) ? BCMD_PUSH_PARTIAL :
                (r < 90) ? BCMD_TAKE : (r < 95) ? BCMD_COPY : BCMD_DROP;
            tag_bcmd_idx[p*WBB_W+:WBB_W] <= WBB_W'($urandom_range(0, WBBS - 1));
          end else begin
            tag_bcmd_op[p*BCMD_W+:BCMD_W] <= (r < 40) ? BCMD_TAKE : (r < 75) ? BCMD_COPY : BCMD_DROP;
            tag_bcmd_idx[p*WBB_W+:WBB_W] <= WBB_W'(($urandom_range(
                0, 19
            ) == 0) ? $urandom_range(
                0, WBBS - 1
            ) : e);
          end
        end else begin
          tag_bcmd_valid[p] <= 1'b0;
        end
      end
    end
  end

  // directed steps: drive one pipe's command or lookup for a cycle, starting at a falling edge
  task automatic directed_cmd(input int p, input logic [BCMD_W-1:0] op, input logic [LA_W-1:0] line,
                              input int idx, input int part, input bit mnt, input bit fire,
                              output logic [NAK_W-1:0] nak, output int alloc, output bit inc);
    tag_bcmd_valid[p] = 1'b1;
    tag_bcmd_op[p*BCMD_W+:BCMD_W] = op;
    tag_bcmd_addr[p*LA_W+:LA_W] = line;
    tag_bcmd_idx[p*WBB_W+:WBB_W] = WBB_W'(idx);
    tag_bcmd_part[p*PART_W+:PART_W] = PART_W'(part);
    tag_bcmd_mnt[p] = mnt;
    tag_bcmd_mshr[p*MSHR_W+:MSHR_W] = MSHR_W'(mshr_next);
    mshr_next = (mshr_next + 1) % MSHRS;
    tag_bcmd_data[p*DATA_W+:DATA_W] = rand_line();
    tag_bcmd_strb[p*STRB_W+:STRB_W] = '1;
    fire_en[p] = fire;
    #0.1;
    nak   = wbb_bcmd_nak[p*NAK_W+:NAK_W];
    alloc = wbb_bcmd_alloc_idx[p*WBB_W+:WBB_W];
    @(negedge clk);
    inc = wbb_wb_inc[p];
    tag_bcmd_valid[p] = 1'b0;
    tag_bcmd_mnt[p] = 1'b0;
    fire_en[p] = 1'b0;
  endtask

  task automatic directed_lookup(input int p, input logic [LA_W-1:0] line, input bit mnt);
    tag_blk_valid[p] = 1'b1;
    tag_blk_mnt[p] = mnt;
    tag_blk_addr[p*LA_W+:LA_W] = line;
    @(negedge clk);
    tag_blk_valid[p] = 1'b0;
    tag_blk_mnt[p]   = 1'b0;
  endtask

  task automatic expect_nak(input string what, input logic [NAK_W-1:0] got,
                            input logic [NAK_W-1:0] want);
    if (got != want) fail($sformatf("%s: answered %0d, expected %0d", what, got, want));
  endtask

  task automatic wait_quiet();
    int t0 = cycle;
    while ((b_due.size() != 0 || occ_count() != 0 || vic_q.size() != 0) && cycle - t0 < WATCHDOG)
      @(negedge clk);
    if (cycle - t0 >= WATCHDOG) fail("directed step: buffer did not empty");
  endtask

  // a maintenance lookup holds a full entry against take and drop, a copy still reads it, and it is
  // sent urgently; the same line pushed again later is not held
  task automatic directed_hold();
    logic [NAK_W-1:0] nak;
    int a;
    int b;
    bit inc;
    bit seen;
    logic [LA_W-1:0] line = lines[0][0];
    for (int round = 0; round < 2; round++) begin
      wait_quiet();
      rdy_pct = 0;
      repeat (3) @(negedge clk);

      // an older entry sits in the memory offer, so the line under test stays takeable
      directed_cmd(0, BCMD_PUSH_VICTIM, lines[0][7], 0, 1, 0, 1, nak, a, inc);
      expect_nak("blocking push", nak, NAK_NONE);
      repeat (8) @(negedge clk);
      directed_cmd(0, BCMD_PUSH_VICTIM, line, 0, 1, 0, 1, nak, a, inc);
      expect_nak("victim push", nak, NAK_NONE);
      repeat (8) @(negedge clk);
      if (round == 0) begin
        directed_lookup(0, line, 1);
        directed_cmd(0, BCMD_TAKE, line, a, 2, 0, 1, nak, b, inc);
        expect_nak("take of a held entry", nak, NAK_LINE);
        directed_cmd(0, BCMD_DROP, line, a, 2, 0, 1, nak, b, inc);
        expect_nak("drop of a held entry", nak, NAK_LINE);
        directed_cmd(0, BCMD_COPY, line, a, 2, 0, 1, nak, b, inc);
        expect_nak("copy of a held entry", nak, NAK_NONE);
        repeat (3) @(negedge clk);
        rdy_pct = 100;
        seen = 0;
        repeat (20) begin
          @(negedge clk);
          if (wbb_mwr_valid && wbb_mwr_addr == line) begin
            seen = 1;
            if (!wbb_mwr_urgent) fail("held entry offered as not urgent");
          end
        end
        if (!seen || live_of(line) >= 0) fail("held entry was not sent");
      end else begin
        directed_lookup(0, line, 0);
        directed_cmd(0, BCMD_TAKE, line, a, 2, 0, 1, nak, b, inc);
        expect_nak("take after the hold ended", nak, NAK_NONE);
        rdy_pct = 100;
      end
    end
  endtask

  // while every entry is held, a take or drop is refused and makes the entry urgent, a copy reads it
  task automatic directed_hold_all();
    logic [NAK_W-1:0] nak;
    int a;
    int b;
    bit inc;
    logic [LA_W-1:0] line = lines[1][3];
    wait_quiet();
    rdy_pct = 0;
    repeat (3) @(negedge clk);
    directed_cmd(1, BCMD_PUSH_VICTIM, lines[1][7], 0, 1, 0, 1, nak, a, inc);
    repeat (8) @(negedge clk);
    directed_cmd(1, BCMD_PUSH_VICTIM, line, 0, 1, 0, 1, nak, a, inc);
    expect_nak("victim push", nak, NAK_NONE);
    repeat (8) @(negedge clk);
    mnt_hold = 1'b1;
    directed_cmd(1, BCMD_TAKE, line, a, 2, 0, 1, nak, b, inc);
    expect_nak("take while all entries are held", nak, NAK_LINE);
    directed_cmd(1, BCMD_COPY, line, a, 2, 0, 1, nak, b, inc);
    expect_nak("copy while all entries are held", nak, NAK_NONE);
    repeat (3) @(negedge clk);
    directed_cmd(1, BCMD_DROP, line, a, 2, 0, 1, nak, b, inc);
    expect_nak("drop while all entries are held", nak, NAK_LINE);
    mnt_hold = 1'b0;
    directed_cmd(1, BCMD_DROP, line, a, 2, 0, 1, nak, b, inc);
    expect_nak("drop after the hold", nak, NAK_NONE);
    rdy_pct = 100;
  endtask

  // maintenance pushes pass a full partition quota, raise no charge and are held; a demand push of
  // the same partition is refused on the quota
  task automatic directed_uncharged();
    logic [NAK_W-1:0] nak;
    int a;
    int m;
    bit inc;
    wait_quiet();
    rdy_pct = 0;
    repeat (3) @(negedge clk);
    directed_cmd(0, BCMD_PUSH_VICTIM, lines[0][1], 0, 0, 0, 1, nak, a, inc);
    expect_nak("demand push", nak, NAK_NONE);
    if (!inc) fail("demand push not charged");
    repeat (8) @(negedge clk);
    if (qos_wb_room[0+:2] != 2'd0) fail("directed quota setup");
    directed_cmd(0, BCMD_PUSH_VICTIM, lines[0][2], 0, 0, 1, 1, nak, m, inc);
    expect_nak("maintenance push on a full quota", nak, NAK_NONE);
    if (inc) fail("maintenance push charged");
    directed_cmd(1, BCMD_PUSH_PARTIAL, lines[1][0], 0, 0, 0, 0, nak, a, inc);
    expect_nak("demand push on a full quota", nak, NAK_PART);
    repeat (8) @(negedge clk);
    directed_cmd(0, BCMD_TAKE, lines[0][2], m, 2, 0, 0, nak, a, inc);
    expect_nak("take of a maintenance entry", nak, NAK_LINE);
    directed_cmd(0, BCMD_DROP, lines[0][2], m, 2, 0, 0, nak, a, inc);
    expect_nak("drop of a maintenance entry", nak, NAK_LINE);
    rdy_pct = 100;
    repeat (40) @(negedge clk);
    if (live_of(lines[0][2]) >= 0) fail("maintenance entry not sent");
    if (qos_wb_room[0+:2] == 2'd0) fail("quota not returned after the demand write-back");
  endtask

  // the snapshot ends when the flagged entries are sent, while new pushes keep the buffer busy
  task automatic directed_snapshot();
    logic [NAK_W-1:0] nak;
    int a;
    bit inc;
    int t0;
    int k;
    int occ_at_end;
    wait_quiet();
    rdy_pct = 0;
    repeat (3) @(negedge clk);
    for (int i = 3; i < 7; i++) begin
      directed_cmd(0, BCMD_PUSH_VICTIM, lines[0][i], 0, 1, 0, 1, nak, a, inc);
      expect_nak("snapshot fill", nak, NAK_NONE);
    end
    repeat (8) @(negedge clk);
    if (wbb_snap_busy) fail("snapshot busy before the snapshot");
    mnt_snap  = 1'b1;
    mnt_drain = 1'b1;
    @(negedge clk);
    mnt_snap = 1'b0;
    if (!wbb_snap_busy) fail("snapshot not busy after the snapshot");
    rdy_pct = 40;
    t0 = cycle;
    k = 0;
    occ_at_end = -1;
    while (cycle - t0 < 400) begin
      automatic logic [LA_W-1:0] line = lines[1][k%LINES_PER_PIPE];
      if (live_of(line) < 0 && occ_count() < WBBS - 1) begin
        directed_cmd(1, BCMD_PUSH_VICTIM, line, 0, 1, 0, 1, nak, a, inc);
        k++;
      end else @(negedge clk);
      if (!wbb_snap_busy && occ_at_end < 0) occ_at_end = occ_count();
    end
    if (occ_at_end < 0) fail("snapshot still busy under steady pushes");
    else if (occ_at_end == 0)
      fail("directed snapshot: the buffer emptied, so the step shows nothing");
    mnt_drain = 1'b0;
    rdy_pct   = 100;
  endtask

  int busy_n;
  initial begin
    if ($value$plusargs("seed=%d", seed)) void'($urandom(seed));
    errors = 0;
    cycle = 0;
    age_next = 0;
    mshr_next = 0;
    generate_on = 1;
    directed_on = 0;
    rdy_pct = 30;
    staged = -1;
    exp_pick = -1;
    offer_prev = 0;
    offer_taken_prev = 0;
    perr_due = 0;
    qos_wb_room = '1;
    for (int q = 0; q < PARTS; q++) begin
      charged[q] = 0;
      wb_max[q]  = (q == 0) ? 1 : (q == 1) ? WBBS : $urandom_range(2, 8);
    end
    for (int e = 0; e < WBBS; e++) begin
      ents[e].occ  = 0;
      ents[e].live = 0;
      ents[e].fwd  = 0;
      ents[e].hold = 0;
      ents[e].chg  = 0;
      ents[e].snap = 0;
    end
    for (int p = 0; p < PIPES; p++) begin
      exp_lk_valid[p] = 0;
      hold[p] = -1;
      cmd_fired[p] = 0;
      cmd_nak[p] = NAK_NONE;
      for (int i = 0; i < LINES_PER_PIPE; i++) lines[p][i] = LA_W'(64'h2000 + i * 2 + p);
    end
    repeat (4) @(posedge clk);
    rst_n = 1'b1;

    // a slow memory keeps the buffer full, then a fast one drains it
    repeat (RUN_CYCLES / 2) @(posedge clk);
    rdy_pct = 90;
    repeat (RUN_CYCLES / 2) @(posedge clk);
    generate_on = 0;
    rdy_pct = 100;

    last_progress = cycle;
    do begin
      @(posedge clk);
      busy_n = 0;
      for (int e = 0; e < WBBS; e++) busy_n += ents[e].occ;
      if (cycle - last_progress > WATCHDOG) begin
        fail($sformatf("watchdog: %0d entries stuck", busy_n));
        break;
      end
    end while (busy_n != 0 || tag_bcmd_valid != '0);
    repeat (4) @(posedge clk);

    @(negedge clk);
    directed_on = 1;
    mnt_hold = 1'b0;
    tag_blk_valid = '0;
    tag_blk_mnt = '0;
    tag_bcmd_valid = '0;
    tag_bcmd_mnt = '0;
    fire_en = '0;
    mnt_drain = 1'b0;
    mnt_snap = 1'b0;
    @(negedge clk);
    directed_hold();
    directed_hold_all();
    directed_uncharged();
    directed_snapshot();
    wait_quiet();

    $display(
        "pushes %0d partial %0d take %0d copy %0d drop %0d sent %0d (urgent %0d) forwards %0d poisoned %0d",
        stat_push, stat_partial, stat_take, stat_copy, stat_drop, stat_sent, stat_urgent_sent,
        stat_fwd, stat_perr);
    $display("naks none %0d pool %0d part %0d line %0d", stat_nak[0], stat_nak[1], stat_nak[2],
             stat_nak[3]);
    if (stat_push < 500 || stat_partial < 200 || stat_take < 100 || stat_copy < 100 || stat_drop < 100 ||
        stat_urgent_sent < 100 || stat_perr < 20 || stat_nak[1] < 50 || stat_nak[2] < 50 || stat_nak[3] < 50)
      fail("coverage of the run too low");
    $display("pushes granted on both pipes %0d, pushes waiting on the last cycle's charge %0d", stat_both,
             stat_pend_wait);
    if (stat_both == 0) fail("no cycle granted pushes on both pipes");
    if (stat_pend_wait == 0) fail("no push waited on a charge the room did not yet hold");
    $display("offers withheld for a command on the picked entry %0d", stat_pick_cancel);
    $display(
        "maintenance pushes %0d (past a full quota %0d), held naks %0d, held copies %0d, held sent %0d",
        stat_mnt_push, stat_mnt_free, stat_held_nak, stat_held_copy, stat_held_sent);
    $display("snapshots %0d, flagged entries sent %0d, refused while all held %0d", stat_snap,
             stat_snap_sent, stat_hold_all_nak);
    if (stat_mnt_push < 50 || stat_mnt_free < 5 || stat_held_nak < 20 || stat_held_copy < 10 ||
        stat_held_sent < 20 || stat_snap < 50 || stat_snap_sent < 50 || stat_hold_all_nak < 20)
      fail("coverage of maintenance holds and snapshots too low");
    if (errors == 0) $display("TEST PASSED");
    else $display("TEST FAILED: %0d errors", errors);
    $finish;
  end

  initial begin
    #(2 * (RUN_CYCLES + 20 * WATCHDOG) + 100);
    $display("TEST FAILED: cycle watchdog");
    $finish;
  end

endmodule
