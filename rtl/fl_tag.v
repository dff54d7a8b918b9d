module fl_tag (
    clk,
    rst_n,
    mnt_init_start,
    tag_init_done,
    axs_rd_valid,
    tag_rd_ready,
    axs_rd_addr,
    axs_rd_part,
    axs_rd_rob,
    axs_wr_valid,
    tag_wr_ready,
    axs_wr_addr,
    axs_wr_part,
    axs_wr_wdb,
    axs_wr_full,
    tag_wdb_rd_en,
    tag_wdb_rd_idx,
    axs_wdb_rd_data,
    axs_wdb_rd_strb,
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
    msh_fupd_valid,
    tag_fupd_ready,
    msh_fupd_set,
    msh_fupd_way,
    msh_fupd_addr,
    mnt_req_valid,
    tag_mreq_ready,
    mnt_req_op,
    mnt_req_addr,
    mnt_req_set,
    mnt_req_way,
    mnt_req_part,
    mnt_req_part_only,
    mnt_rng_active,
    mnt_rng_base,
    mnt_rng_limit,
    tag_mans_valid,
    tag_mans_retry,
    pfe_prb_valid,
    tag_prb_ready,
    pfe_prb_addr,
    pfe_prb_part,
    tag_prb_done,
    tag_prb_alloc,
    tag_prb_retry,
    tag_prb_addr,
    tag_trig_valid,
    tag_trig_addr,
    tag_trig_part,
    tag_mlk_valid,
    tag_mlk_addr,
    tag_mlk_set,
    msh_mlk_hit,
    msh_mlk_idx,
    msh_mlk_filling,
    msh_mlk_prefetch,
    msh_mlk_has_read,
    msh_mlk_tgt_full,
    msh_mlk_noalloc,
    msh_mlk_busy,
    msh_free_cnt,
    msh_free_evt,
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
    msh_ans_nak,
    msh_ans_room,
    tag_blk_valid,
    tag_blk_addr,
    tag_blk_mnt,
    wbb_blk_hit,
    wbb_blk_idx,
    wbb_blk_full,
    wbb_free_evt,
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
    tag_drd_valid,
    dat_drd_credit,
    tag_drd_bank,
    tag_drd_row,
    tag_drd_rob,
    tag_drd_addr,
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
    qos_way_mask,
    qos_ret_quota,
    qos_ret_mode,
    qos_pf_near,
    axs_quota_wait,
    qos_lfsr,
    qos_lfsr_loaded,
    tag_lfsr_step,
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
  // the sets of this pipe are picked upstream, and the bound checker reads PIPE
  /* verilator lint_off UNUSEDPARAM */
  parameter integer PIPE = 0;
  /* verilator lint_on UNUSEDPARAM */

  `include "fl_params.vh"
  `include "fl_defs.vh"
  `include "fl_tag_req.vh"

  input wire clk;
  input wire rst_n;

  // initialization
  input wire mnt_init_start;
  output wire tag_init_done;

  // demand reads
  input wire axs_rd_valid;
  output wire tag_rd_ready;
  input wire [LA_W-1:0] axs_rd_addr;
  input wire [PART_W-1:0] axs_rd_part;
  input wire [ROB_W-1:0] axs_rd_rob;

  // demand writes
  input wire axs_wr_valid;
  output wire tag_wr_ready;
  input wire [LA_W-1:0] axs_wr_addr;
  input wire [PART_W-1:0] axs_wr_part;
  input wire [WDB_W-1:0] axs_wr_wdb;
  input wire axs_wr_full;

  // write data buffer read
  output wire tag_wdb_rd_en;
  output wire [WDB_W-1:0] tag_wdb_rd_idx;
  input wire [DATA_W-1:0] axs_wdb_rd_data;
  input wire [STRB_W-1:0] axs_wdb_rd_strb;

  // read answers
  output wire tag_rans_valid;
  output wire [ROB_W-1:0] tag_rans_rob;
  output wire [1:0] tag_rans_kind;
  output wire [1:0] tag_rans_resp;
  output wire [WAKE_W-1:0] tag_rans_wake;
  output wire tag_rans_now;
  output wire tag_rans_quota;

  // write answers
  output wire tag_wans_valid;
  output wire [WDB_W-1:0] tag_wans_wdb;
  output wire [1:0] tag_wans_kind;
  output wire [1:0] tag_wans_resp;
  output wire [WAKE_W-1:0] tag_wans_wake;
  output wire tag_wans_now;
  output wire tag_wans_quota;

  // fill-side updates
  input wire msh_fupd_valid;
  output wire tag_fupd_ready;
  input wire [SET_W-1:0] msh_fupd_set;
  input wire [WAY_W-1:0] msh_fupd_way;
  input wire [LA_W-1:0] msh_fupd_addr;

  // maintenance requests
  input wire mnt_req_valid;
  output wire tag_mreq_ready;
  input wire [MOP_W-1:0] mnt_req_op;
  input wire [LA_W-1:0] mnt_req_addr;
  input wire [SET_W-1:0] mnt_req_set;
  input wire [WAY_W-1:0] mnt_req_way;
  input wire [PART_W-1:0] mnt_req_part;
  input wire mnt_req_part_only;
  input wire mnt_rng_active;
  input wire [LA_W-1:0] mnt_rng_base;
  input wire [LA_W-1:0] mnt_rng_limit;
  output wire tag_mans_valid;
  output wire tag_mans_retry;

  // prefetch probes
  input wire pfe_prb_valid;
  output wire tag_prb_ready;
  input wire [LA_W-1:0] pfe_prb_addr;
  input wire [PART_W-1:0] pfe_prb_part;
  output wire tag_prb_done;
  output wire tag_prb_alloc;
  output wire tag_prb_retry;
  output wire [LA_W-1:0] tag_prb_addr;

  // prefetch triggers
  output wire tag_trig_valid;
  output wire [LA_W-1:0] tag_trig_addr;
  output wire [PART_W-1:0] tag_trig_part;

  // mshr lookup, answered one cycle later
  output wire tag_mlk_valid;
  output wire [LA_W-1:0] tag_mlk_addr;
  output wire [SET_W-1:0] tag_mlk_set;
  input wire msh_mlk_hit;
  input wire [MSHR_W-1:0] msh_mlk_idx;
  input wire msh_mlk_filling;
  // the tag's prefetched bit and the pool naks carry this information
  /* verilator lint_off UNUSEDSIGNAL */
  input wire msh_mlk_prefetch;
  /* verilator lint_on UNUSEDSIGNAL */
  input wire msh_mlk_has_read;
  input wire msh_mlk_tgt_full;
  /* verilator lint_off UNUSEDSIGNAL */
  input wire msh_mlk_noalloc;
  /* verilator lint_on UNUSEDSIGNAL */
  input wire [WAYS-1:0] msh_mlk_busy;
  /* verilator lint_off UNUSEDSIGNAL */
  input wire [MSHR_CNT_W-1:0] msh_free_cnt;
  /* verilator lint_on UNUSEDSIGNAL */
  input wire msh_free_evt;

  // mshr command at commit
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

  // registered mshr answer for the request in stage 5
  input wire [NAK_W-1:0] msh_ans_nak;
  input wire msh_ans_room;

  // write-back buffer lookup, answered one cycle later
  output wire tag_blk_valid;
  output wire [LA_W-1:0] tag_blk_addr;
  output wire tag_blk_mnt;
  input wire wbb_blk_hit;
  input wire [WBB_W-1:0] wbb_blk_idx;
  input wire wbb_blk_full;
  input wire wbb_free_evt;

  // write-back buffer command at commit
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

  // data bank read of a hit, from stage 4
  output wire tag_drd_valid;
  input wire [1:0] dat_drd_credit;
  output wire tag_drd_bank;
  output wire [DROW_W-1:0] tag_drd_row;
  output wire [ROB_W-1:0] tag_drd_rob;
  output wire [LA_W-1:0] tag_drd_addr;

  // data bank operation at commit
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

  // partition controls
  input wire [PARTS*WAYS-1:0] qos_way_mask;
  input wire [PARTS*2-1:0] qos_ret_quota;
  input wire [PARTS*2-1:0] qos_ret_mode;
  input wire [PARTS-1:0] qos_pf_near;
  input wire [PARTS-1:0] axs_quota_wait;
  input wire [15:0] qos_lfsr;
  input wire qos_lfsr_loaded;
  output wire tag_lfsr_step;

  // commit events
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

  localparam integer TAG_DEPTH = (TBANK_ROWS < 2) ? 2 : TBANK_ROWS;
  localparam integer TADDR_W = $clog2(TAG_DEPTH);

  genvar k;

  // pipe state
  wire tag_init_busy_q;
  wire tag_init_done_q;
  wire [RSROW_W-1:0] tag_init_idx_q;
  wire tag_adv;
  wire tag_hold_s5;
  wire tag_leave_s5;
  wire tag_drd_stall_s4;
  wire [WAKE_W-1:0] tag_evt;
  wire tag_skid_valid_q;
  wire [REQ_W-1:0] tag_skid_req_q;
  wire tag_valid_s2;
  wire tag_fresh_s2;
  wire [REQ_W-1:0] tag_req_s2;
  wire tag_mlk_valid_q;
  wire tag_blk_mnt_q;
  wire tag_wdb_rd_q;
  wire [LA_W-1:0] tag_look_addr_q;
  wire [SET_W-1:0] tag_look_set_q;
  wire [WDB_W-1:0] tag_look_wdb_q;
  wire tag_valid_s3;
  wire [REQ_W-1:0] tag_req_s3;
  wire tag_valid_s4;
  wire [REQ_W-1:0] tag_req_s4;
  wire tag_park_valid_q;
  wire [REQ_W-1:0] tag_park_req_q;
  wire tag_valid_s5;
  wire [REQ_W-1:0] tag_req_s5;
  wire [WAKE_W-1:0] tag_saw_s5;

  // tag write buffer
  wire [1:0] tag_twb_entry_valid;
  wire [2*SET_W-1:0] tag_twb_entry_set;
  wire [1:0] tag_twb_force;
  wire tag_twb_room;
  wire tag_twb_push;
  wire [TROW_BITS-1:0] tag_row_new_s5;

  // retention mode, taken through a register as the other partition controls are in stage 4
  reg [PARTS*2-1:0] tag_qos_mode_q;

  always @(posedge clk) begin
    tag_qos_mode_q <= qos_ret_mode;
  end

  // stage 1: set of every source, blocking, arbitration

  wire [ SRCS-1:0] tag_grant_s1;
  wire [REQ_W-1:0] tag_req_s1;
  wire tag_fupd_wait;
  wire [1:0] tag_rd_stored_valid;
  wire [2*PART_W-1:0] tag_rd_stored_part;
  // sets of the stage-4 reads still queued in the data banks, kept by stage 4
  wire [2*DRD_SLOTS-1:0] tag_drd_pend_valid;
  wire [2*DRD_SLOTS*SET_W-1:0] tag_drd_pend_set;

  fl_tag_s1 #(
      .BUILD(BUILD)
  ) u_s1 (
      .clk(clk),
      .rst_n(rst_n),
      .axs_rd_valid(axs_rd_valid),
      .axs_rd_addr(axs_rd_addr),
      .axs_rd_part(axs_rd_part),
      .axs_rd_rob(axs_rd_rob),
      .axs_wr_valid(axs_wr_valid),
      .axs_wr_addr(axs_wr_addr),
      .axs_wr_part(axs_wr_part),
      .axs_wr_wdb(axs_wr_wdb),
      .axs_wr_full(axs_wr_full),
      .msh_fupd_valid(msh_fupd_valid),
      .msh_fupd_set(msh_fupd_set),
      .msh_fupd_way(msh_fupd_way),
      .msh_fupd_addr(msh_fupd_addr),
      .mnt_req_valid(mnt_req_valid),
      .mnt_req_op(mnt_req_op),
      .mnt_req_addr(mnt_req_addr),
      .mnt_req_set(mnt_req_set),
      .mnt_req_way(mnt_req_way),
      .mnt_req_part(mnt_req_part),
      .mnt_req_part_only(mnt_req_part_only),
      .pfe_prb_valid(pfe_prb_valid),
      .pfe_prb_addr(pfe_prb_addr),
      .pfe_prb_part(pfe_prb_part),
      .tag_init_busy_q(tag_init_busy_q),
      .tag_init_done_q(tag_init_done_q),
      .tag_skid_valid_q(tag_skid_valid_q),
      .tag_skid_req_q(tag_skid_req_q),
      .tag_valid_s2(tag_valid_s2),
      .tag_req_s2(tag_req_s2),
      .tag_valid_s3(tag_valid_s3),
      .tag_req_s3(tag_req_s3),
      .tag_valid_s4(tag_valid_s4),
      .tag_req_s4(tag_req_s4),
      .tag_park_valid_q(tag_park_valid_q),
      .tag_park_req_q(tag_park_req_q),
      .tag_valid_s5(tag_valid_s5),
      .tag_req_s5(tag_req_s5),
      .tag_twb_entry_valid(tag_twb_entry_valid),
      .tag_twb_entry_set(tag_twb_entry_set),
      .tag_twb_force(tag_twb_force),
      .tag_drd_wait_valid(tag_drd_pend_valid),
      .tag_drd_wait_set(tag_drd_pend_set),
      .tag_rd_ready(tag_rd_ready),
      .tag_wr_ready(tag_wr_ready),
      .tag_fupd_ready(tag_fupd_ready),
      .tag_mreq_ready(tag_mreq_ready),
      .tag_prb_ready(tag_prb_ready),
      .tag_fupd_wait(tag_fupd_wait),
      .tag_rd_stored_valid(tag_rd_stored_valid),
      .tag_rd_stored_part(tag_rd_stored_part),
      .tag_grant_s1(tag_grant_s1),
      .tag_req_s1(tag_req_s1)
  );

  // initialization and pipeline control

  fl_tag_ctl #(
      .BUILD(BUILD)
  ) u_ctl (
      .clk(clk),
      .rst_n(rst_n),
      .mnt_init_start(mnt_init_start),
      .msh_free_evt(msh_free_evt),
      .wbb_free_evt(wbb_free_evt),
      .tag_grant_s1(tag_grant_s1),
      .tag_req_s1(tag_req_s1),
      .tag_leave_s5(tag_leave_s5),
      .tag_drd_stall_s4(tag_drd_stall_s4),
      .tag_init_busy_q(tag_init_busy_q),
      .tag_init_done_q(tag_init_done_q),
      .tag_init_idx_q(tag_init_idx_q),
      .tag_adv(tag_adv),
      .tag_hold_s5(tag_hold_s5),
      .tag_evt(tag_evt),
      .tag_skid_valid_q(tag_skid_valid_q),
      .tag_skid_req_q(tag_skid_req_q),
      .tag_valid_s2(tag_valid_s2),
      .tag_fresh_s2(tag_fresh_s2),
      .tag_req_s2(tag_req_s2),
      .tag_mlk_valid_q(tag_mlk_valid_q),
      .tag_blk_mnt_q(tag_blk_mnt_q),
      .tag_wdb_rd_q(tag_wdb_rd_q),
      .tag_look_addr_q(tag_look_addr_q),
      .tag_look_set_q(tag_look_set_q),
      .tag_look_wdb_q(tag_look_wdb_q),
      .tag_valid_s3(tag_valid_s3),
      .tag_req_s3(tag_req_s3),
      .tag_valid_s4(tag_valid_s4),
      .tag_req_s4(tag_req_s4),
      .tag_park_valid_q(tag_park_valid_q),
      .tag_park_req_q(tag_park_req_q),
      .tag_valid_s5(tag_valid_s5),
      .tag_req_s5(tag_req_s5),
      .tag_saw_s5(tag_saw_s5)
  );

  assign tag_init_done = tag_init_done_q;

  // stage 2: array reads and lookups

  wire [SET_W-1:1] tag_set_s2 = tag_req_s2[R_SET+1+:SET_W-1];
  wire tag_bank_s2 = tag_set_s2[1];
  wire [TADDR_W-1:0] tag_trow_s2;
  wire [RSROW_W-1:0] tag_rsrow_s2 = tag_set_s2[SET_W-1:1];

  generate
    if (SET_W > 2) begin : g_trow
      assign tag_trow_s2 = {{(TADDR_W - (SET_W - 2)) {1'b0}}, tag_set_s2[SET_W-1:2]};
    end else begin : g_trow_one
      assign tag_trow_s2 = {TADDR_W{1'b0}};
    end
  endgenerate

  assign tag_mlk_valid = tag_mlk_valid_q;
  assign tag_mlk_addr = tag_look_addr_q;
  assign tag_mlk_set = tag_look_set_q;
  assign tag_blk_valid = tag_mlk_valid_q;
  assign tag_blk_addr = tag_look_addr_q;
  assign tag_blk_mnt = tag_blk_mnt_q;
  assign tag_wdb_rd_en = tag_wdb_rd_q;
  assign tag_wdb_rd_idx = tag_look_wdb_q;

  // tag banks
  wire [1:0] tag_twb_wr_en;
  wire [2*TROW_W-1:0] tag_twb_wr_row;
  wire [2*TROW_BITS-1:0] tag_twb_wr_data;
  wire [2*TROW_BITS-1:0] tag_bank_rdata;
  wire [RSROW_W-1:0] tag_init_row = tag_init_idx_q;
  wire [TADDR_W-1:0] tag_init_trow;

  generate
    if (RSROW_W > 1) begin : g_init_row
      assign tag_init_trow = {{(TADDR_W - (RSROW_W - 1)) {1'b0}}, tag_init_row[RSROW_W-1:1]};
    end else begin : g_init_one
      assign tag_init_trow = {TADDR_W{1'b0}};
    end

    for (k = 0; k < 2; k = k + 1) begin : g_bank
      wire tag_rd = tag_valid_s2 & tag_fresh_s2 & (tag_bank_s2 == k);
      wire tag_init_wr = tag_init_busy_q & (tag_init_row[0] == k);
      wire [TADDR_W-1:0] tag_drain_row = {
        {(TADDR_W - TROW_W) {1'b0}}, tag_twb_wr_row[k*TROW_W+:TROW_W]
      };
      wire tag_en = tag_rd | tag_init_wr | tag_twb_wr_en[k];
      wire tag_we = tag_init_wr | (tag_twb_wr_en[k] & ~tag_rd);
      wire [TADDR_W-1:0] tag_addr = tag_init_wr ? tag_init_trow : tag_rd ? tag_trow_s2 : tag_drain_row;
      wire [TROW_BITS-1:0] tag_wdata = tag_init_wr ? {TROW_BITS{1'b0}} :
          tag_twb_wr_data[k*TROW_BITS+:TROW_BITS];

      // a select copy per 16 bits keeps the row-tile multiplexer off the stage-3 compare path
      fl_ram_1rw #(
          .DEPTH(TAG_DEPTH),
          .WIDTH(TROW_BITS),
          .SEL_GROUP(16)
      ) u_ram (
          .clk(clk),
          .en(tag_en),
          .we(tag_we),
          .addr(tag_addr),
          .wdata(tag_wdata),
          .rdata(tag_bank_rdata[k*TROW_BITS+:TROW_BITS])
      );
    end
  endgenerate

  // replacement state
  wire tag_rs_we_s5;
  wire [RROW_W-1:0] tag_rs_wdata_s5;
  wire [RROW_W-1:0] tag_rs_rdata;
  wire tag_rs_wen = tag_init_busy_q | tag_rs_we_s5;
  wire [RSROW_W-1:0] tag_rs_waddr = tag_init_busy_q ? tag_init_row : tag_req_s5[R_SET+1+:RSROW_W];
  wire [RROW_W-1:0] tag_rs_init_row = {1'b0, {WAYS{RS_WAY_RESET}}};

  fl_ram_1r1w #(
      .DEPTH(RSTATE_ROWS),
      .WIDTH(RROW_W)
  ) u_rstate (
      .clk  (clk),
      .wen  (tag_rs_wen),
      .waddr(tag_rs_waddr),
      .wdata(tag_init_busy_q ? tag_rs_init_row : tag_rs_wdata_s5),
      .ren  (tag_valid_s2),
      .raddr(tag_rsrow_s2),
      .rdata(tag_rs_rdata)
  );

  // tag row of a held stage 2
  // stage 2 reads its bank row only on its first cycle and keeps it here, so a held stage 2
  // leaves the bank free for the tag write buffer, which the commit that holds it may wait on
  reg tag_hold_valid_q;
  reg [TROW_BITS-1:0] tag_hold_row_q;
  wire tag_hold_take_s2 = tag_valid_s2 & ~tag_fresh_s2 & ~tag_hold_valid_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      tag_hold_valid_q <= 1'b0;
    end else if (tag_adv) begin
      tag_hold_valid_q <= 1'b0;
    end else if (tag_hold_take_s2) begin
      tag_hold_valid_q <= 1'b1;
    end
  end

  always @(posedge clk) begin
    if (tag_hold_take_s2) begin
      tag_hold_row_q <= tag_bank_s2 ? tag_bank_rdata[TROW_BITS+:TROW_BITS] : tag_bank_rdata[0+:TROW_BITS];
    end
  end


  // stage 3: capture on stall, secded, compare, parity

  wire [WAYS*TENT_W-1:0] tag_payload_s3;
  wire [WAYS-1:0] tag_ce_s3;
  wire [WAYS-1:0] tag_ue_s3;
  wire [WAYS-1:0] tag_hit_s3;
  wire [RS_BITS-1:0] tag_rs_s3;
  wire tag_perr_s3;
  wire tag_mhit_s3;
  wire [MSHR_W-1:0] tag_midx_s3;
  wire tag_mblock_s3;
  wire [WAYS-1:0] tag_busy_s3;
  wire tag_whit_s3;
  wire [WBB_W-1:0] tag_widx_s3;
  wire tag_wentry_full_s3;
  wire [DATA_W-1:0] tag_wdata_s3;
  wire [STRB_W-1:0] tag_wstrb_s3;

  fl_tag_s3 #(
      .BUILD(BUILD)
  ) u_s3 (
      .clk(clk),
      .rst_n(rst_n),
      .tag_adv(tag_adv),
      .tag_valid_s3(tag_valid_s3),
      .tag_req_s3(tag_req_s3),
      .tag_fresh_s2(tag_fresh_s2),
      .tag_bank_s2(tag_bank_s2),
      .tag_bank_rdata(tag_bank_rdata),
      .tag_hold_row_q(tag_hold_row_q),
      .tag_rs_rdata(tag_rs_rdata),
      .msh_mlk_hit(msh_mlk_hit),
      .msh_mlk_idx(msh_mlk_idx),
      .msh_mlk_filling(msh_mlk_filling),
      .msh_mlk_has_read(msh_mlk_has_read),
      .msh_mlk_tgt_full(msh_mlk_tgt_full),
      .msh_mlk_busy(msh_mlk_busy),
      .wbb_blk_hit(wbb_blk_hit),
      .wbb_blk_idx(wbb_blk_idx),
      .wbb_blk_full(wbb_blk_full),
      .axs_wdb_rd_data(axs_wdb_rd_data),
      .axs_wdb_rd_strb(axs_wdb_rd_strb),
      .tag_payload_s3(tag_payload_s3),
      .tag_ce_s3(tag_ce_s3),
      .tag_ue_s3(tag_ue_s3),
      .tag_hit_s3(tag_hit_s3),
      .tag_rs_s3(tag_rs_s3),
      .tag_perr_s3(tag_perr_s3),
      .tag_mhit_s3(tag_mhit_s3),
      .tag_midx_s3(tag_midx_s3),
      .tag_mblock_s3(tag_mblock_s3),
      .tag_busy_s3(tag_busy_s3),
      .tag_whit_s3(tag_whit_s3),
      .tag_widx_s3(tag_widx_s3),
      .tag_wentry_full_s3(tag_wentry_full_s3),
      .tag_wdata_s3(tag_wdata_s3),
      .tag_wstrb_s3(tag_wstrb_s3)
  );

  // stage 4: decision and victim

  wire [MOUT_W-1:0] tag_out_s4;
  wire [WAKE_W-1:0] tag_wake_s4;
  wire tag_slverr_s4;
  wire tag_mcmd_v_s4;
  wire [MCMD_W-1:0] tag_mcmd_op_s4;
  wire tag_noalloc_s4;
  wire tag_prefetch_s4;
  wire tag_from_wbb_s4;
  wire tag_bcmd_v_s4;
  wire [BCMD_W-1:0] tag_bcmd_op_s4;
  wire [LA_W-1:0] tag_bcmd_addr_s4;
  wire [PART_W-1:0] tag_bcmd_part_s4;
  wire tag_dop_v_s4;
  wire tag_dop_rd_s4;
  wire tag_dop_wr_s4;
  wire [WAY_W-1:0] tag_way_s4;
  wire tag_tag_we_s4;
  wire tag_edit_s4;
  wire [TENT_W-1:0] tag_edit_keep_s4;
  wire [TENT_W-1:0] tag_edit_set_s4;
  wire [WAYS*TENT_W-1:0] tag_payload_s4;
  wire [WAYS-1:0] tag_lost_keep_s4;
  wire tag_rs_we_s4;
  wire [RS_BITS-1:0] tag_rs_new_s4;
  wire tag_adopt_cand_s4;
  wire [9:0] tag_ev_s4;
  wire [PART_W-1:0] tag_ev_vpart_s4;
  wire tag_mon_vvalid_s4;
  wire [LA_W-1:0] tag_mon_vaddr_s4;
  wire tag_mon_vdirty_s4;
  wire tag_err_valid_s4;
  wire [ERR_W-1:0] tag_err_code_s4;
  wire [WAY_W-1:0] tag_err_way_s4;
  wire [WAY_W:0] tag_err_ce_cnt_s4;
  wire [WAY_W:0] tag_err_ue_cnt_s4;
  wire tag_promote_s4;
  wire tag_trig_s4;
  wire tag_prb_alloc_s4;
  wire tag_mans_retry_s4;
  wire tag_merge_block_s4;
  wire tag_refused_s4;
  wire tag_keep_s4;
  wire [MSHR_W-1:0] tag_midx_s4;
  wire [WAYS-1:0] tag_busy_s4;
  wire [WBB_W-1:0] tag_widx_s4;
  wire [DATA_W-1:0] tag_wdata_s4;
  wire [STRB_W-1:0] tag_wstrb_s4;
  wire tag_miss_s4;
  wire tag_mhit_s4;
  wire tag_whit_s4;
  wire tag_wfull_s4;
  wire [WAYS-1:0] tag_mask_s4;
  wire [1:0] tag_quota_s4;
  wire tag_near_s4;
  wire tag_next_valid_s4;
  wire [REQ_W-1:0] tag_next_req_s4;
  wire tag_next_miss_s4;
  wire tag_next_mhit_s4;
  wire [MSHR_W-1:0] tag_next_midx_s4;
  wire tag_next_whit_s4;
  wire [WBB_W-1:0] tag_next_widx_s4;
  wire tag_next_wfull_s4;

  fl_tag_s4 #(
      .BUILD(BUILD)
  ) u_s4 (
      .clk(clk),
      .rst_n(rst_n),
      .tag_adv(tag_adv),
      .tag_valid_s3(tag_valid_s3),
      .tag_req_s3(tag_req_s3),
      .tag_valid_s4(tag_valid_s4),
      .tag_req_s4(tag_req_s4),
      .tag_payload_s3(tag_payload_s3),
      .tag_ce_s3(tag_ce_s3),
      .tag_ue_s3(tag_ue_s3),
      .tag_hit_s3(tag_hit_s3),
      .tag_rs_s3(tag_rs_s3),
      .tag_perr_s3(tag_perr_s3),
      .tag_mhit_s3(tag_mhit_s3),
      .tag_midx_s3(tag_midx_s3),
      .tag_mblock_s3(tag_mblock_s3),
      .tag_busy_s3(tag_busy_s3),
      .tag_whit_s3(tag_whit_s3),
      .tag_widx_s3(tag_widx_s3),
      .tag_wentry_full_s3(tag_wentry_full_s3),
      .tag_wdata_s3(tag_wdata_s3),
      .tag_wstrb_s3(tag_wstrb_s3),
      .qos_way_mask(qos_way_mask),
      .qos_ret_quota(qos_ret_quota),
      .qos_pf_near(qos_pf_near),
      .tag_drd_valid(tag_drd_valid),
      .dat_drd_credit(dat_drd_credit),
      .tag_drd_bank(tag_drd_bank),
      .tag_drd_row(tag_drd_row),
      .tag_drd_rob(tag_drd_rob),
      .tag_drd_addr(tag_drd_addr),
      .tag_drd_stall_s4(tag_drd_stall_s4),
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
      .tag_drd_pend_valid(tag_drd_pend_valid),
      .tag_drd_pend_set(tag_drd_pend_set),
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
      .tag_next_wfull_s4(tag_next_wfull_s4)
  );

  // stage 5: commit, answers, events and the monitor

  // partitions with a demand request behind stage 5, in the pipe or held in stage 1
  reg [PARTS-1:0] tag_part_behind;
  always @(*) begin
    tag_part_behind = {PARTS{1'b0}};
    if (tag_rd_stored_valid[0]) tag_part_behind[tag_rd_stored_part[0+:PART_W]] = 1'b1;
    if (tag_rd_stored_valid[1]) tag_part_behind[tag_rd_stored_part[PART_W+:PART_W]] = 1'b1;
    if (tag_skid_valid_q &&
        (tag_skid_req_q[R_SRC+:MSRC_W] == MSRC_READ || tag_skid_req_q[R_SRC+:MSRC_W] == MSRC_WRITE))
      tag_part_behind[tag_skid_req_q[R_PART+:PART_W]] = 1'b1;
    if (tag_valid_s2 && (tag_req_s2[R_SRC+:MSRC_W] == MSRC_READ || tag_req_s2[R_SRC+:MSRC_W] == MSRC_WRITE))
      tag_part_behind[tag_req_s2[R_PART+:PART_W]] = 1'b1;
    if (tag_valid_s3 && (tag_req_s3[R_SRC+:MSRC_W] == MSRC_READ || tag_req_s3[R_SRC+:MSRC_W] == MSRC_WRITE))
      tag_part_behind[tag_req_s3[R_PART+:PART_W]] = 1'b1;
    if (tag_valid_s4 && (tag_req_s4[R_SRC+:MSRC_W] == MSRC_READ || tag_req_s4[R_SRC+:MSRC_W] == MSRC_WRITE))
      tag_part_behind[tag_req_s4[R_PART+:PART_W]] = 1'b1;
    if (tag_park_valid_q &&
        (tag_park_req_q[R_SRC+:MSRC_W] == MSRC_READ || tag_park_req_q[R_SRC+:MSRC_W] == MSRC_WRITE))
      tag_part_behind[tag_park_req_q[R_PART+:PART_W]] = 1'b1;
  end

  fl_tag_s5 #(
      .BUILD(BUILD)
  ) u_s5 (
      .clk(clk),
      .rst_n(rst_n),
      .tag_hold_s5(tag_hold_s5),
      .tag_part_behind(tag_part_behind),
      .tag_adv(tag_adv),
      .tag_park_valid_q(tag_park_valid_q),
      .tag_park_req_q(tag_park_req_q),
      .tag_valid_s4(tag_valid_s4),
      .tag_valid_s5(tag_valid_s5),
      .tag_req_s5(tag_req_s5),
      .tag_saw_s5(tag_saw_s5),
      .tag_evt(tag_evt),
      .tag_req_s4(tag_req_s4),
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
      .msh_fupd_valid(tag_fupd_wait),
      .mnt_rng_active(mnt_rng_active),
      .mnt_rng_base(mnt_rng_base),
      .mnt_rng_limit(mnt_rng_limit),
      .qos_way_mask(qos_way_mask),
      .qos_ret_quota(qos_ret_quota),
      .qos_pf_near(qos_pf_near),
      .tag_qos_mode_q(tag_qos_mode_q),
      .axs_quota_wait(axs_quota_wait),
      .qos_lfsr(qos_lfsr),
      .qos_lfsr_loaded(qos_lfsr_loaded),
      .tag_lfsr_step(tag_lfsr_step),
      .tag_twb_room(tag_twb_room),
      .tag_twb_push(tag_twb_push),
      .tag_row_new_s5(tag_row_new_s5),
      .tag_rs_we_s5(tag_rs_we_s5),
      .tag_rs_wdata_s5(tag_rs_wdata_s5),
      .tag_leave_s5(tag_leave_s5),
      .tag_s5_commit(tag_s5_commit),
      .tag_s5_leave(tag_s5_leave),
      .tag_s5_hold(tag_s5_hold),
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
      .tag_cand_bfull(tag_cand_bfull),
      .tag_mcmd_valid(tag_mcmd_valid),
      .tag_mcmd_op(tag_mcmd_op),
      .tag_mcmd_idx(tag_mcmd_idx),
      .tag_mcmd_addr(tag_mcmd_addr),
      .tag_mcmd_set(tag_mcmd_set),
      .tag_mcmd_way(tag_mcmd_way),
      .tag_mcmd_noalloc(tag_mcmd_noalloc),
      .tag_mcmd_prefetch(tag_mcmd_prefetch),
      .tag_mcmd_part(tag_mcmd_part),
      .tag_mcmd_tgt(tag_mcmd_tgt),
      .tag_mcmd_rob(tag_mcmd_rob),
      .tag_mcmd_wdb(tag_mcmd_wdb),
      .tag_mcmd_data(tag_mcmd_data),
      .tag_mcmd_strb(tag_mcmd_strb),
      .tag_mcmd_from_wbb(tag_mcmd_from_wbb),
      .tag_mcmd_fire(tag_mcmd_fire),
      .tag_mcmd_promote(tag_mcmd_promote),
      .msh_ans_nak(msh_ans_nak),
      .msh_ans_room(msh_ans_room),
      .tag_bcmd_valid(tag_bcmd_valid),
      .tag_bcmd_op(tag_bcmd_op),
      .tag_bcmd_idx(tag_bcmd_idx),
      .tag_bcmd_addr(tag_bcmd_addr),
      .tag_bcmd_part(tag_bcmd_part),
      .tag_bcmd_data(tag_bcmd_data),
      .tag_bcmd_strb(tag_bcmd_strb),
      .tag_bcmd_mnt(tag_bcmd_mnt),
      .tag_bcmd_fire(tag_bcmd_fire),
      .wbb_ans_nak(wbb_ans_nak),
      .wbb_push_nak(wbb_push_nak),
      .wbb_credit_valid(wbb_credit_valid),
      .tag_dop_valid(tag_dop_valid),
      .dat_dop_credit(dat_dop_credit),
      .tag_dop_bank(tag_dop_bank),
      .tag_dop_row(tag_dop_row),
      .tag_dop_rd(tag_dop_rd),
      .tag_dop_wr(tag_dop_wr),
      .tag_dop_data(tag_dop_data),
      .tag_dop_strb(tag_dop_strb),
      .tag_dop_addr(tag_dop_addr),
      .tag_dop_fire(tag_dop_fire),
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

  // tag write buffer

  fl_tag_twb #(
      .BUILD(BUILD)
  ) u_twb (
      .clk(clk),
      .rst_n(rst_n),
      .twb_push(tag_twb_push),
      .twb_push_set(tag_req_s5[R_SET+:SET_W]),
      .twb_push_data(tag_row_new_s5),
      .twb_read_valid(tag_valid_s2 & tag_fresh_s2),
      .twb_read_bank(tag_bank_s2),
      .twb_room(tag_twb_room),
      .twb_force(tag_twb_force),
      .twb_entry_valid(tag_twb_entry_valid),
      .twb_entry_set(tag_twb_entry_set),
      .twb_wr_en(tag_twb_wr_en),
      .twb_wr_row(tag_twb_wr_row),
      .twb_wr_data(tag_twb_wr_data)
  );

endmodule
