module fl_wbb (
    clk,
    rst_n,
    tag_blk_valid,
    tag_blk_addr,
    tag_blk_mnt,
    wbb_blk_hit,
    wbb_blk_idx,
    wbb_blk_full,
    tag_cand_valid,
    tag_cand_src,
    tag_cand_addr,
    tag_cand_part,
    tag_cand_miss,
    tag_cand_push,
    tag_cand_bhit,
    tag_cand_bidx,
    tag_cand_bfull,
    tag_s5_commit,
    tag_s5_leave,
    tag_s5_hold,
    wbb_ans_nak,
    wbb_push_nak,
    wbb_credit_valid,
    wbb_credit_idx,
    tag_bcmd_valid,
    tag_bcmd_op,
    tag_bcmd_idx,
    tag_bcmd_addr,
    tag_bcmd_part,
    tag_bcmd_data,
    tag_bcmd_strb,
    tag_bcmd_mnt,
    tag_bcmd_fire,
    msh_ans_idx,
    qos_wb_room,
    dat_vic_valid,
    dat_vic_wbb,
    dat_vic_data,
    dat_vic_poison,
    wbb_fwd_valid,
    wbb_fwd_mshr,
    wbb_fwd_data,
    wbb_fwd_poison,
    wbb_mwr_valid,
    mem_mwr_ready,
    wbb_mwr_addr,
    wbb_mwr_data,
    wbb_mwr_strb,
    wbb_mwr_part,
    wbb_mwr_urgent,
    wbb_mwr_charged,
    wbb_mwr_snap,
    wbb_count,
    mnt_drain,
    mnt_snap,
    mnt_hold,
    wbb_snap_busy,
    wbb_free_evt,
    wbb_wb_inc,
    wbb_wb_inc_part,
    wbb_wb_dec,
    wbb_wb_dec_part,
    wbb_perr_valid,
    wbb_perr_addr
);
  parameter integer BUILD = 0;

  `include "fl_params.vh"
  `include "fl_defs.vh"

  input wire clk;
  input wire rst_n;

  // lookups per pipe, answered one cycle later
  input wire [PIPES-1:0] tag_blk_valid;
  input wire [PIPES*LA_W-1:0] tag_blk_addr;
  input wire [PIPES-1:0] tag_blk_mnt;
  output wire [PIPES-1:0] wbb_blk_hit;
  output wire [PIPES*WBB_W-1:0] wbb_blk_idx;
  output wire [PIPES-1:0] wbb_blk_full;

  // next stage-5 request and the fate of the present one
  input wire [PIPES-1:0] tag_cand_valid;
  input wire [PIPES*MSRC_W-1:0] tag_cand_src;
  input wire [PIPES*LA_W-1:0] tag_cand_addr;
  input wire [PIPES*PART_W-1:0] tag_cand_part;
  input wire [PIPES-1:0] tag_cand_miss;
  input wire [PIPES-1:0] tag_cand_push;
  input wire [PIPES-1:0] tag_cand_bhit;
  input wire [PIPES*WBB_W-1:0] tag_cand_bidx;
  input wire [PIPES-1:0] tag_cand_bfull;
  input wire [PIPES-1:0] tag_s5_commit;
  input wire [PIPES-1:0] tag_s5_leave;
  input wire [PIPES-1:0] tag_s5_hold;

  // registered answers and credits
  output wire [PIPES*NAK_W-1:0] wbb_ans_nak;
  output wire [PIPES*NAK_W-1:0] wbb_push_nak;
  output wire [PIPES-1:0] wbb_credit_valid;
  output wire [PIPES*WBB_W-1:0] wbb_credit_idx;

  // commands per pipe, at commit
  input wire [PIPES-1:0] tag_bcmd_valid;
  input wire [PIPES*BCMD_W-1:0] tag_bcmd_op;
  input wire [PIPES*WBB_W-1:0] tag_bcmd_idx;
  input wire [PIPES*LA_W-1:0] tag_bcmd_addr;
  input wire [PIPES*PART_W-1:0] tag_bcmd_part;
  input wire [PIPES*DATA_W-1:0] tag_bcmd_data;
  input wire [PIPES*STRB_W-1:0] tag_bcmd_strb;
  input wire [PIPES-1:0] tag_bcmd_mnt;
  input wire [PIPES-1:0] tag_bcmd_fire;
  input wire [PIPES*MSHR_W-1:0] msh_ans_idx;

  // partition quota
  input wire [PARTS*2-1:0] qos_wb_room;

  // victim data from the banks
  input wire dat_vic_valid;
  input wire [WBB_W-1:0] dat_vic_wbb;
  input wire [DATA_W-1:0] dat_vic_data;
  input wire [ECC_WORDS-1:0] dat_vic_poison;

  // forwarding to the mshrs
  output wire wbb_fwd_valid;
  output wire [MSHR_W-1:0] wbb_fwd_mshr;
  output wire [DATA_W-1:0] wbb_fwd_data;
  output wire [ECC_WORDS-1:0] wbb_fwd_poison;

  // memory writes
  output wire wbb_mwr_valid;
  input wire mem_mwr_ready;
  output wire [LA_W-1:0] wbb_mwr_addr;
  output wire [DATA_W-1:0] wbb_mwr_data;
  output wire [STRB_W-1:0] wbb_mwr_strb;
  output wire [PART_W-1:0] wbb_mwr_part;
  output wire wbb_mwr_urgent;
  output wire wbb_mwr_charged;
  output wire wbb_mwr_snap;
  output wire [WBB_CNT_W-1:0] wbb_count;

  // maintenance drain and the snapshot taken when its walk ends
  input wire mnt_drain;
  input wire mnt_snap;
  input wire mnt_hold;
  output wire wbb_snap_busy;

  // events
  output wire wbb_free_evt;
  output wire [PIPES-1:0] wbb_wb_inc;
  output wire [PIPES*PART_W-1:0] wbb_wb_inc_part;
  output wire [PIPES-1:0] wbb_wb_dec;
  output wire [PIPES*PART_W-1:0] wbb_wb_dec_part;
  output wire wbb_perr_valid;
  output wire [LA_W-1:0] wbb_perr_addr;

  localparam integer ROW_W = DATA_W + STRB_W;
  localparam integer GRACE_W = 3;
  localparam [GRACE_W-1:0] GRACE = 3'd7;
  localparam integer USED_W = 3;

  integer e;
  integer p;
  integer q;

  // entry state: occupied slots, of which live ones are unsent and visible to lookups
  reg [WBBS-1:0] ent_occ_q;
  reg [WBBS-1:0] ent_live_q;
  reg [WBBS-1:0] ent_full_q;
  reg [WBBS-1:0] ent_dat_q;
  reg [WBBS-1:0] ent_urg_q;
  reg [WBBS-1:0] ent_fwd_q;
  reg [WBBS-1:0] ent_hold_q;
  reg [WBBS-1:0] ent_chg_q;
  reg [WBBS-1:0] ent_snap_q;
  reg [WBBS-1:0] ent_older_q[0:WBBS-1];
  reg [LA_W-1:0] ent_addr_q[0:WBBS-1];
  reg [PART_W-1:0] ent_part_q[0:WBBS-1];
  reg [MSHR_W-1:0] ent_mshr_q[0:WBBS-1];
  reg [ECC_WORDS-1:0] ent_poison_q[0:WBBS-1];
  reg [GRACE_W-1:0] ent_grace_q[0:WBBS-1];

  // partial-write data waits here for the ram write port
  reg [PIPES-1:0] hold_valid_q;
  reg [WBB_W-1:0] hold_idx_q[0:PIPES-1];
  reg [DATA_W-1:0] hold_data_q[0:PIPES-1];
  reg [STRB_W-1:0] hold_strb_q[0:PIPES-1];

  // memory write offer, with the row read one cycle ahead of it
  reg rd_valid_q;
  reg [WBB_W-1:0] rd_idx_q;
  reg snd_valid_q;
  (* dont_touch = "true" *) reg mwr_valid_q;
  reg [WBB_W-1:0] snd_idx_q;
  reg [ROW_W-1:0] snd_row_q;
  reg [LA_W-1:0] snd_addr_q;
  reg [PART_W-1:0] snd_part_q;
  reg snd_chg_q;
  reg snd_snap_q;
  wire snd_take = snd_valid_q & mem_mwr_ready;

  wire [WBBS-1:0] ent_urg = ent_urg_q | {WBBS{mnt_drain}};
  reg [WBBS-1:0] ent_staged;
  reg [WBBS-1:0] ent_read;

  always @(*) begin
    ent_staged = {WBBS{1'b0}};
    ent_staged[snd_idx_q] = snd_valid_q;
    ent_read = {WBBS{1'b0}};
    ent_read[rd_idx_q] = rd_valid_q;
  end

  // lookups
  reg [PIPES-1:0] lk_hit;
  reg [PIPES*WBB_W-1:0] lk_idx;
  reg [PIPES-1:0] lk_full;
  reg [WBBS-1:0] lk_mark;
  reg [WBBS-1:0] lk_late;
  reg [WBBS-1:0] lk_hold;
  reg [PIPES-1:0] lk_hit_q;
  reg [PIPES*WBB_W-1:0] lk_idx_q;
  reg [PIPES-1:0] lk_full_q;

  always @(*) begin
    lk_hit  = {PIPES{1'b0}};
    lk_idx  = {PIPES * WBB_W{1'b0}};
    lk_full = {PIPES{1'b0}};
    lk_mark = {WBBS{1'b0}};
    lk_late = {WBBS{1'b0}};
    lk_hold = {WBBS{1'b0}};
    for (p = 0; p < PIPES; p = p + 1) begin
      for (e = 0; e < WBBS; e = e + 1) begin
        if (tag_blk_valid[p] && ent_live_q[e] && (ent_addr_q[e] == tag_blk_addr[p*LA_W+:LA_W])) begin
          lk_hit[p] = 1'b1;
          lk_idx[p*WBB_W+:WBB_W] = lk_idx[p*WBB_W+:WBB_W] | e[WBB_W-1:0];
          lk_full[p] = lk_full[p] | ent_full_q[e];
          lk_mark[e] = ~ent_full_q[e] | ent_staged[e] | tag_blk_mnt[p];
          lk_late[e] = ent_full_q[e] & ~ent_staged[e] & ~tag_blk_mnt[p];
          lk_hold[e] = tag_blk_mnt[p];
        end
      end
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      lk_hit_q  <= {PIPES{1'b0}};
      lk_idx_q  <= {PIPES * WBB_W{1'b0}};
      lk_full_q <= {PIPES{1'b0}};
    end else begin
      lk_hit_q  <= lk_hit;
      lk_idx_q  <= lk_idx;
      lk_full_q <= lk_full;
    end
  end

  assign wbb_blk_hit  = lk_hit_q;
  assign wbb_blk_idx  = lk_idx_q;
  assign wbb_blk_full = lk_full_q;

  // stage-5 promises: an entry named by a take, copy or drop, and a unit of write-back room
  reg [PIPES-1:0] prm_ent_q;
  reg [WBB_W-1:0] prm_idx_q[0:PIPES-1];
  reg [PIPES-1:0] prm_room_q;
  reg [PART_W-1:0] prm_part_q[0:PIPES-1];
  reg [PIPES*NAK_W-1:0] ans_nak_q;
  reg [PIPES*NAK_W-1:0] push_nak_q;
  reg [WBBS-1:0] prm_vec;

  always @(*) begin
    prm_vec = {WBBS{1'b0}};
    for (p = 0; p < PIPES; p = p + 1) begin
      if (prm_ent_q[p]) prm_vec[prm_idx_q[p]] = 1'b1;
    end
  end

  // commands of the stage-5 requests
  reg [PIPES-1:0] cmd_push;
  reg [PIPES-1:0] cmd_partial;
  reg [PIPES-1:0] cmd_take;
  reg [PIPES-1:0] cmd_copy;
  reg [PIPES-1:0] cmd_drop;
  reg [PIPES-1:0] cmd_named;

  always @(*) begin
    for (p = 0; p < PIPES; p = p + 1) begin
      cmd_partial[p] = tag_bcmd_valid[p] & (tag_bcmd_op[p*BCMD_W+:BCMD_W] == BCMD_PUSH_PARTIAL);
      cmd_push[p] = cmd_partial[p] |
          (tag_bcmd_valid[p] & (tag_bcmd_op[p*BCMD_W+:BCMD_W] == BCMD_PUSH_VICTIM));
      cmd_take[p] = tag_bcmd_valid[p] & (tag_bcmd_op[p*BCMD_W+:BCMD_W] == BCMD_TAKE);
      cmd_copy[p] = tag_bcmd_valid[p] & (tag_bcmd_op[p*BCMD_W+:BCMD_W] == BCMD_COPY);
      cmd_drop[p] = tag_bcmd_valid[p] & (tag_bcmd_op[p*BCMD_W+:BCMD_W] == BCMD_DROP);
      cmd_named[p] = cmd_take[p] | cmd_copy[p] | cmd_drop[p];
    end
  end

  wire [PIPES-1:0] go_push = cmd_push & tag_bcmd_fire;
  wire [PIPES-1:0] go_take = cmd_take & tag_bcmd_fire;
  wire [PIPES-1:0] go_copy = cmd_copy & tag_bcmd_fire;
  wire [PIPES-1:0] go_drop = cmd_drop & tag_bcmd_fire;
  wire [PIPES-1:0] go_charge = go_push & ~tag_bcmd_mnt;

  // A promise lives on while stage 5 holds. A commit that uses the entry ends it with the
  // command, and every other commit or leave gives it back.
  wire [PIPES-1:0] ent_kept = prm_ent_q & ~tag_s5_leave & ~(tag_s5_commit & ~cmd_named);
  wire [PIPES-1:0] room_kept = prm_room_q & (tag_s5_hold | go_charge);
  wire [PIPES-1:0] room_freed = prm_room_q & ~tag_s5_hold & ~go_charge;

  reg  [ WBBS-1:0] lock_vec;

  always @(*) begin
    lock_vec = {WBBS{1'b0}};
    for (p = 0; p < PIPES; p = p + 1) begin
      if (ent_kept[p]) lock_vec[prm_idx_q[p]] = 1'b1;
    end
  end

  // write-back room taken outside fl_qos: last cycle's charges, which the room does not hold
  // yet, and the room promises that live on or are charged in this cycle
  reg [PIPES-1:0] inc_q;
  reg [PIPES*PART_W-1:0] inc_part_q;
  reg [PIPES-1:0] dec_q;
  reg [PIPES*PART_W-1:0] dec_part_q;

  function [USED_W-1:0] used_of;
    input [PART_W-1:0] part;
    input [PIPES-1:0] inc;
    input [PIPES*PART_W-1:0] inc_part;
    input [PIPES-1:0] kept;
    input [PART_W-1:0] kept_part0;
    input [PART_W-1:0] kept_part1;
    begin
      used_of = {{(USED_W - 1) {1'b0}}, inc[0] & (inc_part[0+:PART_W] == part)} +
          {{(USED_W - 1) {1'b0}}, inc[1] & (inc_part[PART_W+:PART_W] == part)} +
          {{(USED_W - 1) {1'b0}}, kept[0] & (kept_part0 == part)} +
          {{(USED_W - 1) {1'b0}}, kept[1] & (kept_part1 == part)};
    end
  endfunction

  // the partial-push hold register of each pipe as it will stand next cycle
  wire hold_go0 = hold_valid_q[0] & ~dat_vic_valid;
  wire hold_go1 = hold_valid_q[1] & ~dat_vic_valid & ~hold_valid_q[0];
  wire [PIPES-1:0] hold_busy_next = (hold_valid_q & ~{hold_go1, hold_go0}) | (go_push & cmd_partial);

  // Answers for the request in stage 5 next cycle: the held one when stage 5 holds, the next
  // candidate otherwise. A held request is judged first, and between two of a kind the pipe
  // named by prio_q. The other one is judged after its promise. The next candidate's command is
  // not known yet, so it is refused a held entry and a partial one, which only a copy or a drop
  // could use.
  reg prio_q;
  reg [PIPES-1:0] use_held;
  reg [PIPES-1:0] line_hit;
  reg [PIPES-1:0] line_ok;
  reg [PIPES-1:0] held_mark;
  reg [PIPES-1:0] ent_new;
  reg [WBB_W-1:0] ans_idx[0:PIPES-1];
  reg [PIPES*NAK_W-1:0] ans_nak;
  reg [PIPES-1:0] room_chg;
  reg [PART_W-1:0] room_part[0:PIPES-1];
  reg [PIPES-1:0] room_alone;
  reg [PIPES-1:0] room_new;
  reg [PIPES*NAK_W-1:0] push_nak;
  reg [WBBS-1:0] ans_line;
  reg [WBBS-1:0] ans_sel;
  reg [WBBS-1:0] ans_fit;
  reg [LA_W-1:0] ans_addr;
  reg [USED_W-1:0] used;
  reg [1:0] room;
  reg take_or_drop;
  reg copy_only;
  reg other_new;

  always @(*) begin
    q = 0;
    other_new = 1'b0;
    ans_nak = {PIPES * NAK_W{1'b0}};
    room_new = {PIPES{1'b0}};
    for (p = 0; p < PIPES; p = p + 1) begin
      use_held[p] = tag_s5_hold[p];

      // named entry: line checks on the entry as it stands after this cycle
      ans_idx[p] = use_held[p] ? (prm_ent_q[p] ? prm_idx_q[p] : tag_bcmd_idx[p*WBB_W+:WBB_W]) :
          tag_cand_bidx[p*WBB_W+:WBB_W];
      ans_addr = use_held[p] ? tag_bcmd_addr[p*LA_W+:LA_W] : tag_cand_addr[p*LA_W+:LA_W];
      take_or_drop = use_held[p] ? (cmd_take[p] | cmd_drop[p]) : tag_cand_bhit[p];
      copy_only = use_held[p] & cmd_copy[p];
      for (e = 0; e < WBBS; e = e + 1) begin
        ans_sel[e]  = (ans_idx[p] == e[WBB_W-1:0]) & ent_live_q[e];
        ans_line[e] = (ent_addr_q[e] == ans_addr);
      end
      ans_fit = ans_sel & ~ent_staged & ~ent_fwd_q & ~lock_vec &
          (ent_full_q | {WBBS{use_held[p] & cmd_drop[p]}}) &
          (~(ent_hold_q | lk_hold | {WBBS{mnt_hold}}) | {WBBS{copy_only}});
      line_hit[p] = |(ans_sel & ans_line);
      line_ok[p] = |(ans_fit & ans_line);
      held_mark[p] = (use_held[p] | tag_cand_valid[p]) & take_or_drop & mnt_hold & line_hit[p] &
          ~(use_held[p] & prm_ent_q[p]);
      if (use_held[p]) begin
        ent_new[p] = prm_ent_q[p] | (cmd_named[p] & line_ok[p]);
      end else begin
        ent_new[p] = tag_cand_valid[p] & tag_cand_bhit[p] & line_ok[p];
      end

      // write-back room: maintenance is charged to no partition
      if (use_held[p]) begin
        room_chg[p]  = cmd_push[p] & ~tag_bcmd_mnt[p];
        room_part[p] = tag_bcmd_part[p*PART_W+:PART_W];
      end else begin
        room_chg[p]  = tag_cand_push[p] & (tag_cand_src[p*MSRC_W+:MSRC_W] != MSRC_MAINT);
        room_part[p] = tag_cand_part[p*PART_W+:PART_W];
      end
      room = qos_wb_room[room_part[p]*2+:2];
      used = used_of(room_part[p], inc_q, inc_part_q, room_kept, prm_part_q[0], prm_part_q[1]);
      room_alone[p] = (room > {1'b0, used[0]}) & (used[USED_W-1:1] == 2'd0);
      if (use_held[p] & prm_room_q[p]) begin
        push_nak[p*NAK_W+:NAK_W] = NAK_NONE;
      end else if (!room_chg[p]) begin
        push_nak[p*NAK_W+:NAK_W] = NAK_NONE;
      end else if (room == 2'd0) begin
        push_nak[p*NAK_W+:NAK_W] = NAK_PART;
      end else begin
        push_nak[p*NAK_W+:NAK_W] = room_alone[p] ? NAK_NONE : NAK_POOL;
      end
    end

    // the pipe after the priority pipe also counts that pipe's new promise
    for (p = 0; p < PIPES; p = p + 1) begin
      q = PIPES - 1 - p;
      if ((use_held[q] & ~use_held[p]) | ((use_held[q] == use_held[p]) & (prio_q != p[0]))) begin
        if (ent_new[p] && ent_new[q] && !(use_held[p] && prm_ent_q[p]) && (ans_idx[p] == ans_idx[q])) begin
          ent_new[p] = 1'b0;
        end
        other_new = (use_held[q] | tag_cand_valid[q]) & room_chg[q] & ~(use_held[q] & prm_room_q[q]) &
            (push_nak[q*NAK_W+:NAK_W] == NAK_NONE) & (room_part[q] == room_part[p]);
        room = qos_wb_room[room_part[p]*2+:2];
        used = used_of(room_part[p], inc_q, inc_part_q, room_kept, prm_part_q[0], prm_part_q[1]) +
            {{(USED_W - 1) {1'b0}}, other_new};
        if (room_chg[p] && !(use_held[p] && prm_room_q[p]) && (push_nak[p*NAK_W+:NAK_W] == NAK_NONE) &&
            (room <= used[1:0] || used[USED_W-1])) begin
          push_nak[p*NAK_W+:NAK_W] = NAK_POOL;
        end
      end
    end

    for (p = 0; p < PIPES; p = p + 1) begin
      ans_nak[p*NAK_W+:NAK_W] = ent_new[p] ? NAK_NONE : NAK_LINE;
      room_new[p] = (use_held[p] & prm_room_q[p]) | ((use_held[p] | tag_cand_valid[p]) & room_chg[p] &
          (push_nak[p*NAK_W+:NAK_W] == NAK_NONE));
    end
  end

  reg [WBBS-1:0] ent_new_vec;

  always @(*) begin
    ent_new_vec = {WBBS{1'b0}};
    for (p = 0; p < PIPES; p = p + 1) begin
      if (ent_new[p]) ent_new_vec[ans_idx[p]] = 1'b1;
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      prm_ent_q  <= {PIPES{1'b0}};
      prm_room_q <= {PIPES{1'b0}};
      ans_nak_q  <= {PIPES * NAK_W{1'b0}};
      push_nak_q <= {PIPES * NAK_W{1'b0}};
      for (p = 0; p < PIPES; p = p + 1) begin
        prm_idx_q[p]  <= {WBB_W{1'b0}};
        prm_part_q[p] <= {PART_W{1'b0}};
      end
    end else begin
      prm_ent_q  <= ent_new;
      prm_room_q <= room_new;
      ans_nak_q  <= ans_nak;
      push_nak_q <= push_nak;
      for (p = 0; p < PIPES; p = p + 1) begin
        if (ent_new[p]) prm_idx_q[p] <= ans_idx[p];
        if (!(use_held[p] && prm_room_q[p])) prm_part_q[p] <= room_part[p];
      end
    end
  end

  assign wbb_ans_nak  = ans_nak_q;
  assign wbb_push_nak = push_nak_q;

  // Credits: one free entry is granted to each pipe from the flops, pipe 0 the lowest and pipe 1
  // the highest. A push spends its pipe's credit, and a single free entry goes by priority. A
  // pipe whose partial-push hold register is busy next cycle gets none, because its credit must
  // serve either kind of push.
  reg [PIPES-1:0] cred_valid_q;
  reg [WBB_W-1:0] cred_idx_q[0:PIPES-1];
  (* dont_touch = "true" *) reg [PIPES-1:0] cred_out_valid_q;
  (* dont_touch = "true" *) reg [PIPES*WBB_W-1:0] cred_out_idx_q;
  reg [WBBS-1:0] cred_vec;
  reg [WBBS-1:0] free_vec;
  reg [WBB_W-1:0] free_lo;
  reg [WBB_W-1:0] free_hi;
  reg [PIPES-1:0] cred_need;
  reg [PIPES-1:0] cred_grant;
  reg [PIPES-1:0] cred_want;
  reg [PIPES-1:0] cred_pass;

  always @(*) begin
    cred_vec = {WBBS{1'b0}};
    for (p = 0; p < PIPES; p = p + 1) begin
      if (cred_valid_q[p]) cred_vec[cred_idx_q[p]] = 1'b1;
    end
    free_vec = ~ent_occ_q & ~cred_vec;
    free_lo  = {WBB_W{1'b0}};
    free_hi  = {WBB_W{1'b0}};
    for (e = WBBS - 1; e >= 0; e = e - 1) begin
      if (free_vec[e]) free_lo = e[WBB_W-1:0];
    end
    for (e = 0; e < WBBS; e = e + 1) begin
      if (free_vec[e]) free_hi = e[WBB_W-1:0];
    end
    cred_need  = ~cred_valid_q | go_push;
    cred_grant = cred_need & ~hold_busy_next & {PIPES{|free_vec}};
    if (&cred_grant && (free_lo == free_hi)) cred_grant[~prio_q] = 1'b0;

    // A credit that one pipe does not use passes to the other pipe when that pipe's stage 5
    // holds a push without one and no entry is free. Otherwise the last free entry could stay
    // with an idle pipe until some other entry leaves.
    cred_want = ~cred_valid_q & tag_s5_hold & cmd_push & ~hold_busy_next;
    for (p = 0; p < PIPES; p = p + 1) begin
      cred_pass[p] = cred_valid_q[p] & ~(tag_s5_hold[p] & cmd_push[p]) & ~go_push[p] &
          cred_want[PIPES-1-p] & ~(|free_vec);
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      cred_valid_q <= {PIPES{1'b0}};
      cred_out_valid_q <= {PIPES{1'b0}};
      cred_out_idx_q <= {PIPES * WBB_W{1'b0}};
      for (p = 0; p < PIPES; p = p + 1) cred_idx_q[p] <= {WBB_W{1'b0}};
    end else begin
      for (p = 0; p < PIPES; p = p + 1) begin
        if (cred_need[p] | cred_pass[p]) begin
          cred_valid_q[p] <= cred_grant[p] | cred_pass[PIPES-1-p];
          cred_out_valid_q[p] <= cred_grant[p] | cred_pass[PIPES-1-p];
        end
      end
      if (cred_grant[0]) begin
        cred_idx_q[0] <= free_lo;
        cred_out_idx_q[0+:WBB_W] <= free_lo;
      end else if (cred_pass[1]) begin
        cred_idx_q[0] <= cred_idx_q[1];
        cred_out_idx_q[0+:WBB_W] <= cred_idx_q[1];
      end
      if (cred_grant[1]) begin
        cred_idx_q[1] <= free_hi;
        cred_out_idx_q[WBB_W+:WBB_W] <= free_hi;
      end else if (cred_pass[0]) begin
        cred_idx_q[1] <= cred_idx_q[0];
        cred_out_idx_q[WBB_W+:WBB_W] <= cred_idx_q[0];
      end
    end
  end

  // the ports take copies of the credit and offer flops, which fan out inside the buffer
  assign wbb_credit_valid = cred_out_valid_q;
  assign wbb_credit_idx   = cred_out_idx_q;

  // a push refused on its partition's room makes that partition's entries urgent
  reg [WBBS-1:0] quota_mark;

  always @(*) begin
    quota_mark = {WBBS{1'b0}};
    for (p = 0; p < PIPES; p = p + 1) begin
      for (e = 0; e < WBBS; e = e + 1) begin
        if (cmd_push[p] && !tag_bcmd_mnt[p] && (push_nak_q[p*NAK_W+:NAK_W] == NAK_PART) &&
            (ent_part_q[e] == tag_bcmd_part[p*PART_W+:PART_W])) begin
          quota_mark[e] = ent_live_q[e];
        end
      end
    end
  end

  // a take or drop refused under mnt_hold makes the entry urgent
  reg [WBBS-1:0] held_urg;

  always @(*) begin
    held_urg = {WBBS{1'b0}};
    for (p = 0; p < PIPES; p = p + 1) begin
      if (held_mark[p]) held_urg[ans_idx[p]] = 1'b1;
    end
  end

  // ram write port: victim data has no ready, partial data waits
  wire ram_wen = dat_vic_valid | hold_valid_q[0] | hold_valid_q[1];
  wire [WBB_W-1:0] ram_waddr = dat_vic_valid ? dat_vic_wbb : hold_go0 ? hold_idx_q[0] : hold_idx_q[1];
  wire [ROW_W-1:0] ram_wdata = dat_vic_valid ? {{STRB_W{1'b1}}, dat_vic_data} :
      hold_go0 ? {hold_strb_q[0], hold_data_q[0]} : {hold_strb_q[1], hold_data_q[1]};

  // The row read last cycle moves into the offer register when that is free, unless its entry
  // is promised now. Otherwise it is dropped and read again, which keeps one write per cycle
  // without a second row register. The row and its fields are loaded without the promises of
  // this cycle, which only the valid flag waits for, to keep the answers off the read address
  // and the row enables.
  wire snd_free = ~snd_valid_q | snd_take;
  wire snd_move = rd_valid_q & snd_free & ~prm_vec[rd_idx_q];
  wire snd_load = snd_move & ~ent_new_vec[rd_idx_q];

  // ram read port: forwards first, then the row for the memory write offer
  reg [WBBS-1:0] fwd_cand;
  reg [WBB_W-1:0] fwd_pick;
  reg [WBBS-1:0] snd_cand;
  reg [WBB_W-1:0] pick_kept;
  reg [WBB_W-1:0] pick_moved;

  function [WBB_W-1:0] oldest_of;
    input [WBBS-1:0] cand;
    input [WBBS*WBBS-1:0] older;
    input [WBBS-1:0] urgent;
    reg [WBBS-1:0] use_set;
    reg sel;
    integer k;
    integer m;
    begin
      use_set   = (|(cand & urgent)) ? (cand & urgent) : cand;
      oldest_of = {WBB_W{1'b0}};
      for (k = 0; k < WBBS; k = k + 1) begin
        sel = use_set[k];
        for (m = 0; m < WBBS; m = m + 1) begin
          if (use_set[m] && older[m*WBBS+k]) sel = 1'b0;
        end
        if (sel) oldest_of = k[WBB_W-1:0];
      end
    end
  endfunction

  reg [WBBS*WBBS-1:0] older_flat;

  always @(*) begin
    for (e = 0; e < WBBS; e = e + 1) older_flat[e*WBBS+:WBBS] = ent_older_q[e];
    fwd_cand = ent_occ_q & ent_fwd_q & ent_dat_q;
    fwd_pick = {WBB_W{1'b0}};
    for (e = WBBS - 1; e >= 0; e = e - 1) begin
      if (fwd_cand[e]) fwd_pick = e[WBB_W-1:0];
    end
    snd_cand   = ent_live_q & ent_dat_q & ~ent_fwd_q & ~ent_staged & ~prm_vec;
    pick_kept  = oldest_of(snd_cand, older_flat, ent_urg);
    pick_moved = oldest_of(snd_cand & ~ent_read, older_flat, ent_urg);
  end

  // the two picks differ only in the row read last cycle, which is left out when it moves on
  wire fwd_go = |fwd_cand;
  wire snd_any = snd_move ? |(snd_cand & ~ent_read) : |snd_cand;
  wire snd_read = snd_any & ~fwd_go;
  wire [WBB_W-1:0] snd_pick = snd_move ? pick_moved : pick_kept;
  wire ram_ren = fwd_go | snd_read;
  wire [WBB_W-1:0] ram_raddr = fwd_go ? fwd_pick : snd_pick;
  wire [ROW_W-1:0] ram_rdata;

  fl_ram_1r1w #(
      .DEPTH(WBBS),
      .WIDTH(ROW_W)
  ) u_data (
      .clk  (clk),
      .wen  (ram_wen),
      .waddr(ram_waddr),
      .wdata(ram_wdata),
      .ren  (ram_ren),
      .raddr(ram_raddr),
      .rdata(ram_rdata)
  );

  // forwarding to an mshr
  reg fwd_valid_q;
  reg [MSHR_W-1:0] fwd_mshr_q;
  reg [ECC_WORDS-1:0] fwd_poison_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      fwd_valid_q <= 1'b0;
    end else begin
      fwd_valid_q <= fwd_go;
    end
  end

  always @(posedge clk) begin
    if (fwd_go) begin
      fwd_mshr_q   <= ent_mshr_q[fwd_pick];
      fwd_poison_q <= ent_poison_q[fwd_pick];
    end
  end

  assign wbb_fwd_valid  = fwd_valid_q;
  assign wbb_fwd_mshr   = fwd_mshr_q;
  assign wbb_fwd_data   = ram_rdata[DATA_W-1:0];
  assign wbb_fwd_poison = fwd_poison_q;

  // memory write offer holds until taken; a live entry's snapshot flag follows mnt_snap, and a
  // push never lands on a live entry
  wire [WBB_W-1:0] snd_idx_next = snd_move ? rd_idx_q : snd_idx_q;
  wire [ WBBS-1:0] snap_live = mnt_snap ? ent_live_q : ent_snap_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rd_valid_q  <= 1'b0;
      rd_idx_q    <= {WBB_W{1'b0}};
      snd_valid_q <= 1'b0;
      mwr_valid_q <= 1'b0;
      snd_idx_q   <= {WBB_W{1'b0}};
      snd_snap_q  <= 1'b0;
    end else begin
      rd_valid_q <= snd_read;
      if (snd_read) rd_idx_q <= snd_pick;
      snd_snap_q <= snap_live[snd_idx_next];
      if (snd_move) snd_idx_q <= rd_idx_q;
      if (snd_load) snd_valid_q <= 1'b1;
      else if (snd_take) snd_valid_q <= 1'b0;
      if (snd_load) mwr_valid_q <= 1'b1;
      else if (snd_take) mwr_valid_q <= 1'b0;
    end
  end

  always @(posedge clk) begin
    if (snd_move) begin
      snd_row_q  <= ram_rdata;
      snd_addr_q <= ent_addr_q[rd_idx_q];
      snd_part_q <= ent_part_q[rd_idx_q];
      snd_chg_q  <= ent_chg_q[rd_idx_q];
    end
  end

  assign wbb_mwr_valid = mwr_valid_q;
  assign wbb_mwr_addr  = snd_addr_q;
  assign wbb_mwr_data  = snd_row_q[DATA_W-1:0];
  assign wbb_mwr_strb  = snd_row_q[DATA_W+:STRB_W];
  assign wbb_mwr_part  = snd_part_q;

  // the urgency of the offer, or of any entry behind it, as of the last cycle
  reg urgent_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) urgent_q <= 1'b0;
    else urgent_q <= ent_urg[snd_idx_q] | (|(snd_cand & ent_urg));
  end

  assign wbb_mwr_urgent = urgent_q;
  assign wbb_mwr_charged = snd_chg_q;
  assign wbb_mwr_snap = snd_snap_q;

  // poisoned write-back report
  reg perr_valid_q;
  reg [LA_W-1:0] perr_addr_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      perr_valid_q <= 1'b0;
      perr_addr_q  <= {LA_W{1'b0}};
    end else begin
      perr_valid_q <= snd_take & (|ent_poison_q[snd_idx_q]);
      if (snd_take) perr_addr_q <= snd_addr_q;
    end
  end

  assign wbb_perr_valid = perr_valid_q;
  assign wbb_perr_addr  = perr_addr_q;

  // A room promise given back raises the free event as a freed entry does, so a request refused
  // on that room is woken. Only committed takes and drops go to fl_qos.
  reg wbb_free_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      wbb_free_q <= 1'b0;
    end else begin
      wbb_free_q <= snd_take | (|go_take) | (|go_drop) | (|room_freed);
    end
  end

  assign wbb_free_evt = wbb_free_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      inc_q <= {PIPES{1'b0}};
      dec_q <= {PIPES{1'b0}};
    end else begin
      inc_q <= go_charge;
      dec_q <= go_take | go_drop;
    end
  end

  always @(posedge clk) begin
    inc_part_q <= tag_bcmd_part;
    dec_part_q <= {ent_part_q[tag_bcmd_idx[WBB_W+:WBB_W]], ent_part_q[tag_bcmd_idx[0+:WBB_W]]};
  end

  assign wbb_wb_inc = inc_q;
  assign wbb_wb_inc_part = inc_part_q;
  assign wbb_wb_dec = dec_q;
  assign wbb_wb_dec_part = dec_part_q;

  // a full entry met by a lookup turns urgent after a grace period, which leaves the request that
  // found it time to take, copy or drop it; a request refused because of it waits for its send
  reg [WBBS-1:0] grace_end;

  always @(*) begin
    for (e = 0; e < WBBS; e = e + 1) begin
      grace_end[e] = ent_grace_q[e] == {{(GRACE_W - 1) {1'b0}}, 1'b1};
    end
  end

  // entry updates
  reg [WBB_W-1:0] push_idx[0:PIPES-1];
  reg [WBB_W-1:0] cmd_idx[0:PIPES-1];
  reg [WBBS-1:0] push_vec[0:PIPES-1];
  reg [WBBS-1:0] occ_next;
  reg [WBBS-1:0] occ_kept;
  reg [WBBS-1:0] live_next;
  reg [WBBS-1:0] snap_next;
  reg [WBB_CNT_W-1:0] kept_cnt;

  always @(*) begin
    for (p = 0; p < PIPES; p = p + 1) begin
      push_idx[p] = cred_idx_q[p];
      cmd_idx[p] = tag_bcmd_idx[p*WBB_W+:WBB_W];
      push_vec[p] = {WBBS{1'b0}};
      push_vec[p][push_idx[p]] = go_push[p];
    end
    occ_kept = ent_occ_q & ~(ent_occ_q & ~ent_live_q & ent_dat_q & ~ent_fwd_q);
    occ_next = occ_kept | push_vec[0] | push_vec[1];
    kept_cnt = {WBB_CNT_W{1'b0}};
    for (e = 0; e < WBBS; e = e + 1) kept_cnt = kept_cnt + {{(WBB_CNT_W - 1) {1'b0}}, occ_kept[e]};
    live_next = ent_live_q;
    if (snd_take) live_next[snd_idx_q] = 1'b0;
    snap_next = mnt_snap ? ent_live_q : ent_snap_q;
    for (p = 0; p < PIPES; p = p + 1) begin
      if (go_push[p]) begin
        live_next[push_idx[p]] = 1'b1;
        snap_next[push_idx[p]] = 1'b0;
      end
      if (go_take[p] | go_drop[p]) live_next[cmd_idx[p]] = 1'b0;
    end
  end

  // the count leaves a flop, loaded from the next occupancy
  reg [WBB_CNT_W-1:0] occ_cnt_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) occ_cnt_q <= {WBB_CNT_W{1'b0}};
    else
      occ_cnt_q <= kept_cnt + {{(WBB_CNT_W - 1) {1'b0}}, go_push[0]} + {{(WBB_CNT_W - 1) {1'b0}}, go_push[1]};
  end

  assign wbb_count = occ_cnt_q;

  reg snap_busy_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) snap_busy_q <= 1'b0;
    else snap_busy_q <= |(snap_next & live_next);
  end

  assign wbb_snap_busy = snap_busy_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ent_occ_q  <= {WBBS{1'b0}};
      ent_live_q <= {WBBS{1'b0}};
      ent_full_q <= {WBBS{1'b0}};
      ent_dat_q  <= {WBBS{1'b0}};
      ent_urg_q  <= {WBBS{1'b0}};
      ent_fwd_q  <= {WBBS{1'b0}};
      ent_hold_q <= {WBBS{1'b0}};
      ent_chg_q  <= {WBBS{1'b0}};
      ent_snap_q <= {WBBS{1'b0}};
      for (e = 0; e < WBBS; e = e + 1) begin
        ent_older_q[e] <= {WBBS{1'b0}};
        ent_grace_q[e] <= {GRACE_W{1'b0}};
      end
      hold_valid_q <= {PIPES{1'b0}};
      prio_q <= 1'b0;
    end else begin
      prio_q <= ~prio_q;
      ent_occ_q <= occ_next;
      ent_live_q <= live_next;
      ent_snap_q <= snap_next;
      ent_urg_q <= ent_urg_q | lk_mark | quota_mark | grace_end | held_urg;
      ent_hold_q <= ent_hold_q | lk_hold;
      for (e = 0; e < WBBS; e = e + 1) begin
        if (ent_grace_q[e] != {GRACE_W{1'b0}}) ent_grace_q[e] <= ent_grace_q[e] - 1'b1;
        else if (lk_late[e] && !ent_urg_q[e]) ent_grace_q[e] <= GRACE;
      end

      // data arrives
      if (dat_vic_valid) ent_dat_q[dat_vic_wbb] <= 1'b1;
      if (hold_go0) begin
        ent_dat_q[hold_idx_q[0]] <= 1'b1;
        hold_valid_q[0] <= 1'b0;
      end
      if (hold_go1) begin
        ent_dat_q[hold_idx_q[1]] <= 1'b1;
        hold_valid_q[1] <= 1'b0;
      end

      // forwarded
      if (fwd_go) ent_fwd_q[fwd_pick] <= 1'b0;

      // commands
      for (p = 0; p < PIPES; p = p + 1) begin
        if (go_push[p]) begin
          ent_full_q[push_idx[p]]  <= ~cmd_partial[p];
          ent_dat_q[push_idx[p]]   <= 1'b0;
          ent_urg_q[push_idx[p]]   <= tag_bcmd_mnt[p];
          ent_grace_q[push_idx[p]] <= {GRACE_W{1'b0}};
          ent_fwd_q[push_idx[p]]   <= 1'b0;
          ent_hold_q[push_idx[p]]  <= tag_bcmd_mnt[p];
          ent_chg_q[push_idx[p]]   <= ~tag_bcmd_mnt[p];
          for (e = 0; e < WBBS; e = e + 1) begin
            ent_older_q[e][push_idx[p]] <= ent_occ_q[e] | ((p == 1) & push_vec[0][e]);
          end
          ent_older_q[push_idx[p]] <= (p == 0) ? push_vec[1] : {WBBS{1'b0}};
          if (cmd_partial[p]) hold_valid_q[p] <= 1'b1;
        end
        if (go_take[p] | go_copy[p]) ent_fwd_q[cmd_idx[p]] <= 1'b1;
      end
    end
  end

  // entry payload
  always @(posedge clk) begin
    if (dat_vic_valid) ent_poison_q[dat_vic_wbb] <= dat_vic_poison;
    for (p = 0; p < PIPES; p = p + 1) begin
      if (go_push[p]) begin
        ent_addr_q[push_idx[p]]   <= tag_bcmd_addr[p*LA_W+:LA_W];
        ent_part_q[push_idx[p]]   <= tag_bcmd_part[p*PART_W+:PART_W];
        ent_poison_q[push_idx[p]] <= {ECC_WORDS{1'b0}};
      end
      if (go_push[p] & cmd_partial[p]) begin
        hold_idx_q[p]  <= push_idx[p];
        hold_data_q[p] <= tag_bcmd_data[p*DATA_W+:DATA_W];
        hold_strb_q[p] <= tag_bcmd_strb[p*STRB_W+:STRB_W];
      end
      if (go_take[p] | go_copy[p]) ent_mshr_q[cmd_idx[p]] <= msh_ans_idx[p*MSHR_W+:MSHR_W];
    end
  end

  wire unused_ok = &{1'b0, tag_cand_bfull, tag_cand_miss};

endmodule
