module fl_tag_s5 (
    clk,
    rst_n,
    tag_hold_s5,
    tag_adv,
    tag_park_valid_q,
    tag_part_behind,
    tag_park_req_q,
    tag_valid_s4,
    tag_valid_s5,
    tag_req_s5,
    tag_saw_s5,
    tag_evt,
    tag_req_s4,
    tag_out_s4,
    tag_wake_s4,
    tag_slverr_s4,
    tag_mcmd_v_s4,
    tag_mcmd_op_s4,
    tag_noalloc_s4,
    tag_prefetch_s4,
    tag_from_wbb_s4,
    tag_bcmd_v_s4,
    tag_bcmd_op_s4,
    tag_bcmd_addr_s4,
    tag_bcmd_part_s4,
    tag_dop_v_s4,
    tag_dop_rd_s4,
    tag_dop_wr_s4,
    tag_way_s4,
    tag_tag_we_s4,
    tag_edit_s4,
    tag_edit_keep_s4,
    tag_edit_set_s4,
    tag_lost_keep_s4,
    tag_rs_we_s4,
    tag_rs_new_s4,
    tag_adopt_cand_s4,
    tag_ev_s4,
    tag_ev_vpart_s4,
    tag_mon_vvalid_s4,
    tag_mon_vaddr_s4,
    tag_mon_vdirty_s4,
    tag_err_valid_s4,
    tag_err_code_s4,
    tag_err_way_s4,
    tag_err_ce_cnt_s4,
    tag_err_ue_cnt_s4,
    tag_promote_s4,
    tag_trig_s4,
    tag_prb_alloc_s4,
    tag_mans_retry_s4,
    tag_merge_block_s4,
    tag_refused_s4,
    tag_keep_s4,
    tag_payload_s4,
    tag_midx_s4,
    tag_busy_s4,
    tag_widx_s4,
    tag_wdata_s4,
    tag_wstrb_s4,
    tag_miss_s4,
    tag_mhit_s4,
    tag_whit_s4,
    tag_wfull_s4,
    tag_mask_s4,
    tag_quota_s4,
    tag_near_s4,
    tag_next_valid_s4,
    tag_next_req_s4,
    tag_next_miss_s4,
    tag_next_mhit_s4,
    tag_next_midx_s4,
    tag_next_whit_s4,
    tag_next_widx_s4,
    tag_next_wfull_s4,
    tag_drd_stall_s4,
    msh_fupd_valid,
    mnt_rng_active,
    mnt_rng_base,
    mnt_rng_limit,
    qos_way_mask,
    qos_ret_quota,
    qos_pf_near,
    tag_qos_mode_q,
    axs_quota_wait,
    qos_lfsr,
    qos_lfsr_loaded,
    tag_lfsr_step,
    tag_twb_room,
    tag_twb_push,
    tag_row_new_s5,
    tag_rs_we_s5,
    tag_rs_wdata_s5,
    tag_leave_s5,
    tag_s5_commit,
    tag_s5_leave,
    tag_s5_hold,
    tag_cand_valid,
    tag_cand_src,
    tag_cand_addr,
    tag_cand_part,
    tag_cand_miss,
    tag_cand_alloc,
    tag_cand_push,
    tag_cand_mhit,
    tag_cand_midx,
    tag_cand_bhit,
    tag_cand_bidx,
    tag_cand_bfull,
    tag_mcmd_valid,
    tag_mcmd_op,
    tag_mcmd_idx,
    tag_mcmd_addr,
    tag_mcmd_set,
    tag_mcmd_way,
    tag_mcmd_noalloc,
    tag_mcmd_prefetch,
    tag_mcmd_part,
    tag_mcmd_tgt,
    tag_mcmd_rob,
    tag_mcmd_wdb,
    tag_mcmd_data,
    tag_mcmd_strb,
    tag_mcmd_from_wbb,
    tag_mcmd_fire,
    tag_mcmd_promote,
    msh_ans_nak,
    msh_ans_room,
    tag_bcmd_valid,
    tag_bcmd_op,
    tag_bcmd_idx,
    tag_bcmd_addr,
    tag_bcmd_part,
    tag_bcmd_data,
    tag_bcmd_strb,
    tag_bcmd_mnt,
    tag_bcmd_fire,
    wbb_ans_nak,
    wbb_push_nak,
    wbb_credit_valid,
    tag_dop_valid,
    dat_dop_credit,
    tag_dop_bank,
    tag_dop_row,
    tag_dop_rd,
    tag_dop_wr,
    tag_dop_data,
    tag_dop_strb,
    tag_dop_addr,
    tag_dop_fire,
    tag_rans_valid,
    tag_rans_rob,
    tag_rans_kind,
    tag_rans_resp,
    tag_rans_wake,
    tag_rans_now,
    tag_rans_quota,
    tag_wans_valid,
    tag_wans_wdb,
    tag_wans_kind,
    tag_wans_resp,
    tag_wans_wake,
    tag_wans_now,
    tag_wans_quota,
    tag_mans_valid,
    tag_mans_retry,
    tag_prb_done,
    tag_prb_alloc,
    tag_prb_retry,
    tag_prb_addr,
    tag_trig_valid,
    tag_trig_addr,
    tag_trig_part,
    tag_ev_valid,
    tag_ev_part,
    tag_ev_hit,
    tag_ev_miss,
    tag_ev_pf_issue,
    tag_ev_pf_used,
    tag_ev_alloc,
    tag_ev_evict,
    tag_ev_vpart,
    tag_ev_vtouched,
    tag_ev_vunused,
    tag_ev_inval,
    tag_ev_retain,
    tag_ev_release,
    tag_err_valid,
    tag_err_code,
    tag_err_info,
    tag_err_ce_cnt,
    tag_err_ue_cnt,
    tag_mon_valid,
    tag_mon_src,
    tag_mon_out,
    tag_mon_addr,
    tag_mon_set,
    tag_mon_part,
    tag_mon_way,
    tag_mon_vvalid,
    tag_mon_vaddr,
    tag_mon_vpart,
    tag_mon_vdirty,
    tag_mon_busy,
    tag_mon_retained,
    tag_mon_rob,
    tag_mon_wdb
);
  parameter integer BUILD = 0;

  `include "fl_params.vh"
  `include "fl_defs.vh"
  `include "fl_tag_req.vh"
  `include "fl_tag_s5.vh"

  input wire clk;
  input wire rst_n;
  input wire tag_hold_s5;
  input wire tag_adv;
  input wire tag_park_valid_q;
  input wire [PARTS-1:0] tag_part_behind;
  input wire tag_valid_s4;
  input wire tag_valid_s5;
  input wire [REQ_W-1:0] tag_req_s5;
  input wire [REQ_W-1:0] tag_req_s4;
  input wire [REQ_W-1:0] tag_park_req_q;
  input wire [WAKE_W-1:0] tag_saw_s5;
  input wire [WAKE_W-1:0] tag_evt;

  // stage-4 decision
  input wire [MOUT_W-1:0] tag_out_s4;
  input wire [WAKE_W-1:0] tag_wake_s4;
  input wire tag_slverr_s4;
  input wire tag_mcmd_v_s4;
  input wire [MCMD_W-1:0] tag_mcmd_op_s4;
  input wire tag_noalloc_s4;
  input wire tag_prefetch_s4;
  input wire tag_from_wbb_s4;
  input wire tag_bcmd_v_s4;
  input wire [BCMD_W-1:0] tag_bcmd_op_s4;
  input wire [LA_W-1:0] tag_bcmd_addr_s4;
  input wire [PART_W-1:0] tag_bcmd_part_s4;
  input wire tag_dop_v_s4;
  input wire tag_dop_rd_s4;
  input wire tag_dop_wr_s4;
  input wire [WAY_W-1:0] tag_way_s4;
  input wire tag_tag_we_s4;
  input wire tag_edit_s4;
  input wire [TENT_W-1:0] tag_edit_keep_s4;
  input wire [TENT_W-1:0] tag_edit_set_s4;
  input wire [WAYS-1:0] tag_lost_keep_s4;
  input wire tag_rs_we_s4;
  input wire [RS_BITS-1:0] tag_rs_new_s4;
  input wire tag_adopt_cand_s4;
  input wire [9:0] tag_ev_s4;
  input wire [PART_W-1:0] tag_ev_vpart_s4;
  input wire tag_mon_vvalid_s4;
  input wire [LA_W-1:0] tag_mon_vaddr_s4;
  input wire tag_mon_vdirty_s4;
  input wire tag_err_valid_s4;
  input wire [ERR_W-1:0] tag_err_code_s4;
  input wire [WAY_W-1:0] tag_err_way_s4;
  input wire [WAY_W:0] tag_err_ce_cnt_s4;
  input wire [WAY_W:0] tag_err_ue_cnt_s4;
  input wire tag_promote_s4;
  input wire tag_trig_s4;
  input wire tag_prb_alloc_s4;
  input wire tag_mans_retry_s4;
  input wire tag_merge_block_s4;
  input wire tag_refused_s4;
  input wire tag_keep_s4;
  input wire [WAYS*TENT_W-1:0] tag_payload_s4;
  input wire [MSHR_W-1:0] tag_midx_s4;
  input wire [WAYS-1:0] tag_busy_s4;
  input wire [WBB_W-1:0] tag_widx_s4;
  input wire [DATA_W-1:0] tag_wdata_s4;
  input wire [STRB_W-1:0] tag_wstrb_s4;
  input wire tag_miss_s4;
  input wire tag_mhit_s4;
  input wire tag_whit_s4;
  input wire tag_wfull_s4;
  input wire [WAYS-1:0] tag_mask_s4;
  input wire [1:0] tag_quota_s4;
  input wire tag_near_s4;
  input wire tag_next_valid_s4;
  input wire [REQ_W-1:0] tag_next_req_s4;
  input wire tag_next_miss_s4;
  input wire tag_next_mhit_s4;
  input wire [MSHR_W-1:0] tag_next_midx_s4;
  input wire tag_next_whit_s4;
  input wire [WBB_W-1:0] tag_next_widx_s4;
  input wire tag_next_wfull_s4;
  input wire tag_drd_stall_s4;

  // fill-side update waiting, running maintenance range, partition controls
  input wire msh_fupd_valid;
  input wire mnt_rng_active;
  input wire [LA_W-1:0] mnt_rng_base;
  input wire [LA_W-1:0] mnt_rng_limit;
  input wire [PARTS*WAYS-1:0] qos_way_mask;
  input wire [PARTS*2-1:0] qos_ret_quota;
  input wire [PARTS-1:0] qos_pf_near;
  input wire [PARTS*2-1:0] tag_qos_mode_q;
  input wire [PARTS-1:0] axs_quota_wait;
  input wire [15:0] qos_lfsr;
  input wire qos_lfsr_loaded;
  output wire tag_lfsr_step;

  // tag write buffer and replacement-state write
  input wire tag_twb_room;
  output wire tag_twb_push;
  output wire [TROW_BITS-1:0] tag_row_new_s5;
  output wire tag_rs_we_s5;
  output wire [RROW_W-1:0] tag_rs_wdata_s5;
  output wire tag_leave_s5;

  // stage-5 status and the next candidate
  output wire tag_s5_commit;
  output wire tag_s5_leave;
  output wire tag_s5_hold;
  output wire tag_cand_valid;
  output wire [MSRC_W-1:0] tag_cand_src;
  output wire [LA_W-1:0] tag_cand_addr;
  output wire [PART_W-1:0] tag_cand_part;
  output wire tag_cand_miss;
  output wire tag_cand_alloc;
  output wire tag_cand_push;
  output wire tag_cand_mhit;
  output wire [MSHR_W-1:0] tag_cand_midx;
  output wire tag_cand_bhit;
  output wire [WBB_W-1:0] tag_cand_bidx;
  output wire tag_cand_bfull;

  // mshr command
  output wire tag_mcmd_valid;
  output wire [MCMD_W-1:0] tag_mcmd_op;
  output wire [MSHR_W-1:0] tag_mcmd_idx;
  output wire [LA_W-1:0] tag_mcmd_addr;
  output wire [SET_W-1:0] tag_mcmd_set;
  output wire [WAY_W-1:0] tag_mcmd_way;
  output wire tag_mcmd_noalloc;
  output wire tag_mcmd_prefetch;
  output wire [PART_W-1:0] tag_mcmd_part;
  output wire [TGT_KIND_W-1:0] tag_mcmd_tgt;
  output wire [ROB_W-1:0] tag_mcmd_rob;
  output wire [WDB_W-1:0] tag_mcmd_wdb;
  output wire [DATA_W-1:0] tag_mcmd_data;
  output wire [STRB_W-1:0] tag_mcmd_strb;
  output wire tag_mcmd_from_wbb;
  output wire tag_mcmd_fire;
  output wire tag_mcmd_promote;
  input wire [NAK_W-1:0] msh_ans_nak;
  input wire msh_ans_room;

  // write-back buffer command
  output wire tag_bcmd_valid;
  output wire [BCMD_W-1:0] tag_bcmd_op;
  output wire [WBB_W-1:0] tag_bcmd_idx;
  output wire [LA_W-1:0] tag_bcmd_addr;
  output wire [PART_W-1:0] tag_bcmd_part;
  output wire [DATA_W-1:0] tag_bcmd_data;
  output wire [STRB_W-1:0] tag_bcmd_strb;
  output wire tag_bcmd_mnt;
  output wire tag_bcmd_fire;
  input wire [NAK_W-1:0] wbb_ans_nak;
  input wire [NAK_W-1:0] wbb_push_nak;
  input wire wbb_credit_valid;

  // data bank operation
  output wire tag_dop_valid;
  input wire [1:0] dat_dop_credit;
  output wire tag_dop_bank;
  output wire [DROW_W-1:0] tag_dop_row;
  output wire tag_dop_rd;
  output wire tag_dop_wr;
  output wire [DATA_W-1:0] tag_dop_data;
  output wire [STRB_W-1:0] tag_dop_strb;
  output wire [LA_W-1:0] tag_dop_addr;
  output wire tag_dop_fire;

  // answers
  output wire tag_rans_valid;
  output wire [ROB_W-1:0] tag_rans_rob;
  output wire [1:0] tag_rans_kind;
  output wire [1:0] tag_rans_resp;
  output wire [WAKE_W-1:0] tag_rans_wake;
  output wire tag_rans_now;
  output wire tag_rans_quota;
  output wire tag_wans_valid;
  output wire [WDB_W-1:0] tag_wans_wdb;
  output wire [1:0] tag_wans_kind;
  output wire [1:0] tag_wans_resp;
  output wire [WAKE_W-1:0] tag_wans_wake;
  output wire tag_wans_now;
  output wire tag_wans_quota;
  output wire tag_mans_valid;
  output wire tag_mans_retry;
  output wire tag_prb_done;
  output wire tag_prb_alloc;
  output wire tag_prb_retry;
  output wire [LA_W-1:0] tag_prb_addr;
  output wire tag_trig_valid;
  output wire [LA_W-1:0] tag_trig_addr;
  output wire [PART_W-1:0] tag_trig_part;

  // events
  output wire tag_ev_valid;
  output wire [PART_W-1:0] tag_ev_part;
  output wire tag_ev_hit;
  output wire tag_ev_miss;
  output wire tag_ev_pf_issue;
  output wire tag_ev_pf_used;
  output wire tag_ev_alloc;
  output wire tag_ev_evict;
  output wire [PART_W-1:0] tag_ev_vpart;
  output wire tag_ev_vtouched;
  output wire tag_ev_vunused;
  output wire tag_ev_inval;
  output wire tag_ev_retain;
  output wire tag_ev_release;

  // errors
  output wire tag_err_valid;
  output wire [ERR_W-1:0] tag_err_code;
  output wire [LA_W-1:0] tag_err_info;
  output wire [WAY_W:0] tag_err_ce_cnt;
  output wire [WAY_W:0] tag_err_ue_cnt;

  // commit monitor
  output wire tag_mon_valid;
  output wire [MSRC_W-1:0] tag_mon_src;
  output wire [MOUT_W-1:0] tag_mon_out;
  output wire [LA_W-1:0] tag_mon_addr;
  output wire [SET_W-1:0] tag_mon_set;
  output wire [PART_W-1:0] tag_mon_part;
  output wire [WAY_W-1:0] tag_mon_way;
  output wire tag_mon_vvalid;
  output wire [LA_W-1:0] tag_mon_vaddr;
  output wire [PART_W-1:0] tag_mon_vpart;
  output wire tag_mon_vdirty;
  output wire [WAYS-1:0] tag_mon_busy;
  output wire tag_mon_retained;
  output wire [ROB_W-1:0] tag_mon_rob;
  output wire [WDB_W-1:0] tag_mon_wdb;

  wire [PAY_W-1:0] tag_pay_s5;
  wire [PAY_W-1:0] tag_pay_park;
  wire tag_mv_s5;
  wire tag_bv_s5;
  wire tag_dv_s5;
  wire tag_promote_s5;
  wire [SET_W-1:0] tag_out_set_s5;
  wire [WAY_W-1:0] tag_out_way_s5;
  wire [ROB_W-1:0] tag_out_rob_s5;
  wire [WDB_W-1:0] tag_out_wdb_s5;
  wire [LA_W-1:0] tag_out_daddr_s5;
  wire tag_commit_s5;
  wire tag_effect_s5;
  wire tag_refused_out;
  wire [WAKE_W-1:0] tag_wake_now;
  wire tag_pool_now;
  wire tag_stale_s5;
  wire tag_quota_out;
  wire tag_prb_back;
  wire tag_drop_now;
  wire tag_adopt;

  // stage-5 and parking registers, next candidate

  fl_tag_s5_reg #(
      .BUILD(BUILD)
  ) u_reg (
      .clk(clk),
      .rst_n(rst_n),
      .tag_hold_s5(tag_hold_s5),
      .tag_adv(tag_adv),
      .tag_valid_s4(tag_valid_s4),
      .tag_req_s4(tag_req_s4),
      .tag_park_valid_q(tag_park_valid_q),
      .tag_park_req_q(tag_park_req_q),
      .tag_out_s4(tag_out_s4),
      .tag_wake_s4(tag_wake_s4),
      .tag_slverr_s4(tag_slverr_s4),
      .tag_mcmd_v_s4(tag_mcmd_v_s4),
      .tag_mcmd_op_s4(tag_mcmd_op_s4),
      .tag_noalloc_s4(tag_noalloc_s4),
      .tag_prefetch_s4(tag_prefetch_s4),
      .tag_from_wbb_s4(tag_from_wbb_s4),
      .tag_bcmd_v_s4(tag_bcmd_v_s4),
      .tag_bcmd_op_s4(tag_bcmd_op_s4),
      .tag_bcmd_addr_s4(tag_bcmd_addr_s4),
      .tag_bcmd_part_s4(tag_bcmd_part_s4),
      .tag_dop_v_s4(tag_dop_v_s4),
      .tag_dop_rd_s4(tag_dop_rd_s4),
      .tag_dop_wr_s4(tag_dop_wr_s4),
      .tag_way_s4(tag_way_s4),
      .tag_tag_we_s4(tag_tag_we_s4),
      .tag_edit_s4(tag_edit_s4),
      .tag_edit_keep_s4(tag_edit_keep_s4),
      .tag_edit_set_s4(tag_edit_set_s4),
      .tag_lost_keep_s4(tag_lost_keep_s4),
      .tag_rs_we_s4(tag_rs_we_s4),
      .tag_rs_new_s4(tag_rs_new_s4),
      .tag_adopt_cand_s4(tag_adopt_cand_s4),
      .tag_ev_s4(tag_ev_s4),
      .tag_ev_vpart_s4(tag_ev_vpart_s4),
      .tag_mon_vvalid_s4(tag_mon_vvalid_s4),
      .tag_mon_vaddr_s4(tag_mon_vaddr_s4),
      .tag_mon_vdirty_s4(tag_mon_vdirty_s4),
      .tag_err_valid_s4(tag_err_valid_s4),
      .tag_err_code_s4(tag_err_code_s4),
      .tag_err_way_s4(tag_err_way_s4),
      .tag_err_ce_cnt_s4(tag_err_ce_cnt_s4),
      .tag_err_ue_cnt_s4(tag_err_ue_cnt_s4),
      .tag_promote_s4(tag_promote_s4),
      .tag_trig_s4(tag_trig_s4),
      .tag_prb_alloc_s4(tag_prb_alloc_s4),
      .tag_mans_retry_s4(tag_mans_retry_s4),
      .tag_merge_block_s4(tag_merge_block_s4),
      .tag_refused_s4(tag_refused_s4),
      .tag_keep_s4(tag_keep_s4),
      .tag_payload_s4(tag_payload_s4),
      .tag_midx_s4(tag_midx_s4),
      .tag_busy_s4(tag_busy_s4),
      .tag_widx_s4(tag_widx_s4),
      .tag_wdata_s4(tag_wdata_s4),
      .tag_wstrb_s4(tag_wstrb_s4),
      .tag_miss_s4(tag_miss_s4),
      .tag_mhit_s4(tag_mhit_s4),
      .tag_whit_s4(tag_whit_s4),
      .tag_wfull_s4(tag_wfull_s4),
      .tag_mask_s4(tag_mask_s4),
      .tag_quota_s4(tag_quota_s4),
      .tag_near_s4(tag_near_s4),
      .tag_next_valid_s4(tag_next_valid_s4),
      .tag_next_req_s4(tag_next_req_s4),
      .tag_next_miss_s4(tag_next_miss_s4),
      .tag_next_mhit_s4(tag_next_mhit_s4),
      .tag_next_midx_s4(tag_next_midx_s4),
      .tag_next_whit_s4(tag_next_whit_s4),
      .tag_next_widx_s4(tag_next_widx_s4),
      .tag_next_wfull_s4(tag_next_wfull_s4),
      .tag_drd_stall_s4(tag_drd_stall_s4),
      .tag_pay_s5(tag_pay_s5),
      .tag_pay_park(tag_pay_park),
      .tag_mv_s5(tag_mv_s5),
      .tag_bv_s5(tag_bv_s5),
      .tag_dv_s5(tag_dv_s5),
      .tag_promote_s5(tag_promote_s5),
      .tag_out_set_s5(tag_out_set_s5),
      .tag_out_way_s5(tag_out_way_s5),
      .tag_out_rob_s5(tag_out_rob_s5),
      .tag_out_wdb_s5(tag_out_wdb_s5),
      .tag_out_daddr_s5(tag_out_daddr_s5),
      .tag_cand_valid(tag_cand_valid),
      .tag_cand_src(tag_cand_src),
      .tag_cand_addr(tag_cand_addr),
      .tag_cand_part(tag_cand_part),
      .tag_cand_miss(tag_cand_miss),
      .tag_cand_alloc(tag_cand_alloc),
      .tag_cand_push(tag_cand_push),
      .tag_cand_mhit(tag_cand_mhit),
      .tag_cand_midx(tag_cand_midx),
      .tag_cand_bhit(tag_cand_bhit),
      .tag_cand_bidx(tag_cand_bidx),
      .tag_cand_bfull(tag_cand_bfull)
  );

  // commit decision

  fl_tag_s5_commit #(
      .BUILD(BUILD)
  ) u_commit (
      .clk(clk),
      .rst_n(rst_n),
      .tag_hold_s5(tag_hold_s5),
      .tag_park_valid_q(tag_park_valid_q),
      .tag_part_behind(tag_part_behind),
      .tag_park_req_q(tag_park_req_q),
      .tag_valid_s4(tag_valid_s4),
      .tag_req_s4(tag_req_s4),
      .tag_valid_s5(tag_valid_s5),
      .tag_req_s5(tag_req_s5),
      .tag_pay_s5(tag_pay_s5),
      .tag_pay_park(tag_pay_park),
      .tag_mv_s5(tag_mv_s5),
      .tag_bv_s5(tag_bv_s5),
      .tag_dv_s5(tag_dv_s5),
      .tag_mask_s4(tag_mask_s4),
      .tag_quota_s4(tag_quota_s4),
      .tag_near_s4(tag_near_s4),
      .qos_way_mask(qos_way_mask),
      .qos_ret_quota(qos_ret_quota),
      .qos_pf_near(qos_pf_near),
      .axs_quota_wait(axs_quota_wait),
      .mnt_rng_active(mnt_rng_active),
      .mnt_rng_base(mnt_rng_base),
      .mnt_rng_limit(mnt_rng_limit),
      .msh_fupd_valid(msh_fupd_valid),
      .tag_twb_room(tag_twb_room),
      .msh_ans_nak(msh_ans_nak),
      .msh_ans_room(msh_ans_room),
      .wbb_ans_nak(wbb_ans_nak),
      .wbb_push_nak(wbb_push_nak),
      .wbb_credit_valid(wbb_credit_valid),
      .dat_dop_credit(dat_dop_credit),
      .tag_leave_s5(tag_leave_s5),
      .tag_s5_commit(tag_s5_commit),
      .tag_s5_leave(tag_s5_leave),
      .tag_s5_hold(tag_s5_hold),
      .tag_commit_s5(tag_commit_s5),
      .tag_effect_s5(tag_effect_s5),
      .tag_refused_out(tag_refused_out),
      .tag_wake_now(tag_wake_now),
      .tag_pool_now(tag_pool_now),
      .tag_stale_s5(tag_stale_s5),
      .tag_quota_out(tag_quota_out),
      .tag_prb_back(tag_prb_back),
      .tag_drop_now(tag_drop_now),
      .tag_mcmd_fire(tag_mcmd_fire),
      .tag_bcmd_fire(tag_bcmd_fire),
      .tag_dop_fire(tag_dop_fire)
  );

  // row edit and encode, replacement state, adoption

  fl_tag_s5_row #(
      .BUILD(BUILD)
  ) u_row (
      .clk(clk),
      .rst_n(rst_n),
      .tag_req_s5(tag_req_s5),
      .tag_pay_s5(tag_pay_s5),
      .tag_effect_s5(tag_effect_s5),
      .tag_qos_mode_q(tag_qos_mode_q),
      .qos_lfsr(qos_lfsr),
      .qos_lfsr_loaded(qos_lfsr_loaded),
      .tag_lfsr_step(tag_lfsr_step),
      .tag_adopt(tag_adopt),
      .tag_twb_push(tag_twb_push),
      .tag_row_new_s5(tag_row_new_s5),
      .tag_rs_we_s5(tag_rs_we_s5),
      .tag_rs_wdata_s5(tag_rs_wdata_s5)
  );

  // answers, events, errors and the commit monitor

  fl_tag_s5_ans #(
      .BUILD(BUILD)
  ) u_ans (
      .clk(clk),
      .rst_n(rst_n),
      .tag_valid_s5(tag_valid_s5),
      .tag_req_s5(tag_req_s5),
      .tag_pay_s5(tag_pay_s5),
      .tag_saw_s5(tag_saw_s5),
      .tag_evt(tag_evt),
      .tag_leave_s5(tag_leave_s5),
      .tag_commit_s5(tag_commit_s5),
      .tag_effect_s5(tag_effect_s5),
      .tag_refused_out(tag_refused_out),
      .tag_wake_now(tag_wake_now),
      .tag_pool_now(tag_pool_now),
      .tag_stale_s5(tag_stale_s5),
      .tag_quota_out(tag_quota_out),
      .tag_prb_back(tag_prb_back),
      .tag_drop_now(tag_drop_now),
      .tag_adopt(tag_adopt),
      .tag_rans_valid(tag_rans_valid),
      .tag_rans_rob(tag_rans_rob),
      .tag_rans_kind(tag_rans_kind),
      .tag_rans_resp(tag_rans_resp),
      .tag_rans_wake(tag_rans_wake),
      .tag_rans_now(tag_rans_now),
      .tag_rans_quota(tag_rans_quota),
      .tag_wans_valid(tag_wans_valid),
      .tag_wans_wdb(tag_wans_wdb),
      .tag_wans_kind(tag_wans_kind),
      .tag_wans_resp(tag_wans_resp),
      .tag_wans_wake(tag_wans_wake),
      .tag_wans_now(tag_wans_now),
      .tag_wans_quota(tag_wans_quota),
      .tag_mans_valid(tag_mans_valid),
      .tag_mans_retry(tag_mans_retry),
      .tag_prb_done(tag_prb_done),
      .tag_prb_alloc(tag_prb_alloc),
      .tag_prb_retry(tag_prb_retry),
      .tag_prb_addr(tag_prb_addr),
      .tag_trig_valid(tag_trig_valid),
      .tag_trig_addr(tag_trig_addr),
      .tag_trig_part(tag_trig_part),
      .tag_ev_valid(tag_ev_valid),
      .tag_ev_part(tag_ev_part),
      .tag_ev_hit(tag_ev_hit),
      .tag_ev_miss(tag_ev_miss),
      .tag_ev_pf_issue(tag_ev_pf_issue),
      .tag_ev_pf_used(tag_ev_pf_used),
      .tag_ev_alloc(tag_ev_alloc),
      .tag_ev_evict(tag_ev_evict),
      .tag_ev_vpart(tag_ev_vpart),
      .tag_ev_vtouched(tag_ev_vtouched),
      .tag_ev_vunused(tag_ev_vunused),
      .tag_ev_inval(tag_ev_inval),
      .tag_ev_retain(tag_ev_retain),
      .tag_ev_release(tag_ev_release),
      .tag_err_valid(tag_err_valid),
      .tag_err_code(tag_err_code),
      .tag_err_info(tag_err_info),
      .tag_err_ce_cnt(tag_err_ce_cnt),
      .tag_err_ue_cnt(tag_err_ue_cnt),
      .tag_mon_valid(tag_mon_valid),
      .tag_mon_src(tag_mon_src),
      .tag_mon_out(tag_mon_out),
      .tag_mon_addr(tag_mon_addr),
      .tag_mon_set(tag_mon_set),
      .tag_mon_part(tag_mon_part),
      .tag_mon_way(tag_mon_way),
      .tag_mon_vvalid(tag_mon_vvalid),
      .tag_mon_vaddr(tag_mon_vaddr),
      .tag_mon_vpart(tag_mon_vpart),
      .tag_mon_vdirty(tag_mon_vdirty),
      .tag_mon_busy(tag_mon_busy),
      .tag_mon_retained(tag_mon_retained),
      .tag_mon_rob(tag_mon_rob),
      .tag_mon_wdb(tag_mon_wdb)
  );

  // commands to the owners
  wire [SET_W-1:0] tag_set_s5 = tag_out_set_s5;
  wire [WAY_W-1:0] tag_way_s5 = tag_out_way_s5;

  assign tag_mcmd_valid = tag_mv_s5;
  assign tag_mcmd_op = tag_pay_s5[P_MOP+:MCMD_W];
  assign tag_mcmd_idx = tag_pay_s5[P_MIDX+:MSHR_W];
  assign tag_mcmd_addr = tag_pay_s5[P_ADDR+:LA_W];
  assign tag_mcmd_set = tag_set_s5;
  assign tag_mcmd_way = tag_way_s5;
  assign tag_mcmd_noalloc = tag_pay_s5[P_NOALLOC];
  assign tag_mcmd_prefetch = tag_pay_s5[P_PREFETCH];
  assign tag_mcmd_part = tag_pay_s5[P_PART+:PART_W];
  assign tag_mcmd_tgt = tag_pay_s5[P_TGT+:TGT_KIND_W];
  assign tag_mcmd_rob = tag_out_rob_s5;
  assign tag_mcmd_wdb = tag_out_wdb_s5;
  assign tag_mcmd_data = tag_pay_s5[P_WDATA+:DATA_W];
  assign tag_mcmd_strb = tag_pay_s5[P_WSTRB+:STRB_W];
  assign tag_mcmd_from_wbb = tag_pay_s5[P_FROM_WBB];

  // A refused maintenance step promotes the prefetch read of its way. It has no command and no
  // check of stage 5 to wait for, so it leaves in its first cycle there, and the promotion is
  // taken from the stage-5 registers beside the set and way.
  assign tag_mcmd_promote = tag_promote_s5;

  assign tag_bcmd_valid = tag_bv_s5;
  assign tag_bcmd_op = tag_pay_s5[P_BOP+:BCMD_W];
  assign tag_bcmd_idx = tag_pay_s5[P_WIDX+:WBB_W];
  assign tag_bcmd_addr = tag_pay_s5[P_BADDR+:LA_W];
  assign tag_bcmd_part = tag_pay_s5[P_BPART+:PART_W];
  assign tag_bcmd_data = tag_pay_s5[P_WDATA+:DATA_W];
  assign tag_bcmd_strb = tag_pay_s5[P_WSTRB+:STRB_W];
  assign tag_bcmd_mnt = tag_pay_s5[P_MNT];

  assign tag_dop_valid = tag_dv_s5;
  assign tag_dop_bank = tag_set_s5[1];
  assign tag_dop_rd = tag_pay_s5[P_DRD];
  assign tag_dop_wr = tag_pay_s5[P_DWR];
  assign tag_dop_data = tag_pay_s5[P_WDATA+:DATA_W];
  assign tag_dop_strb = tag_pay_s5[P_DSTRB+:STRB_W];
  assign tag_dop_addr = tag_out_daddr_s5;

  generate
    if (SET_W > 2) begin : g_dop_row
      assign tag_dop_row = {tag_set_s5[SET_W-1:2], tag_way_s5};
    end else begin : g_dop_way
      assign tag_dop_row = tag_way_s5;
    end
  endgenerate

endmodule
