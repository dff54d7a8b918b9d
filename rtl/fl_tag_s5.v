module fl_tag_s5 (
    clk,
    rst_n,
    tag_hold_s5,
    tag_adv,
    tag_park_valid_q,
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
    tag_drd_pend_valid,
    tag_drd_pend_set,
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

  localparam integer TP_RETAINED = TAG_W + PART_W + 1;
  localparam [TCHK_W-1:0] TCHK_LOST = {{(TCHK_W - 2) {1'b0}}, 2'b11};

  // lfsr taps of the adoption sequence
  localparam integer LFSR_T0 = 15;
  localparam integer LFSR_T1 = 13;
  localparam integer LFSR_T2 = 12;
  localparam integer LFSR_T3 = 10;

  input wire clk;
  input wire rst_n;
  input wire tag_hold_s5;
  input wire tag_adv;
  input wire tag_park_valid_q;
  input wire tag_valid_s4;
  input wire tag_valid_s5;
  // stage 5 reads only the op of the maintenance fields
  /* verilator lint_off UNUSEDSIGNAL */
  input wire [REQ_W-1:0] tag_req_s5;
  input wire [REQ_W-1:0] tag_req_s4;
  input wire [REQ_W-1:0] tag_park_req_q;
  /* verilator lint_on UNUSEDSIGNAL */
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
  input wire [2*DRD_SLOTS-1:0] tag_drd_pend_valid;
  input wire [2*DRD_SLOTS*SET_W-1:0] tag_drd_pend_set;
  input wire [WAYS-1:0] tag_mask_s4;
  input wire [1:0] tag_quota_s4;
  input wire tag_near_s4;
  input wire tag_next_valid_s4;
  // the candidate register takes the source, line and partition of the record
  /* verilator lint_off UNUSEDSIGNAL */
  input wire [REQ_W-1:0] tag_next_req_s4;
  /* verilator lint_on UNUSEDSIGNAL */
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
  // adoption reads the feedback taps and bit 0 only
  /* verilator lint_off UNUSEDSIGNAL */
  input wire [15:0] qos_lfsr;
  /* verilator lint_on UNUSEDSIGNAL */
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

  genvar w;

  // stage 5 registers

  reg [MOUT_W-1:0] tag_out_s5;
  reg tag_refuse_s5;
  reg [WAKE_W-1:0] tag_wake_s5;
  reg tag_slverr_s5;
  reg [MCMD_W-1:0] tag_mcmd_op_s5;
  reg [MSHR_W-1:0] tag_midx_s5;
  reg tag_noalloc_s5;
  reg tag_prefetch_s5;
  reg tag_from_wbb_s5;
  reg [BCMD_W-1:0] tag_bcmd_op_s5;
  reg [WBB_W-1:0] tag_widx_s5;
  reg [LA_W-1:0] tag_bcmd_addr_s5;
  reg [PART_W-1:0] tag_bcmd_part_s5;
  reg tag_dop_rd_s5;
  reg tag_dop_wr_s5;
  reg [WAY_W-1:0] tag_way_s5;
  reg tag_tag_we_s5;
  reg [WAYS*TENT_W-1:0] tag_payload_s5;
  reg tag_edit_s5;
  reg [TENT_W-1:0] tag_edit_keep_s5;
  reg [TENT_W-1:0] tag_edit_set_s5;
  reg [WAYS-1:0] tag_lost_keep_s5;
  reg tag_rs_we_q5;
  reg [RS_BITS-1:0] tag_rs_new_s5;
  reg tag_adopt_cand_s5;
  reg [9:0] tag_ev_s5;
  reg [PART_W-1:0] tag_ev_vpart_s5;
  reg tag_mon_vvalid_s5;
  reg [LA_W-1:0] tag_mon_vaddr_s5;
  reg tag_mon_vdirty_s5;
  reg [WAYS-1:0] tag_mon_busy_s5;
  reg tag_err_valid_s5;
  reg [ERR_W-1:0] tag_err_code_s5;
  reg [WAY_W-1:0] tag_err_way_s5;
  reg [WAY_W:0] tag_err_ce_cnt_s5;
  reg [WAY_W:0] tag_err_ue_cnt_s5;
  reg tag_trig_s5;
  reg tag_prb_alloc_s5;
  reg tag_mans_retry_s5;
  reg [DATA_W-1:0] tag_wdata_s5;
  reg [STRB_W-1:0] tag_wstrb_s5;
  reg [WAYS-1:0] tag_mask_s5;
  reg [1:0] tag_quota_s5;
  reg tag_near_s5;
  reg [PART_W-1:0] tag_mcmd_part_s5;

  // parking slot
  reg [MOUT_W-1:0] tag_out_park;
  reg tag_refuse_park;
  reg [WAKE_W-1:0] tag_wake_park;
  reg tag_slverr_park;
  reg [MCMD_W-1:0] tag_mcmd_op_park;
  reg [MSHR_W-1:0] tag_midx_park;
  reg tag_noalloc_park;
  reg tag_prefetch_park;
  reg tag_from_wbb_park;
  reg [BCMD_W-1:0] tag_bcmd_op_park;
  reg [WBB_W-1:0] tag_widx_park;
  reg [LA_W-1:0] tag_bcmd_addr_park;
  reg [PART_W-1:0] tag_bcmd_part_park;
  reg tag_dop_rd_park;
  reg tag_dop_wr_park;
  reg [WAY_W-1:0] tag_way_park;
  reg tag_tag_we_park;
  reg [WAYS*TENT_W-1:0] tag_payload_park;
  reg tag_edit_park;
  reg [TENT_W-1:0] tag_edit_keep_park;
  reg [TENT_W-1:0] tag_edit_set_park;
  reg [WAYS-1:0] tag_lost_keep_park;
  reg tag_rs_we_park;
  reg [RS_BITS-1:0] tag_rs_new_park;
  reg tag_adopt_cand_park;
  reg [9:0] tag_ev_park;
  reg [PART_W-1:0] tag_ev_vpart_park;
  reg tag_mon_vvalid_park;
  reg [LA_W-1:0] tag_mon_vaddr_park;
  reg tag_mon_vdirty_park;
  reg [WAYS-1:0] tag_mon_busy_park;
  reg tag_err_valid_park;
  reg [ERR_W-1:0] tag_err_code_park;
  reg [WAY_W-1:0] tag_err_way_park;
  reg [WAY_W:0] tag_err_ce_cnt_park;
  reg [WAY_W:0] tag_err_ue_cnt_park;
  reg tag_promote_park;
  reg tag_trig_park;
  reg tag_prb_alloc_park;
  reg tag_mans_retry_park;
  reg [DATA_W-1:0] tag_wdata_park;
  reg [STRB_W-1:0] tag_wstrb_park;
  reg [PART_W-1:0] tag_mcmd_part_park;
  reg [WAYS-1:0] tag_mask_park;
  reg [1:0] tag_quota_park;
  reg tag_near_park;
  reg tag_miss_park;
  reg tag_mhit_park;
  reg tag_whit_park;
  reg tag_wfull_park;

  wire tag_load_s5 = ~tag_hold_s5;
  wire tag_enter_s5 = tag_valid_s4 & tag_adv;

  // Each command's valid comes straight from a register with the stage-5 valid bit folded in,
  // because the owner answers it within the same cycle.
  reg tag_mv_q;
  reg tag_bv_q;
  reg tag_dv_q;
  reg tag_mv_park;
  reg tag_bv_park;
  reg tag_dv_park;
  wire tag_mv_enter = tag_enter_s5 & tag_mcmd_v_s4 & ~tag_merge_block_s4;
  wire tag_bv_enter = tag_enter_s5 & tag_bcmd_v_s4 & tag_keep_s4;
  wire tag_dv_enter = tag_enter_s5 & tag_dop_v_s4 & tag_keep_s4;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      tag_mv_q <= 1'b0;
      tag_bv_q <= 1'b0;
      tag_dv_q <= 1'b0;
    end else if (tag_load_s5) begin
      tag_mv_q <= tag_park_valid_q ? tag_mv_park : tag_mv_enter;
      tag_bv_q <= tag_park_valid_q ? tag_bv_park : tag_bv_enter;
      tag_dv_q <= tag_park_valid_q ? tag_dv_park : tag_dv_enter;
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      tag_mv_park <= 1'b0;
      tag_bv_park <= 1'b0;
      tag_dv_park <= 1'b0;
    end else if (!tag_park_valid_q) begin
      tag_mv_park <= tag_mv_enter;
      tag_bv_park <= tag_bv_enter;
      tag_dv_park <= tag_dv_enter;
    end
  end

  // the stage-5 values of a request parked behind a waiting stage 5
  always @(posedge clk) begin
    if (!tag_park_valid_q) begin
      tag_out_park <= tag_merge_block_s4 ? MOUT_REFUSE : tag_out_s4;
      tag_refuse_park <= tag_refused_s4;
      tag_wake_park <= tag_merge_block_s4 ? {{(WAKE_W - 1) {1'b0}}, 1'b1} : tag_wake_s4;
      tag_slverr_park <= tag_slverr_s4;
      tag_mcmd_op_park <= tag_mcmd_op_s4;
      tag_midx_park <= tag_midx_s4;
      tag_noalloc_park <= tag_noalloc_s4;
      tag_prefetch_park <= tag_prefetch_s4;
      tag_from_wbb_park <= tag_from_wbb_s4;
      tag_bcmd_op_park <= tag_bcmd_op_s4;
      tag_widx_park <= tag_widx_s4;
      tag_bcmd_addr_park <= tag_bcmd_addr_s4;
      tag_bcmd_part_park <= tag_bcmd_part_s4;
      tag_dop_rd_park <= tag_dop_rd_s4;
      tag_dop_wr_park <= tag_dop_wr_s4;
      tag_way_park <= tag_way_s4;
      tag_tag_we_park <= tag_tag_we_s4 & tag_keep_s4;
      tag_payload_park <= tag_payload_s4;
      tag_edit_park <= tag_edit_s4;
      tag_edit_keep_park <= tag_edit_keep_s4;
      tag_edit_set_park <= tag_edit_set_s4;
      tag_lost_keep_park <= tag_lost_keep_s4;
      tag_rs_we_park <= tag_rs_we_s4 & tag_keep_s4;
      tag_rs_new_park <= tag_rs_new_s4;
      tag_adopt_cand_park <= tag_adopt_cand_s4;
      tag_ev_park <= tag_ev_s4;
      tag_ev_vpart_park <= tag_ev_vpart_s4;
      tag_mon_vvalid_park <= tag_mon_vvalid_s4;
      tag_mon_vaddr_park <= tag_mon_vaddr_s4;
      tag_mon_vdirty_park <= tag_mon_vdirty_s4;
      tag_mon_busy_park <= tag_busy_s4;
      tag_err_valid_park <= tag_err_valid_s4 & tag_keep_s4;
      tag_err_code_park <= tag_err_code_s4;
      tag_err_way_park <= tag_err_way_s4;
      tag_err_ce_cnt_park <= tag_err_ce_cnt_s4;
      tag_err_ue_cnt_park <= tag_err_ue_cnt_s4;
      tag_promote_park <= tag_promote_s4;
      tag_trig_park <= tag_trig_s4;
      tag_prb_alloc_park <= tag_prb_alloc_s4;
      tag_mans_retry_park <= tag_mans_retry_s4;
      tag_wdata_park <= tag_wdata_s4;
      tag_wstrb_park <= tag_wstrb_s4;
      tag_mcmd_part_park <= tag_req_s4[R_PART+:PART_W];
      tag_mask_park <= tag_mask_s4;
      tag_quota_park <= tag_quota_s4;
      tag_near_park <= tag_near_s4;
      tag_miss_park <= tag_miss_s4;
      tag_mhit_park <= tag_mhit_s4;
      tag_whit_park <= tag_whit_s4;
      tag_wfull_park <= tag_wfull_s4;
    end
  end

  always @(posedge clk) begin
    if (tag_load_s5) begin
      if (tag_park_valid_q) begin
        tag_out_s5 <= tag_out_park;
        tag_refuse_s5 <= tag_refuse_park;
        tag_wake_s5 <= tag_wake_park;
        tag_slverr_s5 <= tag_slverr_park;
        tag_mcmd_op_s5 <= tag_mcmd_op_park;
        tag_midx_s5 <= tag_midx_park;
        tag_noalloc_s5 <= tag_noalloc_park;
        tag_prefetch_s5 <= tag_prefetch_park;
        tag_from_wbb_s5 <= tag_from_wbb_park;
        tag_bcmd_op_s5 <= tag_bcmd_op_park;
        tag_widx_s5 <= tag_widx_park;
        tag_bcmd_addr_s5 <= tag_bcmd_addr_park;
        tag_bcmd_part_s5 <= tag_bcmd_part_park;
        tag_dop_rd_s5 <= tag_dop_rd_park;
        tag_dop_wr_s5 <= tag_dop_wr_park;
        tag_way_s5 <= tag_way_park;
        tag_tag_we_s5 <= tag_tag_we_park;
        tag_payload_s5 <= tag_payload_park;
        tag_edit_s5 <= tag_edit_park;
        tag_edit_keep_s5 <= tag_edit_keep_park;
        tag_edit_set_s5 <= tag_edit_set_park;
        tag_lost_keep_s5 <= tag_lost_keep_park;
        tag_rs_we_q5 <= tag_rs_we_park;
        tag_rs_new_s5 <= tag_rs_new_park;
        tag_adopt_cand_s5 <= tag_adopt_cand_park;
        tag_ev_s5 <= tag_ev_park;
        tag_ev_vpart_s5 <= tag_ev_vpart_park;
        tag_mon_vvalid_s5 <= tag_mon_vvalid_park;
        tag_mon_vaddr_s5 <= tag_mon_vaddr_park;
        tag_mon_vdirty_s5 <= tag_mon_vdirty_park;
        tag_mon_busy_s5 <= tag_mon_busy_park;
        tag_err_valid_s5 <= tag_err_valid_park;
        tag_err_code_s5 <= tag_err_code_park;
        tag_err_way_s5 <= tag_err_way_park;
        tag_err_ce_cnt_s5 <= tag_err_ce_cnt_park;
        tag_err_ue_cnt_s5 <= tag_err_ue_cnt_park;
        tag_trig_s5 <= tag_trig_park;
        tag_prb_alloc_s5 <= tag_prb_alloc_park;
        tag_mans_retry_s5 <= tag_mans_retry_park;
        tag_wdata_s5 <= tag_wdata_park;
        tag_wstrb_s5 <= tag_wstrb_park;
        tag_mcmd_part_s5 <= tag_mcmd_part_park;
        tag_mask_s5 <= tag_mask_park;
        tag_quota_s5 <= tag_quota_park;
        tag_near_s5 <= tag_near_park;
      end else begin
        tag_out_s5 <= tag_merge_block_s4 ? MOUT_REFUSE : tag_out_s4;
        tag_refuse_s5 <= tag_refused_s4;
        tag_wake_s5 <= tag_merge_block_s4 ? {{(WAKE_W - 1) {1'b0}}, 1'b1} : tag_wake_s4;
        tag_slverr_s5 <= tag_slverr_s4;
        tag_mcmd_op_s5 <= tag_mcmd_op_s4;
        tag_midx_s5 <= tag_midx_s4;
        tag_noalloc_s5 <= tag_noalloc_s4;
        tag_prefetch_s5 <= tag_prefetch_s4;
        tag_from_wbb_s5 <= tag_from_wbb_s4;
        tag_bcmd_op_s5 <= tag_bcmd_op_s4;
        tag_widx_s5 <= tag_widx_s4;
        tag_bcmd_addr_s5 <= tag_bcmd_addr_s4;
        tag_bcmd_part_s5 <= tag_bcmd_part_s4;
        tag_dop_rd_s5 <= tag_dop_rd_s4;
        tag_dop_wr_s5 <= tag_dop_wr_s4;
        tag_way_s5 <= tag_way_s4;
        tag_tag_we_s5 <= tag_tag_we_s4 & tag_keep_s4;
        tag_payload_s5 <= tag_payload_s4;
        tag_edit_s5 <= tag_edit_s4;
        tag_edit_keep_s5 <= tag_edit_keep_s4;
        tag_edit_set_s5 <= tag_edit_set_s4;
        tag_lost_keep_s5 <= tag_lost_keep_s4;
        tag_rs_we_q5 <= tag_rs_we_s4 & tag_keep_s4;
        tag_rs_new_s5 <= tag_rs_new_s4;
        tag_adopt_cand_s5 <= tag_adopt_cand_s4;
        tag_ev_s5 <= tag_ev_s4;
        tag_ev_vpart_s5 <= tag_ev_vpart_s4;
        tag_mon_vvalid_s5 <= tag_mon_vvalid_s4;
        tag_mon_vaddr_s5 <= tag_mon_vaddr_s4;
        tag_mon_vdirty_s5 <= tag_mon_vdirty_s4;
        tag_mon_busy_s5 <= tag_busy_s4;
        tag_err_valid_s5 <= tag_err_valid_s4 & tag_keep_s4;
        tag_err_code_s5 <= tag_err_code_s4;
        tag_err_way_s5 <= tag_err_way_s4;
        tag_err_ce_cnt_s5 <= tag_err_ce_cnt_s4;
        tag_err_ue_cnt_s5 <= tag_err_ue_cnt_s4;
        tag_trig_s5 <= tag_trig_s4;
        tag_prb_alloc_s5 <= tag_prb_alloc_s4;
        tag_mans_retry_s5 <= tag_mans_retry_s4;
        tag_wdata_s5 <= tag_wdata_s4;
        tag_wstrb_s5 <= tag_wstrb_s4;
        tag_mcmd_part_s5 <= tag_req_s4[R_PART+:PART_W];
        tag_mask_s5 <= tag_mask_s4;
        tag_quota_s5 <= tag_quota_s4;
        tag_near_s5 <= tag_near_s4;
      end
    end
  end

  // Outputs of stage 5 that are decoded from the request record leave registers of their own,
  // loaded with stage 5, because the record's bits also feed the commit and the checks.
  // only the source, line and operation of the record are decoded here
  /* verilator lint_off UNUSEDSIGNAL */
  wire [REQ_W-1:0] tag_ld_req = tag_park_valid_q ? tag_park_req_q : tag_req_s4;
  /* verilator lint_on UNUSEDSIGNAL */
  wire [MSRC_W-1:0] tag_ld_src = tag_ld_req[R_SRC+:MSRC_W];
  wire tag_ld_mnt = (tag_ld_src == MSRC_MAINT);
  wire tag_ld_scrub = tag_ld_mnt & (tag_ld_req[R_MOP+:MOP_W] == MOP_SCRUB_SET);
  wire tag_ld_dop_rd = tag_park_valid_q ? tag_dop_rd_park : tag_dop_rd_s4;
  wire [LA_W-1:0] tag_ld_baddr = tag_park_valid_q ? tag_bcmd_addr_park : tag_bcmd_addr_s4;
  wire [STRB_W-1:0] tag_ld_wstrb = tag_park_valid_q ? tag_wstrb_park : tag_wstrb_s4;
  wire tag_ld_promote = tag_park_valid_q ? tag_promote_park : tag_promote_s4;
  reg [LA_W-1:0] tag_out_addr_s5;
  reg [TGT_KIND_W-1:0] tag_out_tgt_s5;
  reg tag_out_mnt_s5;
  reg [STRB_W-1:0] tag_out_dstrb_s5;
  reg [LA_W-1:0] tag_out_daddr_s5;
  reg tag_out_promote_s5;

  always @(posedge clk) begin
    if (tag_load_s5) begin
      tag_out_addr_s5 <= tag_ld_req[R_ADDR+:LA_W];
      tag_out_tgt_s5 <= (tag_ld_src == MSRC_PREFETCH) ? TGT_NONE : (tag_ld_src == MSRC_WRITE) ? TGT_WRITE :
          TGT_READ;
      tag_out_mnt_s5 <= tag_ld_mnt;
      tag_out_dstrb_s5 <= tag_ld_scrub ? {STRB_W{1'b0}} : tag_ld_wstrb;
      tag_out_daddr_s5 <= (tag_ld_dop_rd | tag_ld_scrub) ? tag_ld_baddr : tag_ld_req[R_ADDR+:LA_W];
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      tag_out_promote_s5 <= 1'b0;
    end else if (tag_load_s5) begin
      tag_out_promote_s5 <= (tag_park_valid_q | tag_enter_s5) & tag_ld_mnt & tag_ld_promote;
    end
  end

  // stage 5: commit

  wire [MSRC_W-1:0] tag_src_s5 = tag_req_s5[R_SRC+:MSRC_W];
  wire tag_demand_s5 = (tag_src_s5 == MSRC_READ) | (tag_src_s5 == MSRC_WRITE);
  wire tag_is_prb_s5 = (tag_src_s5 == MSRC_PREFETCH);
  wire tag_is_mnt_s5 = (tag_src_s5 == MSRC_MAINT);
  wire [PART_W-1:0] tag_part_s5 = tag_req_s5[R_PART+:PART_W];
  wire [SET_W-1:0] tag_set_s5 = tag_req_s5[R_SET+:SET_W];

  wire tag_mv_s5 = tag_mv_q;
  wire tag_bv_s5 = tag_bv_q;
  wire tag_dv_s5 = tag_dv_q;

  // data-bank slots per bank select, spent by a fire and returned by a credit pulse
  reg [SLOT_CNT_W-1:0] tag_dop_slots_q[0:1];
  wire tag_dop_bank_s5 = tag_set_s5[1];
  wire [1:0] tag_dop_spend = {tag_dop_fire & tag_dop_bank_s5, tag_dop_fire & ~tag_dop_bank_s5};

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

  // owners' registered answers for the request in stage 5
  wire tag_bpush_s5 = (tag_bcmd_op_s5 == BCMD_PUSH_VICTIM) | (tag_bcmd_op_s5 == BCMD_PUSH_PARTIAL);
  wire [NAK_W-1:0] tag_bnak_s5 = tag_bpush_s5 ? wbb_push_nak : wbb_ans_nak;
  wire tag_credit_ok = ~tag_bpush_s5 | wbb_credit_valid;
  wire tag_m_ok = ~tag_mv_s5 | (msh_ans_nak == NAK_NONE);
  wire tag_b_ok = ~tag_bv_s5 | ((tag_bnak_s5 == NAK_NONE) & tag_credit_ok);
  wire tag_d_ok = ~tag_dv_s5 | tag_dop_slot;
  wire tag_t_ok = ~tag_tag_we_s5 | tag_twb_room;

  // a bank operation or allocation of a set waits while a stage-4 read of that set is queued
  reg tag_rd_queued_s5;
  integer slot;
  always @(*) begin
    tag_rd_queued_s5 = 1'b0;
    for (slot = 0; slot < 2 * DRD_SLOTS; slot = slot + 1) begin
      if (tag_drd_pend_valid[slot] && (tag_drd_pend_set[slot*SET_W+:SET_W] == tag_set_s5)) begin
        tag_rd_queued_s5 = 1'b1;
      end
    end
  end

  wire tag_r_ok = ~((tag_dv_s5 | tag_mv_s5) & tag_rd_queued_s5);
  wire tag_m_token = tag_mv_s5 & (msh_ans_nak == NAK_TOKEN);
  wire tag_m_soft = tag_mv_s5 & ((msh_ans_nak == NAK_PART) | (msh_ans_nak == NAK_LINE) | tag_m_token);
  wire tag_b_soft = tag_bv_s5 & ((tag_bnak_s5 == NAK_PART) | (tag_bnak_s5 == NAK_LINE));
  wire tag_m_pool = tag_mv_s5 & (msh_ans_nak == NAK_POOL);
  wire tag_b_pool = tag_bv_s5 & (tag_bnak_s5 == NAK_POOL);
  wire tag_b_credit = tag_bv_s5 & (tag_bnak_s5 == NAK_NONE) & ~tag_credit_ok;

  // Partition-control checks are judged a cycle ahead into flops, for the request that loads
  // stage 5 next (stage 4 or parked) and for the held one, so that no qos input stands in front
  // of the commit. The pipe takes the controls through a register, so a commit is checked against
  // the controls that stood at fl_qos in the cycle before it.
  wire tag_prb_s4 = (tag_req_s4[R_SRC+:MSRC_W] == MSRC_PREFETCH);
  wire tag_prb_park = (tag_park_req_q[R_SRC+:MSRC_W] == MSRC_PREFETCH);
  wire [LA_W-1:0] tag_addr_s4 = tag_req_s4[R_ADDR+:LA_W];
  wire [LA_W-1:0] tag_addr_park = tag_park_req_q[R_ADDR+:LA_W];
  wire [LA_W-1:0] tag_addr_s5 = tag_req_s5[R_ADDR+:LA_W];
  wire [PART_W-1:0] tag_part_s4 = tag_req_s4[R_PART+:PART_W];
  wire tag_rng_enter = tag_valid_s4 & tag_prb_s4 & mnt_rng_active & (tag_addr_s4 >= mnt_rng_base) &
      (tag_addr_s4 <= mnt_rng_limit);
  wire tag_rng_parked = tag_prb_park & mnt_rng_active & (tag_addr_park >= mnt_rng_base) &
      (tag_addr_park <= mnt_rng_limit);
  wire tag_rng_held = tag_valid_s5 & tag_is_prb_s5 & mnt_rng_active & (tag_addr_s5 >= mnt_rng_base) &
      (tag_addr_s5 <= mnt_rng_limit);
  wire tag_stale_enter = {tag_mask_s4, tag_quota_s4, tag_near_s4} !=
      {qos_way_mask[tag_part_s4*WAYS+:WAYS], qos_ret_quota[tag_part_s4*2+:2], qos_pf_near[tag_part_s4]};
  wire tag_stale_parked = {tag_mask_park, tag_quota_park, tag_near_park} != {
    qos_way_mask[tag_mcmd_part_park*WAYS+:WAYS],
    qos_ret_quota[tag_mcmd_part_park*2+:2],
    qos_pf_near[tag_mcmd_part_park]
  };
  wire tag_stale_held = {tag_mask_s5, tag_quota_s5, tag_near_s5} !=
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

  // a miss decided under a way mask, retain quota or near bit that has changed since stage 4
  // is sent round again, so a request waiting here cannot commit with old partition controls
  wire tag_mask_out_s5 = (tag_out_s5 == MOUT_ALLOC) | (tag_out_s5 == MOUT_FULLWRITE) |
      (tag_demand_s5 & (tag_out_s5 == MOUT_NOALLOC)) | (tag_is_prb_s5 & (tag_out_s5 == MOUT_DROP));
  wire tag_stale_s5 = tag_valid_s5 & (tag_demand_s5 | tag_is_prb_s5) & ~tag_refuse_s5 & tag_mask_out_s5 &
      tag_changed_s5;

  // A probe of a partition whose demand lines wait on the quota is dropped in the commit cycle
  // too, because the owner answered it before the wait could reach fl_msh.
  wire [PARTS-1:0] tag_part_hot_s5 = {{(PARTS - 1) {1'b0}}, 1'b1} << tag_part_s5;
  wire tag_qwait_s5 = tag_is_prb_s5 & tag_mv_s5 & (|(axs_quota_wait & tag_part_hot_s5));

  wire tag_all_ok = tag_m_ok & tag_b_ok & tag_d_ok & tag_t_ok & tag_r_ok & ~tag_stale_s5 & ~tag_rng_s5 &
      ~tag_qwait_s5;
  wire tag_fail = tag_m_soft | tag_b_soft | tag_m_pool | tag_b_pool | tag_stale_s5 | tag_rng_s5 | tag_qwait_s5;

  // The cause comes from the owner. A probe refused for a token or for the pool goes back to the
  // prefetcher, and one refused for any other cause is dropped.
  wire tag_m_part = tag_m_soft & (msh_ans_nak == NAK_PART);
  wire tag_prb_back = tag_is_prb_s5 & ~tag_all_ok & ~tag_rng_s5 & ~tag_qwait_s5 &
      (tag_m_pool | tag_m_token | tag_stale_s5);

  // a demand or maintenance request waiting for a pool or credit gives way to a fill-side
  // update, and retries at once; a probe never waits for a pool, only for a credit
  wire tag_soft = tag_m_soft | tag_b_soft | tag_stale_s5;
  wire tag_pool_refuse = (tag_m_pool | tag_b_pool | tag_b_credit) & msh_fupd_valid;
  wire tag_refuse_now = tag_demand_s5 & ~tag_all_ok & (tag_soft | tag_pool_refuse);
  wire tag_drop_now = ~tag_all_ok & ((tag_is_prb_s5 & tag_fail) | (tag_is_mnt_s5 & (tag_soft | tag_pool_refuse)));
  wire tag_commit_s5 = tag_valid_s5 & tag_all_ok;
  wire tag_effect_s5 = tag_commit_s5 & ~tag_refuse_s5 & ~tag_mans_retry_s5;
  wire [WAKE_W-1:0] tag_wake_now = tag_refuse_s5 ? tag_wake_s5 :
      {tag_b_soft | (tag_pool_refuse & (tag_b_pool | tag_b_credit)), tag_m_soft | (tag_pool_refuse & tag_m_pool)};
  wire tag_refused_out = tag_refuse_s5 | tag_refuse_now;

  // a demand line refused on its partition's MSHR_MAX or WB_MAX is marked in the slave, which
  // tells the two by the wake class
  wire tag_b_part = tag_b_soft & tag_bpush_s5 & (wbb_push_nak == NAK_PART);
  wire tag_quota_out = tag_refuse_now & ~tag_refuse_s5 & (tag_m_part | tag_b_part);

  assign tag_leave_s5 = tag_all_ok | tag_refuse_now | tag_drop_now;

  // A request refused or retried in stage 4 leaves without a commit. Its commands were cleared
  // in stage 4, so no promise stands for it.
  assign tag_s5_commit = tag_effect_s5;
  assign tag_s5_leave = tag_valid_s5 & tag_leave_s5 & ~tag_effect_s5;
  assign tag_s5_hold = tag_valid_s5 & ~tag_leave_s5;

  // The next candidate leaves a register of its own, loaded with what the parking slot or
  // stage 4 will hold next cycle, because the slot's valid bit also steers every wide stage-5
  // register and is too slow a select for the outputs.
  wire tag_park_next = tag_park_valid_q ? tag_hold_s5 : (tag_enter_s5 & tag_hold_s5);
  wire tag_cand_park_d = tag_park_next;
  reg tag_cand_park_q;
  reg tag_cand_s4_q;
  reg [MSRC_W-1:0] tag_cand_src_q;
  reg [LA_W-1:0] tag_cand_addr_q;
  reg [PART_W-1:0] tag_cand_part_q;
  reg tag_cand_miss_q;
  reg tag_cand_mhit_q;
  reg [MSHR_W-1:0] tag_cand_midx_q;
  reg tag_cand_bhit_q;
  reg [WBB_W-1:0] tag_cand_bidx_q;
  reg tag_cand_bfull_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      tag_cand_park_q <= 1'b0;
      tag_cand_s4_q <= 1'b0;
    end else begin
      tag_cand_park_q <= tag_park_next;
      tag_cand_s4_q <= tag_next_valid_s4;
    end
  end

  always @(posedge clk) begin
    if (tag_cand_park_d && tag_park_valid_q) begin
      tag_cand_src_q <= tag_park_req_q[R_SRC+:MSRC_W];
      tag_cand_addr_q <= tag_addr_park;
      tag_cand_part_q <= tag_mcmd_part_park;
      tag_cand_miss_q <= tag_miss_park;
      tag_cand_mhit_q <= tag_mhit_park;
      tag_cand_midx_q <= tag_midx_park;
      tag_cand_bhit_q <= tag_whit_park;
      tag_cand_bidx_q <= tag_widx_park;
      tag_cand_bfull_q <= tag_wfull_park;
    end else if (tag_cand_park_d) begin
      tag_cand_src_q <= tag_req_s4[R_SRC+:MSRC_W];
      tag_cand_addr_q <= tag_addr_s4;
      tag_cand_part_q <= tag_part_s4;
      tag_cand_miss_q <= tag_miss_s4;
      tag_cand_mhit_q <= tag_mhit_s4;
      tag_cand_midx_q <= tag_midx_s4;
      tag_cand_bhit_q <= tag_whit_s4;
      tag_cand_bidx_q <= tag_widx_s4;
      tag_cand_bfull_q <= tag_wfull_s4;
    end else begin
      tag_cand_src_q <= tag_next_req_s4[R_SRC+:MSRC_W];
      tag_cand_addr_q <= tag_next_req_s4[R_ADDR+:LA_W];
      tag_cand_part_q <= tag_next_req_s4[R_PART+:PART_W];
      tag_cand_miss_q <= tag_next_miss_s4;
      tag_cand_mhit_q <= tag_next_mhit_s4;
      tag_cand_midx_q <= tag_next_midx_s4;
      tag_cand_bhit_q <= tag_next_whit_s4;
      tag_cand_bidx_q <= tag_next_widx_s4;
      tag_cand_bfull_q <= tag_next_wfull_s4;
    end
  end

  // a read hit of stage 4 without a bank slot does not move, found from the read's own flops
  assign tag_cand_valid = tag_cand_park_q | (tag_cand_s4_q & ~tag_drd_stall_s4);
  assign tag_cand_src = tag_cand_src_q;
  assign tag_cand_addr = tag_cand_addr_q;
  assign tag_cand_part = tag_cand_part_q;
  assign tag_cand_miss = tag_cand_miss_q;
  assign tag_cand_mhit = tag_cand_mhit_q;
  assign tag_cand_midx = tag_cand_midx_q;
  assign tag_cand_bhit = tag_cand_bhit_q;
  assign tag_cand_bidx = tag_cand_bidx_q;
  assign tag_cand_bfull = tag_cand_bfull_q;

  // Adoption uses the lfsr as it stands at commit. The step leaves a flop, so fl_qos moves one
  // cycle late, and a step still on its way is applied here.
  reg tag_lfsr_step_q;
  wire [15:0] tag_lfsr_now = tag_lfsr_step_q ?
      {qos_lfsr[14:0], qos_lfsr[LFSR_T0] ^ qos_lfsr[LFSR_T1] ^ qos_lfsr[LFSR_T2] ^ qos_lfsr[LFSR_T3]} :
      qos_lfsr;
  wire [1:0] tag_lfsr_next = {
    tag_lfsr_now[0],
    tag_lfsr_now[LFSR_T0] ^ tag_lfsr_now[LFSR_T1] ^ tag_lfsr_now[LFSR_T2] ^ tag_lfsr_now[LFSR_T3]
  };
  wire [1:0] tag_mode_s5 = tag_qos_mode_q[tag_part_s5*2+:2];
  wire tag_adopt_pass = (tag_mode_s5 == 2'd0) | ((tag_mode_s5 == 2'd1) & tag_lfsr_next[0]) |
      (tag_mode_s5[1] & (tag_lfsr_next[1:0] == 2'b11));
  wire tag_adopt_step = tag_effect_s5 & tag_adopt_cand_s5;
  wire tag_adopt = tag_adopt_step & tag_adopt_pass;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      tag_lfsr_step_q <= 1'b0;
    end else begin
      tag_lfsr_step_q <= tag_adopt_step;
    end
  end

  assign tag_lfsr_step = tag_lfsr_step_q;

  // The row is edited here rather than in stage 4, which keeps the wide merge off the decision
  // path.
  generate
    for (w = 0; w < WAYS; w = w + 1) begin : g_enc
      wire [TENT_W-1:0] tag_old = tag_payload_s5[w*TENT_W+:TENT_W];
      wire tag_edited = tag_edit_s5 & (tag_way_s5 == w);
      wire [TENT_W-1:0] tag_new = tag_edited ? ((tag_old & tag_edit_keep_s5) | tag_edit_set_s5) :
          tag_old;
      wire [TENT_W-1:0] tag_entry;
      wire [TCHK_W-1:0] tag_check;
      assign tag_entry[TENT_W-1:TP_RETAINED+1] = tag_new[TENT_W-1:TP_RETAINED+1];
      assign tag_entry[TP_RETAINED] = tag_new[TP_RETAINED] | (tag_adopt & (tag_way_s5 == w));
      assign tag_entry[TP_RETAINED-1:0] = tag_new[TP_RETAINED-1:0];

      fl_ecc_enc #(
          .DW(TENT_W),
          .CW(TCHK_W)
      ) u_ecc (
          .data  (tag_entry),
          .poison(1'b0),
          .check (tag_check)
      );

      // a lost way stays lost, written with two check bits flipped
      assign tag_row_new_s5[w*TCODE_W+:TCODE_W] = {
        tag_check ^ (tag_lost_keep_s5[w] ? TCHK_LOST : {TCHK_W{1'b0}}), tag_entry
      };
    end
  endgenerate

  assign tag_twb_push = tag_effect_s5 & tag_tag_we_s5;

  assign tag_rs_we_s5 = tag_effect_s5 & tag_rs_we_q5;
  assign tag_rs_wdata_s5 = {^tag_rs_new_s5, tag_rs_new_s5};

  // commands to the owners
  assign tag_mcmd_valid = tag_mv_s5;
  assign tag_mcmd_op = tag_mcmd_op_s5;
  assign tag_mcmd_idx = tag_midx_s5;
  assign tag_mcmd_addr = tag_out_addr_s5;
  assign tag_mcmd_set = tag_set_s5;
  assign tag_mcmd_way = tag_way_s5;
  assign tag_mcmd_noalloc = tag_noalloc_s5;
  assign tag_mcmd_prefetch = tag_prefetch_s5;
  // the partition leaves a copy of its own, because the stage-5 field also steers the quota
  // and adoption muxes
  assign tag_mcmd_part = tag_mcmd_part_s5;
  assign tag_mcmd_tgt = tag_out_tgt_s5;
  assign tag_mcmd_rob = tag_req_s5[R_ROB+:ROB_W];
  assign tag_mcmd_wdb = tag_req_s5[R_WDB+:WDB_W];
  assign tag_mcmd_data = tag_wdata_s5;
  assign tag_mcmd_strb = tag_wstrb_s5;
  assign tag_mcmd_from_wbb = tag_from_wbb_s5;
  assign tag_mcmd_fire = tag_mv_s5 & tag_effect_s5;

  assign tag_bcmd_valid = tag_bv_s5;
  assign tag_bcmd_op = tag_bcmd_op_s5;
  assign tag_bcmd_idx = tag_widx_s5;
  assign tag_bcmd_addr = tag_bcmd_addr_s5;
  assign tag_bcmd_part = tag_bcmd_part_s5;
  assign tag_bcmd_data = tag_wdata_s5;
  assign tag_bcmd_strb = tag_wstrb_s5;
  assign tag_bcmd_mnt = tag_out_mnt_s5;
  assign tag_bcmd_fire = tag_bv_s5 & tag_effect_s5;

  assign tag_dop_valid = tag_dv_s5;
  assign tag_dop_bank = tag_dop_bank_s5;
  assign tag_dop_rd = tag_dop_rd_s5;
  assign tag_dop_wr = tag_dop_wr_s5;
  assign tag_dop_data = tag_wdata_s5;
  assign tag_dop_strb = tag_out_dstrb_s5;
  assign tag_dop_addr = tag_out_daddr_s5;
  assign tag_dop_fire = tag_dv_s5 & tag_effect_s5;

  generate
    if (SET_W > 2) begin : g_dop_row
      assign tag_dop_row = {tag_set_s5[SET_W-1:2], tag_way_s5};
    end else begin : g_dop_way
      assign tag_dop_row = tag_way_s5;
    end
  endgenerate

  // answers, events and the monitor, registered after commit

  wire tag_done_s5 = tag_valid_s5 & tag_leave_s5;
  wire tag_now_s5 = (|(tag_wake_now & (tag_saw_s5 | tag_evt))) | (tag_pool_refuse & ~tag_soft) | tag_stale_s5;
  wire tag_dropped = tag_is_prb_s5 & (tag_drop_now | (tag_out_s5 == MOUT_DROP));
  wire tag_retry = tag_is_mnt_s5 & (tag_drop_now | tag_mans_retry_s5);

  // A refused maintenance step promotes the prefetch read of its way. It has no command and no
  // check of stage 5 to wait for, so it leaves in its first cycle there, and the promotion is
  // taken from the stage-5 registers beside the set and way.
  assign tag_mcmd_promote = tag_out_promote_s5;

  reg tag_rans_valid_q;
  reg [1:0] tag_rans_kind_q;
  reg [1:0] tag_rans_resp_q;
  reg tag_wans_valid_q;
  reg [1:0] tag_wans_kind_q;
  reg [1:0] tag_wans_resp_q;
  reg [WAKE_W-1:0] tag_wake_q;
  reg tag_now_q;
  reg tag_quota_q;
  reg [ROB_W-1:0] tag_rob_q;
  reg [WDB_W-1:0] tag_wdb_q;
  reg tag_mans_valid_q;
  reg tag_mans_retry_q;
  reg tag_prb_done_q;
  reg tag_prb_alloc_q;
  reg tag_prb_back_q;
  reg [LA_W-1:0] tag_addr_q;
  reg [PART_W-1:0] tag_part_q;
  reg tag_trig_q;
  reg tag_ev_valid_q;
  reg [9:0] tag_ev_q;
  reg [PART_W-1:0] tag_ev_vpart_q;
  reg tag_ev_retain_q;
  reg tag_err_valid_q;
  reg [ERR_W-1:0] tag_err_code_q;
  reg [LA_W-1:0] tag_err_info_q;
  reg [WAY_W:0] tag_err_ce_cnt_q;
  reg [WAY_W:0] tag_err_ue_cnt_q;
  reg tag_mon_valid_q;
  reg [MSRC_W-1:0] tag_mon_src_q;
  reg [MOUT_W-1:0] tag_mon_out_q;
  reg [WAY_W-1:0] tag_mon_way_q;
  reg tag_mon_vvalid_q;
  reg [LA_W-1:0] tag_mon_vaddr_q;
  reg [PART_W-1:0] tag_mon_vpart_q;
  reg tag_mon_vdirty_q;
  reg [WAYS-1:0] tag_mon_busy_q;
  reg [SET_W-1:0] tag_mon_set_q;
  reg [LA_W-1:0] tag_mon_addr_q;

  // a set/way maintenance step reports the line in its way
  wire [MOP_W-1:0] tag_mop_s5 = tag_req_s5[R_MOP+:MOP_W];
  wire tag_mnt_way_s5 = tag_is_mnt_s5 & (tag_mop_s5 != MOP_CLEAN_ADDR) &
      (tag_mop_s5 != MOP_INV_ADDR) & (tag_mop_s5 != MOP_CINV_ADDR);

  wire tag_mon_effect = tag_effect_s5 & ~tag_dropped;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      tag_rans_valid_q <= 1'b0;
      tag_wans_valid_q <= 1'b0;
      tag_mans_valid_q <= 1'b0;
      tag_prb_done_q <= 1'b0;
      tag_trig_q <= 1'b0;
      tag_ev_valid_q <= 1'b0;
      tag_err_valid_q <= 1'b0;
      tag_mon_valid_q <= 1'b0;
    end else begin
      tag_rans_valid_q <= tag_done_s5 & (tag_src_s5 == MSRC_READ);
      tag_wans_valid_q <= tag_done_s5 & (tag_src_s5 == MSRC_WRITE);
      tag_mans_valid_q <= tag_done_s5 & tag_is_mnt_s5;
      tag_prb_done_q <= tag_done_s5 & tag_is_prb_s5;
      tag_trig_q <= tag_effect_s5 & tag_trig_s5;
      tag_ev_valid_q <= tag_mon_effect;
      tag_err_valid_q <= tag_commit_s5 & tag_err_valid_s5;
      tag_mon_valid_q <= tag_done_s5;
    end
  end

  always @(posedge clk) begin
    if (tag_done_s5) begin
      tag_rans_kind_q <= tag_refused_out ? RANS_REFUSE : tag_slverr_s5 ? RANS_ERROR : RANS_ACCEPT;
      tag_rans_resp_q <= tag_slverr_s5 ? RESP_SLVERR : RESP_OKAY;
      tag_wans_kind_q <= tag_refused_out ? WANS_REFUSE :
          (tag_out_s5 == MOUT_MERGE || (tag_out_s5 == MOUT_ALLOC)) ? WANS_PENDING : WANS_DONE;
      tag_wans_resp_q <= tag_slverr_s5 ? RESP_SLVERR : RESP_OKAY;
      tag_wake_q <= tag_refused_out ? tag_wake_now : {WAKE_W{1'b0}};
      tag_now_q <= tag_refused_out & tag_now_s5;
      tag_quota_q <= tag_quota_out;
      tag_rob_q <= tag_req_s5[R_ROB+:ROB_W];
      tag_wdb_q <= tag_req_s5[R_WDB+:WDB_W];
      tag_mans_retry_q <= tag_retry;
      tag_prb_alloc_q <= tag_prb_alloc_s5 & ~tag_dropped;
      tag_prb_back_q <= tag_prb_back;
      tag_addr_q <= tag_req_s5[R_ADDR+:LA_W];
      tag_part_q <= tag_part_s5;
      tag_ev_q <= tag_ev_s5;
      tag_ev_vpart_q <= tag_ev_vpart_s5;
      tag_ev_retain_q <= tag_adopt;
      tag_err_code_q <= tag_err_code_s5;
      tag_err_info_q <= {{(LA_W - SET_W - WAY_W) {1'b0}}, tag_set_s5, tag_err_way_s5};
      tag_err_ce_cnt_q <= tag_err_ce_cnt_s5;
      tag_err_ue_cnt_q <= tag_err_ue_cnt_s5;
      tag_mon_src_q <= tag_src_s5;
      tag_mon_out_q <= (tag_refused_out | tag_prb_back) ? MOUT_REFUSE : tag_dropped ? MOUT_DROP :
          tag_retry ? MOUT_REFUSE : tag_out_s5;
      tag_mon_way_q <= tag_way_s5;
      tag_mon_vvalid_q <= tag_mon_vvalid_s5 & tag_mon_effect;
      tag_mon_vaddr_q <= tag_mon_vaddr_s5;
      tag_mon_vpart_q <= tag_ev_vpart_s5;
      tag_mon_vdirty_q <= tag_mon_vdirty_s5;
      tag_mon_busy_q <= tag_mon_busy_s5;
      tag_mon_set_q <= tag_set_s5;
      tag_mon_addr_q <= tag_mnt_way_s5 ? tag_mon_vaddr_s5 : tag_req_s5[R_ADDR+:LA_W];
    end
  end

  assign tag_rans_valid = tag_rans_valid_q;
  assign tag_rans_rob = tag_rob_q;
  assign tag_rans_kind = tag_rans_kind_q;
  assign tag_rans_resp = tag_rans_resp_q;
  assign tag_rans_wake = tag_wake_q;
  assign tag_rans_now = tag_now_q;
  assign tag_rans_quota = tag_quota_q;
  assign tag_wans_valid = tag_wans_valid_q;
  assign tag_wans_wdb = tag_wdb_q;
  assign tag_wans_kind = tag_wans_kind_q;
  assign tag_wans_resp = tag_wans_resp_q;
  assign tag_wans_wake = tag_wake_q;
  assign tag_wans_now = tag_now_q;
  assign tag_wans_quota = tag_quota_q;
  assign tag_mans_valid = tag_mans_valid_q;
  assign tag_mans_retry = tag_mans_valid_q & tag_mans_retry_q;
  assign tag_prb_done = tag_prb_done_q;
  assign tag_prb_alloc = tag_prb_done_q & tag_prb_alloc_q;
  assign tag_prb_retry = tag_prb_done_q & tag_prb_back_q;
  assign tag_prb_addr = tag_addr_q;
  assign tag_trig_valid = tag_trig_q;
  assign tag_trig_addr = tag_addr_q;
  assign tag_trig_part = tag_part_q;

  assign tag_ev_valid = tag_ev_valid_q;
  assign tag_ev_part = tag_part_q;
  assign tag_ev_hit = tag_ev_valid_q & tag_ev_q[0];
  assign tag_ev_miss = tag_ev_valid_q & tag_ev_q[1];
  assign tag_ev_pf_issue = tag_ev_valid_q & tag_ev_q[2];
  assign tag_ev_pf_used = tag_ev_valid_q & tag_ev_q[3];
  assign tag_ev_alloc = tag_ev_valid_q & tag_ev_q[4];
  assign tag_ev_evict = tag_ev_valid_q & tag_ev_q[5];
  assign tag_ev_vpart = tag_ev_vpart_q;
  assign tag_ev_vtouched = tag_ev_valid_q & tag_ev_q[6];
  assign tag_ev_vunused = tag_ev_valid_q & tag_ev_q[7];
  assign tag_ev_inval = tag_ev_valid_q & tag_ev_q[8];
  assign tag_ev_release = tag_ev_valid_q & tag_ev_q[9];
  assign tag_ev_retain = tag_ev_valid_q & tag_ev_retain_q;

  assign tag_err_valid = tag_err_valid_q;
  assign tag_err_code = tag_err_code_q;
  assign tag_err_info = tag_err_info_q;
  assign tag_err_ce_cnt = tag_err_valid_q ? tag_err_ce_cnt_q : {(WAY_W + 1) {1'b0}};
  assign tag_err_ue_cnt = tag_err_valid_q ? tag_err_ue_cnt_q : {(WAY_W + 1) {1'b0}};

  assign tag_mon_valid = tag_mon_valid_q;
  assign tag_mon_src = tag_mon_src_q;
  assign tag_mon_out = tag_mon_out_q;
  assign tag_mon_addr = tag_mon_addr_q;
  assign tag_mon_part = tag_part_q;
  assign tag_mon_way = tag_mon_way_q;
  assign tag_mon_vvalid = tag_mon_vvalid_q;
  assign tag_mon_vaddr = tag_mon_vaddr_q;
  assign tag_mon_vpart = tag_mon_vpart_q;
  assign tag_mon_vdirty = tag_mon_vdirty_q;
  assign tag_mon_busy = tag_mon_busy_q;
  assign tag_mon_set = tag_mon_set_q;
  assign tag_mon_retained = tag_ev_retain_q;
  assign tag_mon_rob = tag_rob_q;
  assign tag_mon_wdb = tag_wdb_q;

endmodule
