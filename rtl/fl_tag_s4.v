module fl_tag_s4 (
    clk,
    rst_n,
    tag_adv,
    tag_valid_s3,
    tag_req_s3,
    tag_valid_s4,
    tag_req_s4,
    tag_payload_s3,
    tag_ce_s3,
    tag_ue_s3,
    tag_hit_s3,
    tag_rs_s3,
    tag_perr_s3,
    tag_mhit_s3,
    tag_midx_s3,
    tag_mblock_s3,
    tag_busy_s3,
    tag_whit_s3,
    tag_widx_s3,
    tag_wentry_full_s3,
    tag_wdata_s3,
    tag_wstrb_s3,
    qos_way_mask,
    qos_ret_quota,
    qos_pf_near,
    tag_drd_valid,
    dat_drd_credit,
    tag_drd_bank,
    tag_drd_row,
    tag_drd_rob,
    tag_drd_addr,
    tag_drd_stall_s4,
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
    tag_next_wfull_s4
);
  parameter integer BUILD = 0;

  `include "fl_params.vh"
  `include "fl_defs.vh"
  `include "fl_tag_req.vh"

  input wire clk;
  input wire rst_n;
  input wire tag_adv;
  input wire tag_valid_s3;
  input wire [REQ_W-1:0] tag_req_s3;
  input wire tag_valid_s4;
  // the decision reads every field but the buffer slot numbers
  /* verilator lint_off UNUSEDSIGNAL */
  input wire [REQ_W-1:0] tag_req_s4;
  /* verilator lint_on UNUSEDSIGNAL */

  // from stage 3
  input wire [WAYS*TENT_W-1:0] tag_payload_s3;
  input wire [WAYS-1:0] tag_ce_s3;
  input wire [WAYS-1:0] tag_ue_s3;
  input wire [WAYS-1:0] tag_hit_s3;
  input wire [RS_BITS-1:0] tag_rs_s3;
  input wire tag_perr_s3;
  input wire tag_mhit_s3;
  input wire [MSHR_W-1:0] tag_midx_s3;
  input wire tag_mblock_s3;
  input wire [WAYS-1:0] tag_busy_s3;
  input wire tag_whit_s3;
  input wire [WBB_W-1:0] tag_widx_s3;
  input wire tag_wentry_full_s3;
  input wire [DATA_W-1:0] tag_wdata_s3;
  input wire [STRB_W-1:0] tag_wstrb_s3;

  // partition controls
  input wire [PARTS*WAYS-1:0] qos_way_mask;
  input wire [PARTS*2-1:0] qos_ret_quota;
  input wire [PARTS-1:0] qos_pf_near;

  // data bank read of a hit
  output wire tag_drd_valid;
  input wire [1:0] dat_drd_credit;
  output wire tag_drd_bank;
  output wire [DROW_W-1:0] tag_drd_row;
  output wire [ROB_W-1:0] tag_drd_rob;
  output wire [LA_W-1:0] tag_drd_addr;
  output wire tag_drd_stall_s4;

  // decision
  output wire [MOUT_W-1:0] tag_out_s4;
  output wire [WAKE_W-1:0] tag_wake_s4;
  output wire tag_slverr_s4;
  output wire tag_mcmd_v_s4;
  output wire [MCMD_W-1:0] tag_mcmd_op_s4;
  output wire tag_noalloc_s4;
  output wire tag_prefetch_s4;
  output wire tag_from_wbb_s4;
  output wire tag_bcmd_v_s4;
  output wire [BCMD_W-1:0] tag_bcmd_op_s4;
  output wire [LA_W-1:0] tag_bcmd_addr_s4;
  output wire [PART_W-1:0] tag_bcmd_part_s4;
  output wire tag_dop_v_s4;
  output wire tag_dop_rd_s4;
  output wire tag_dop_wr_s4;
  output wire [WAY_W-1:0] tag_way_s4;
  output wire tag_tag_we_s4;
  output wire tag_edit_s4;
  output wire [TENT_W-1:0] tag_edit_keep_s4;
  output wire [TENT_W-1:0] tag_edit_set_s4;
  output wire [WAYS-1:0] tag_lost_keep_s4;
  output wire tag_rs_we_s4;
  output wire [RS_BITS-1:0] tag_rs_new_s4;
  output wire tag_adopt_cand_s4;
  output wire [9:0] tag_ev_s4;
  output wire [PART_W-1:0] tag_ev_vpart_s4;
  output wire tag_mon_vvalid_s4;
  output wire [LA_W-1:0] tag_mon_vaddr_s4;
  output wire tag_mon_vdirty_s4;
  output wire tag_err_valid_s4;
  output wire [ERR_W-1:0] tag_err_code_s4;
  output wire [WAY_W-1:0] tag_err_way_s4;
  output wire [WAY_W:0] tag_err_ce_cnt_s4;
  output wire [WAY_W:0] tag_err_ue_cnt_s4;
  output wire tag_promote_s4;
  output wire tag_trig_s4;
  output wire tag_prb_alloc_s4;
  output wire tag_mans_retry_s4;
  output wire tag_merge_block_s4;
  output wire tag_refused_s4;
  output wire tag_keep_s4;

  // carried to stage 5
  output reg [WAYS*TENT_W-1:0] tag_payload_s4;
  output reg [MSHR_W-1:0] tag_midx_s4;
  output reg [WAYS-1:0] tag_busy_s4;
  output reg [WBB_W-1:0] tag_widx_s4;
  output reg [DATA_W-1:0] tag_wdata_s4;
  output reg [STRB_W-1:0] tag_wstrb_s4;

  // candidate fields of stage 4
  output wire tag_miss_s4;
  output reg tag_mhit_s4;
  output reg tag_whit_s4;
  output wire tag_wfull_s4;

  // sets of the reads still queued in the data banks, per bank select, oldest first
  output reg [2*DRD_SLOTS-1:0] tag_drd_pend_valid;
  output reg [2*DRD_SLOTS*SET_W-1:0] tag_drd_pend_set;

  // partition controls of the request, registered for the decision
  output reg [WAYS-1:0] tag_mask_s4;
  output reg [1:0] tag_quota_s4;
  output reg tag_near_s4;

  // what stage 4 holds next cycle, for the candidate register of stage 5
  output wire tag_next_valid_s4;
  output wire [REQ_W-1:0] tag_next_req_s4;
  output wire tag_next_miss_s4;
  output wire tag_next_mhit_s4;
  output wire [MSHR_W-1:0] tag_next_midx_s4;
  output wire tag_next_whit_s4;
  output wire [WBB_W-1:0] tag_next_widx_s4;
  output wire tag_next_wfull_s4;

  // stage 4 registers

  reg [WAYS-1:0] tag_ce_s4;
  reg [WAYS-1:0] tag_ue_s4;
  reg [WAYS-1:0] tag_hit_s4;
  reg [RS_BITS-1:0] tag_rs_s4;
  reg tag_perr_s4;
  reg tag_mblock_s4;
  reg tag_wentry_full_s4;

  always @(posedge clk) begin
    if (tag_adv) begin
      tag_payload_s4 <= tag_payload_s3;
      tag_ce_s4 <= tag_ce_s3;
      tag_ue_s4 <= tag_ue_s3;
      tag_hit_s4 <= tag_hit_s3;
      tag_rs_s4 <= tag_rs_s3;
      tag_perr_s4 <= tag_perr_s3;
      tag_mhit_s4 <= tag_mhit_s3;
      tag_midx_s4 <= tag_midx_s3;
      tag_mblock_s4 <= tag_mblock_s3;
      tag_busy_s4 <= tag_busy_s3;
      tag_whit_s4 <= tag_whit_s3;
      tag_widx_s4 <= tag_widx_s3;
      tag_wentry_full_s4 <= tag_wentry_full_s3;
      tag_wdata_s4 <= tag_wdata_s3;
      tag_wstrb_s4 <= tag_wstrb_s3;
    end
  end

  // The controls of the request's partition are registered every cycle, from the request that
  // stands in stage 4 next cycle, so the decision sees them one cycle after fl_qos and the
  // partition select stays off the decision path.
  wire [PART_W-1:0] tag_part_s3 = tag_req_s3[R_PART+:PART_W];
  wire [PART_W-1:0] tag_part_s4 = tag_req_s4[R_PART+:PART_W];

  always @(posedge clk) begin
    if (tag_adv) begin
      tag_mask_s4  <= qos_way_mask[tag_part_s3*WAYS+:WAYS];
      tag_quota_s4 <= qos_ret_quota[tag_part_s3*2+:2];
      tag_near_s4  <= qos_pf_near[tag_part_s3];
    end else begin
      tag_mask_s4  <= qos_way_mask[tag_part_s4*WAYS+:WAYS];
      tag_quota_s4 <= qos_ret_quota[tag_part_s4*2+:2];
      tag_near_s4  <= qos_pf_near[tag_part_s4];
    end
  end

  // decision and victim

  wire tag_refuse_s4;
  // the read hit is found a cycle ahead into tag_drd_want_q, and the checker compares the two
  /* verilator lint_off UNUSEDSIGNAL */
  wire tag_drd_s4;
  /* verilator lint_on UNUSEDSIGNAL */

  fl_tag_dec #(
      .BUILD(BUILD)
  ) u_dec (
      .dec_src(tag_req_s4[R_SRC+:MSRC_W]),
      .dec_addr(tag_req_s4[R_ADDR+:LA_W]),
      .dec_set(tag_req_s4[R_SET+:SET_W]),
      .dec_part(tag_req_s4[R_PART+:PART_W]),
      .dec_wfull(tag_req_s4[R_WFULL]),
      .dec_mop(tag_req_s4[R_MOP+:MOP_W]),
      .dec_mway(tag_req_s4[R_MWAY+:WAY_W]),
      .dec_mpart(tag_req_s4[R_MPART+:PART_W]),
      .dec_mpart_only(tag_req_s4[R_MONLY]),
      .dec_payload(tag_payload_s4),
      .dec_ue(tag_ue_s4),
      .dec_ce(tag_ce_s4),
      .dec_hit(tag_hit_s4),
      .dec_rstate(tag_rs_s4),
      .dec_perr(tag_perr_s4),
      .dec_mhit(tag_mhit_s4),
      .dec_busy(tag_busy_s4),
      .dec_whit(tag_whit_s4),
      .dec_wfull_entry(tag_wentry_full_s4),
      .qos_way_mask({PARTS{tag_mask_s4}}),
      .qos_ret_quota({PARTS{tag_quota_s4}}),
      .qos_pf_near({PARTS{tag_near_s4}}),
      .dec_out(tag_out_s4),
      .dec_refuse(tag_refuse_s4),
      .dec_wake(tag_wake_s4),
      .dec_slverr(tag_slverr_s4),
      .dec_mcmd_valid(tag_mcmd_v_s4),
      .dec_mcmd_op(tag_mcmd_op_s4),
      .dec_mcmd_noalloc(tag_noalloc_s4),
      .dec_mcmd_prefetch(tag_prefetch_s4),
      .dec_mcmd_from_wbb(tag_from_wbb_s4),
      .dec_bcmd_valid(tag_bcmd_v_s4),
      .dec_bcmd_op(tag_bcmd_op_s4),
      .dec_bcmd_addr(tag_bcmd_addr_s4),
      .dec_bcmd_part(tag_bcmd_part_s4),
      .dec_dop_valid(tag_dop_v_s4),
      .dec_dop_rd(tag_dop_rd_s4),
      .dec_dop_wr(tag_dop_wr_s4),
      .dec_way(tag_way_s4),
      .dec_tag_we(tag_tag_we_s4),
      .dec_edit(tag_edit_s4),
      .dec_edit_keep(tag_edit_keep_s4),
      .dec_edit_set(tag_edit_set_s4),
      .dec_lost_keep(tag_lost_keep_s4),
      .dec_rs_we(tag_rs_we_s4),
      .dec_rstate_new(tag_rs_new_s4),
      .dec_adopt_cand(tag_adopt_cand_s4),
      .dec_drd(tag_drd_s4),
      .dec_ev_hit(tag_ev_s4[0]),
      .dec_ev_miss(tag_ev_s4[1]),
      .dec_ev_pf_issue(tag_ev_s4[2]),
      .dec_ev_pf_used(tag_ev_s4[3]),
      .dec_ev_alloc(tag_ev_s4[4]),
      .dec_ev_evict(tag_ev_s4[5]),
      .dec_ev_vpart(tag_ev_vpart_s4),
      .dec_ev_vtouched(tag_ev_s4[6]),
      .dec_ev_vunused(tag_ev_s4[7]),
      .dec_ev_inval(tag_ev_s4[8]),
      .dec_ev_release(tag_ev_s4[9]),
      .dec_mon_vvalid(tag_mon_vvalid_s4),
      .dec_mon_vaddr(tag_mon_vaddr_s4),
      .dec_mon_vdirty(tag_mon_vdirty_s4),
      .dec_err_valid(tag_err_valid_s4),
      .dec_err_code(tag_err_code_s4),
      .dec_err_way(tag_err_way_s4),
      .dec_err_ce_cnt(tag_err_ce_cnt_s4),
      .dec_err_ue_cnt(tag_err_ue_cnt_s4),
      .dec_trig(tag_trig_s4),
      .dec_prb_alloc(tag_prb_alloc_s4),
      .dec_mans_retry(tag_mans_retry_s4),
      .dec_promote(tag_promote_s4)
  );

  // a merge the mshr lookup already rules out is refused here
  assign tag_merge_block_s4 = tag_mblock_s4 & tag_mcmd_v_s4 & (tag_mcmd_op_s4 == MCMD_MERGE);
  assign tag_refused_s4 = tag_refuse_s4 | tag_merge_block_s4;
  assign tag_keep_s4 = ~tag_refused_s4 & ~tag_mans_retry_s4;

  assign tag_miss_s4 = ~|tag_hit_s4;
  assign tag_wfull_s4 = tag_wentry_full_s4;

  // Bank read slots per bank select, spent by a read and returned by a credit pulse. A read hit
  // without a slot holds stages 2 to 4. The read and its stall leave flops: whether stage 4 holds
  // a read hit still to send, its bank and row, and whether that bank select has a slot.
  reg [SLOT_CNT_W-1:0] tag_drd_slots_q[0:1];
  reg tag_drd_slot;
  reg tag_drd_want_q;
  reg tag_drd_bank_q;
  reg [DROW_W-1:0] tag_drd_row_q;
  reg [ROB_W-1:0] tag_drd_rob_q;
  reg [LA_W-1:0] tag_drd_addr_q;
  wire [1:0] tag_drd_spend = {tag_drd_valid & tag_drd_bank_q, tag_drd_valid & ~tag_drd_bank_q};
  wire [SLOT_CNT_W-1:0] tag_drd_slots_next[0:1];

  assign tag_drd_slots_next[0] = tag_drd_slots_q[0] - {{(SLOT_CNT_W - 1) {1'b0}}, tag_drd_spend[0]} +
      {{(SLOT_CNT_W - 1) {1'b0}}, dat_drd_credit[0]};
  assign tag_drd_slots_next[1] = tag_drd_slots_q[1] - {{(SLOT_CNT_W - 1) {1'b0}}, tag_drd_spend[1]} +
      {{(SLOT_CNT_W - 1) {1'b0}}, dat_drd_credit[1]};

  // hit way of a read entering stage 4, found from the stage-3 hit vector
  reg [WAY_W-1:0] tag_hway_s3;
  integer way;
  always @(*) begin
    tag_hway_s3 = {WAY_W{1'b0}};
    for (way = WAYS - 1; way >= 0; way = way - 1) begin
      if (tag_hit_s3[way]) begin
        tag_hway_s3 = way[WAY_W-1:0];
      end
    end
  end

  wire tag_rdhit_s3 = tag_valid_s3 & (tag_req_s3[R_SRC+:MSRC_W] == MSRC_READ) & (|tag_hit_s3) & ~tag_mhit_s3;
  wire tag_drd_want_next = tag_adv ? tag_rdhit_s3 : (tag_drd_want_q & ~tag_drd_valid);
  wire tag_drd_bank_next = tag_adv ? tag_req_s3[R_SET+1] : tag_drd_bank_q;
  wire [1:0] tag_drd_slot_next = {
    tag_drd_slots_next[1] != {SLOT_CNT_W{1'b0}}, tag_drd_slots_next[0] != {SLOT_CNT_W{1'b0}}
  };

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      tag_drd_slots_q[0] <= DRD_SLOTS[SLOT_CNT_W-1:0];
      tag_drd_slots_q[1] <= DRD_SLOTS[SLOT_CNT_W-1:0];
      tag_drd_slot <= 1'b1;
      tag_drd_want_q <= 1'b0;
      tag_drd_bank_q <= 1'b0;
    end else begin
      tag_drd_slots_q[0] <= tag_drd_slots_next[0];
      tag_drd_slots_q[1] <= tag_drd_slots_next[1];
      tag_drd_slot <= tag_drd_bank_next ? tag_drd_slot_next[1] : tag_drd_slot_next[0];
      tag_drd_want_q <= tag_drd_want_next;
      tag_drd_bank_q <= tag_drd_bank_next;
    end
  end

  always @(posedge clk) begin
    if (tag_adv) begin
      tag_drd_rob_q  <= tag_req_s3[R_ROB+:ROB_W];
      tag_drd_addr_q <= tag_req_s3[R_ADDR+:LA_W];
    end
  end

  generate
    if (SET_W > 2) begin : g_drd_row
      always @(posedge clk) begin
        if (tag_adv) begin
          tag_drd_row_q <= {tag_req_s3[R_SET+2+:SET_W-2], tag_hway_s3};
        end
      end
    end else begin : g_drd_way
      always @(posedge clk) begin
        if (tag_adv) begin
          tag_drd_row_q <= tag_hway_s3;
        end
      end
    end
  endgenerate

  // where a new read joins its queue record: behind the reads still queued, one place further
  // down when the oldest issues in the same cycle
  reg [SLOT_CNT_W-1:0] tag_drd_fill[0:1];
  always @(*) begin
    tag_drd_fill[0] = DRD_SLOTS[SLOT_CNT_W-1:0] - tag_drd_slots_q[0] - {{(SLOT_CNT_W - 1) {1'b0}}, dat_drd_credit[0]};
    tag_drd_fill[1] = DRD_SLOTS[SLOT_CNT_W-1:0] - tag_drd_slots_q[1] - {{(SLOT_CNT_W - 1) {1'b0}}, dat_drd_credit[1]};
  end

  // A queued read returns its slot in the order it was sent, so the queue's sets are kept here
  // in that order. Stage 1 grants no request of a set while a read of it waits, because a bank
  // write of that set could otherwise overtake the read.
  integer slot;
  integer bank;
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      tag_drd_pend_valid <= {(2 * DRD_SLOTS) {1'b0}};
      tag_drd_pend_set   <= {(2 * DRD_SLOTS * SET_W) {1'b0}};
    end else begin
      for (bank = 0; bank < 2; bank = bank + 1) begin
        for (slot = 0; slot < DRD_SLOTS; slot = slot + 1) begin
          if (dat_drd_credit[bank]) begin
            if (slot + 1 < DRD_SLOTS) begin
              tag_drd_pend_valid[bank*DRD_SLOTS+slot] <= tag_drd_pend_valid[bank*DRD_SLOTS+slot+1];
              tag_drd_pend_set[(bank*DRD_SLOTS+slot)*SET_W+:SET_W] <=
                  tag_drd_pend_set[(bank*DRD_SLOTS+slot+1)*SET_W+:SET_W];
            end else begin
              tag_drd_pend_valid[bank*DRD_SLOTS+slot] <= 1'b0;
            end
          end
        end
        if (tag_drd_spend[bank]) begin
          tag_drd_pend_valid[bank*DRD_SLOTS+{{(32-SLOT_CNT_W) {1'b0}}, tag_drd_fill[bank]}] <= 1'b1;
          tag_drd_pend_set[(bank*DRD_SLOTS+{{(32 - SLOT_CNT_W) {1'b0}}, tag_drd_fill[bank]})*SET_W+:SET_W] <= tag_req_s4[R_SET+:SET_W];
        end
      end
    end
  end

  // read hit goes to the data bank from here
  assign tag_drd_valid = tag_drd_want_q & tag_drd_slot;
  assign tag_drd_stall_s4 = tag_drd_want_q & ~tag_drd_slot;
  assign tag_drd_bank = tag_drd_bank_q;
  assign tag_drd_row = tag_drd_row_q;
  assign tag_drd_rob = tag_drd_rob_q;
  assign tag_drd_addr = tag_drd_addr_q;

  // stage 4 of the next cycle
  assign tag_next_valid_s4 = tag_adv ? tag_valid_s3 : tag_valid_s4;
  assign tag_next_req_s4 = tag_adv ? tag_req_s3 : tag_req_s4;
  assign tag_next_miss_s4 = tag_adv ? ~|tag_hit_s3 : tag_miss_s4;
  assign tag_next_mhit_s4 = tag_adv ? tag_mhit_s3 : tag_mhit_s4;
  assign tag_next_midx_s4 = tag_adv ? tag_midx_s3 : tag_midx_s4;
  assign tag_next_whit_s4 = tag_adv ? tag_whit_s3 : tag_whit_s4;
  assign tag_next_widx_s4 = tag_adv ? tag_widx_s3 : tag_widx_s4;
  assign tag_next_wfull_s4 = tag_adv ? tag_wentry_full_s3 : tag_wentry_full_s4;

endmodule
