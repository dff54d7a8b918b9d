// the checker samples rst_n in its disable condition beside the design's asynchronous use
/* verilator lint_off SYNCASYNCNET */
module fl_tag_chk #(
    parameter integer PIPE = 0
) (
    input logic clk,
    input logic rst_n,
    input logic axs_rd_valid,
    input logic tag_rd_ready,
    /* verilator lint_off UNUSEDSIGNAL */
    input logic [15:0] axs_rd_rob,
    /* verilator lint_on UNUSEDSIGNAL */
    input logic axs_wr_valid,
    input logic tag_wr_ready,
    /* verilator lint_off UNUSEDSIGNAL */
    input logic [15:0] axs_wr_wdb,
    /* verilator lint_on UNUSEDSIGNAL */
    input logic tag_rans_valid,
    /* verilator lint_off UNUSEDSIGNAL */
    input logic [15:0] tag_rans_rob,
    /* verilator lint_on UNUSEDSIGNAL */
    input logic tag_wans_valid,
    /* verilator lint_off UNUSEDSIGNAL */
    input logic [15:0] tag_wans_wdb,
    /* verilator lint_on UNUSEDSIGNAL */
    input logic tag_drd_valid,
    input logic dat_drd_ready,
    input logic [63:0] tag_drd_row,
    input logic [15:0] tag_drd_rob,
    input logic tag_mcmd_valid,
    input logic tag_mcmd_fire,
    input logic tag_mcmd_fresh,
    input logic [15:0] tag_mcmd_idx,
    input logic [63:0] tag_mcmd_addr,
    input logic tag_mcmd_write,
    input logic [15:0] tag_mchk_idx,
    input logic [63:0] tag_mchk_addr,
    input logic tag_mchk_write,
    input logic tag_bcmd_valid,
    input logic tag_bcmd_fire,
    input logic tag_dop_valid,
    input logic tag_dop_fire,
    input logic dat_dop_ready,
    input logic [5:0] stage_valid,
    input logic [6*16-1:0] stage_set,
    input logic park_valid,
    input logic park_hold,
    input logic [1:0] twb_valid,
    input logic [2*16-1:0] twb_set,
    input logic [1:0] twb_age0,
    input logic [1:0] twb_age1,
    input logic alloc_s4,
    input logic [31:0] victim_s4,
    input logic [31:0] mask_s4,
    input logic [31:0] retained_s4,
    input logic [31:0] lost_s4,
    input logic [31:0] hit_s3,
    input logic valid_s3,
    input logic dirty_s4,
    input logic write_hit_s4,
    input logic whit_s4,
    input logic cancel_s4,
    input logic refused_s4,
    input logic hold,
    input logic init_done,
    input logic rng_s5,
    input logic prb_s5,
    input logic mon_pf_alloc,
    input logic [63:0] mon_addr,
    input logic rng_active,
    input logic [63:0] rng_base,
    input logic [63:0] rng_limit,
    input logic [1:0] rans_kind,
    input logic rans_quota,
    input logic [1:0] wans_kind,
    input logic wans_quota,
    input logic prb_back_s5,
    input logic prb_waiting_s5,
    input logic prb_pool_s5
);
  `include "fl_defs.vh"

  localparam int GRANT_BOUND = 48;

  default clocking cb @(posedge clk);
  endclocking
  default disable iff (!rst_n);

  // data-bank read handshake
  a_drd_stable :
  assert property (tag_drd_valid && !dat_drd_ready |=> tag_drd_valid && $stable(
      tag_drd_row
  ) && $stable(
      tag_drd_rob
  ));

  // commit commands fire together, only when presented
  a_mcmd_fire :
  assert property (tag_mcmd_fire |-> tag_mcmd_valid);
  a_bcmd_fire :
  assert property (tag_bcmd_fire |-> tag_bcmd_valid);
  a_dop_fire :
  assert property (tag_dop_fire |-> tag_dop_valid && dat_dop_ready);
  a_fire_together :
  assert property ((tag_mcmd_fire || tag_bcmd_fire || tag_dop_fire) |->
      (tag_mcmd_fire == tag_mcmd_valid) && (tag_bcmd_fire == tag_bcmd_valid) &&
      (tag_dop_fire == tag_dop_valid));

  // the mshr owner checked the merge a cycle ahead on what the command now is
  a_check_ahead :
  assert property (tag_mcmd_valid && tag_mcmd_fresh |-> tag_mcmd_idx == $past(tag_mchk_idx) &&
      tag_mcmd_addr == $past(tag_mchk_addr) && tag_mcmd_write == $past(tag_mchk_write));
  a_check_held :
  assert property (tag_mcmd_valid && !tag_mcmd_fresh |-> $past(tag_mcmd_valid) &&
      !$past(tag_mcmd_fire) && $stable(tag_mcmd_idx) && $stable(tag_mcmd_addr) &&
      $stable(tag_mcmd_write));

  // one request per set between the skid register and stage 5, and none of them in the write buffer
  for (genvar i = 0; i < 6; i++) begin : g_one_set
    for (genvar j = i + 1; j < 6; j++) begin : g_pair
      a_one_set :
      assert property (!(stage_valid[i] && stage_valid[j] && stage_set[i*16+:16] == stage_set[j*16+:16]));
    end
    for (genvar t = 0; t < 2; t++) begin : g_twb
      a_not_buffered :
      assert property (!(stage_valid[i] && i < 5 && twb_valid[t] && stage_set[i*16+:16] == twb_set[t*16+:16]));
    end
    a_own_sets :
    assert property (stage_valid[i] |-> stage_set[i*16] == PIPE[0]);
  end

  // a request parks only behind a waiting stage 5, and leaves when stage 5 does
  a_park_behind_hold :
  assert property (park_valid && !$past(park_valid) |-> $past(park_hold));
  a_park_leaves_with_s5 :
  assert property ($past(park_valid) && !park_valid |-> !$past(park_hold));

  // tag write buffer
  a_twb_distinct :
  assert property (!(twb_valid == 2'b11 && twb_set[0+:16] == twb_set[16+:16]));
  // a held stage 2 keeps its row, so the buffer drains while the pipe waits too
  a_twb_drains0 :
  assert property (twb_valid[0] && twb_age0 == 2'd3 |=> ##[0:4] !twb_valid[0]);
  a_twb_drains1 :
  assert property (twb_valid[1] && twb_age1 == 2'd3 |=> ##[0:4] !twb_valid[1]);

  // victim inside the mask, never retained or lost
  a_victim_mask :
  assert property (alloc_s4 |-> $onehot(victim_s4) && (victim_s4 & ~mask_s4) == 0);
  a_victim_kept :
  assert property (alloc_s4 |-> (victim_s4 & (retained_s4 | lost_s4)) == 0);

  // a line is in at most one way
  a_one_way :
  assert property (valid_s3 |-> $onehot0(hit_s3));

  // one dirty copy: a commit that dirties a line beside a live buffer entry of it takes or drops
  // that entry, and a write hit beside one waits, whatever the mshr answer
  a_dirty_beside_entry :
  assert property (dirty_s4 && whit_s4 |-> cancel_s4);
  a_write_hit_waits :
  assert property (write_hit_s4 && whit_s4 |-> refused_s4);

  // every accepted demand request is answered once
  logic [127:0] rob_open;
  logic [ 31:0] wdb_open;
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rob_open <= '0;
      wdb_open <= '0;
    end else begin
      if (axs_rd_valid && tag_rd_ready) rob_open[axs_rd_rob[6:0]] <= 1'b1;
      if (tag_rans_valid) rob_open[tag_rans_rob[6:0]] <= 1'b0;
      if (axs_wr_valid && tag_wr_ready) wdb_open[axs_wr_wdb[4:0]] <= 1'b1;
      if (tag_wans_valid) wdb_open[tag_wans_wdb[4:0]] <= 1'b0;
    end
  end
  a_rd_once :
  assert property (axs_rd_valid && tag_rd_ready |-> !rob_open[axs_rd_rob[6:0]]);
  a_rans_open :
  assert property (tag_rans_valid |-> rob_open[tag_rans_rob[6:0]]);
  a_wr_once :
  assert property (axs_wr_valid && tag_wr_ready |-> !wdb_open[axs_wr_wdb[4:0]]);
  a_wans_open :
  assert property (tag_wans_valid |-> wdb_open[tag_wans_wdb[4:0]]);

  // demand grant bound, counted over cycles in which the pipe moves
  int rd_wait;
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) rd_wait <= 0;
    else if (!axs_rd_valid || tag_rd_ready || !init_done) rd_wait <= 0;
    else if (!hold) rd_wait <= rd_wait + 1;
  end
  a_rd_grant :
  assert property (rd_wait < GRANT_BOUND);

  // only probes are dropped for a maintenance range, and none allocates in a range that
  // stage 5 saw, which is the range of two cycles before the monitor record
  a_rng_probe :
  assert property (rng_s5 |-> prb_s5);
  a_rng_no_alloc :
  assert property (mon_pf_alloc |-> !($past(
      rng_active, 2
  ) && mon_addr >= $past(
      rng_base, 2
  ) && mon_addr <= $past(
      rng_limit, 2
  )));

  // the quota cause comes only with a refusal, and a probe of a partition whose demand lines
  // wait on its MSHR_MAX goes back to the prefetcher only for the pool or changed controls
  a_rans_quota_refuse :
  assert property (tag_rans_valid && rans_quota |-> rans_kind == RANS_REFUSE);
  a_wans_quota_refuse :
  assert property (tag_wans_valid && wans_quota |-> wans_kind == WANS_REFUSE);
  a_prb_waiting_dropped :
  assert property (prb_back_s5 && prb_waiting_s5 |-> prb_pool_s5);
endmodule

bind fl_tag fl_tag_chk #(
    .PIPE(PIPE)
) u_fl_tag_chk (
    .clk(clk),
    .rst_n(rst_n),
    .axs_rd_valid(axs_rd_valid),
    .tag_rd_ready(tag_rd_ready),
    .axs_rd_rob(16'(axs_rd_rob)),
    .axs_wr_valid(axs_wr_valid),
    .tag_wr_ready(tag_wr_ready),
    .axs_wr_wdb(16'(axs_wr_wdb)),
    .tag_rans_valid(tag_rans_valid),
    .tag_rans_rob(16'(tag_rans_rob)),
    .tag_wans_valid(tag_wans_valid),
    .tag_wans_wdb(16'(tag_wans_wdb)),
    .tag_drd_valid(tag_drd_valid),
    .dat_drd_ready(dat_drd_ready),
    .tag_drd_row(64'(tag_drd_row)),
    .tag_drd_rob(16'(tag_drd_rob)),
    .tag_mcmd_valid(tag_mcmd_valid),
    .tag_mcmd_fire(tag_mcmd_fire),
    .tag_mcmd_fresh(tag_mcmd_fresh),
    .tag_mcmd_idx(16'(tag_mcmd_idx)),
    .tag_mcmd_addr(64'(tag_mcmd_addr)),
    .tag_mcmd_write(tag_mcmd_tgt == TGT_WRITE),
    .tag_mchk_idx(16'(tag_mchk_idx)),
    .tag_mchk_addr(64'(tag_mchk_addr)),
    .tag_mchk_write(tag_mchk_write),
    .tag_bcmd_valid(tag_bcmd_valid),
    .tag_bcmd_fire(tag_bcmd_fire),
    .tag_dop_valid(tag_dop_valid),
    .tag_dop_fire(tag_dop_fire),
    .dat_dop_ready(dat_dop_ready),
    .stage_valid({tag_skid_valid_q, tag_valid_s2, tag_valid_s3, tag_valid_s4, tag_park_valid_q, tag_valid_s5}),
    .stage_set({
      16'(tag_skid_req_q[R_SET+:SET_W]),
      16'(tag_req_s2[R_SET+:SET_W]),
      16'(tag_req_s3[R_SET+:SET_W]),
      16'(tag_req_s4[R_SET+:SET_W]),
      16'(tag_park_req_q[R_SET+:SET_W]),
      16'(tag_req_s5[R_SET+:SET_W])
    }),
    .park_valid(tag_park_valid_q),
    .park_hold(tag_hold_s5),
    .twb_valid(tag_twb_entry_valid),
    .twb_set({16'(tag_twb_entry_set[SET_W+:SET_W]), 16'(tag_twb_entry_set[0+:SET_W])}),
    .twb_age0(u_twb.twb_age_q[0]),
    .twb_age1(u_twb.twb_age_q[1]),
    .alloc_s4(tag_valid_s4 && tag_ev_s4[4] && !tag_refused_s4),
    .victim_s4(32'd1 << tag_way_s4),
    .mask_s4(32'(qos_way_mask[tag_req_s4[R_PART+:PART_W]*WAYS+:WAYS])),
    .retained_s4(32'(u_s4.u_dec.dec_retained)),
    .lost_s4(32'(u_s4.tag_ue_s4)),
    .hit_s3(32'(tag_hit_s3)),
    .valid_s3(tag_valid_s3),
    .dirty_s4(tag_valid_s4 && !tag_refused_s4 && u_s4.tag_edit_s4 && u_s4.tag_edit_set_s4[TAG_W+PART_W+2]),
    .write_hit_s4(tag_valid_s4 && tag_req_s4[R_SRC+:MSRC_W] == MSRC_WRITE && (|u_s4.tag_hit_s4)),
    .whit_s4(u_s4.tag_whit_s4),
    .cancel_s4(u_s4.tag_bcmd_v_s4 && (u_s4.tag_bcmd_op_s4 == BCMD_TAKE || u_s4.tag_bcmd_op_s4 == BCMD_DROP)),
    .refused_s4(tag_refused_s4),
    .hold(tag_hold_s5 | !tag_adv),
    .init_done(tag_init_done),
    .rng_s5(tag_valid_s5 && u_s5.tag_rng_s5),
    .prb_s5(u_s5.tag_is_prb_s5),
    .mon_pf_alloc(tag_mon_valid && tag_mon_src == MSRC_PREFETCH && tag_mon_out == MOUT_ALLOC),
    .mon_addr(64'(tag_mon_addr)),
    .rng_active(mnt_rng_active),
    .rng_base(64'(mnt_rng_base)),
    .rng_limit(64'(mnt_rng_limit)),
    .rans_kind(tag_rans_kind),
    .rans_quota(tag_rans_quota),
    .wans_kind(tag_wans_kind),
    .wans_quota(tag_wans_quota),
    .prb_back_s5(tag_valid_s5 && u_s5.tag_leave_s5 && u_s5.tag_prb_back),
    .prb_waiting_s5(axs_quota_wait[tag_req_s5[R_PART+:PART_W]]),
    .prb_pool_s5(u_s5.tag_m_pool || u_s5.tag_stale_s5)
);
