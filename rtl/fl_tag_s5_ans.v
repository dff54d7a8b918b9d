module fl_tag_s5_ans (
    clk,
    rst_n,
    tag_valid_s5,
    tag_req_s5,
    tag_pay_s5,
    tag_saw_s5,
    tag_evt,
    tag_leave_s5,
    tag_commit_s5,
    tag_effect_s5,
    tag_refused_out,
    tag_wake_now,
    tag_pool_now,
    tag_stale_s5,
    tag_quota_out,
    tag_prb_back,
    tag_drop_now,
    tag_adopt,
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
  input wire tag_valid_s5;
  // the answers read the record and the payload's event and monitor fields
  /* verilator lint_off UNUSEDSIGNAL */
  input wire [REQ_W-1:0] tag_req_s5;
  input wire [PAY_W-1:0] tag_pay_s5;
  /* verilator lint_on UNUSEDSIGNAL */
  input wire [WAKE_W-1:0] tag_saw_s5;
  input wire [WAKE_W-1:0] tag_evt;

  // outcome of stage 5
  input wire tag_leave_s5;
  input wire tag_commit_s5;
  input wire tag_effect_s5;
  input wire tag_refused_out;
  input wire [WAKE_W-1:0] tag_wake_now;
  input wire tag_pool_now;
  input wire tag_stale_s5;
  input wire tag_quota_out;
  input wire tag_prb_back;
  input wire tag_drop_now;
  input wire tag_adopt;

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

  wire [MSRC_W-1:0] tag_src_s5 = tag_req_s5[R_SRC+:MSRC_W];
  wire tag_is_prb_s5 = (tag_src_s5 == MSRC_PREFETCH);
  wire tag_is_mnt_s5 = (tag_src_s5 == MSRC_MAINT);
  wire [PART_W-1:0] tag_part_s5 = tag_req_s5[R_PART+:PART_W];
  wire [SET_W-1:0] tag_set_s5 = tag_req_s5[R_SET+:SET_W];
  wire [MOUT_W-1:0] tag_out_s5 = tag_pay_s5[P_OUT+:MOUT_W];
  wire tag_slverr_s5 = tag_pay_s5[P_SLVERR];
  wire tag_trig_s5 = tag_pay_s5[P_TRIG];
  wire tag_prb_alloc_s5 = tag_pay_s5[P_PRBALLOC];
  wire tag_mans_retry_s5 = tag_pay_s5[P_RETRY];
  wire [9:0] tag_ev_s5 = tag_pay_s5[P_EV+:10];
  wire [PART_W-1:0] tag_ev_vpart_s5 = tag_pay_s5[P_EVPART+:PART_W];
  wire tag_err_valid_s5 = tag_pay_s5[P_ERRV];
  wire [ERR_W-1:0] tag_err_code_s5 = tag_pay_s5[P_ERRCODE+:ERR_W];
  wire [WAY_W-1:0] tag_err_way_s5 = tag_pay_s5[P_ERRWAY+:WAY_W];
  wire [WAY_W:0] tag_err_ce_cnt_s5 = tag_pay_s5[P_CE+:WAY_W+1];
  wire [WAY_W:0] tag_err_ue_cnt_s5 = tag_pay_s5[P_UE+:WAY_W+1];
  wire [WAY_W-1:0] tag_way_s5 = tag_pay_s5[P_WAY+:WAY_W];
  wire tag_mon_vvalid_s5 = tag_pay_s5[P_VVALID];
  wire [LA_W-1:0] tag_mon_vaddr_s5 = tag_pay_s5[P_VADDR+:LA_W];
  wire tag_mon_vdirty_s5 = tag_pay_s5[P_VDIRTY];
  wire [WAYS-1:0] tag_mon_busy_s5 = tag_pay_s5[P_BUSY+:WAYS];

  // answers, events and the monitor, registered after commit

  wire tag_done_s5 = tag_valid_s5 & tag_leave_s5;
  wire tag_now_s5 = (|(tag_wake_now & (tag_saw_s5 | tag_evt))) | tag_pool_now | tag_stale_s5;
  wire tag_dropped = tag_is_prb_s5 & (tag_drop_now | (tag_out_s5 == MOUT_DROP));
  wire tag_retry = tag_is_mnt_s5 & (tag_drop_now | tag_mans_retry_s5);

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
  reg tag_ev_gated_retain_q;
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
      tag_mans_retry_q <= 1'b0;
      tag_prb_alloc_q <= 1'b0;
      tag_prb_back_q <= 1'b0;
      tag_ev_q <= 10'd0;
      tag_ev_gated_retain_q <= 1'b0;
      tag_err_ce_cnt_q <= {(WAY_W + 1) {1'b0}};
      tag_err_ue_cnt_q <= {(WAY_W + 1) {1'b0}};
    end else begin
      tag_rans_valid_q <= tag_done_s5 & (tag_src_s5 == MSRC_READ);
      tag_wans_valid_q <= tag_done_s5 & (tag_src_s5 == MSRC_WRITE);
      tag_mans_valid_q <= tag_done_s5 & tag_is_mnt_s5;
      tag_prb_done_q <= tag_done_s5 & tag_is_prb_s5;
      tag_trig_q <= tag_effect_s5 & tag_trig_s5;
      tag_ev_valid_q <= tag_mon_effect;
      tag_err_valid_q <= tag_commit_s5 & tag_err_valid_s5;
      tag_mon_valid_q <= tag_done_s5;
      tag_mans_retry_q <= tag_done_s5 & tag_is_mnt_s5 & tag_retry;
      tag_prb_alloc_q <= tag_done_s5 & tag_is_prb_s5 & tag_prb_alloc_s5 & ~tag_dropped;
      tag_prb_back_q <= tag_done_s5 & tag_is_prb_s5 & tag_prb_back;
      tag_ev_q <= {10{tag_mon_effect}} & tag_ev_s5;
      tag_ev_gated_retain_q <= tag_mon_effect & tag_adopt;
      tag_err_ce_cnt_q <= (tag_commit_s5 & tag_err_valid_s5) ? tag_err_ce_cnt_s5 : {(WAY_W + 1) {1'b0}};
      tag_err_ue_cnt_q <= (tag_commit_s5 & tag_err_valid_s5) ? tag_err_ue_cnt_s5 : {(WAY_W + 1) {1'b0}};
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
      tag_addr_q <= tag_req_s5[R_ADDR+:LA_W];
      tag_part_q <= tag_part_s5;
      tag_ev_vpart_q <= tag_ev_vpart_s5;
      tag_ev_retain_q <= tag_adopt;
      tag_err_code_q <= tag_err_code_s5;
      tag_err_info_q <= {{(LA_W - SET_W - WAY_W) {1'b0}}, tag_set_s5, tag_err_way_s5};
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
  // the qualified outputs leave flops of their own, cleared when their valid is low
  assign tag_mans_retry = tag_mans_retry_q;
  assign tag_prb_done = tag_prb_done_q;
  assign tag_prb_alloc = tag_prb_alloc_q;
  assign tag_prb_retry = tag_prb_back_q;
  assign tag_prb_addr = tag_addr_q;
  assign tag_trig_valid = tag_trig_q;
  assign tag_trig_addr = tag_addr_q;
  assign tag_trig_part = tag_part_q;

  assign tag_ev_valid = tag_ev_valid_q;
  assign tag_ev_part = tag_part_q;
  assign tag_ev_hit = tag_ev_q[0];
  assign tag_ev_miss = tag_ev_q[1];
  assign tag_ev_pf_issue = tag_ev_q[2];
  assign tag_ev_pf_used = tag_ev_q[3];
  assign tag_ev_alloc = tag_ev_q[4];
  assign tag_ev_evict = tag_ev_q[5];
  assign tag_ev_vpart = tag_ev_vpart_q;
  assign tag_ev_vtouched = tag_ev_q[6];
  assign tag_ev_vunused = tag_ev_q[7];
  assign tag_ev_inval = tag_ev_q[8];
  assign tag_ev_release = tag_ev_q[9];
  assign tag_ev_retain = tag_ev_gated_retain_q;

  assign tag_err_valid = tag_err_valid_q;
  assign tag_err_code = tag_err_code_q;
  assign tag_err_info = tag_err_info_q;
  assign tag_err_ce_cnt = tag_err_ce_cnt_q;
  assign tag_err_ue_cnt = tag_err_ue_cnt_q;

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
