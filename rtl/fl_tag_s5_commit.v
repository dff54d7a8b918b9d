module fl_tag_s5_commit (
    clk,
    rst_n,
    tag_hold_s5,
    tag_park_valid_q,
    tag_part_behind,
    tag_park_req_q,
    tag_valid_s4,
    tag_req_s4,
    tag_valid_s5,
    tag_req_s5,
    tag_pay_s5,
    tag_pay_park,
    tag_mv_s5,
    tag_bv_s5,
    tag_dv_s5,
    tag_mask_s4,
    tag_quota_s4,
    tag_near_s4,
    qos_way_mask,
    qos_ret_quota,
    qos_pf_near,
    axs_quota_wait,
    mnt_rng_active,
    mnt_rng_base,
    mnt_rng_limit,
    msh_fupd_valid,
    tag_twb_room,
    msh_ans_nak,
    msh_ans_room,
    wbb_ans_nak,
    wbb_push_nak,
    wbb_credit_valid,
    dat_dop_credit,
    tag_leave_s5,
    tag_s5_commit,
    tag_s5_leave,
    tag_s5_hold,
    tag_commit_s5,
    tag_effect_s5,
    tag_refused_out,
    tag_wake_now,
    tag_pool_now,
    tag_stale_s5,
    tag_quota_out,
    tag_prb_back,
    tag_drop_now,
    tag_mcmd_fire,
    tag_bcmd_fire,
    tag_dop_fire
);
  parameter integer BUILD = 0;

  `include "fl_params.vh"
  `include "fl_defs.vh"
  `include "fl_tag_req.vh"
  `include "fl_tag_s5.vh"

  input wire clk;
  input wire rst_n;
  input wire tag_hold_s5;
  input wire tag_park_valid_q;
  input wire [PARTS-1:0] tag_part_behind;
  // the checks read the source, line and partition of each record
  /* verilator lint_off UNUSEDSIGNAL */
  input wire [REQ_W-1:0] tag_park_req_q;
  input wire tag_valid_s4;
  input wire [REQ_W-1:0] tag_req_s4;
  input wire tag_valid_s5;
  input wire [REQ_W-1:0] tag_req_s5;
  input wire [PAY_W-1:0] tag_pay_s5;
  input wire [PAY_W-1:0] tag_pay_park;
  /* verilator lint_on UNUSEDSIGNAL */
  input wire tag_mv_s5;
  input wire tag_bv_s5;
  input wire tag_dv_s5;
  input wire [WAYS-1:0] tag_mask_s4;
  input wire [1:0] tag_quota_s4;
  input wire tag_near_s4;

  // partition controls, maintenance range, fill-side update, tag write buffer
  input wire [PARTS*WAYS-1:0] qos_way_mask;
  input wire [PARTS*2-1:0] qos_ret_quota;
  input wire [PARTS-1:0] qos_pf_near;
  input wire [PARTS-1:0] axs_quota_wait;
  input wire mnt_rng_active;
  input wire [LA_W-1:0] mnt_rng_base;
  input wire [LA_W-1:0] mnt_rng_limit;
  input wire msh_fupd_valid;
  input wire tag_twb_room;

  // owners' registered answers and credits
  input wire [NAK_W-1:0] msh_ans_nak;
  input wire msh_ans_room;
  input wire [NAK_W-1:0] wbb_ans_nak;
  input wire [NAK_W-1:0] wbb_push_nak;
  input wire wbb_credit_valid;
  input wire [1:0] dat_dop_credit;

  // outcome
  output wire tag_leave_s5;
  output wire tag_s5_commit;
  output wire tag_s5_leave;
  output wire tag_s5_hold;
  output wire tag_commit_s5;
  output wire tag_effect_s5;
  output wire tag_refused_out;
  output wire [WAKE_W-1:0] tag_wake_now;
  output wire tag_pool_now;
  output wire tag_stale_s5;
  output wire tag_quota_out;
  output wire tag_prb_back;
  output wire tag_drop_now;
  output wire tag_mcmd_fire;
  output wire tag_bcmd_fire;
  output wire tag_dop_fire;

  wire tag_load_s5 = ~tag_hold_s5;
  wire [MSRC_W-1:0] tag_src_s5 = tag_req_s5[R_SRC+:MSRC_W];
  wire tag_demand_s5 = (tag_src_s5 == MSRC_READ) | (tag_src_s5 == MSRC_WRITE);
  wire tag_is_prb_s5 = (tag_src_s5 == MSRC_PREFETCH);
  wire tag_is_mnt_s5 = (tag_src_s5 == MSRC_MAINT);
  wire [PART_W-1:0] tag_part_s5 = tag_req_s5[R_PART+:PART_W];
  wire [MOUT_W-1:0] tag_out_s5 = tag_pay_s5[P_OUT+:MOUT_W];
  wire tag_refuse_s5 = tag_pay_s5[P_REFUSE];
  wire tag_tag_we_s5 = tag_pay_s5[P_TWE];
  wire [BCMD_W-1:0] tag_bcmd_op_s5 = tag_pay_s5[P_BOP+:BCMD_W];

  // data-bank slots per bank select, spent by a fire and returned by a credit pulse
  reg [SLOT_CNT_W-1:0] tag_dop_slots_q[0:1];
  wire tag_dop_bank_s5 = tag_req_s5[R_SET+1];
  wire tag_dop_take = tag_dv_s5 & tag_effect_s5;
  wire [1:0] tag_dop_spend = {tag_dop_take & tag_dop_bank_s5, tag_dop_take & ~tag_dop_bank_s5};

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      tag_dop_slots_q[0] <= DOP_SLOTS[SLOT_CNT_W-1:0];
      tag_dop_slots_q[1] <= DOP_SLOTS[SLOT_CNT_W-1:0];
    end else begin
      tag_dop_slots_q[0] <= tag_dop_slots_q[0] - {{(SLOT_CNT_W - 1) {1'b0}}, tag_dop_spend[0]} +
          {{(SLOT_CNT_W - 1) {1'b0}}, dat_dop_credit[0]};
      tag_dop_slots_q[1] <= tag_dop_slots_q[1] - {{(SLOT_CNT_W - 1) {1'b0}}, tag_dop_spend[1]} +
          {{(SLOT_CNT_W - 1) {1'b0}}, dat_dop_credit[1]};
    end
  end

  wire tag_dop_slot = tag_dop_bank_s5 ? (tag_dop_slots_q[1] != {SLOT_CNT_W{1'b0}}) :
      (tag_dop_slots_q[0] != {SLOT_CNT_W{1'b0}});

  // Owners' registered answers for the request in stage 5. They arrive late in the cycle, so
  // each is decoded on its own and meets the stage-5 flops only in the last gates.
  wire tag_bpush_s5 = (tag_bcmd_op_s5 == BCMD_PUSH_VICTIM) | (tag_bcmd_op_s5 == BCMD_PUSH_PARTIAL);
  wire tag_need_push = tag_bv_s5 & tag_bpush_s5;
  wire tag_need_entry = tag_bv_s5 & ~tag_bpush_s5;
  wire tag_m_none = (msh_ans_nak == NAK_NONE);
  wire tag_p_none = (wbb_push_nak == NAK_NONE);
  wire tag_a_none = (wbb_ans_nak == NAK_NONE);

  // A probe that stage 4 left without a way still takes the token answer made for it as it
  // loaded, so a probe with no token at its commit goes back instead of being dropped.
  wire tag_bare_s5;
  wire tag_m_token = (tag_mv_s5 | tag_bare_s5) & (msh_ans_nak == NAK_TOKEN);
  wire tag_m_ok = (~tag_mv_s5 | tag_m_none) & ~tag_m_token;
  wire tag_b_ok = (~tag_need_push | (tag_p_none & wbb_credit_valid)) & (~tag_need_entry | tag_a_none);
  wire tag_d_ok = ~tag_dv_s5 | tag_dop_slot;
  wire tag_t_ok = ~tag_tag_we_s5 | tag_twb_room;

  // A demand request answered NAK_POOL on its partition's MSHR room leaves as a quota refusal
  // when a demand request of another partition is in the parking slot or stages 2 to 4, so one
  // partition at its MSHR_MAX cannot hold another one's hits. Any other NAK_POOL still waits.
  wire [PARTS-1:0] tag_part_own = {{(PARTS - 1) {1'b0}}, 1'b1} << tag_part_s5;
  wire tag_part_other = |(tag_part_behind & ~tag_part_own);
  wire tag_m_yield = tag_demand_s5 & tag_mv_s5 & tag_part_other & (msh_ans_nak == NAK_POOL) & msh_ans_room;

  wire tag_m_soft = (tag_mv_s5 & ((msh_ans_nak == NAK_PART) | (msh_ans_nak == NAK_LINE))) | tag_m_token |
      tag_m_yield;
  wire tag_b_soft = (tag_need_push & ((wbb_push_nak == NAK_PART) | (wbb_push_nak == NAK_LINE))) |
      (tag_need_entry & ((wbb_ans_nak == NAK_PART) | (wbb_ans_nak == NAK_LINE)));
  wire tag_m_pool = tag_mv_s5 & (msh_ans_nak == NAK_POOL);
  wire tag_b_pool = (tag_need_push & (wbb_push_nak == NAK_POOL)) |
      (tag_need_entry & (wbb_ans_nak == NAK_POOL));
  wire tag_b_credit = tag_need_push & tag_p_none & ~wbb_credit_valid;

  // Partition-control checks are judged a cycle ahead into flops, for the request that loads
  // stage 5 next (stage 4 or parked) and for the held one, so that no qos input stands in front
  // of the commit. Stage 4 takes the controls through a register, so a commit is checked against
  // the controls that stood at fl_qos in the cycle before it.
  wire tag_prb_s4 = (tag_req_s4[R_SRC+:MSRC_W] == MSRC_PREFETCH);
  wire tag_prb_park = (tag_park_req_q[R_SRC+:MSRC_W] == MSRC_PREFETCH);
  wire [LA_W-1:0] tag_addr_s4 = tag_req_s4[R_ADDR+:LA_W];
  wire [LA_W-1:0] tag_addr_park = tag_park_req_q[R_ADDR+:LA_W];
  wire [LA_W-1:0] tag_addr_s5 = tag_req_s5[R_ADDR+:LA_W];
  wire [PART_W-1:0] tag_part_s4 = tag_req_s4[R_PART+:PART_W];
  wire [PART_W-1:0] tag_part_park = tag_pay_park[P_PART+:PART_W];
  wire tag_rng_enter = tag_valid_s4 & tag_prb_s4 & mnt_rng_active & (tag_addr_s4 >= mnt_rng_base) &
      (tag_addr_s4 <= mnt_rng_limit);
  wire tag_rng_parked = tag_prb_park & mnt_rng_active & (tag_addr_park >= mnt_rng_base) &
      (tag_addr_park <= mnt_rng_limit);
  wire tag_rng_held = tag_valid_s5 & tag_is_prb_s5 & mnt_rng_active & (tag_addr_s5 >= mnt_rng_base) &
      (tag_addr_s5 <= mnt_rng_limit);
  wire tag_stale_enter = {tag_mask_s4, tag_quota_s4, tag_near_s4} !=
      {qos_way_mask[tag_part_s4*WAYS+:WAYS], qos_ret_quota[tag_part_s4*2+:2], qos_pf_near[tag_part_s4]};
  wire tag_stale_parked = {tag_pay_park[P_MASK+:WAYS], tag_pay_park[P_QUOTA+:2], tag_pay_park[P_NEAR]} !=
      {qos_way_mask[tag_part_park*WAYS+:WAYS], qos_ret_quota[tag_part_park*2+:2], qos_pf_near[tag_part_park]};
  wire tag_stale_held = {tag_pay_s5[P_MASK+:WAYS], tag_pay_s5[P_QUOTA+:2], tag_pay_s5[P_NEAR]} !=
      {qos_way_mask[tag_part_s5*WAYS+:WAYS], qos_ret_quota[tag_part_s5*2+:2], qos_pf_near[tag_part_s5]};
  reg tag_rng_enter_q;
  reg tag_rng_park_q;
  reg tag_rng_held_q;
  reg tag_stale_enter_q;
  reg tag_stale_park_q;
  reg tag_stale_held_q;
  reg tag_from_park_q;
  reg tag_loaded_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      tag_rng_enter_q <= 1'b0;
      tag_rng_park_q <= 1'b0;
      tag_rng_held_q <= 1'b0;
      tag_stale_enter_q <= 1'b0;
      tag_stale_park_q <= 1'b0;
      tag_stale_held_q <= 1'b0;
      tag_from_park_q <= 1'b0;
      tag_loaded_q <= 1'b0;
    end else begin
      tag_rng_enter_q <= tag_rng_enter;
      tag_rng_park_q <= tag_rng_parked;
      tag_rng_held_q <= tag_rng_held;
      tag_stale_enter_q <= tag_stale_enter;
      tag_stale_park_q <= tag_stale_parked;
      tag_stale_held_q <= tag_stale_held;
      tag_from_park_q <= tag_park_valid_q;
      tag_loaded_q <= tag_load_s5;
    end
  end

  wire tag_rng_s5 = tag_loaded_q ? (tag_from_park_q ? tag_rng_park_q : tag_rng_enter_q) : tag_rng_held_q;
  wire tag_changed_s5 = tag_loaded_q ? (tag_from_park_q ? tag_stale_park_q : tag_stale_enter_q) :
      tag_stale_held_q;

  // a held request is answered as one without a command, so only the first answer counts
  assign tag_bare_s5 = tag_pay_s5[P_BARE] & tag_loaded_q;

  // a miss decided under a way mask, retain quota or near bit that has changed since stage 4
  // is sent round again, so a request waiting here cannot commit with old partition controls
  wire tag_mask_out_s5 = (tag_out_s5 == MOUT_ALLOC) | (tag_out_s5 == MOUT_FULLWRITE) |
      (tag_demand_s5 & (tag_out_s5 == MOUT_NOALLOC)) | (tag_is_prb_s5 & (tag_out_s5 == MOUT_DROP));
  assign tag_stale_s5 = tag_valid_s5 & (tag_demand_s5 | tag_is_prb_s5) & ~tag_refuse_s5 & tag_mask_out_s5 &
      tag_changed_s5;

  // A probe that allocates is dropped when its partition's demand lines wait on the quota, also
  // after its promise, so a probe held in stage 5 cannot take an MSHR from them. The wait is
  // judged a cycle ahead like the controls above.
  wire tag_qwait_enter = tag_valid_s4 & tag_prb_s4 & axs_quota_wait[tag_part_s4];
  wire tag_qwait_parked = tag_prb_park & axs_quota_wait[tag_part_park];
  wire tag_qwait_held = tag_valid_s5 & tag_is_prb_s5 & axs_quota_wait[tag_part_s5];
  reg tag_qwait_enter_q;
  reg tag_qwait_park_q;
  reg tag_qwait_held_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      tag_qwait_enter_q <= 1'b0;
      tag_qwait_park_q <= 1'b0;
      tag_qwait_held_q <= 1'b0;
    end else begin
      tag_qwait_enter_q <= tag_qwait_enter;
      tag_qwait_park_q <= tag_qwait_parked;
      tag_qwait_held_q <= tag_qwait_held;
    end
  end

  wire tag_qwait_s5 = tag_mv_s5 & (tag_loaded_q ? (tag_from_park_q ? tag_qwait_park_q : tag_qwait_enter_q) :
      tag_qwait_held_q);

  wire tag_base_ok = tag_d_ok & tag_t_ok & ~tag_stale_s5 & ~tag_rng_s5;
  wire tag_all_ok = tag_base_ok & tag_m_ok & tag_b_ok & ~tag_qwait_s5;
  wire tag_fail = tag_m_soft | tag_b_soft | tag_m_pool | tag_b_pool | tag_stale_s5 | tag_rng_s5 | tag_qwait_s5;

  // The cause comes from the owner. A probe refused for a token or for the pool goes back to the
  // prefetcher, and one refused for any other cause is dropped.
  wire tag_m_part = (tag_m_soft & (msh_ans_nak == NAK_PART)) | tag_m_yield;
  assign tag_prb_back = tag_is_prb_s5 & ~tag_all_ok & ~tag_rng_s5 & ~tag_qwait_s5 & ~tag_m_part &
      (tag_m_pool | tag_m_token | tag_stale_s5);

  // a demand or maintenance request waiting for a pool or credit gives way to a fill-side
  // update, and retries at once; a probe never waits for a pool, only for a credit
  wire tag_soft = tag_m_soft | tag_b_soft | tag_stale_s5;
  wire tag_pool_refuse = (tag_m_pool | tag_b_pool | tag_b_credit) & msh_fupd_valid;
  wire tag_refuse_now = tag_demand_s5 & ~tag_all_ok & (tag_soft | tag_pool_refuse);
  assign tag_drop_now = ~tag_all_ok & ((tag_is_prb_s5 & tag_fail) | (tag_is_mnt_s5 & (tag_soft | tag_pool_refuse)));
  assign tag_commit_s5 = tag_valid_s5 & tag_all_ok;
  assign tag_effect_s5 = tag_commit_s5 & ~tag_refuse_s5 & ~tag_pay_s5[P_RETRY];
  assign tag_wake_now = tag_refuse_s5 ? tag_pay_s5[P_WAKE+:WAKE_W] :
      {tag_b_soft | (tag_pool_refuse & (tag_b_pool | tag_b_credit)), tag_m_soft | (tag_pool_refuse & tag_m_pool)};
  assign tag_refused_out = tag_refuse_s5 | tag_refuse_now;
  assign tag_pool_now = tag_pool_refuse & ~tag_soft;

  // a demand line refused on its partition's MSHR_MAX or WB_MAX is marked in the slave, which
  // tells the two by the wake class
  wire tag_b_part = tag_need_push & (wbb_push_nak == NAK_PART);
  assign tag_quota_out = tag_refuse_now & ~tag_refuse_s5 & (tag_m_part | tag_b_part);

  assign tag_leave_s5  = tag_all_ok | tag_refuse_now | tag_drop_now;

  // status and fires toward the owners
  // These are a copy of the decision of their own, apart from the enables of the stage-5
  // registers, so that no buffer tree stands between an answer and a port. Everything but the
  // answers is folded from stage-5 flops first, and dont_touch keeps synthesis from joining the
  // copy with the enables.
  wire tag_out_ready = tag_valid_s5 & tag_base_ok & ~tag_qwait_s5;
  wire tag_out_take = tag_out_ready & ~tag_refuse_s5 & ~tag_pay_s5[P_RETRY];
  wire tag_out_quit = tag_out_ready & (tag_refuse_s5 | tag_pay_s5[P_RETRY]);
  wire tag_out_early = tag_valid_s5 & ((tag_demand_s5 & tag_stale_s5) |
      (tag_is_prb_s5 & (tag_stale_s5 | tag_rng_s5 | tag_qwait_s5)));
  wire tag_out_dm = tag_valid_s5 & (tag_demand_s5 | tag_is_mnt_s5);
  wire tag_out_prb = tag_valid_s5 & tag_is_prb_s5;

  wire tag_out_mdm = tag_out_dm & tag_mv_s5;
  wire tag_out_ydm = tag_valid_s5 & tag_demand_s5 & tag_mv_s5 & tag_part_other & msh_ans_room;
  wire tag_out_mprb = tag_out_prb & tag_mv_s5;
  wire tag_out_pdm = tag_out_dm & tag_need_push;
  wire tag_out_pprb = tag_out_prb & tag_need_push;
  wire tag_out_adm = tag_out_dm & tag_need_entry;
  wire tag_out_aprb = tag_out_prb & tag_need_entry;

  // answer decode, one owner answer each
  wire tag_out_bprb = tag_out_prb & tag_bare_s5;
  wire tag_ok_msh = (~tag_mv_s5 | (msh_ans_nak == NAK_NONE)) & ~(tag_bare_s5 & (msh_ans_nak == NAK_TOKEN));
  wire tag_ok_push = ~tag_need_push | ((wbb_push_nak == NAK_NONE) & wbb_credit_valid);
  wire tag_ok_entry = ~tag_need_entry | (wbb_ans_nak == NAK_NONE);
  (* dont_touch = "true" *) wire tag_gone_msh =
      (tag_out_mdm & ((msh_ans_nak == NAK_PART) | (msh_ans_nak == NAK_LINE) | (msh_ans_nak == NAK_TOKEN) |
      (msh_fupd_valid & (msh_ans_nak == NAK_POOL)))) | (tag_out_ydm & (msh_ans_nak == NAK_POOL)) |
      (tag_out_mprb & ((msh_ans_nak == NAK_POOL) | (msh_ans_nak == NAK_PART) | (msh_ans_nak == NAK_LINE) |
      (msh_ans_nak == NAK_TOKEN))) | (tag_out_bprb & (msh_ans_nak == NAK_TOKEN));
  (* dont_touch = "true" *) wire tag_gone_push =
      (tag_out_pdm & ((wbb_push_nak == NAK_PART) | (wbb_push_nak == NAK_LINE) |
      (msh_fupd_valid & ((wbb_push_nak == NAK_POOL) | ((wbb_push_nak == NAK_NONE) & ~wbb_credit_valid))))) |
      (tag_out_pprb & ((wbb_push_nak == NAK_POOL) | (wbb_push_nak == NAK_PART) | (wbb_push_nak == NAK_LINE)));
  (* dont_touch = "true" *) wire tag_gone_entry =
      (tag_out_adm & ((wbb_ans_nak == NAK_PART) | (wbb_ans_nak == NAK_LINE) |
      (msh_fupd_valid & (wbb_ans_nak == NAK_POOL)))) |
      (tag_out_aprb & ((wbb_ans_nak == NAK_POOL) | (wbb_ans_nak == NAK_PART) | (wbb_ans_nak == NAK_LINE)));
  wire tag_ans_ok = tag_ok_msh & tag_ok_push & tag_ok_entry;
  wire tag_ans_gone = tag_gone_msh | tag_gone_push | tag_gone_entry;

  (* dont_touch = "true" *) wire tag_out_commit = tag_out_take & tag_ans_ok;
  (* dont_touch = "true" *) wire tag_out_leave = (tag_out_quit & tag_ans_ok) | tag_out_early | tag_ans_gone;
  (* dont_touch = "true" *) wire tag_out_hold =
      tag_valid_s5 & ~tag_out_early & ~(tag_out_ready & tag_ans_ok) & ~tag_ans_gone;
  (* dont_touch = "true" *) wire tag_out_mfire = tag_mv_s5 & tag_out_take & tag_ans_ok;
  (* dont_touch = "true" *) wire tag_out_bfire = tag_bv_s5 & tag_out_take & tag_ans_ok;
  (* dont_touch = "true" *) wire tag_out_dfire = tag_dv_s5 & tag_out_take & tag_ans_ok;

  // A request refused or retried in stage 4 leaves without a commit. Its commands were cleared
  // in stage 4, so no promise stands for it.
  assign tag_s5_commit = tag_out_commit;
  assign tag_s5_leave  = tag_out_leave;
  assign tag_s5_hold   = tag_out_hold;

  assign tag_mcmd_fire = tag_out_mfire;
  assign tag_bcmd_fire = tag_out_bfire;
  assign tag_dop_fire  = tag_out_dfire;

endmodule
