module fl_msh_chk #(
    parameter integer BUILD = 0
) (
    clk,
    rst_n,
    tag_mcmd_valid,
    tag_mcmd_op,
    tag_mcmd_prefetch,
    tag_mcmd_fire,
    tag_mcmd_promote,
    tag_mcmd_idx,
    tag_mcmd_part,
    tag_mcmd_tgt,
    tag_s5_commit,
    tag_s5_leave,
    tag_s5_hold,
    msh_ans_nak,
    msh_ans_room,
    msh_ans_idx,
    msh_free_cnt,
    msh_free_evt,
    msh_alloc_evt,
    msh_alloc_pf,
    msh_alloc_part,
    msh_rel_evt,
    ans_finish,
    ans_part,
    msh_rret_valid,
    axs_mret_ready,
    msh_rret_rob,
    msh_rret_data,
    msh_rret_resp,
    msh_wdone_valid,
    msh_fill_valid,
    dat_fill_ready,
    msh_fill_bank,
    msh_fill_row,
    msh_fill_data,
    msh_fill_poison,
    msh_fupd_valid,
    tag_fupd_ready,
    msh_fupd_set,
    msh_fupd_way,
    mem_mrsp_valid,
    msh_mrsp_ready,
    mem_mrsp_idx,
    wbb_fwd_valid,
    wbb_fwd_mshr,
    msh_mrd_valid,
    mem_mrd_ready,
    msh_mrd_idx,
    ent_live_q,
    ent_noalloc_q,
    ent_rd_pend_q,
    ent_filled_q,
    ent_written_q,
    ent_addr_q,
    ent_cnt_q,
    ent_ans_rdy_q,
    tgt_wen,
    write_idx,
    ans_act_q,
    ans_idx_q,
    ans_cnt_q,
    senior_q,
    mq_count,
    axs_quota_wait,
    qos_mshr_room,
    msh_rel_part,
    axs_mshr_wait,
    ent_pf_q,
    ent_boost_q,
    ent_part_q,
    prom_q,
    prom_alloc_q,
    prom_pf_q,
    prom_part_q,
    prom_write_q,
    prom_rel,
    go_alloc,
    go_merge,
    mrsp_go,
    mrsp_idx,
    fwd_go,
    fwd_idx,
    ent_ans_rdy,
    park_overflow,
    ans_merge_on,
    ans_merge_idx,
    mq_one
);
  `include "fl_params.vh"
  `include "fl_defs.vh"

  localparam integer TCNT_W = TGT_W + 1;

  input logic clk;
  input logic rst_n;
  input logic [PIPES-1:0] tag_mcmd_valid;
  input logic [PIPES*MCMD_W-1:0] tag_mcmd_op;
  input logic [PIPES-1:0] tag_mcmd_prefetch;
  input logic [PIPES-1:0] tag_mcmd_fire;
  input logic [PIPES-1:0] tag_mcmd_promote;
  input logic [PIPES*MSHR_W-1:0] tag_mcmd_idx;
  input logic [PIPES*PART_W-1:0] tag_mcmd_part;
  input logic [PIPES*TGT_KIND_W-1:0] tag_mcmd_tgt;
  input logic [PIPES-1:0] tag_s5_commit;
  input logic [PIPES-1:0] tag_s5_leave;
  input logic [PIPES-1:0] tag_s5_hold;
  input logic [PIPES*NAK_W-1:0] msh_ans_nak;
  input logic [PIPES-1:0] msh_ans_room;
  input logic [PIPES*MSHR_W-1:0] msh_ans_idx;
  input logic [MSHR_CNT_W-1:0] msh_free_cnt;
  input logic msh_free_evt;
  input logic [PIPES-1:0] msh_alloc_evt;
  input logic [PIPES-1:0] msh_alloc_pf;
  input logic [PIPES*PART_W-1:0] msh_alloc_part;
  input logic msh_rel_evt;
  input logic ans_finish;
  input logic [PART_W-1:0] ans_part;
  input logic msh_rret_valid;
  input logic axs_mret_ready;
  input logic [ROB_W-1:0] msh_rret_rob;
  input logic [DATA_W-1:0] msh_rret_data;
  input logic [1:0] msh_rret_resp;
  input logic msh_wdone_valid;
  input logic msh_fill_valid;
  input logic dat_fill_ready;
  input logic [1:0] msh_fill_bank;
  input logic [DROW_W-1:0] msh_fill_row;
  input logic [DATA_W-1:0] msh_fill_data;
  input logic [ECC_WORDS-1:0] msh_fill_poison;
  input logic [PIPES-1:0] msh_fupd_valid;
  input logic [PIPES-1:0] tag_fupd_ready;
  input logic [SET_W-1:0] msh_fupd_set;
  input logic [WAY_W-1:0] msh_fupd_way;
  input logic mem_mrsp_valid;
  input logic msh_mrsp_ready;
  input logic [MSHR_W-1:0] mem_mrsp_idx;
  input logic wbb_fwd_valid;
  input logic [MSHR_W-1:0] wbb_fwd_mshr;
  input logic msh_mrd_valid;
  input logic mem_mrd_ready;
  input logic [MSHR_W-1:0] msh_mrd_idx;
  input logic [MSHRS-1:0] ent_live_q;
  input logic [MSHRS-1:0] ent_noalloc_q;
  input logic [MSHRS-1:0] ent_rd_pend_q;
  input logic [MSHRS-1:0] ent_filled_q;
  input logic [MSHRS-1:0] ent_written_q;
  input logic [LA_W-1:0] ent_addr_q[MSHRS];
  input logic [TCNT_W-1:0] ent_cnt_q[MSHRS];
  input logic [MSHRS-1:0] ent_ans_rdy_q;
  input logic [PIPES-1:0] tgt_wen;
  input logic [PIPES*MSHR_W-1:0] write_idx;
  input logic ans_act_q;
  input logic [MSHR_W-1:0] ans_idx_q;
  input logic [TCNT_W-1:0] ans_cnt_q;
  input logic senior_q;
  input logic [2:0] mq_count;
  input logic [PARTS-1:0] axs_quota_wait;
  input logic [PARTS*ROOM_W-1:0] qos_mshr_room;
  input logic [PART_W-1:0] msh_rel_part;
  input logic [PARTS-1:0] axs_mshr_wait;
  input logic [MSHRS-1:0] ent_pf_q;
  input logic [MSHRS-1:0] ent_boost_q;
  input logic [PART_W-1:0] ent_part_q[MSHRS];
  input logic [PIPES-1:0] prom_q;
  input logic [PIPES-1:0] prom_alloc_q;
  input logic [PIPES-1:0] prom_pf_q;
  input logic [PIPES*PART_W-1:0] prom_part_q;
  input logic [PIPES-1:0] prom_write_q;
  input logic [PIPES-1:0] prom_rel;
  input logic [PIPES-1:0] go_alloc;
  input logic [PIPES-1:0] go_merge;
  input logic mrsp_go;
  input logic [MSHR_W-1:0] mrsp_idx;
  input logic fwd_go;
  input logic [MSHR_W-1:0] fwd_idx;
  input logic [MSHRS-1:0] ent_ans_rdy;
  input logic park_overflow;
  input logic [PIPES-1:0] ans_merge_on;
  input logic [PIPES*MSHR_W-1:0] ans_merge_idx;
  input logic mq_one;

  default clocking cb @(posedge clk);
  endclocking
  default disable iff (!rst_n);

  // one mshr per line, targets in bounds
  always_ff @(posedge clk) begin
    if (rst_n) begin
      for (int i = 0; i < MSHRS; i++) begin
        a_tgt_bound : assert (!ent_live_q[i] || ent_cnt_q[i] <= TARGETS);
        for (int j = i + 1; j < MSHRS; j++) begin
          a_one_per_line :
          assert (!(ent_live_q[i] && ent_live_q[j] && ent_addr_q[i] == ent_addr_q[j]))
          else $error("mshrs %0d and %0d hold line %h", i, j, ent_addr_q[i]);
        end
      end
    end
  end

  // promised entries, by pipe
  logic [MSHRS-1:0] prom_hot[PIPES];
  logic [MSHRS-1:0] prom_merge_hot[PIPES];
  logic [MSHRS-1:0] prom_stay_hot[PIPES];
  logic [MSHRS-1:0] answer_hot[PIPES];
  always_comb begin
    for (int p = 0; p < PIPES; p++) begin
      prom_hot[p] = '0;
      prom_merge_hot[p] = '0;
      prom_stay_hot[p] = '0;
      answer_hot[p] = '0;
      if (prom_q[p] && prom_alloc_q[p]) prom_hot[p][msh_ans_idx[p*MSHR_W+:MSHR_W]] = 1'b1;
      if (prom_q[p] && !prom_alloc_q[p]) prom_merge_hot[p][msh_ans_idx[p*MSHR_W+:MSHR_W]] = 1'b1;
      if (prom_q[p] && !prom_alloc_q[p] && tag_s5_hold[p] && tag_mcmd_valid[p])
        prom_stay_hot[p][msh_ans_idx[p*MSHR_W+:MSHR_W]] = 1'b1;
      if (ans_merge_on[p]) answer_hot[p][ans_merge_idx[p*MSHR_W+:MSHR_W]] = 1'b1;
    end
  end

  // free count: entries not live, and the pool the answers see, neither live nor promised
  a_free_count :
  assert property (msh_free_cnt == MSHRS - $countones(ent_live_q));
  a_free_promised :
  assert property (msh_free_cnt - $countones(prom_q & prom_alloc_q) ==
      MSHRS - $countones(ent_live_q | prom_hot[0] | prom_hot[1]));

  // a promised entry goes to one request, and an allocation's entry stays free until fired or released
  a_prom_one :
  assert property (!((prom_q[0] && prom_q[1]) && msh_ans_idx[0+:MSHR_W] == msh_ans_idx[MSHR_W+:MSHR_W]));
  for (genvar p = 0; p < PIPES; p++) begin : g_prom
    a_prom_nak :
    assert property (prom_q[p] == (msh_ans_nak[p*NAK_W+:NAK_W] == NAK_NONE));
    // the room cause marks only a pool answer to an allocation
    a_room_pool :
    assert property (msh_ans_room[p] |-> msh_ans_nak[p*NAK_W+:NAK_W] == NAK_POOL && prom_alloc_q[p]);
    a_prom_alloc_free :
    assert property (prom_q[p] && prom_alloc_q[p] |-> !ent_live_q[msh_ans_idx[p*MSHR_W+:MSHR_W]]);
    a_prom_merge_live :
    assert property (prom_q[p] && !prom_alloc_q[p] |-> ent_live_q[msh_ans_idx[p*MSHR_W+:MSHR_W]] &&
        !ent_filled_q[msh_ans_idx[p*MSHR_W+:MSHR_W]]);
    // A demand allocation of a partition whose MSHR is released in the answer cycle waits in
    // stage 5 for the room instead of being refused on it.
    a_part_not_released :
    assert property (msh_ans_nak[p*NAK_W+:NAK_W] == NAK_PART && prom_alloc_q[p] && !prom_pf_q[p] |->
        !($past(ans_finish) && $past(ans_part) == prom_part_q[p*PART_W+:PART_W]));
    a_status_one :
    assert property ($onehot0({tag_s5_commit[p], tag_s5_leave[p], tag_s5_hold[p]}));
    a_prom_status :
    assert property (prom_q[p] |-> tag_s5_commit[p] || tag_s5_leave[p] || tag_s5_hold[p]);
    // a fire takes a promise of its own kind
    a_fire_promised :
    assert property (tag_mcmd_fire[p] |-> prom_q[p] &&
        (prom_alloc_q[p] == (tag_mcmd_op[p*MCMD_W+:MCMD_W] == MCMD_ALLOC)));
    a_fire_merge_idx :
    assert property (tag_mcmd_fire[p] && tag_mcmd_op[p*MCMD_W+:MCMD_W] == MCMD_MERGE |->
        tag_mcmd_idx[p*MSHR_W+:MSHR_W] == msh_ans_idx[p*MSHR_W+:MSHR_W]);
    a_fire_valid :
    assert property (tag_mcmd_fire[p] |-> tag_mcmd_valid[p] && tag_s5_commit[p]);
    a_promote_alone :
    assert property (tag_mcmd_promote[p] |-> !tag_mcmd_fire[p]);
    // allocation events follow each fire exactly once, a cycle later
    a_alloc_evt :
    assert property (msh_alloc_evt[p] == $past(go_alloc[p]));
    a_alloc_evt_pf :
    assert property (msh_alloc_pf[p] == $past(go_alloc[p] && tag_mcmd_prefetch[p]));
    a_alloc_evt_part :
    assert property (msh_alloc_evt[p] |-> msh_alloc_part[p*PART_W+:PART_W] == $past(tag_mcmd_part[p*PART_W+:PART_W]));
    // the list row is read at answer start and kept in the engine, so it must not change after
    a_tgt_write_idle :
    assert property (tgt_wen[p] |-> !ent_ans_rdy_q[write_idx[p*MSHR_W+:MSHR_W]] &&
        !(ans_act_q && ans_idx_q == write_idx[p*MSHR_W+:MSHR_W]));
    a_fupd_stable :
    assert property (msh_fupd_valid[p] && !tag_fupd_ready[p] |=> msh_fupd_valid[p] && $stable(
        msh_fupd_set
    ) && $stable(
        msh_fupd_way
    ));
  end

  // an entry starts no fill while a held merge into it still presents its command or a merge into
  // it is answered, and is not freed while a merge promise stands
  a_frozen_no_fill :
  assert property (!(mrsp_go && (prom_stay_hot[0][mrsp_idx] || prom_stay_hot[1][mrsp_idx])) &&
      !(fwd_go && (prom_stay_hot[0][fwd_idx] || prom_stay_hot[1][fwd_idx])));
  a_answer_no_fill :
  assert property (!(mrsp_go && (answer_hot[0][mrsp_idx] || answer_hot[1][mrsp_idx])) &&
      !(fwd_go && (answer_hot[0][fwd_idx] || answer_hot[1][fwd_idx])));
  // no merge enters the queue after its entry's fill; a fill of the commit cycle is queued behind it
  for (genvar p = 0; p < PIPES; p++) begin : g_merge_fill
    a_merge_before_fill :
    assert property (go_merge[p] |-> !ent_filled_q[write_idx[p*MSHR_W+:MSHR_W]]);
  end
  a_frozen_no_free :
  assert property (!(ans_finish && (prom_merge_hot[0][ans_idx_q] || prom_merge_hot[1][ans_idx_q])));
  // a released allocation raises the free event, unless the same held request takes an entry again
  a_release_free_evt :
  assert property (|(prom_rel & prom_alloc_q & ~tag_s5_hold) |=> msh_free_evt);
  for (genvar p = 0; p < PIPES; p++) begin : g_release
    a_held_release_free_evt :
    assert property (prom_rel[p] && prom_alloc_q[p] && tag_s5_hold[p] |=> msh_free_evt || (prom_q[p] && prom_alloc_q[p]));
  end

  // The senior stage 5 is judged first, so it never holds a second cycle on NAK_POOL for an
  // allocation while the junior holds an allocation promise of its partition. A senior write
  // answered while the merge queue had no room for a write is left out when the junior's promise
  // is for a read, which needs no merge-queue room.
  wire junior = ~senior_q;
  // a senior that holds stays senior, so this flop and tag_s5_hold give two held cycles
  logic senior_held_q;
  // the room of the answer cycle, a cycle before its answer is seen
  logic mq_one_q;
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      senior_held_q <= 1'b0;
      mq_one_q <= 1'b1;
    end else begin
      senior_held_q <= tag_s5_hold[senior_q];
      mq_one_q <= mq_one;
    end
  end
  wire senior_alloc = tag_mcmd_valid[senior_q] && tag_mcmd_op[senior_q*MCMD_W+:MCMD_W] == MCMD_ALLOC &&
      !tag_mcmd_prefetch[senior_q];
  wire senior_write = tag_mcmd_tgt[senior_q*TGT_KIND_W+:TGT_KIND_W] == TGT_WRITE;
  wire senior_mq_short = senior_write && !mq_one_q && !prom_write_q[junior];
  wire senior_waits = senior_held_q && tag_s5_hold[senior_q] && senior_alloc &&
      msh_ans_nak[senior_q*NAK_W+:NAK_W] == NAK_POOL && prom_q[junior] && prom_alloc_q[junior] &&
      !senior_mq_short;
  a_senior_first :
  assert property (senior_waits |-> prom_part_q[junior*PART_W+:PART_W] != tag_mcmd_part[senior_q*PART_W+:PART_W]);
  c_senior_first :
  cover property (senior_waits);
  // a parked forward always finds a slot
  a_fwd_room :
  assert property (!park_overflow);
  // answers hold until taken
  a_rret_stable :
  assert property (msh_rret_valid && !axs_mret_ready |=> msh_rret_valid && $stable(
      msh_rret_rob
  ) && $stable(
      msh_rret_data
  ) && $stable(
      msh_rret_resp
  ));
  a_fill_stable :
  assert property (msh_fill_valid && !dat_fill_ready |=> msh_fill_valid && $stable(
      msh_fill_bank
  ) && $stable(
      msh_fill_row
  ) && $stable(
      msh_fill_data
  ) && $stable(
      msh_fill_poison
  ));

  // fills land on entries waiting for them
  a_mrsp_target :
  assert property (mrsp_go |-> ent_live_q[mrsp_idx] && !ent_rd_pend_q[mrsp_idx] && !ent_filled_q[mrsp_idx]);
  a_fwd_target :
  assert property (fwd_go |-> ent_live_q[fwd_idx] && !ent_filled_q[fwd_idx]);
  a_mrd_pending :
  assert property (msh_mrd_valid |-> ent_rd_pend_q[msh_mrd_idx]);
  a_queue_bound :
  assert property (mq_count <= 4);

  // release only after the bank write and every answer, counted here on their own
  int   answers;
  logic written;
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      answers <= 0;
      written <= 1'b0;
    end else if (!ans_act_q || ans_finish) begin
      answers <= 0;
      written <= 1'b0;
    end else begin
      answers <= answers + (msh_rret_valid && axs_mret_ready) + msh_wdone_valid;
      written <= written || (msh_fill_valid && dat_fill_ready) || (|(msh_fupd_valid & tag_fupd_ready));
    end
  end

  a_release_after_answers :
  assert property (ans_finish |-> ans_act_q && answers + (msh_rret_valid && axs_mret_ready) +
      msh_wdone_valid == ans_cnt_q);
  a_release_after_write :
  assert property (ans_finish && !ent_noalloc_q[ans_idx_q] |-> written ||
      (msh_fill_valid && dat_fill_ready) || (|(msh_fupd_valid & tag_fupd_ready)));
  a_written_live :
  assert property (ans_finish |=> !ent_live_q[$past(ans_idx_q)]);
  // the release leaves a flop, a cycle after the entry is freed
  a_release_registered :
  assert property (msh_rel_evt == $past(ans_finish));

  // while demand lines of a partition wait on its MSHR_MAX, its prefetch mshrs read memory in
  // demand order
  for (genvar e = 0; e < MSHRS; e++) begin : g_raise
    a_pf_waiting_raised :
    assert property (ent_live_q[e] && ent_pf_q[e] && axs_mshr_wait[ent_part_q[e]] |=>
        ent_boost_q[e] || !ent_live_q[e]);
  end

endmodule

bind fl_msh fl_msh_chk #(
    .BUILD(BUILD)
) u_fl_msh_chk (
    .clk(clk),
    .rst_n(rst_n),
    .tag_mcmd_valid(tag_mcmd_valid),
    .tag_mcmd_op(tag_mcmd_op),
    .tag_mcmd_prefetch(tag_mcmd_prefetch),
    .tag_mcmd_fire(tag_mcmd_fire),
    .tag_mcmd_promote(tag_mcmd_promote),
    .tag_mcmd_idx(tag_mcmd_idx),
    .tag_mcmd_part(tag_mcmd_part),
    .tag_mcmd_tgt(tag_mcmd_tgt),
    .tag_s5_commit(tag_s5_commit),
    .tag_s5_leave(tag_s5_leave),
    .tag_s5_hold(tag_s5_hold),
    .msh_ans_nak(msh_ans_nak),
    .msh_ans_room(msh_ans_room),
    .msh_ans_idx(msh_ans_idx),
    .msh_free_cnt(msh_free_cnt),
    .msh_free_evt(msh_free_evt),
    .msh_alloc_evt(msh_alloc_evt),
    .msh_alloc_pf(msh_alloc_pf),
    .msh_alloc_part(msh_alloc_part),
    .msh_rel_evt(msh_rel_evt),
    .ans_finish(ans_finish),
    .ans_part(ans_part),
    .msh_rret_valid(msh_rret_valid),
    .axs_mret_ready(axs_mret_ready),
    .msh_rret_rob(msh_rret_rob),
    .msh_rret_data(msh_rret_data),
    .msh_rret_resp(msh_rret_resp),
    .msh_wdone_valid(msh_wdone_valid),
    .msh_fill_valid(msh_fill_valid),
    .dat_fill_ready(dat_fill_ready),
    .msh_fill_bank(msh_fill_bank),
    .msh_fill_row(msh_fill_row),
    .msh_fill_data(msh_fill_data),
    .msh_fill_poison(msh_fill_poison),
    .msh_fupd_valid(msh_fupd_valid),
    .tag_fupd_ready(tag_fupd_ready),
    .msh_fupd_set(msh_fupd_set),
    .msh_fupd_way(msh_fupd_way),
    .mem_mrsp_valid(mem_mrsp_valid),
    .msh_mrsp_ready(msh_mrsp_ready),
    .mem_mrsp_idx(mem_mrsp_idx),
    .wbb_fwd_valid(wbb_fwd_valid),
    .wbb_fwd_mshr(wbb_fwd_mshr),
    .msh_mrd_valid(msh_mrd_valid),
    .mem_mrd_ready(mem_mrd_ready),
    .msh_mrd_idx(msh_mrd_idx),
    .ent_live_q(u_ent.ent_live_q),
    .ent_noalloc_q(u_ent.ent_noalloc_q),
    .ent_rd_pend_q(u_ent.ent_rd_pend_q),
    .ent_filled_q(u_ent.ent_filled_q),
    .ent_written_q(u_ent.ent_written_q),
    .ent_addr_q(u_ent.ent_addr_q),
    .ent_cnt_q(u_ent.ent_cnt_q),
    .ent_ans_rdy_q(ent_ans_rdy_q),
    .tgt_wen(tgt_wen),
    .write_idx(write_idx),
    .ans_act_q(u_ans.ans_act_q),
    .ans_idx_q(u_ans.ans_idx_q),
    .ans_cnt_q(u_ans.ans_cnt_q),
    .senior_q(u_ent.senior_q),
    .mq_count(mq_count),
    .axs_quota_wait(axs_quota_wait),
    .qos_mshr_room(qos_mshr_room),
    .msh_rel_part(msh_rel_part),
    .axs_mshr_wait(axs_mshr_wait),
    .ent_pf_q(u_ent.ent_pf_q),
    .ent_boost_q(u_ent.ent_boost_q),
    .ent_part_q(u_ent.ent_part_q),
    .prom_q(u_ent.prom_q),
    .prom_alloc_q(u_ent.prom_alloc_q),
    .prom_pf_q(u_ent.prom_pf_q),
    .prom_part_q(u_ent.prom_part_q),
    .prom_write_q(u_ent.prom_write_q),
    .prom_rel(u_ent.prom_rel),
    .go_alloc(go_alloc),
    .go_merge(go_merge),
    .mrsp_go(mrsp_go),
    .mrsp_idx(mrsp_idx),
    .fwd_go(fwd_go),
    .fwd_idx(fwd_idx),
    .ent_ans_rdy(ent_ans_rdy_q),
    .park_overflow(park_overflow),
    .ans_merge_on(ans_merge_on),
    .ans_merge_idx(ans_merge_idx),
    .mq_one(u_ent.mq_one)
);
