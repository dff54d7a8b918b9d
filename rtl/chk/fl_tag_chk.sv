// the checker samples rst_n in its disable condition beside the design's asynchronous use
/* verilator lint_off SYNCASYNCNET */
module fl_tag_chk #(
    parameter integer BUILD = 0,
    parameter integer PIPE = 0
) (
    input logic clk,
    input logic rst_n,
    input logic axs_rd_valid,
    input logic tag_rd_ready,
    /* verilator lint_off UNUSEDSIGNAL */
    input logic [15:0] axs_rd_rob,
    /* verilator lint_on UNUSEDSIGNAL */
    input logic [15:0] axs_rd_part,
    input logic rd_grant,
    input logic [15:0] rd_grant_rob,
    input logic [15:0] rd_grant_part,
    input logic [1:0] rd_stored_valid,
    input logic [15:0] rd_last_part,
    input logic [2:0] rd_go,
    input logic [3*16-1:0] rd_go_part,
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
    input logic tag_drd_bank,
    input logic [1:0] dat_drd_credit,
    input logic [3:0] drd_slots0,
    input logic [3:0] drd_slots1,
    input logic s5_valid,
    input logic tag_s5_commit,
    input logic tag_s5_leave,
    input logic tag_s5_hold,
    input logic tag_cand_valid,
    input logic [63:0] tag_cand_addr,
    input logic [15:0] tag_cand_part,
    input logic [15:0] tag_cand_midx,
    input logic [63:0] s5_addr,
    input logic [15:0] s5_part,
    input logic [15:0] s5_midx,
    input logic tag_mcmd_valid,
    input logic tag_mcmd_fire,
    input logic [2:0] msh_ans_nak,
    input logic msh_ans_room,
    input logic tag_bcmd_valid,
    input logic tag_bcmd_fire,
    input logic tag_bcmd_push,
    input logic [2:0] wbb_ans_nak,
    input logic [2:0] wbb_push_nak,
    input logic wbb_credit_valid,
    input logic tag_dop_valid,
    input logic tag_dop_fire,
    input logic tag_dop_bank,
    input logic [1:0] dat_dop_credit,
    input logic [3:0] dop_slots0,
    input logic [3:0] dop_slots1,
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
    input logic prb_cause_s5,
    input logic prb_part_s5,
    input logic prb_bare_s5,
    input logic prb_stale_s5,
    input logic tag_mcmd_promote,
    input logic drd_want,
    input logic drd_decided,
    input logic adv,
    /* verilator lint_off UNUSEDSIGNAL */
    input logic [7:0] drd_pend_valid,
    input logic [255:0] drd_pend_set,
    input logic [15:0] s5_set,
    /* verilator lint_on UNUSEDSIGNAL */
    input logic s5_effect,
    input logic s5_leave_any,
    input logic s5_mv,
    input logic s5_bv,
    input logic s5_dv,
    input logic s5_demand,
    input logic s5_quota,
    input logic s5_push_part,
    input logic [6:0] behind_valid,
    input logic [7*16-1:0] behind_src,
    input logic [7*16-1:0] behind_part
);
  `include "fl_params.vh"
  `include "fl_defs.vh"

  localparam int GRANT_BOUND = 48;

  default clocking cb @(posedge clk);
  endclocking
  default disable iff (!rst_n);

  // exactly one of commit, leave and hold while stage 5 is valid, none while it is empty
  a_s5_one :
  assert property (s5_valid |-> $onehot({tag_s5_commit, tag_s5_leave, tag_s5_hold}));
  a_s5_empty :
  assert property (!s5_valid |-> !tag_s5_commit && !tag_s5_leave && !tag_s5_hold);

  // no fire without a commit, and a commit fires every command it presents
  a_fire_commit :
  assert property ((tag_mcmd_fire || tag_bcmd_fire || tag_dop_fire) |-> tag_s5_commit);
  a_commit_fires :
  assert property (tag_s5_commit |-> (tag_mcmd_fire == tag_mcmd_valid) &&
      (tag_bcmd_fire == tag_bcmd_valid) && (tag_dop_fire == tag_dop_valid));

  // fires only on the owners' registered promises and credits
  a_mcmd_promised :
  assert property (tag_mcmd_fire |-> msh_ans_nak == NAK_NONE);
  a_push_credit :
  assert property (tag_bcmd_fire && tag_bcmd_push |-> wbb_credit_valid && wbb_push_nak == NAK_NONE);
  a_bcmd_promised :
  assert property (tag_bcmd_fire && !tag_bcmd_push |-> wbb_ans_nak == NAK_NONE);

  // the next candidate is what loads stage 5, and a held request stays as it is
  a_cand_loads :
  assert property (tag_cand_valid && !tag_s5_hold |=> s5_valid && s5_addr == $past(tag_cand_addr) &&
      s5_part == $past(tag_cand_part) && s5_midx == $past(tag_cand_midx));
  a_empty_loads :
  assert property (!tag_cand_valid && !tag_s5_hold |=> !s5_valid);
  a_held_stays :
  assert property (tag_s5_hold |=> s5_valid && $stable(s5_addr) && $stable(s5_part) &&
      $stable(tag_mcmd_valid) && $stable(tag_bcmd_valid) && $stable(tag_dop_valid));

  // data-bank slots per bank select stay within their count, and none is spent at zero
  a_dop_slots :
  assert property (dop_slots0 <= DOP_SLOTS && dop_slots1 <= DOP_SLOTS);
  a_drd_slots :
  assert property (drd_slots0 <= DRD_SLOTS && drd_slots1 <= DRD_SLOTS);
  a_dop_spend :
  assert property (tag_dop_fire |-> (tag_dop_bank ? dop_slots1 : dop_slots0) != 0);
  a_drd_spend :
  assert property (tag_drd_valid |-> (tag_drd_bank ? drd_slots1 : drd_slots0) != 0);
  a_dop_return :
  assert property (!(dat_dop_credit[0] && dop_slots0 == DOP_SLOTS && !(tag_dop_fire && !tag_dop_bank)) &&
      !(dat_dop_credit[1] && dop_slots1 == DOP_SLOTS && !(tag_dop_fire && tag_dop_bank)));
  a_drd_return :
  assert property (!(dat_drd_credit[0] && drd_slots0 == DRD_SLOTS && !(tag_drd_valid && !tag_drd_bank)) &&
      !(dat_drd_credit[1] && drd_slots1 == DRD_SLOTS && !(tag_drd_valid && tag_drd_bank)));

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

  // Read buffer, modelled in arrival order: the ready follows the slot count, every granted read
  // was taken and is not younger than a stored read of its own partition, and a partition other
  // than that of the last read grant goes first when one of its reads can go.
  int rd_rob_q[$];
  int rd_part_q[$];
  int rd_found[$];
  always @(posedge clk) begin
    if (!rst_n) begin
      rd_rob_q.delete();
      rd_part_q.delete();
    end else begin
      a_rd_stored : assert (rd_rob_q.size() == $countones(rd_stored_valid));
      if (axs_rd_valid && tag_rd_ready) begin
        rd_rob_q.push_back(int'(axs_rd_rob));
        rd_part_q.push_back(int'(axs_rd_part));
      end
      if (rd_grant) begin
        rd_found = rd_rob_q.find_first_index (x) with (x == int'(rd_grant_rob));
        a_rd_granted_taken : assert (rd_found.size() == 1);
        if (rd_found.size() == 1) begin
          a_rd_granted_part : assert (rd_part_q[rd_found[0]] == int'(rd_grant_part));
          for (int i = 0; i < rd_found[0]; i++) begin
            a_rd_part_order : assert (rd_part_q[i] != int'(rd_grant_part));
          end
          rd_rob_q.delete(rd_found[0]);
          rd_part_q.delete(rd_found[0]);
        end
      end
    end
  end
  a_rd_ready_slots :
  assert property (tag_rd_ready == !(&rd_stored_valid));

  logic rd_turn_open;
  always_comb begin
    rd_turn_open = 1'b0;
    for (int i = 0; i < 3; i++) if (rd_go[i] && rd_go_part[i*16+:16] != rd_last_part) rd_turn_open = 1'b1;
  end
  a_rd_turn :
  assert property (rd_grant && rd_turn_open |-> rd_grant_part != rd_last_part);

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

  // the quota cause comes only with a refusal, a probe goes back to the prefetcher only for the
  // pool, a token or changed controls, and one refused for its partition is dropped
  a_rans_quota_refuse :
  assert property (tag_rans_valid && rans_quota |-> rans_kind == RANS_REFUSE);
  a_wans_quota_refuse :
  assert property (tag_wans_valid && wans_quota |-> wans_kind == WANS_REFUSE);
  a_prb_back_cause :
  assert property (prb_back_s5 |-> prb_cause_s5 || (prb_bare_s5 && $past(!park_hold) && msh_ans_nak == NAK_TOKEN));
  a_prb_part_dropped :
  assert property (prb_part_s5 |-> !prb_back_s5);

  // a probe that stage 4 left without a way goes back only on the token answer made as it loaded,
  // or on changed controls
  a_prb_bare_back :
  assert property (prb_bare_s5 && !prb_stale_s5 && !($past(!park_hold) && msh_ans_nak == NAK_TOKEN) |-> !prb_back_s5);

  // the read hit found a cycle ahead is the one the stage-4 decision makes
  a_drd_want :
  assert property (drd_want |-> drd_decided);
  a_drd_found :
  assert property (adv ##1 drd_decided |-> drd_want);

  // Stage 1 keeps every request of a set out of the pipe while a stage-4 read of it is queued,
  // so no bank operation or mshr command of that set can commit ahead of the read.
  logic drd_pend_match;
  always_comb begin
    drd_pend_match = 1'b0;
    for (int slot = 0; slot < 2 * DRD_SLOTS; slot++)
      if (drd_pend_valid[slot] && drd_pend_set[slot*SET_W+:SET_W] == s5_set[SET_W-1:0]) drd_pend_match = 1'b1;
  end
  a_read_not_passed :
  assert property ((tag_dop_fire || tag_mcmd_fire) |-> !drd_pend_match);

  // the status and fires toward the owners are a copy of the decision that enables stage 5
  a_status_copy :
  assert property (s5_valid |-> tag_s5_commit == s5_effect && tag_s5_hold == !s5_leave_any &&
      tag_s5_leave == (s5_leave_any && !s5_effect));
  a_fire_copy :
  assert property (tag_mcmd_fire == (s5_mv && s5_effect) && tag_bcmd_fire == (s5_bv && s5_effect) &&
      tag_dop_fire == (s5_dv && s5_effect));

  // A quota refusal comes from a partition answer of either owner, or from a pool answer on the
  // partition's room with a demand request of another partition in stages 2 to 4, parked, in the
  // skid register or in the read buffer's slots. That room answer leaves stage 5 at once, and
  // every other pool answer of a demand request waits.
  logic other_behind;
  always_comb begin
    other_behind = 1'b0;
    for (int i = 0; i < 7; i++)
      if (behind_valid[i] && (behind_src[i*16+:16] == MSRC_READ || behind_src[i*16+:16] == MSRC_WRITE) &&
          behind_part[i*16+:16] != s5_part)
        other_behind = 1'b1;
  end
  wire room_yield = s5_valid && s5_demand && tag_mcmd_valid && msh_ans_nak == NAK_POOL && msh_ans_room &&
      other_behind;
  a_quota_cause :
  assert property (s5_quota |-> (tag_mcmd_valid && msh_ans_nak == NAK_PART) || s5_push_part || room_yield);
  a_room_yield :
  assert property (room_yield |-> tag_s5_leave && s5_quota);
  a_pool_no_quota :
  assert property (s5_quota && tag_mcmd_valid && msh_ans_nak == NAK_POOL && !s5_push_part |-> msh_ans_room);
  c_room_yield :
  cover property (room_yield);

  // a promoting maintenance step leaves in the cycle of its promotion
  a_promote_leaves :
  assert property (tag_mcmd_promote |-> tag_s5_leave);
endmodule

bind fl_tag fl_tag_chk #(
    .BUILD(BUILD),
    .PIPE (PIPE)
) u_fl_tag_chk (
    .clk(clk),
    .rst_n(rst_n),
    .axs_rd_valid(axs_rd_valid),
    .tag_rd_ready(tag_rd_ready),
    .axs_rd_rob(16'(axs_rd_rob)),
    .axs_rd_part(16'(axs_rd_part)),
    .rd_grant(u_s1.tag_grant_s1[SRC_RD]),
    .rd_grant_rob(16'(tag_req_s1[R_ROB+:ROB_W])),
    .rd_grant_part(16'(tag_req_s1[R_PART+:PART_W])),
    .rd_stored_valid(tag_rd_stored_valid),
    .rd_last_part(16'(u_s1.tag_rd_last_part_q)),
    .rd_go(u_s1.tag_rd_go),
    .rd_go_part({
      16'(u_s1.tag_rd_cand_part[2*PART_W+:PART_W]),
      16'(u_s1.tag_rd_cand_part[PART_W+:PART_W]),
      16'(u_s1.tag_rd_cand_part[0+:PART_W])
    }),
    .axs_wr_valid(axs_wr_valid),
    .tag_wr_ready(tag_wr_ready),
    .axs_wr_wdb(16'(axs_wr_wdb)),
    .tag_rans_valid(tag_rans_valid),
    .tag_rans_rob(16'(tag_rans_rob)),
    .tag_wans_valid(tag_wans_valid),
    .tag_wans_wdb(16'(tag_wans_wdb)),
    .tag_drd_valid(tag_drd_valid),
    .tag_drd_bank(tag_drd_bank),
    .dat_drd_credit(dat_drd_credit),
    .drd_slots0(4'(u_s4.tag_drd_slots_q[0])),
    .drd_slots1(4'(u_s4.tag_drd_slots_q[1])),
    .s5_valid(tag_valid_s5),
    .tag_s5_commit(tag_s5_commit),
    .tag_s5_leave(tag_s5_leave),
    .tag_s5_hold(tag_s5_hold),
    .tag_cand_valid(tag_cand_valid),
    .tag_cand_addr(64'(tag_cand_addr)),
    .tag_cand_part(16'(tag_cand_part)),
    .tag_cand_midx(16'(tag_cand_midx)),
    .s5_addr(64'(tag_req_s5[R_ADDR+:LA_W])),
    .s5_part(16'(tag_req_s5[R_PART+:PART_W])),
    .s5_midx(16'(tag_mcmd_idx)),
    .tag_mcmd_valid(tag_mcmd_valid),
    .tag_mcmd_fire(tag_mcmd_fire),
    .msh_ans_nak(msh_ans_nak),
    .msh_ans_room(msh_ans_room),
    .tag_bcmd_valid(tag_bcmd_valid),
    .tag_bcmd_fire(tag_bcmd_fire),
    .tag_bcmd_push(tag_bcmd_op == BCMD_PUSH_VICTIM || tag_bcmd_op == BCMD_PUSH_PARTIAL),
    .wbb_ans_nak(wbb_ans_nak),
    .wbb_push_nak(wbb_push_nak),
    .wbb_credit_valid(wbb_credit_valid),
    .tag_dop_valid(tag_dop_valid),
    .tag_dop_fire(tag_dop_fire),
    .tag_dop_bank(tag_dop_bank),
    .dat_dop_credit(dat_dop_credit),
    .dop_slots0(4'(u_s5.u_commit.tag_dop_slots_q[0])),
    .dop_slots1(4'(u_s5.u_commit.tag_dop_slots_q[1])),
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
    .mask_s4(32'(u_s4.tag_mask_s4)),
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
    .rng_s5(tag_valid_s5 && u_s5.u_commit.tag_rng_s5),
    .prb_s5(u_s5.u_commit.tag_is_prb_s5),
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
    .prb_cause_s5(u_s5.u_commit.tag_m_pool || (tag_mcmd_valid && msh_ans_nak == NAK_TOKEN) ||
                  u_s5.u_commit.tag_stale_s5),
    .prb_part_s5(tag_valid_s5 && u_s5.u_commit.tag_is_prb_s5 && tag_mcmd_valid && msh_ans_nak == NAK_PART),
    .prb_bare_s5(tag_valid_s5 && u_s5.u_commit.tag_is_prb_s5 && u_s5.u_commit.tag_out_s5 == MOUT_DROP &&
                 u_s5.tag_pay_s5[u_s5.P_MISS] && !u_s5.tag_pay_s5[u_s5.P_MHIT] && !u_s5.tag_pay_s5[u_s5.P_WHIT]),
    .prb_stale_s5(u_s5.u_commit.tag_stale_s5),
    .tag_mcmd_promote(tag_mcmd_promote),
    .drd_want(u_s4.tag_drd_want_q),
    .drd_decided(tag_valid_s4 && u_s4.tag_drd_s4),
    .adv(tag_adv),
    .drd_pend_valid(8'(tag_drd_pend_valid)),
    .drd_pend_set(256'(tag_drd_pend_set)),
    .s5_set(16'(tag_req_s5[R_SET+:SET_W])),
    .s5_effect(u_s5.u_commit.tag_effect_s5),
    .s5_leave_any(u_s5.u_commit.tag_leave_s5),
    .s5_mv(u_s5.tag_mv_s5),
    .s5_bv(u_s5.tag_bv_s5),
    .s5_dv(u_s5.tag_dv_s5),
    .s5_demand(u_s5.u_commit.tag_demand_s5),
    .s5_quota(tag_valid_s5 && u_s5.u_commit.tag_quota_out),
    .s5_push_part(u_s5.u_commit.tag_b_part),
    .behind_valid({
      tag_rd_stored_valid, tag_skid_valid_q, tag_valid_s2, tag_valid_s3, tag_valid_s4, tag_park_valid_q
    }),
    .behind_src({
      16'(MSRC_READ),
      16'(MSRC_READ),
      16'(tag_skid_req_q[R_SRC+:MSRC_W]),
      16'(tag_req_s2[R_SRC+:MSRC_W]),
      16'(tag_req_s3[R_SRC+:MSRC_W]),
      16'(tag_req_s4[R_SRC+:MSRC_W]),
      16'(tag_park_req_q[R_SRC+:MSRC_W])
    }),
    .behind_part({
      16'(tag_rd_stored_part[PART_W+:PART_W]),
      16'(tag_rd_stored_part[0+:PART_W]),
      16'(tag_skid_req_q[R_PART+:PART_W]),
      16'(tag_req_s2[R_PART+:PART_W]),
      16'(tag_req_s3[R_PART+:PART_W]),
      16'(tag_req_s4[R_PART+:PART_W]),
      16'(tag_park_req_q[R_PART+:PART_W])
    })
);
