module fl_wbb (
    clk,
    rst_n,
    tag_blk_valid,
    tag_blk_addr,
    tag_blk_mnt,
    wbb_blk_hit,
    wbb_blk_idx,
    wbb_blk_full,
    tag_bcmd_valid,
    tag_bcmd_op,
    tag_bcmd_idx,
    tag_bcmd_addr,
    tag_bcmd_part,
    tag_bcmd_mshr,
    tag_bcmd_data,
    tag_bcmd_strb,
    tag_bcmd_mnt,
    tag_bcmd_fire,
    wbb_bcmd_nak,
    wbb_bcmd_alloc_idx,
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

  // commands per pipe, at commit
  input wire [PIPES-1:0] tag_bcmd_valid;
  input wire [PIPES*BCMD_W-1:0] tag_bcmd_op;
  input wire [PIPES*WBB_W-1:0] tag_bcmd_idx;
  input wire [PIPES*LA_W-1:0] tag_bcmd_addr;
  input wire [PIPES*PART_W-1:0] tag_bcmd_part;
  input wire [PIPES*MSHR_W-1:0] tag_bcmd_mshr;
  input wire [PIPES*DATA_W-1:0] tag_bcmd_data;
  input wire [PIPES*STRB_W-1:0] tag_bcmd_strb;
  input wire [PIPES-1:0] tag_bcmd_mnt;
  input wire [PIPES-1:0] tag_bcmd_fire;
  output wire [PIPES*NAK_W-1:0] wbb_bcmd_nak;
  output wire [PIPES*WBB_W-1:0] wbb_bcmd_alloc_idx;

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
  localparam [WBB_CNT_W-1:0] POOL_SIZE = WBBS[WBB_CNT_W-1:0];
  localparam integer GRACE_W = 3;
  localparam [GRACE_W-1:0] GRACE = 3'd7;

  integer e;
  integer j;
  integer p;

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

  // memory write offer
  localparam integer ROW_GROUPS = 36;
  localparam integer GROUP_W = ROW_W / ROW_GROUPS;

  reg snd_valid_q;
  reg [WBB_W-1:0] snd_idx_q;
  reg [ROW_W-1:0] snd_row_q;
  reg [LA_W-1:0] snd_addr_q;
  reg [PART_W-1:0] snd_part_q;
  reg snd_chg_q;
  reg snd_snap_q;
  wire snd_take = snd_valid_q & mem_mwr_ready;

  wire [WBBS-1:0] ent_urg = ent_urg_q | {WBBS{mnt_drain}};
  reg [WBBS-1:0] ent_staged;

  always @(*) begin
    ent_staged = {WBBS{1'b0}};
    ent_staged[snd_idx_q] = snd_valid_q;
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

  // Free slots and count, registered from the next occupancy: pipe 0 takes the lowest, pipe 1 the
  // highest. The pushes are fired late in the cycle, so the four outcomes of the two push slots
  // are worked out from the occupancy without them and the pushes pick one.
  localparam integer SLOTS_W = 2 * WBB_W + WBB_CNT_W;

  wire [PIPES-1:0] go_push;

  function [SLOTS_W-1:0] slots_of;
    input [WBBS-1:0] occupied;
    integer k;
    reg [WBB_W-1:0] lowest;
    reg [WBB_W-1:0] highest;
    reg [WBB_CNT_W-1:0] count;
    begin
      lowest = {WBB_W{1'b0}};
      highest = {WBB_W{1'b0}};
      count = {WBB_CNT_W{1'b0}};
      for (k = WBBS - 1; k >= 0; k = k - 1) begin
        if (!occupied[k]) lowest = k[WBB_W-1:0];
      end
      for (k = 0; k < WBBS; k = k + 1) begin
        if (!occupied[k]) highest = k[WBB_W-1:0];
        count = count + {{(WBB_CNT_W - 1) {1'b0}}, occupied[k]};
      end
      slots_of = {highest, lowest, count};
    end
  endfunction

  reg [WBBS-1:0] occ_next;
  reg [WBBS-1:0] reclaim;
  reg [WBBS-1:0] live_next;
  reg [WBBS-1:0] snap_next;
  reg [WBB_W-1:0] free_lo_q;
  reg [WBB_W-1:0] free_hi_q;
  reg [WBB_CNT_W-1:0] occ_cnt_q;
  reg [WBBS-1:0] occ_kept;
  reg [WBBS-1:0] slot_lo;
  reg [WBBS-1:0] slot_hi;
  reg [SLOTS_W-1:0] slots_none;
  reg [SLOTS_W-1:0] slots_lo;
  reg [SLOTS_W-1:0] slots_hi;
  reg [SLOTS_W-1:0] slots_both;
  reg [SLOTS_W-1:0] slots_next;

  always @(*) begin
    occ_kept = ent_occ_q & ~(ent_occ_q & ~ent_live_q & ent_dat_q & ~ent_fwd_q);
    slot_lo = {WBBS{1'b0}};
    slot_hi = {WBBS{1'b0}};
    slot_lo[free_lo_q] = 1'b1;
    slot_hi[free_hi_q] = 1'b1;
    slots_none = slots_of(occ_kept);
    slots_lo = slots_of(occ_kept | slot_lo);
    slots_hi = slots_of(occ_kept | slot_hi);
    slots_both = slots_of(occ_kept | slot_lo | slot_hi);
    case (go_push)
      2'b01: slots_next = slots_lo;
      2'b10: slots_next = slots_hi;
      2'b11: slots_next = slots_both;
      default: slots_next = slots_none;
    endcase
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      free_lo_q <= {WBB_W{1'b0}};
      free_hi_q <= WBBS[WBB_W-1:0] - 1'b1;
      occ_cnt_q <= {WBB_CNT_W{1'b0}};
    end else begin
      {free_hi_q, free_lo_q, occ_cnt_q} <= slots_next;
    end
  end

  wire [WBB_CNT_W-1:0] free_cnt = POOL_SIZE - occ_cnt_q;

  assign wbb_bcmd_alloc_idx = {free_hi_q, free_lo_q};
  assign wbb_count = occ_cnt_q;

  // The write-back count in fl_qos sees a push one cycle after it, so the room of the cycle
  // after a push does not hold it yet. Such a room is lowered here by this buffer's own
  // pushes of the last cycle, and a shortage found only that way waits a cycle.
  reg [PIPES-1:0] inc_q;
  reg [PIPES*PART_W-1:0] inc_part_q;
  reg [PIPES-1:0] dec_q;
  reg [PIPES*PART_W-1:0] dec_part_q;
  reg [1:0] pend;
  reg [PIPES-1:0] room_short;
  reg [PIPES-1:0] room_one;

  // commit answers: the pipe named by prio_q is judged alone, the other one after its claim
  reg prio_q;
  reg [PIPES-1:0] cmd_push;
  reg [PIPES-1:0] cmd_partial;
  reg [PIPES-1:0] cmd_take;
  reg [PIPES-1:0] cmd_copy;
  reg [PIPES-1:0] cmd_drop;
  reg [PIPES-1:0] line_ok;
  reg [PIPES-1:0] room_ok;
  reg [PIPES-1:0] claim;
  reg [PIPES-1:0] held_mark;
  reg [PIPES-1:0] line_hit;
  reg [PIPES*NAK_W-1:0] nak_alone;
  reg [PIPES*NAK_W-1:0] nak_shared;
  reg [PIPES*NAK_W-1:0] nak;
  reg [WBB_W-1:0] cmd_ent;
  reg [WBBS-1:0] cmd_sel;
  reg [WBBS-1:0] cmd_line;
  reg [WBBS-1:0] cmd_fit;
  reg [PART_W-1:0] cmd_part;
  reg [1:0] room;
  reg other_takes;

  always @(*) begin
    for (p = 0; p < PIPES; p = p + 1) begin
      cmd_ent = tag_bcmd_idx[p*WBB_W+:WBB_W];
      cmd_part = tag_bcmd_part[p*PART_W+:PART_W];
      cmd_partial[p] = tag_bcmd_valid[p] & (tag_bcmd_op[p*BCMD_W+:BCMD_W] == BCMD_PUSH_PARTIAL);
      cmd_push[p] = cmd_partial[p] |
          (tag_bcmd_valid[p] & (tag_bcmd_op[p*BCMD_W+:BCMD_W] == BCMD_PUSH_VICTIM));
      cmd_take[p] = tag_bcmd_valid[p] & (tag_bcmd_op[p*BCMD_W+:BCMD_W] == BCMD_TAKE);
      cmd_copy[p] = tag_bcmd_valid[p] & (tag_bcmd_op[p*BCMD_W+:BCMD_W] == BCMD_COPY);
      cmd_drop[p] = tag_bcmd_valid[p] & (tag_bcmd_op[p*BCMD_W+:BCMD_W] == BCMD_DROP);
      // Every entry is compared with the command's line while the index is decoded, and the index
      // then picks one result, which is shorter than a compare behind the index mux. An entry
      // pushed or found by maintenance is held until it is sent, and every entry is held while
      // mnt_hold is up: a copy may still read it, a take or drop refused on it makes it urgent.
      for (e = 0; e < WBBS; e = e + 1) begin
        cmd_sel[e]  = (cmd_ent == e[WBB_W-1:0]) & ent_live_q[e];
        cmd_line[e] = (ent_addr_q[e] == tag_bcmd_addr[p*LA_W+:LA_W]);
      end
      cmd_fit = cmd_sel & ~ent_staged & ~ent_fwd_q & (ent_full_q | {WBBS{cmd_drop[p]}}) &
          (~(ent_hold_q | {WBBS{mnt_hold}}) | {WBBS{cmd_copy[p]}});
      line_hit[p] = |(cmd_sel & cmd_line);
      line_ok[p] = |(cmd_fit & cmd_line);
      held_mark[p] = (cmd_take[p] | cmd_drop[p]) & mnt_hold & line_hit[p];
      room = qos_wb_room[cmd_part*2+:2];
      room_ok[p] = (room != 2'd0) | tag_bcmd_mnt[p];  // maintenance is charged to no partition
      pend = {1'b0, inc_q[0] & (inc_part_q[0+:PART_W] == cmd_part)} +
          {1'b0, inc_q[1] & (inc_part_q[PART_W+:PART_W] == cmd_part)};
      room_short[p] = ~tag_bcmd_mnt[p] & (room != 2'd0) & (room <= pend);
      room_one[p] = (room == 2'd1) | ((room == 2'd2) & (pend == 2'd1));
      nak_alone[p*NAK_W+:NAK_W] = !room_ok[p] ? NAK_PART :
          ((free_cnt == {WBB_CNT_W{1'b0}}) | (cmd_partial[p] & hold_valid_q[p]) | room_short[p]) ?
          NAK_POOL : NAK_NONE;
      claim[p] = cmd_push[p] & (nak_alone[p*NAK_W+:NAK_W] == NAK_NONE);
    end

    // a shortage caused only by the other pipe's claim waits a cycle
    for (p = 0; p < PIPES; p = p + 1) begin
      cmd_part = tag_bcmd_part[p*PART_W+:PART_W];
      other_takes = claim[PIPES-1-p] & ~tag_bcmd_mnt[PIPES-1-p] & ~tag_bcmd_mnt[p] &
          (tag_bcmd_part[(PIPES-1-p)*PART_W+:PART_W] == cmd_part);
      if (nak_alone[p*NAK_W+:NAK_W] == NAK_NONE) begin
        nak_shared[p*NAK_W+:NAK_W] =
            ((free_cnt == {{(WBB_CNT_W - 1) {1'b0}}, claim[PIPES-1-p]}) | (other_takes & room_one[p])) ?
            NAK_POOL : NAK_NONE;
      end else begin
        nak_shared[p*NAK_W+:NAK_W] = nak_alone[p*NAK_W+:NAK_W];
      end
      if (cmd_push[p]) begin
        nak[p*NAK_W+:NAK_W] = (prio_q == p[0]) ? nak_alone[p*NAK_W+:NAK_W] : nak_shared[p*NAK_W+:NAK_W];
      end else begin
        nak[p*NAK_W+:NAK_W] = line_ok[p] ? NAK_NONE : NAK_LINE;
      end
    end
  end

  assign wbb_bcmd_nak = nak;

  assign go_push = cmd_push & tag_bcmd_fire;
  wire [PIPES-1:0] go_take = cmd_take & tag_bcmd_fire;
  wire [PIPES-1:0] go_copy = cmd_copy & tag_bcmd_fire;
  wire [PIPES-1:0] go_drop = cmd_drop & tag_bcmd_fire;

  // a request refused on its partition's quota waits for that partition's entries
  reg  [ WBBS-1:0] quota_mark;

  always @(*) begin
    quota_mark = {WBBS{1'b0}};
    for (p = 0; p < PIPES; p = p + 1) begin
      for (e = 0; e < WBBS; e = e + 1) begin
        if (cmd_push[p] && (nak[p*NAK_W+:NAK_W] == NAK_PART) &&
            (ent_part_q[e] == tag_bcmd_part[p*PART_W+:PART_W])) begin
          quota_mark[e] = ent_live_q[e];
        end
      end
    end
  end

  // an entry taken, copied or dropped this cycle is not offered to memory
  reg [WBBS-1:0] cmd_hit;
  reg [WBBS-1:0] held_urg;

  always @(*) begin
    cmd_hit  = {WBBS{1'b0}};
    held_urg = {WBBS{1'b0}};
    for (p = 0; p < PIPES; p = p + 1) begin
      if (go_take[p] | go_copy[p] | go_drop[p]) cmd_hit[tag_bcmd_idx[p*WBB_W+:WBB_W]] = 1'b1;
      if (held_mark[p]) held_urg[tag_bcmd_idx[p*WBB_W+:WBB_W]] = 1'b1;
    end
  end

  // ram write port: victim data has no ready, partial data waits
  wire hold_go0 = hold_valid_q[0] & ~dat_vic_valid;
  wire hold_go1 = hold_valid_q[1] & ~dat_vic_valid & ~hold_valid_q[0];
  wire ram_wen = dat_vic_valid | hold_valid_q[0] | hold_valid_q[1];
  wire [WBB_W-1:0] ram_waddr = dat_vic_valid ? dat_vic_wbb : hold_go0 ? hold_idx_q[0] : hold_idx_q[1];
  wire [ROW_W-1:0] ram_wdata = dat_vic_valid ? {{STRB_W{1'b1}}, dat_vic_data} :
      hold_go0 ? {hold_strb_q[0], hold_data_q[0]} : {hold_strb_q[1], hold_data_q[1]};

  // ram read port: forwards first, then the memory write offer
  reg [WBBS-1:0] fwd_cand;
  reg [WBB_W-1:0] fwd_pick;
  reg [WBBS-1:0] snd_cand;
  reg [WBBS-1:0] snd_use;
  reg [WBBS-1:0] snd_sel;
  reg [WBB_W-1:0] snd_pick;

  always @(*) begin
    fwd_cand = ent_occ_q & ent_fwd_q & ent_dat_q;
    fwd_pick = {WBB_W{1'b0}};
    for (e = WBBS - 1; e >= 0; e = e - 1) begin
      if (fwd_cand[e]) fwd_pick = e[WBB_W-1:0];
    end
    snd_cand = ent_live_q & ent_dat_q & ~ent_fwd_q & ~ent_staged;
    snd_use  = (|(snd_cand & ent_urg)) ? (snd_cand & ent_urg) : snd_cand;
    snd_pick = {WBB_W{1'b0}};
    for (e = 0; e < WBBS; e = e + 1) begin
      snd_sel[e] = snd_use[e];
      for (j = 0; j < WBBS; j = j + 1) begin
        if (snd_use[j] && ent_older_q[j][e]) snd_sel[e] = 1'b0;
      end
      if (snd_sel[e]) snd_pick = e[WBB_W-1:0];
    end
  end

  // The pick leaves out the commands of this cycle, which the tag pipe fires late in the cycle. An
  // entry that a fired take, copy or drop hits is not offered, and the offer waits a cycle.
  wire fwd_go = |fwd_cand;
  wire snd_load = (|snd_use) & ~fwd_go & (~snd_valid_q | snd_take);
  wire snd_go = snd_load & ~cmd_hit[snd_pick];
  wire ram_ren = fwd_go | snd_load;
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

  // memory write offer holds until taken, with its fields loaded beside the ram read; a live
  // entry's snapshot flag follows mnt_snap, and a push never lands on a live entry
  wire [WBB_W-1:0] snd_idx_next = snd_load ? snd_pick : snd_idx_q;
  wire [WBBS-1:0] snap_live = mnt_snap ? ent_live_q : ent_snap_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      snd_valid_q <= 1'b0;
      snd_idx_q   <= {WBB_W{1'b0}};
      snd_snap_q  <= 1'b0;
    end else begin
      snd_snap_q <= snap_live[snd_idx_next];
      if (snd_load) begin
        snd_valid_q <= snd_go;
        snd_idx_q   <= snd_pick;
      end else if (snd_take) begin
        snd_valid_q <= 1'b0;
      end
    end
  end

  always @(posedge clk) begin
    if (snd_load) begin
      snd_addr_q <= ent_addr_q[snd_pick];
      snd_part_q <= ent_part_q[snd_pick];
      snd_chg_q  <= ent_chg_q[snd_pick];
    end
  end

  // The fresh flag selects the ram output over the held row for 576 bits. It is kept as one
  // flop per group of bits, so that no buffer tree sits between the flop and the port.
  (* dont_touch = "true" *) reg [ROW_GROUPS-1:0] snd_fresh_q;
  wire [ROW_W-1:0] snd_row;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) snd_fresh_q <= {ROW_GROUPS{1'b0}};
    else snd_fresh_q <= {ROW_GROUPS{snd_load}};
  end

  genvar g;
  generate
    for (g = 0; g < ROW_GROUPS; g = g + 1) begin : g_row
      always @(posedge clk) begin
        if (snd_fresh_q[g]) snd_row_q[g*GROUP_W+:GROUP_W] <= ram_rdata[g*GROUP_W+:GROUP_W];
      end

      assign snd_row[g*GROUP_W+:GROUP_W] = snd_fresh_q[g] ? ram_rdata[g*GROUP_W+:GROUP_W] :
          snd_row_q[g*GROUP_W+:GROUP_W];
    end
  endgenerate

  assign wbb_mwr_valid = snd_valid_q;
  assign wbb_mwr_addr = snd_addr_q;
  assign wbb_mwr_data = snd_row[DATA_W-1:0];
  assign wbb_mwr_strb = snd_row[DATA_W+:STRB_W];
  assign wbb_mwr_part = snd_part_q;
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
  assign wbb_perr_addr = perr_addr_q;

  // events
  // The free event leaves a flop, because go_take and go_drop follow the commit fire of the same
  // cycle.
  reg wbb_free_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      wbb_free_q <= 1'b0;
    end else begin
      wbb_free_q <= snd_take | (|go_take) | (|go_drop);
    end
  end

  assign wbb_free_evt = wbb_free_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      inc_q <= {PIPES{1'b0}};
      dec_q <= {PIPES{1'b0}};
    end else begin
      inc_q <= go_push & ~tag_bcmd_mnt;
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

  always @(*) begin
    for (p = 0; p < PIPES; p = p + 1) begin
      push_idx[p] = wbb_bcmd_alloc_idx[p*WBB_W+:WBB_W];
      cmd_idx[p] = tag_bcmd_idx[p*WBB_W+:WBB_W];
      push_vec[p] = {WBBS{1'b0}};
      push_vec[p][push_idx[p]] = go_push[p];
    end
    reclaim = ent_occ_q & ~ent_live_q & ent_dat_q & ~ent_fwd_q;
    occ_next = (ent_occ_q & ~reclaim) | push_vec[0] | push_vec[1];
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
      if (go_take[p] | go_copy[p]) ent_mshr_q[cmd_idx[p]] <= tag_bcmd_mshr[p*MSHR_W+:MSHR_W];
    end
  end

  wire unused_ok = &{1'b0, room_ok};

endmodule
