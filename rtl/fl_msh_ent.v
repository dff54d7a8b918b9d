module fl_msh_ent (
    clk,
    rst_n,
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
    tag_cand_mhit,
    tag_cand_midx,
    wbb_push_nak,
    msh_ans_nak,
    msh_ans_room,
    msh_ans_idx,
    qos_mshr_room,
    qos_pf_room,
    qos_free_part,
    axs_quota_wait,
    ans_rel_hot,
    axs_mshr_wait,
    msh_free_cnt,
    msh_free_evt,
    msh_wake_part,
    msh_alloc_evt,
    msh_alloc_part,
    msh_alloc_pf,
    msh_rel_part,
    mq_ahead,
    prom_writes,
    ans_merge_on,
    ans_merge_idx,
    go_alloc,
    go_merge,
    cmd_write,
    write_idx,
    tgt_wen,
    tgt_wslot,
    tgt_wdata,
    mrd_go,
    mrd_idx,
    mrsp_go,
    mrsp_idx,
    mrsp_resp,
    fwd_go,
    fwd_idx,
    fwd_poison,
    buf_done_valid,
    buf_done_idx,
    ans_start,
    ans_pick,
    ans_written,
    ans_finish,
    ans_idx,
    ans_part,
    ent_rd_pend_q,
    ent_ans_rdy_q,
    ent_demand,
    ent_demand_next,
    view_noalloc,
    view_pf_alloc,
    view_addr,
    view_set,
    view_way,
    view_part,
    view_cnt,
    view_kind,
    view_resp,
    view_poison
);
  parameter integer BUILD = 0;

  `include "fl_params.vh"
  `include "fl_defs.vh"

  localparam integer TIDX_W = (ROB_W > WDB_W) ? ROB_W : WDB_W;
  localparam integer TGT_ENT_W = TIDX_W + 1;
  localparam integer TCNT_W = TGT_W + 1;
  localparam integer MQ_DEPTH = 4;
  localparam integer MQ_CNT_W = 3;
  localparam [TCNT_W-1:0] TGT_MAX = TARGETS[TCNT_W-1:0];
  localparam [MSHR_CNT_W-1:0] POOL_SIZE = MSHRS[MSHR_CNT_W-1:0];
  localparam integer FREE_CNT_X_W = MSHR_CNT_W + 2;
  localparam integer FREE_PF_ONE_N = MSHR_RSV + 1;
  localparam integer FREE_PF_TWO_N = MSHR_RSV + 2;
  localparam [FREE_CNT_X_W-1:0] FREE_ONE = 1;
  localparam [FREE_CNT_X_W-1:0] FREE_TWO = 2;
  localparam [FREE_CNT_X_W-1:0] FREE_PF_ONE = FREE_PF_ONE_N[FREE_CNT_X_W-1:0];
  localparam [FREE_CNT_X_W-1:0] FREE_PF_TWO = FREE_PF_TWO_N[FREE_CNT_X_W-1:0];
  localparam integer MQ_ROOM = MQ_DEPTH - 1;
  localparam [MQ_CNT_W+1:0] MQ_LIMIT = MQ_ROOM[MQ_CNT_W+1:0];
  localparam [WAYS-1:0] WAY_ONE = 1;
  localparam [1:0] WAIT_SOON = 2'd3;

  // read views are padded to the whole index range; entries past the pool read as zero and are
  // never selected, so no read can pass the end of an array
  localparam integer SLOTS = 1 << MSHR_W;

  input wire clk;
  input wire rst_n;

  // lookups per pipe, answered one cycle later
  input wire [PIPES-1:0] tag_mlk_valid;
  input wire [PIPES*LA_W-1:0] tag_mlk_addr;
  input wire [PIPES*SET_W-1:0] tag_mlk_set;
  output wire [PIPES-1:0] msh_mlk_hit;
  output wire [PIPES*MSHR_W-1:0] msh_mlk_idx;
  output wire [PIPES-1:0] msh_mlk_filling;
  output wire [PIPES-1:0] msh_mlk_prefetch;
  output wire [PIPES-1:0] msh_mlk_has_read;
  output wire [PIPES-1:0] msh_mlk_tgt_full;
  output wire [PIPES-1:0] msh_mlk_noalloc;
  output wire [PIPES*WAYS-1:0] msh_mlk_busy;

  // commands per pipe, at commit
  input wire [PIPES-1:0] tag_mcmd_valid;
  input wire [PIPES*MCMD_W-1:0] tag_mcmd_op;
  input wire [PIPES*MSHR_W-1:0] tag_mcmd_idx;
  input wire [PIPES*LA_W-1:0] tag_mcmd_addr;
  input wire [PIPES*SET_W-1:0] tag_mcmd_set;
  input wire [PIPES*WAY_W-1:0] tag_mcmd_way;
  input wire [PIPES-1:0] tag_mcmd_noalloc;
  input wire [PIPES-1:0] tag_mcmd_prefetch;
  input wire [PIPES*PART_W-1:0] tag_mcmd_part;
  input wire [PIPES*TGT_KIND_W-1:0] tag_mcmd_tgt;
  input wire [PIPES*ROB_W-1:0] tag_mcmd_rob;
  input wire [PIPES*WDB_W-1:0] tag_mcmd_wdb;
  input wire [PIPES-1:0] tag_mcmd_from_wbb;
  input wire [PIPES-1:0] tag_mcmd_fire;
  input wire [PIPES-1:0] tag_mcmd_promote;

  // stage-5 status and the next request, answered a cycle ahead
  input wire [PIPES-1:0] tag_s5_commit;
  input wire [PIPES-1:0] tag_s5_leave;
  input wire [PIPES-1:0] tag_s5_hold;
  input wire [PIPES-1:0] tag_cand_valid;
  input wire [PIPES*MSRC_W-1:0] tag_cand_src;
  input wire [PIPES*LA_W-1:0] tag_cand_addr;
  input wire [PIPES*PART_W-1:0] tag_cand_part;
  input wire [PIPES-1:0] tag_cand_miss;
  input wire [PIPES-1:0] tag_cand_alloc;
  input wire [PIPES-1:0] tag_cand_mhit;
  input wire [PIPES*MSHR_W-1:0] tag_cand_midx;
  input wire [PIPES*NAK_W-1:0] wbb_push_nak;
  output wire [PIPES*NAK_W-1:0] msh_ans_nak;
  output wire [PIPES-1:0] msh_ans_room;
  output wire [PIPES*MSHR_W-1:0] msh_ans_idx;

  // partition quotas and events
  input wire [PARTS*ROOM_W-1:0] qos_mshr_room;
  input wire [PARTS*ROOM_W-1:0] qos_pf_room;
  input wire [PARTS-1:0] qos_free_part;
  input wire [PARTS-1:0] axs_quota_wait;
  input wire [PARTS-1:0] ans_rel_hot;
  input wire [PARTS-1:0] axs_mshr_wait;
  output wire [MSHR_CNT_W-1:0] msh_free_cnt;
  output wire msh_free_evt;
  output wire [PARTS-1:0] msh_wake_part;
  output wire [PIPES-1:0] msh_alloc_evt;
  output wire [PIPES*PART_W-1:0] msh_alloc_part;
  output wire [PIPES-1:0] msh_alloc_pf;
  output wire [PART_W-1:0] msh_rel_part;

  // merge queue and fill gating
  input wire [MQ_CNT_W-1:0] mq_ahead;
  output wire [1:0] prom_writes;
  output wire [PIPES-1:0] ans_merge_on;
  output wire [PIPES*MSHR_W-1:0] ans_merge_idx;

  // commands taken
  output wire [PIPES-1:0] go_alloc;
  output wire [PIPES-1:0] go_merge;
  output reg [PIPES-1:0] cmd_write;
  output wire [PIPES*MSHR_W-1:0] write_idx;

  // targets into the lists
  output wire [PIPES-1:0] tgt_wen;
  output wire [PIPES*TGT_W-1:0] tgt_wslot;
  output reg [PIPES*TGT_ENT_W-1:0] tgt_wdata;

  // memory reads, fills and forwards
  input wire mrd_go;
  input wire [MSHR_W-1:0] mrd_idx;
  input wire mrsp_go;
  input wire [MSHR_W-1:0] mrsp_idx;
  input wire [1:0] mrsp_resp;
  input wire fwd_go;
  input wire [MSHR_W-1:0] fwd_idx;
  input wire [ECC_WORDS-1:0] fwd_poison;
  input wire buf_done_valid;
  input wire [MSHR_W-1:0] buf_done_idx;

  // answer engine
  input wire ans_start;
  input wire [MSHR_W-1:0] ans_pick;
  input wire ans_written;
  input wire ans_finish;
  input wire [MSHR_W-1:0] ans_idx;
  input wire [PART_W-1:0] ans_part;

  // entry state for the pickers
  output reg [MSHRS-1:0] ent_rd_pend_q;
  output reg [MSHRS-1:0] ent_ans_rdy_q;
  output wire [MSHRS-1:0] ent_demand;
  output reg [MSHRS-1:0] ent_demand_next;
  output wire [SLOTS-1:0] view_noalloc;
  output wire [SLOTS-1:0] view_pf_alloc;
  output wire [SLOTS*LA_W-1:0] view_addr;
  output wire [SLOTS*SET_W-1:0] view_set;
  output wire [SLOTS*WAY_W-1:0] view_way;
  output wire [SLOTS*PART_W-1:0] view_part;
  output wire [SLOTS*TCNT_W-1:0] view_cnt;
  output wire [SLOTS*TARGETS-1:0] view_kind;
  output wire [SLOTS*2-1:0] view_resp;
  output wire [SLOTS*ECC_WORDS-1:0] view_poison;

  integer e;
  integer p;

  // entry state
  reg [MSHRS-1:0] ent_live_q;
  reg [MSHRS-1:0] ent_noalloc_q;
  reg [MSHRS-1:0] ent_pf_q;
  reg [MSHRS-1:0] ent_boost_q;
  reg [MSHRS-1:0] ent_pf_alloc_q;
  reg [MSHRS-1:0] ent_filled_q;
  reg [MSHRS-1:0] ent_written_q;
  reg [MSHRS-1:0] ent_has_read_q;
  reg [LA_W-1:0] ent_addr_q[0:MSHRS-1];
  reg [SET_W-1:0] ent_set_q[0:MSHRS-1];
  reg [WAY_W-1:0] ent_way_q[0:MSHRS-1];
  reg [PART_W-1:0] ent_part_q[0:MSHRS-1];
  reg [TCNT_W-1:0] ent_cnt_q[0:MSHRS-1];
  reg [1:0] ent_resp_q[0:MSHRS-1];
  reg [ECC_WORDS-1:0] ent_poison_q[0:MSHRS-1];
  reg [TARGETS-1:0] ent_kind_q[0:MSHRS-1];
  reg [MSHR_CNT_W-1:0] free_cnt_q;
  reg [MSHR_CNT_W-1:0] free_cnt_out_q;
  reg senior_q;

  // promises and events
  reg [PIPES-1:0] prom_q;
  reg [PIPES-1:0] prom_alloc_q;
  reg [PIPES-1:0] prom_pf_q;
  reg [PIPES-1:0] prom_write_q;
  reg [PIPES*PART_W-1:0] prom_part_q;
  reg [PIPES*NAK_W-1:0] ans_nak_q;
  reg [PIPES-1:0] ans_room_q;
  reg [PIPES*MSHR_W-1:0] ans_idx_q;
  reg [PIPES*MSHR_W-1:0] ans_idx_out_q;
  reg [PIPES-1:0] alloc_evt_q;
  reg [PIPES-1:0] alloc_pf_q;
  reg [PIPES*PART_W-1:0] alloc_part_q;
  reg [PIPES-1:0] alloc_evt_out_q;
  reg [PIPES-1:0] alloc_pf_out_q;
  reg [PIPES*PART_W-1:0] alloc_part_out_q;
  reg wake_evt_q;
  reg [PARTS-1:0] wake_part_q;
  reg [PART_W-1:0] rel_part_q;
  reg [PIPES-1:0] cmd_alloc;
  reg [PIPES-1:0] cmd_merge;
  reg [PIPES-1:0] cmd_read;

  wire [SLOTS-1:0] view_live;
  wire [SLOTS-1:0] view_filled;
  wire [SLOTS-1:0] view_has_read;

  genvar g;
  generate
    for (g = 0; g < SLOTS; g = g + 1) begin : g_view
      if (g < MSHRS) begin : g_ent
        assign view_live[g] = ent_live_q[g];
        assign view_noalloc[g] = ent_noalloc_q[g];
        assign view_pf_alloc[g] = ent_pf_alloc_q[g];
        assign view_filled[g] = ent_filled_q[g];
        assign view_has_read[g] = ent_has_read_q[g];
        assign view_addr[g*LA_W+:LA_W] = ent_addr_q[g];
        assign view_set[g*SET_W+:SET_W] = ent_set_q[g];
        assign view_way[g*WAY_W+:WAY_W] = ent_way_q[g];
        assign view_part[g*PART_W+:PART_W] = ent_part_q[g];
        assign view_cnt[g*TCNT_W+:TCNT_W] = ent_cnt_q[g];
        assign view_kind[g*TARGETS+:TARGETS] = ent_kind_q[g];
        assign view_resp[g*2+:2] = ent_resp_q[g];
        assign view_poison[g*ECC_WORDS+:ECC_WORDS] = ent_poison_q[g];
      end else begin : g_pad
        assign view_live[g] = 1'b0;
        assign view_noalloc[g] = 1'b0;
        assign view_pf_alloc[g] = 1'b0;
        assign view_filled[g] = 1'b0;
        assign view_has_read[g] = 1'b0;
        assign view_addr[g*LA_W+:LA_W] = {LA_W{1'b0}};
        assign view_set[g*SET_W+:SET_W] = {SET_W{1'b0}};
        assign view_way[g*WAY_W+:WAY_W] = {WAY_W{1'b0}};
        assign view_part[g*PART_W+:PART_W] = {PART_W{1'b0}};
        assign view_cnt[g*TCNT_W+:TCNT_W] = {TCNT_W{1'b0}};
        assign view_kind[g*TARGETS+:TARGETS] = {TARGETS{1'b0}};
        assign view_resp[g*2+:2] = 2'b00;
        assign view_poison[g*ECC_WORDS+:ECC_WORDS] = {ECC_WORDS{1'b0}};
      end
    end
  endgenerate

  // ways stay busy until the bank write or the invalidating update is taken
  wire [MSHRS-1:0] ent_busy = ent_live_q & ~ent_noalloc_q & ~ent_written_q;

  // lookups: parallel compare over every entry, answered next cycle
  reg [PIPES-1:0] lk_hit;
  reg [PIPES*MSHR_W-1:0] lk_idx;
  reg [PIPES-1:0] lk_filling;
  reg [PIPES-1:0] lk_pf;
  reg [PIPES-1:0] lk_has_read;
  reg [PIPES-1:0] lk_tgt_full;
  reg [PIPES-1:0] lk_noalloc;
  reg [PIPES*WAYS-1:0] lk_busy;
  reg [PIPES-1:0] lk_hit_q;
  reg [PIPES*MSHR_W-1:0] lk_idx_q;
  reg [PIPES-1:0] lk_filling_q;
  reg [PIPES-1:0] lk_pf_q;
  reg [PIPES-1:0] lk_has_read_q;
  reg [PIPES-1:0] lk_tgt_full_q;
  reg [PIPES-1:0] lk_noalloc_q;
  reg [PIPES*WAYS-1:0] lk_busy_q;

  always @(*) begin
    lk_hit = {PIPES{1'b0}};
    lk_idx = {PIPES * MSHR_W{1'b0}};
    lk_filling = {PIPES{1'b0}};
    lk_pf = {PIPES{1'b0}};
    lk_has_read = {PIPES{1'b0}};
    lk_tgt_full = {PIPES{1'b0}};
    lk_noalloc = {PIPES{1'b0}};
    lk_busy = {PIPES * WAYS{1'b0}};
    for (p = 0; p < PIPES; p = p + 1) begin
      for (e = 0; e < MSHRS; e = e + 1) begin
        if (ent_live_q[e] && (ent_addr_q[e] == tag_mlk_addr[p*LA_W+:LA_W])) begin
          lk_hit[p] = 1'b1;
          lk_idx[p*MSHR_W+:MSHR_W] = lk_idx[p*MSHR_W+:MSHR_W] | e[MSHR_W-1:0];
          lk_filling[p] = lk_filling[p] | ent_filled_q[e];
          lk_pf[p] = lk_pf[p] | ent_pf_q[e];
          lk_has_read[p] = lk_has_read[p] | ent_has_read_q[e];
          lk_tgt_full[p] = lk_tgt_full[p] | (ent_cnt_q[e] == TGT_MAX);
          lk_noalloc[p] = lk_noalloc[p] | ent_noalloc_q[e];
        end
        if (ent_busy[e] && (ent_set_q[e] == tag_mlk_set[p*SET_W+:SET_W])) begin
          lk_busy[p*WAYS+:WAYS] = lk_busy[p*WAYS+:WAYS] | (WAY_ONE << ent_way_q[e]);
        end
      end
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      lk_hit_q <= {PIPES{1'b0}};
      lk_idx_q <= {PIPES * MSHR_W{1'b0}};
      lk_filling_q <= {PIPES{1'b0}};
      lk_pf_q <= {PIPES{1'b0}};
      lk_has_read_q <= {PIPES{1'b0}};
      lk_tgt_full_q <= {PIPES{1'b0}};
      lk_noalloc_q <= {PIPES{1'b0}};
      lk_busy_q <= {PIPES * WAYS{1'b0}};
    end else begin
      lk_hit_q <= lk_hit & tag_mlk_valid;
      lk_idx_q <= lk_idx;
      lk_filling_q <= lk_filling;
      lk_pf_q <= lk_pf;
      lk_has_read_q <= lk_has_read;
      lk_tgt_full_q <= lk_tgt_full;
      lk_noalloc_q <= lk_noalloc;
      lk_busy_q <= lk_busy;
    end
  end

  assign msh_mlk_hit = lk_hit_q;
  assign msh_mlk_idx = lk_idx_q;
  assign msh_mlk_filling = lk_filling_q;
  assign msh_mlk_prefetch = lk_pf_q;
  assign msh_mlk_has_read = lk_has_read_q;
  assign msh_mlk_tgt_full = lk_tgt_full_q;
  assign msh_mlk_noalloc = lk_noalloc_q;
  assign msh_mlk_busy = lk_busy_q;

  // Requests answered this cycle: the held one on a hold, else the next one. A merge is answered
  // whether or not the tags hit, because a line whose fill is in flight hits.
  reg [PIPES-1:0] req_valid;
  reg [PIPES-1:0] req_held;
  reg [PIPES-1:0] req_merge;
  reg [PIPES-1:0] req_pf;
  reg [PIPES-1:0] req_write;
  reg [PIPES*MSHR_W-1:0] req_idx;
  reg [PIPES*PART_W-1:0] req_part;
  reg [PIPES-1:0] cand_use;
  reg [MSRC_W-1:0] cand_src;

  always @(*) begin
    for (p = 0; p < PIPES; p = p + 1) begin
      cand_src = tag_cand_src[p*MSRC_W+:MSRC_W];
      cand_use[p] = tag_cand_valid[p] &
          ((tag_cand_miss[p] & tag_cand_alloc[p] & ~tag_cand_mhit[p]) | (tag_cand_mhit[p] & (cand_src != MSRC_PREFETCH))) &
          ((cand_src == MSRC_READ) | (cand_src == MSRC_WRITE) | (cand_src == MSRC_PREFETCH));
      req_held[p] = tag_s5_hold[p];
      if (tag_s5_hold[p]) begin
        req_valid[p] = tag_mcmd_valid[p] &
            ((tag_mcmd_op[p*MCMD_W+:MCMD_W] == MCMD_ALLOC) | (tag_mcmd_op[p*MCMD_W+:MCMD_W] == MCMD_MERGE));
        req_merge[p] = tag_mcmd_op[p*MCMD_W+:MCMD_W] == MCMD_MERGE;
        req_pf[p] = tag_mcmd_prefetch[p];
        req_write[p] = tag_mcmd_tgt[p*TGT_KIND_W+:TGT_KIND_W] == TGT_WRITE;
        req_idx[p*MSHR_W+:MSHR_W] = tag_mcmd_idx[p*MSHR_W+:MSHR_W];
        req_part[p*PART_W+:PART_W] = tag_mcmd_part[p*PART_W+:PART_W];
      end else begin
        req_valid[p] = cand_use[p];
        req_merge[p] = tag_cand_mhit[p];
        req_pf[p] = cand_src == MSRC_PREFETCH;
        req_write[p] = cand_src == MSRC_WRITE;
        req_idx[p*MSHR_W+:MSHR_W] = tag_cand_midx[p*MSHR_W+:MSHR_W];
        req_part[p*PART_W+:PART_W] = tag_cand_part[p*PART_W+:PART_W];
      end
    end
  end

  // A promise lasts one cycle. The commit takes it, and a hold or a leave gives it back, so a held
  // request is judged again beside the other pipe and sees a lowered MSHR_MAX or token count.
  wire [PIPES-1:0] prom_alloc = prom_q & prom_alloc_q;
  wire [PIPES-1:0] prom_rel = prom_q & ~(tag_s5_commit & tag_mcmd_valid);
  wire [PIPES-1:0] rel_alloc = prom_rel & prom_alloc_q;

  // Free list after this cycle's events: pipe 0 takes the lowest free entry, pipe 1 the highest.
  // A held merge is answered again in every cycle, which holds back its entry's fill, and in the
  // cycle of its commit or leave the fill may enter the merge queue behind the merge's own write.
  reg [MSHRS-1:0] avail;

  always @(*) begin
    for (e = 0; e < MSHRS; e = e + 1) begin
      avail[e] = ~ent_live_q[e] | (ans_finish & (ans_idx == e[MSHR_W-1:0]));
      for (p = 0; p < PIPES; p = p + 1) begin
        if (prom_alloc[p] && !rel_alloc[p] && (ans_idx_q[p*MSHR_W+:MSHR_W] == e[MSHR_W-1:0])) avail[e] = 1'b0;
      end
    end
  end

  wire [MSHR_W-1:0] free_lo;
  wire [MSHR_W-1:0] free_hi;
  wire [MSHRS-1:0] free_lo_hot;
  wire [MSHRS-1:0] free_hi_hot;
  wire free_lo_any;
  wire free_hi_any;

  fl_msh_pick #(
      .WIDTH  (MSHRS),
      .IDX_W  (MSHR_W),
      .HIGHEST(0)
  ) u_free_lo (
      .pick_req(avail),
      .pick_hot(free_lo_hot),
      .pick_idx(free_lo),
      .pick_any(free_lo_any)
  );

  fl_msh_pick #(
      .WIDTH  (MSHRS),
      .IDX_W  (MSHR_W),
      .HIGHEST(1)
  ) u_free_hi (
      .pick_req(avail),
      .pick_hot(free_hi_hot),
      .pick_idx(free_hi),
      .pick_any(free_hi_any)
  );

  wire [PIPES*MSHR_W-1:0] free_pick = {free_hi, free_lo};

  // the count of free entries is checked instead of the pick's any flag
  wire unused_ok = &{1'b0, free_lo_hot, free_hi_hot, free_lo_any, free_hi_any};

  // pool count after this cycle's events: the entries not live, less the allocation promises that
  // stay or fire, with the entry freed now; it needs no answer of this cycle, because the count of
  // live entries moves with the fires
  wire [1:0] keep_cnt = {1'b0, prom_alloc[0] & ~rel_alloc[0]} + {1'b0, prom_alloc[1] & ~rel_alloc[1]};
  wire [FREE_CNT_X_W-1:0] free_after = {2'b00, free_cnt_q} + {{(FREE_CNT_X_W - 1) {1'b0}}, ans_finish} -
      {{(FREE_CNT_X_W - 2) {1'b0}}, keep_cnt};
  wire pool_one = free_after >= FREE_ONE;
  wire pool_two = free_after >= FREE_TWO;
  wire pool_pf_one = free_after >= FREE_PF_ONE;
  wire pool_pf_two = free_after >= FREE_PF_TWO;

  // Partition rooms and tokens lag every allocation by its event register and the count in
  // fl_qos, so a room is reduced by the promises that stay and the events not yet counted. The
  // count also lags a release by a cycle, so that release raises a room of one or more by one. A
  // room of zero may stay zero when the partition is above a lowered MSHR_MAX, so such a request
  // waits a cycle for the count instead of being refused now.
  reg [PARTS-1:0] room_one;
  reg [PARTS-1:0] room_two;
  reg [PARTS-1:0] room_firm;
  reg [PARTS-1:0] room_used;
  reg [PARTS-1:0] tok_one;
  reg [PARTS-1:0] tok_two;
  reg [ROOM_W:0] pend;
  reg [ROOM_W:0] pend_pf;
  reg [ROOM_W-1:0] room_raw;
  reg [ROOM_W:0] room_now;
  reg [ROOM_W:0] tok_now;

  always @(*) begin
    for (e = 0; e < PARTS; e = e + 1) begin
      pend = {(ROOM_W + 1) {1'b0}};
      pend_pf = {(ROOM_W + 1) {1'b0}};
      for (p = 0; p < PIPES; p = p + 1) begin
        if (alloc_evt_q[p] && (alloc_part_q[p*PART_W+:PART_W] == e[PART_W-1:0])) begin
          pend = pend + {{ROOM_W{1'b0}}, 1'b1};
          if (alloc_pf_q[p]) pend_pf = pend_pf + {{ROOM_W{1'b0}}, 1'b1};
        end
        if (prom_alloc[p] && !rel_alloc[p] && (prom_part_q[p*PART_W+:PART_W] == e[PART_W-1:0])) begin
          pend = pend + {{ROOM_W{1'b0}}, 1'b1};
          if (prom_pf_q[p]) pend_pf = pend_pf + {{ROOM_W{1'b0}}, 1'b1};
        end
      end
      room_raw = qos_mshr_room[e*ROOM_W+:ROOM_W];
      room_now = {1'b0, room_raw} + {{ROOM_W{1'b0}}, ans_rel_hot[e] & (room_raw != {ROOM_W{1'b0}})};
      tok_now = {1'b0, qos_pf_room[e*ROOM_W+:ROOM_W]};
      room_firm[e] = (room_raw == {ROOM_W{1'b0}}) & ~ans_rel_hot[e] &
          ~(ans_finish & (ans_part == e[PART_W-1:0]));
      room_used[e] = room_raw != {ROOM_W{1'b0}};
      room_one[e] = room_now > pend;
      room_two[e] = room_now > pend + {{ROOM_W{1'b0}}, 1'b1};
      tok_one[e] = tok_now > pend_pf;
      tok_two[e] = tok_now > pend_pf + {{ROOM_W{1'b0}}, 1'b1};
    end
  end

  // Merge queue room for promised writes: the queue less the entry retiring now, every write
  // still promised, and a fill and a forward if either is offered. This bound needs none of this
  // cycle's takes, so the answers do not wait for them.
  wire [MQ_CNT_W+1:0] mq_base = {2'b00, mq_ahead} + {{MQ_CNT_W{1'b0}}, prom_writes};
  wire mq_one = mq_base < MQ_LIMIT;
  wire mq_two = mq_base < MQ_LIMIT - 1'b1;

  // Per-entry merge checks are kept from flops, so the late index selects one bit. The held and
  // the next request are checked side by side and chosen by the hold at the end. A fill of the
  // entry is held back in a cycle in which a merge into it is answered (ans_merge_*), so this
  // cycle's fills need no check here.
  reg [SLOTS-1:0] ok_read;
  reg [SLOTS-1:0] ok_write;
  reg [SLOTS-1:0] one_left;

  always @(*) begin
    for (e = 0; e < SLOTS; e = e + 1) begin
      ok_read[e] = view_live[e] & ~view_filled[e] & (view_cnt[e*TCNT_W+:TCNT_W] != TGT_MAX);
      ok_write[e] = ok_read[e] & ~view_has_read[e];
      one_left[e] = view_cnt[e*TCNT_W+:TCNT_W] == TGT_MAX - 1'b1;
    end
  end

  reg [PIPES-1:0] line_ok;
  reg [PIPES-1:0] line_ok_next;
  reg [PIPES-1:0] line_ok_held;

  reg [MSHR_W-1:0] next_idx;
  reg [MSHR_W-1:0] held_idx;
  reg next_write;
  reg next_now;

  always @(*) begin
    for (p = 0; p < PIPES; p = p + 1) begin
      next_idx = tag_cand_midx[p*MSHR_W+:MSHR_W];
      held_idx = tag_mcmd_idx[p*MSHR_W+:MSHR_W];
      next_write = tag_cand_src[p*MSRC_W+:MSRC_W] == MSRC_WRITE;
      next_now = go_merge[p] & (write_idx[p*MSHR_W+:MSHR_W] == next_idx) & (cmd_read[p] | cmd_write[p]);
      line_ok_next[p] = (next_write ? ok_write[next_idx] : ok_read[next_idx]) &
          (view_addr[next_idx*LA_W+:LA_W] == tag_cand_addr[p*LA_W+:LA_W]) &
          ~(next_now & (one_left[next_idx] | (next_write & cmd_read[p])));
      line_ok_held[p] = (cmd_write[p] ? ok_write[held_idx] : ok_read[held_idx]) &
          (view_addr[held_idx*LA_W+:LA_W] == tag_mcmd_addr[p*LA_W+:LA_W]);
      line_ok[p] = tag_s5_hold[p] ? line_ok_held[p] : line_ok_next[p];
    end
  end

  // A demand refused on its partition's quota leaves stage 5 three cycles before axs_quota_wait
  // shows the wait, so the partition counts as waiting from the leave until the wait is seen, to
  // keep its probes from allocating in between. The mark also ends after WAIT_SOON cycles.
  reg [PARTS-1:0] quota_soon;
  reg [PARTS-1:0] soon_q;
  reg [2*PARTS-1:0] soon_age_q;

  always @(*) begin
    for (e = 0; e < PARTS; e = e + 1) begin
      quota_soon[e] = 1'b0;
      for (p = 0; p < PIPES; p = p + 1) begin
        if (tag_s5_leave[p] && tag_mcmd_valid[p] && !tag_mcmd_prefetch[p] &&
            (tag_mcmd_part[p*PART_W+:PART_W] == e[PART_W-1:0]) &&
            ((ans_nak_q[p*NAK_W+:NAK_W] == NAK_PART) || ans_room_q[p] ||
            (wbb_push_nak[p*NAK_W+:NAK_W] == NAK_PART))) begin
          quota_soon[e] = 1'b1;
        end
      end
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      soon_q <= {PARTS{1'b0}};
      soon_age_q <= {2 * PARTS{1'b0}};
    end else begin
      for (e = 0; e < PARTS; e = e + 1) begin
        if (quota_soon[e]) begin
          soon_q[e] <= 1'b1;
          soon_age_q[e*2+:2] <= 2'd0;
        end else if (axs_quota_wait[e] || (soon_age_q[e*2+:2] == WAIT_SOON)) begin
          soon_q[e] <= 1'b0;
        end else if (soon_q[e]) begin
          soon_age_q[e*2+:2] <= soon_age_q[e*2+:2] + 2'd1;
        end
      end
    end
  end

  wire [PARTS-1:0] quota_wait = axs_quota_wait | soon_q | quota_soon;

  // Answers: the first pipe is judged alone and the other after its claim. A held request goes
  // first, and between two held or two new requests the senior pipe, which stays senior until its
  // stage 5 commits or leaves, so two held requests never split an MSHR and a unit of write-back
  // room between them.
  reg [PIPES*PARTS-1:0] part_hot;
  reg [PIPES-1:0] sel_one;
  reg [PIPES-1:0] sel_two;
  reg [PIPES-1:0] sel_firm;
  reg [PIPES-1:0] sel_used;
  reg [PIPES-1:0] sel_tok_one;
  reg [PIPES-1:0] sel_tok_two;
  reg [PIPES-1:0] sel_wait;
  reg [PIPES-1:0] pool_ok;
  reg [PIPES-1:0] pool_ok_shared;
  reg [PIPES*NAK_W-1:0] nak_alone;
  reg [PIPES*NAK_W-1:0] nak_shared;
  reg [PIPES*NAK_W-1:0] nak;
  reg [PIPES-1:0] room_alone;
  reg [PIPES-1:0] room_shared;
  reg [PIPES-1:0] room;
  reg [PIPES-1:0] claim_alloc;
  reg [PIPES-1:0] claim_write;
  reg first;
  reg same_part;
  reg take_room;
  reg take_tok;

  always @(*) begin
    for (p = 0; p < PIPES; p = p + 1) begin
      for (e = 0; e < PARTS; e = e + 1) begin
        part_hot[p*PARTS+e] = req_part[p*PART_W+:PART_W] == e[PART_W-1:0];
      end
      sel_one[p] = |(part_hot[p*PARTS+:PARTS] & room_one);
      sel_two[p] = |(part_hot[p*PARTS+:PARTS] & room_two);
      sel_firm[p] = |(part_hot[p*PARTS+:PARTS] & room_firm);
      sel_used[p] = |(part_hot[p*PARTS+:PARTS] & room_used);
      sel_tok_one[p] = |(part_hot[p*PARTS+:PARTS] & tok_one);
      sel_tok_two[p] = |(part_hot[p*PARTS+:PARTS] & tok_two);
      sel_wait[p] = |(part_hot[p*PARTS+:PARTS] & quota_wait);
      pool_ok[p] = req_pf[p] ? pool_pf_one : pool_one;
      pool_ok_shared[p] = req_pf[p] ? pool_pf_two : pool_two;
    end
    same_part = |(part_hot[0+:PARTS] & part_hot[PARTS+:PARTS]);
    first = (req_held[0] & req_valid[0]) ^ (req_held[1] & req_valid[1]) ? req_held[1] & req_valid[1] : senior_q;

    // alone; an empty pool is reported ahead of the partition quota, so the demand miss waits in
    // stage 5 and takes the next released entry instead of going round the refusal loop
    for (p = 0; p < PIPES; p = p + 1) begin
      if (req_merge[p]) begin
        nak_alone[p*NAK_W+:NAK_W] = !line_ok[p] ? NAK_LINE : (req_write[p] & !mq_one) ? NAK_POOL : NAK_NONE;
      end else if (req_pf[p] && sel_wait[p]) begin
        nak_alone[p*NAK_W+:NAK_W] = NAK_PART;
      end else if (req_pf[p] && !sel_tok_one[p]) begin
        nak_alone[p*NAK_W+:NAK_W] = NAK_TOKEN;
      end else if (!pool_ok[p]) begin
        nak_alone[p*NAK_W+:NAK_W] = NAK_POOL;
      end else if (!sel_one[p]) begin
        nak_alone[p*NAK_W+:NAK_W] = sel_firm[p] ? NAK_PART : NAK_POOL;
      end else if (req_write[p] && !mq_one) begin
        nak_alone[p*NAK_W+:NAK_W] = NAK_POOL;
      end else begin
        nak_alone[p*NAK_W+:NAK_W] = NAK_NONE;
      end
      // The room cause leaves out a room of zero that waits for a release, because the partition is
      // then below its MSHR_MAX and the release's wake may pass before a marked line parks.
      room_alone[p] = ~req_merge[p] & ~(req_pf[p] & (sel_wait[p] | ~sel_tok_one[p])) & pool_ok[p] & ~sel_one[p] &
          sel_used[p] & ~(req_write[p] & ~mq_one);
      claim_alloc[p] = req_valid[p] & ~req_merge[p] & (nak_alone[p*NAK_W+:NAK_W] == NAK_NONE);
      claim_write[p] = req_valid[p] & req_write[p] & (nak_alone[p*NAK_W+:NAK_W] == NAK_NONE);
    end

    // after the other pipe's claim; a shortage caused only by that claim is answered NAK_POOL, or
    // NAK_TOKEN for a probe's token
    for (p = 0; p < PIPES; p = p + 1) begin
      take_room = claim_alloc[PIPES-1-p] & same_part;
      take_tok = take_room & req_pf[PIPES-1-p];
      nak_shared[p*NAK_W+:NAK_W] = nak_alone[p*NAK_W+:NAK_W];
      room_shared[p] = room_alone[p];
      if (nak_alone[p*NAK_W+:NAK_W] == NAK_NONE) begin
        if (!req_merge[p] && req_pf[p] && take_tok && !sel_tok_two[p]) begin
          nak_shared[p*NAK_W+:NAK_W] = NAK_TOKEN;
        end else if ((!req_merge[p] && claim_alloc[PIPES-1-p] && !pool_ok_shared[p]) ||
            (!req_merge[p] && take_room && !sel_two[p]) ||
            (req_write[p] && claim_write[PIPES-1-p] && !mq_two)) begin
          nak_shared[p*NAK_W+:NAK_W] = NAK_POOL;
          room_shared[p] = take_room & ~sel_two[p] & ~(claim_alloc[PIPES-1-p] & ~pool_ok_shared[p]) &
              ~(req_write[p] & (~mq_one | (claim_write[PIPES-1-p] & ~mq_two)));
        end
      end
    end

    for (p = 0; p < PIPES; p = p + 1) begin
      nak[p*NAK_W+:NAK_W] = (first == p[0]) ? nak_alone[p*NAK_W+:NAK_W] : nak_shared[p*NAK_W+:NAK_W];
      room[p] = req_valid[p] & ((first == p[0]) ? room_alone[p] : room_shared[p]);
      if (!req_valid[p]) nak[p*NAK_W+:NAK_W] = NAK_POOL;
    end
  end

  wire [PIPES-1:0] prom_new;
  wire [PIPES-1:0] ans_load;

  generate
    for (g = 0; g < PIPES; g = g + 1) begin : g_prom
      assign ans_load[g] = tag_s5_hold[g] | tag_cand_valid[g];
      assign prom_new[g] = ans_load[g] & req_valid[g] & (nak[g*NAK_W+:NAK_W] == NAK_NONE);
      assign ans_merge_on[g] = ans_load[g] & req_valid[g] & req_merge[g];
    end
  endgenerate

  assign ans_merge_idx = req_idx;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      prom_q <= {PIPES{1'b0}};
      prom_alloc_q <= {PIPES{1'b0}};
      prom_pf_q <= {PIPES{1'b0}};
      prom_write_q <= {PIPES{1'b0}};
      prom_part_q <= {PIPES * PART_W{1'b0}};
      ans_nak_q <= {PIPES{NAK_POOL}};
      ans_room_q <= {PIPES{1'b0}};
      ans_idx_q <= {PIPES * MSHR_W{1'b0}};
      ans_idx_out_q <= {PIPES * MSHR_W{1'b0}};
    end else begin
      for (p = 0; p < PIPES; p = p + 1) begin
        if (ans_load[p]) begin
          prom_q[p] <= prom_new[p];
          prom_alloc_q[p] <= ~req_merge[p];
          prom_pf_q[p] <= req_pf[p] & ~req_merge[p];
          prom_write_q[p] <= req_write[p];
          prom_part_q[p*PART_W+:PART_W] <= req_part[p*PART_W+:PART_W];
          ans_nak_q[p*NAK_W+:NAK_W] <= nak[p*NAK_W+:NAK_W];
          ans_room_q[p] <= room[p];
          ans_idx_q[p*MSHR_W+:MSHR_W] <= req_merge[p] ? req_idx[p*MSHR_W+:MSHR_W] :
              free_pick[p*MSHR_W+:MSHR_W];
          ans_idx_out_q[p*MSHR_W+:MSHR_W] <= req_merge[p] ? req_idx[p*MSHR_W+:MSHR_W] :
              free_pick[p*MSHR_W+:MSHR_W];
        end else begin
          prom_q[p] <= 1'b0;
          ans_nak_q[p*NAK_W+:NAK_W] <= NAK_POOL;
          ans_room_q[p] <= 1'b0;
        end
      end
    end
  end

  assign msh_ans_nak = ans_nak_q;
  assign msh_ans_room = ans_room_q;
  // the output has a register of its own, because ans_idx_q selects every command's entry
  assign msh_ans_idx = ans_idx_out_q;
  assign prom_writes = {1'b0, prom_q[0] & prom_write_q[0]} + {1'b0, prom_q[1] & prom_write_q[1]};

  // a fire takes its promise without a second check
  always @(*) begin
    for (p = 0; p < PIPES; p = p + 1) begin
      cmd_alloc[p] = tag_mcmd_valid[p] & (tag_mcmd_op[p*MCMD_W+:MCMD_W] == MCMD_ALLOC);
      cmd_merge[p] = tag_mcmd_valid[p] & (tag_mcmd_op[p*MCMD_W+:MCMD_W] == MCMD_MERGE);
      cmd_write[p] = tag_mcmd_tgt[p*TGT_KIND_W+:TGT_KIND_W] == TGT_WRITE;
      cmd_read[p] = tag_mcmd_tgt[p*TGT_KIND_W+:TGT_KIND_W] == TGT_READ;
    end
  end

  assign go_alloc = cmd_alloc & tag_mcmd_fire & prom_q & prom_alloc_q;
  assign go_merge = cmd_merge & tag_mcmd_fire & prom_q & ~prom_alloc_q;
  assign write_idx = ans_idx_q;

  // Events leave flops. The allocation events and the release partition go to the counts in
  // fl_qos and follow committed entries only, with the partition and class of the promise that
  // the fire took. The wake events also cover released allocation promises and partition
  // register writes, but not a held request's promise that it takes again in the same cycle.
  wire [PIPES-1:0] rel_wake = rel_alloc & ~(tag_s5_hold & prom_new & ~req_merge);
  reg [PARTS-1:0] wake_part_d;

  always @(*) begin
    for (e = 0; e < PARTS; e = e + 1) begin
      wake_part_d[e] = qos_free_part[e] | (ans_finish & (ans_part == e[PART_W-1:0]));
      for (p = 0; p < PIPES; p = p + 1) begin
        if (rel_wake[p] && (prom_part_q[p*PART_W+:PART_W] == e[PART_W-1:0])) wake_part_d[e] = 1'b1;
      end
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      alloc_evt_q <= {PIPES{1'b0}};
      alloc_pf_q <= {PIPES{1'b0}};
      alloc_part_q <= {PIPES * PART_W{1'b0}};
      alloc_evt_out_q <= {PIPES{1'b0}};
      alloc_pf_out_q <= {PIPES{1'b0}};
      alloc_part_out_q <= {PIPES * PART_W{1'b0}};
      wake_evt_q <= 1'b0;
      wake_part_q <= {PARTS{1'b0}};
      rel_part_q <= {PART_W{1'b0}};
    end else begin
      alloc_evt_q <= go_alloc;
      alloc_pf_q <= go_alloc & prom_pf_q;
      alloc_evt_out_q <= go_alloc;
      alloc_pf_out_q <= go_alloc & prom_pf_q;
      for (p = 0; p < PIPES; p = p + 1) begin
        if (go_alloc[p]) begin
          alloc_part_q[p*PART_W+:PART_W] <= prom_part_q[p*PART_W+:PART_W];
          alloc_part_out_q[p*PART_W+:PART_W] <= prom_part_q[p*PART_W+:PART_W];
        end
      end
      wake_evt_q <= |wake_part_d;
      wake_part_q <= wake_part_d;
      if (ans_finish) rel_part_q <= ans_part;
    end
  end

  // the rooms read the event registers, so the outputs have copies of their own
  assign msh_alloc_evt = alloc_evt_out_q;
  assign msh_alloc_pf = alloc_pf_out_q;
  assign msh_alloc_part = alloc_part_out_q;
  assign msh_free_evt = wake_evt_q;
  assign msh_wake_part = wake_part_q;
  assign msh_rel_part = rel_part_q;

  // a maintenance step refused because of a prefetch's way raises that read to demand order; the
  // entry stays a prefetch for lookups and events
  // the prefetches of a partition whose demand lines wait on its MSHR_MAX are raised too, because
  // their release is what the waiting lines need and demand reads of others would keep them unsent
  assign ent_demand = ~ent_pf_q | ent_boost_q;
  reg  [MSHRS-1:0] promote_hit;

  always @(*) begin
    for (e = 0; e < MSHRS; e = e + 1) begin
      promote_hit[e] = ent_live_q[e] & ent_pf_q[e] & axs_mshr_wait[ent_part_q[e]];
    end
    for (p = 0; p < PIPES; p = p + 1) begin
      for (e = 0; e < MSHRS; e = e + 1) begin
        if (tag_mcmd_promote[p] && ent_busy[e] && ent_pf_q[e] &&
            (ent_set_q[e] == tag_mcmd_set[p*SET_W+:SET_W]) && (ent_way_q[e] == tag_mcmd_way[p*WAY_W+:WAY_W])) begin
          promote_hit[e] = 1'b1;
        end
      end
    end

    // the demand flag after this cycle's merges and promotions, for the read offer register
    for (e = 0; e < MSHRS; e = e + 1) begin
      ent_demand_next[e] = ~ent_pf_q[e] | ent_boost_q[e] | promote_hit[e];
      for (p = 0; p < PIPES; p = p + 1) begin
        if (go_merge[p] && (write_idx[p*MSHR_W+:MSHR_W] == e[MSHR_W-1:0]) && (cmd_read[p] || cmd_write[p]) &&
            !tag_mcmd_prefetch[p]) begin
          ent_demand_next[e] = 1'b1;
        end
      end
    end
  end


  // the answers read free_cnt_q, so the output has a copy of its own
  wire [MSHR_CNT_W-1:0] free_cnt_next = free_cnt_q - {{(MSHR_CNT_W - 1) {1'b0}}, go_alloc[0]} -
      {{(MSHR_CNT_W - 1) {1'b0}}, go_alloc[1]} + {{(MSHR_CNT_W - 1) {1'b0}}, ans_finish};

  assign msh_free_cnt = free_cnt_out_q;

  // entry updates
  reg [PIPES*TCNT_W-1:0] tgt_slot;
  reg [TIDX_W-1:0] tgt_tag;

  generate
    for (g = 0; g < PIPES; g = g + 1) begin : g_tgt
      assign tgt_wen[g] = (go_alloc[g] | go_merge[g]) & (cmd_read[g] | cmd_write[g]);
      assign tgt_wslot[g*TGT_W+:TGT_W] = tgt_slot[g*TCNT_W+:TGT_W];
    end
  endgenerate

  always @(*) begin
    for (p = 0; p < PIPES; p = p + 1) begin
      tgt_slot[p*TCNT_W+:TCNT_W] = cmd_alloc[p] ? {TCNT_W{1'b0}} :
          view_cnt[tag_mcmd_idx[p*MSHR_W+:MSHR_W]*TCNT_W+:TCNT_W];
      tgt_tag = {TIDX_W{1'b0}};
      if (cmd_write[p]) tgt_tag[WDB_W-1:0] = tag_mcmd_wdb[p*WDB_W+:WDB_W];
      else tgt_tag[ROB_W-1:0] = tag_mcmd_rob[p*ROB_W+:ROB_W];
      tgt_wdata[p*TGT_ENT_W+:TGT_ENT_W] = {cmd_write[p], tgt_tag};
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ent_live_q <= {MSHRS{1'b0}};
      ent_noalloc_q <= {MSHRS{1'b0}};
      ent_pf_q <= {MSHRS{1'b0}};
      ent_boost_q <= {MSHRS{1'b0}};
      ent_pf_alloc_q <= {MSHRS{1'b0}};
      ent_rd_pend_q <= {MSHRS{1'b0}};
      ent_filled_q <= {MSHRS{1'b0}};
      ent_written_q <= {MSHRS{1'b0}};
      ent_has_read_q <= {MSHRS{1'b0}};
      ent_ans_rdy_q <= {MSHRS{1'b0}};
      for (e = 0; e < MSHRS; e = e + 1) begin
        ent_cnt_q[e] <= {TCNT_W{1'b0}};
      end
      free_cnt_q <= POOL_SIZE;
      free_cnt_out_q <= POOL_SIZE;
      senior_q <= 1'b0;
    end else begin
      senior_q <= senior_q ^ (tag_s5_commit[senior_q] | tag_s5_leave[senior_q]);
      free_cnt_q <= free_cnt_next;
      free_cnt_out_q <= free_cnt_next;

      // memory read taken
      if (mrd_go) ent_rd_pend_q[mrd_idx] <= 1'b0;

      // promoted by maintenance
      ent_boost_q <= ent_boost_q | promote_hit;

      // fills arrive
      if (mrsp_go) ent_filled_q[mrsp_idx] <= 1'b1;
      if (fwd_go) ent_filled_q[fwd_idx] <= 1'b1;
      if (buf_done_valid) ent_ans_rdy_q[buf_done_idx] <= 1'b1;

      // answer engine
      if (ans_start) ent_ans_rdy_q[ans_pick] <= 1'b0;
      if (ans_written) ent_written_q[ans_idx] <= 1'b1;
      if (ans_finish) ent_live_q[ans_idx] <= 1'b0;

      // commands
      for (p = 0; p < PIPES; p = p + 1) begin
        if (go_alloc[p]) begin
          ent_live_q[write_idx[p*MSHR_W+:MSHR_W]] <= 1'b1;
          ent_noalloc_q[write_idx[p*MSHR_W+:MSHR_W]] <= tag_mcmd_noalloc[p];
          ent_pf_q[write_idx[p*MSHR_W+:MSHR_W]] <= tag_mcmd_prefetch[p];
          ent_boost_q[write_idx[p*MSHR_W+:MSHR_W]] <= 1'b0;
          ent_pf_alloc_q[write_idx[p*MSHR_W+:MSHR_W]] <= tag_mcmd_prefetch[p];
          ent_rd_pend_q[write_idx[p*MSHR_W+:MSHR_W]] <= ~tag_mcmd_from_wbb[p];
          ent_filled_q[write_idx[p*MSHR_W+:MSHR_W]] <= 1'b0;
          ent_written_q[write_idx[p*MSHR_W+:MSHR_W]] <= 1'b0;
          ent_has_read_q[write_idx[p*MSHR_W+:MSHR_W]] <= cmd_read[p];
          ent_cnt_q[write_idx[p*MSHR_W+:MSHR_W]] <= {
            {(TCNT_W - 1) {1'b0}}, cmd_read[p] | cmd_write[p]
          };
        end
        if (go_merge[p] & (cmd_read[p] | cmd_write[p])) begin
          ent_cnt_q[write_idx[p*MSHR_W+:MSHR_W]] <= tgt_slot[p*TCNT_W+:TCNT_W] + 1'b1;
          if (cmd_read[p]) ent_has_read_q[write_idx[p*MSHR_W+:MSHR_W]] <= 1'b1;
          if (!tag_mcmd_prefetch[p]) ent_pf_q[write_idx[p*MSHR_W+:MSHR_W]] <= 1'b0;
        end
      end
    end
  end

  // entry payload
  always @(posedge clk) begin
    if (mrsp_go) begin
      ent_resp_q[mrsp_idx]   <= mrsp_resp;
      ent_poison_q[mrsp_idx] <= {ECC_WORDS{1'b0}};
    end
    if (fwd_go) begin
      ent_resp_q[fwd_idx]   <= RESP_OKAY;
      ent_poison_q[fwd_idx] <= fwd_poison;
    end
    for (p = 0; p < PIPES; p = p + 1) begin
      if (go_alloc[p]) begin
        ent_addr_q[write_idx[p*MSHR_W+:MSHR_W]] <= tag_mcmd_addr[p*LA_W+:LA_W];
        ent_set_q[write_idx[p*MSHR_W+:MSHR_W]]  <= tag_mcmd_set[p*SET_W+:SET_W];
        ent_way_q[write_idx[p*MSHR_W+:MSHR_W]]  <= tag_mcmd_way[p*WAY_W+:WAY_W];
        ent_part_q[write_idx[p*MSHR_W+:MSHR_W]] <= tag_mcmd_part[p*PART_W+:PART_W];
        ent_kind_q[write_idx[p*MSHR_W+:MSHR_W]] <= {{(TARGETS - 1) {1'b0}}, cmd_write[p]};
      end
      if (go_merge[p]) begin
        ent_kind_q[write_idx[p*MSHR_W+:MSHR_W]][tgt_slot[p*TCNT_W+:TGT_W]] <= cmd_write[p];
      end
    end
  end

endmodule
