module fl_msh (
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
    tag_mcmd_data,
    tag_mcmd_strb,
    tag_mcmd_from_wbb,
    tag_mcmd_fire,
    tag_mcmd_promote,
    msh_mcmd_nak,
    msh_mcmd_alloc_idx,
    qos_mshr_room,
    qos_pf_room,
    msh_free_cnt,
    msh_free_evt,
    msh_alloc_evt,
    msh_alloc_part,
    msh_alloc_pf,
    msh_rel_evt,
    msh_rel_part,
    msh_rel_pf,
    msh_mrd_valid,
    mem_mrd_ready,
    msh_mrd_idx,
    msh_mrd_addr,
    msh_mrd_demand,
    mem_mrsp_valid,
    msh_mrsp_ready,
    mem_mrsp_idx,
    mem_mrsp_data,
    mem_mrsp_resp,
    wbb_fwd_valid,
    wbb_fwd_mshr,
    wbb_fwd_data,
    wbb_fwd_poison,
    msh_fill_valid,
    dat_fill_ready,
    msh_fill_bank,
    msh_fill_row,
    msh_fill_data,
    msh_fill_poison,
    msh_rret_valid,
    axs_mret_ready,
    msh_rret_rob,
    msh_rret_data,
    msh_rret_resp,
    msh_wdone_valid,
    msh_wdone_wdb,
    msh_wdone_resp,
    msh_fupd_valid,
    tag_fupd_ready,
    msh_fupd_set,
    msh_fupd_way,
    msh_fupd_addr,
    msh_err_valid,
    msh_err_code,
    msh_err_info
);
  parameter integer BUILD = 0;

  `include "fl_params.vh"
  `include "fl_defs.vh"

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
  input wire [PIPES*DATA_W-1:0] tag_mcmd_data;
  input wire [PIPES*STRB_W-1:0] tag_mcmd_strb;
  input wire [PIPES-1:0] tag_mcmd_from_wbb;
  input wire [PIPES-1:0] tag_mcmd_fire;
  input wire [PIPES-1:0] tag_mcmd_promote;
  output wire [PIPES*NAK_W-1:0] msh_mcmd_nak;
  output wire [PIPES*MSHR_W-1:0] msh_mcmd_alloc_idx;

  // partition quotas
  input wire [PARTS*2-1:0] qos_mshr_room;
  input wire [PARTS*2-1:0] qos_pf_room;

  // pool state and events
  output wire [MSHR_CNT_W-1:0] msh_free_cnt;
  output wire msh_free_evt;
  output wire [PIPES-1:0] msh_alloc_evt;
  output wire [PIPES*PART_W-1:0] msh_alloc_part;
  output wire [PIPES-1:0] msh_alloc_pf;
  output wire msh_rel_evt;
  output wire [PART_W-1:0] msh_rel_part;
  output wire msh_rel_pf;

  // memory reads
  output wire msh_mrd_valid;
  input wire mem_mrd_ready;
  output wire [MSHR_W-1:0] msh_mrd_idx;
  output wire [LA_W-1:0] msh_mrd_addr;
  output wire msh_mrd_demand;
  input wire mem_mrsp_valid;
  output wire msh_mrsp_ready;
  input wire [MSHR_W-1:0] mem_mrsp_idx;
  input wire [DATA_W-1:0] mem_mrsp_data;
  input wire [1:0] mem_mrsp_resp;

  // fills forwarded from the write-back buffer
  input wire wbb_fwd_valid;
  input wire [MSHR_W-1:0] wbb_fwd_mshr;
  input wire [DATA_W-1:0] wbb_fwd_data;
  input wire [ECC_WORDS-1:0] wbb_fwd_poison;

  // bank writes
  output wire msh_fill_valid;
  input wire dat_fill_ready;
  output wire [1:0] msh_fill_bank;
  output wire [DROW_W-1:0] msh_fill_row;
  output wire [DATA_W-1:0] msh_fill_data;
  output wire [ECC_WORDS-1:0] msh_fill_poison;

  // answers to the slave
  output wire msh_rret_valid;
  input wire axs_mret_ready;
  output wire [ROB_W-1:0] msh_rret_rob;
  output wire [DATA_W-1:0] msh_rret_data;
  output wire [1:0] msh_rret_resp;
  output wire msh_wdone_valid;
  output wire [WDB_W-1:0] msh_wdone_wdb;
  output wire [1:0] msh_wdone_resp;

  // fill-side updates per pipe
  output wire [PIPES-1:0] msh_fupd_valid;
  input wire [PIPES-1:0] tag_fupd_ready;
  output wire [SET_W-1:0] msh_fupd_set;
  output wire [WAY_W-1:0] msh_fupd_way;
  output wire [LA_W-1:0] msh_fupd_addr;

  // errors
  output wire msh_err_valid;
  output wire [ERR_W-1:0] msh_err_code;
  output wire [LA_W-1:0] msh_err_info;

  localparam integer TIDX_W = (ROB_W > WDB_W) ? ROB_W : WDB_W;
  localparam integer TGT_ENT_W = TIDX_W + 1;
  localparam integer TLIST_W = TARGETS * TGT_ENT_W;
  localparam integer TCNT_W = TGT_W + 1;
  localparam integer MQ_DEPTH = 4;
  localparam integer MQ_CNT_W = 3;
  localparam integer PUSHES = 4;
  localparam integer PUSH_MEM = 2;
  localparam integer PUSH_FWD = 3;
  localparam [TCNT_W-1:0] TGT_MAX = TARGETS[TCNT_W-1:0];
  localparam [MSHR_CNT_W-1:0] POOL_SIZE = MSHRS[MSHR_CNT_W-1:0];
  localparam [MSHR_CNT_W-1:0] POOL_RSV = MSHR_RSV[MSHR_CNT_W-1:0];
  localparam integer MQ_ROOM = MQ_DEPTH - 1;
  localparam [MQ_CNT_W+1:0] MQ_LIMIT = MQ_ROOM[MQ_CNT_W+1:0];
  localparam [WAYS-1:0] WAY_ONE = 1;

  integer e;
  integer p;

  // entry state
  reg [MSHRS-1:0] ent_live_q;
  reg [MSHRS-1:0] ent_noalloc_q;
  reg [MSHRS-1:0] ent_pf_q;
  reg [MSHRS-1:0] ent_boost_q;
  reg [MSHRS-1:0] ent_pf_alloc_q;
  reg [MSHRS-1:0] ent_rd_pend_q;
  reg [MSHRS-1:0] ent_filled_q;
  reg [MSHRS-1:0] ent_written_q;
  reg [MSHRS-1:0] ent_has_read_q;
  reg [MSHRS-1:0] ent_ans_rdy_q;
  reg [LA_W-1:0] ent_addr_q[0:MSHRS-1];
  reg [SET_W-1:0] ent_set_q[0:MSHRS-1];
  reg [WAY_W-1:0] ent_way_q[0:MSHRS-1];
  reg [PART_W-1:0] ent_part_q[0:MSHRS-1];
  reg [TCNT_W-1:0] ent_cnt_q[0:MSHRS-1];
  reg [TLIST_W-1:0] ent_tgt_q[0:MSHRS-1];
  reg [1:0] ent_resp_q[0:MSHRS-1];
  reg [ECC_WORDS-1:0] ent_poison_q[0:MSHRS-1];
  reg [MSHR_CNT_W-1:0] free_cnt_q;
  reg prio_q;

  // read views padded to the whole index range; entries past the pool read as zero and are
  // never selected, so no read can pass the end of an array
  localparam integer SLOTS = 1 << MSHR_W;

  wire [SLOTS-1:0] view_live;
  wire [SLOTS-1:0] view_noalloc;
  wire [SLOTS-1:0] view_demand;
  wire [SLOTS-1:0] view_pf_alloc;
  wire [SLOTS-1:0] view_filled;
  wire [SLOTS-1:0] view_has_read;
  wire [LA_W-1:0] view_addr[0:SLOTS-1];
  wire [SET_W-1:0] view_set[0:SLOTS-1];
  wire [WAY_W-1:0] view_way[0:SLOTS-1];
  wire [PART_W-1:0] view_part[0:SLOTS-1];
  wire [TCNT_W-1:0] view_cnt[0:SLOTS-1];
  wire [TLIST_W-1:0] view_tgt[0:SLOTS-1];
  wire [1:0] view_resp[0:SLOTS-1];
  wire [ECC_WORDS-1:0] view_poison[0:SLOTS-1];

  genvar g;
  generate
    for (g = 0; g < SLOTS; g = g + 1) begin : g_view
      if (g < MSHRS) begin : g_ent
        assign view_live[g] = ent_live_q[g];
        assign view_noalloc[g] = ent_noalloc_q[g];
        assign view_demand[g] = ~ent_pf_q[g] | ent_boost_q[g];
        assign view_pf_alloc[g] = ent_pf_alloc_q[g];
        assign view_filled[g] = ent_filled_q[g];
        assign view_has_read[g] = ent_has_read_q[g];
        assign view_addr[g] = ent_addr_q[g];
        assign view_set[g] = ent_set_q[g];
        assign view_way[g] = ent_way_q[g];
        assign view_part[g] = ent_part_q[g];
        assign view_cnt[g] = ent_cnt_q[g];
        assign view_tgt[g] = ent_tgt_q[g];
        assign view_resp[g] = ent_resp_q[g];
        assign view_poison[g] = ent_poison_q[g];
      end else begin : g_pad
        assign view_live[g] = 1'b0;
        assign view_noalloc[g] = 1'b0;
        assign view_demand[g] = 1'b0;
        assign view_pf_alloc[g] = 1'b0;
        assign view_filled[g] = 1'b0;
        assign view_has_read[g] = 1'b0;
        assign view_addr[g] = {LA_W{1'b0}};
        assign view_set[g] = {SET_W{1'b0}};
        assign view_way[g] = {WAY_W{1'b0}};
        assign view_part[g] = {PART_W{1'b0}};
        assign view_cnt[g] = {TCNT_W{1'b0}};
        assign view_tgt[g] = {TLIST_W{1'b0}};
        assign view_resp[g] = 2'b00;
        assign view_poison[g] = {ECC_WORDS{1'b0}};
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

  // free list: pipe 0 takes the lowest free entry, pipe 1 the highest
  reg [MSHR_W-1:0] free_lo;
  reg [MSHR_W-1:0] free_hi;

  always @(*) begin
    free_lo = {MSHR_W{1'b0}};
    free_hi = {MSHR_W{1'b0}};
    for (e = MSHRS - 1; e >= 0; e = e - 1) begin
      if (!ent_live_q[e]) free_lo = e[MSHR_W-1:0];
    end
    for (e = 0; e < MSHRS; e = e + 1) begin
      if (!ent_live_q[e]) free_hi = e[MSHR_W-1:0];
    end
  end

  assign msh_mcmd_alloc_idx = {free_hi, free_lo};

  // merge queue room: a forwarded fill always has a slot, then memory fills, then pipe writes
  wire [MQ_CNT_W-1:0] mq_count;
  wire [MQ_CNT_W+1:0] mq_used = {2'b00, mq_count} + {{(MQ_CNT_W + 1) {1'b0}}, wbb_fwd_valid};
  wire mrsp_ok = mq_used < MQ_LIMIT;
  wire mrsp_go = mem_mrsp_valid & mrsp_ok;
  wire [MQ_CNT_W+1:0] mq_used_pipe = mq_used + {{(MQ_CNT_W + 1) {1'b0}}, mrsp_go};

  assign msh_mrsp_ready = mrsp_ok;

  // commit answers: the pipe named by prio_q is judged alone, the other one after its claim
  reg [PIPES-1:0] cmd_alloc;
  reg [PIPES-1:0] cmd_merge;
  reg [PIPES-1:0] cmd_write;
  reg [PIPES-1:0] cmd_read;
  reg [PIPES-1:0] cmd_pf;
  reg [PIPES-1:0] merge_ok;
  reg [PIPES-1:0] room_ok;
  reg [PIPES-1:0] room_ok_shared;
  reg [PIPES-1:0] pool_ok;
  reg [PIPES-1:0] mq_ok;
  reg [PIPES*NAK_W-1:0] nak_alone;
  reg [PIPES*NAK_W-1:0] nak_shared;
  reg [PIPES*NAK_W-1:0] nak;
  reg [PIPES-1:0] claim_alloc;
  reg [PIPES-1:0] claim_mq;
  reg [MSHR_W-1:0] cmd_ent;
  reg [PART_W-1:0] cmd_part;
  reg [PART_W-1:0] other_part;
  reg [1:0] room_mshr;
  reg [1:0] room_pf;
  reg [MSHR_CNT_W-1:0] free_avail;
  reg [MQ_CNT_W+1:0] mq_avail;
  reg [1:0] take_mshr;
  reg [1:0] take_pf;

  always @(*) begin
    for (p = 0; p < PIPES; p = p + 1) begin
      cmd_ent = tag_mcmd_idx[p*MSHR_W+:MSHR_W];
      cmd_alloc[p] = tag_mcmd_valid[p] & (tag_mcmd_op[p*MCMD_W+:MCMD_W] == MCMD_ALLOC);
      cmd_merge[p] = tag_mcmd_valid[p] & (tag_mcmd_op[p*MCMD_W+:MCMD_W] == MCMD_MERGE);
      cmd_write[p] = tag_mcmd_tgt[p*TGT_KIND_W+:TGT_KIND_W] == TGT_WRITE;
      cmd_read[p] = tag_mcmd_tgt[p*TGT_KIND_W+:TGT_KIND_W] == TGT_READ;
      cmd_pf[p] = tag_mcmd_prefetch[p];
      merge_ok[p] = view_live[cmd_ent] & (view_addr[cmd_ent] == tag_mcmd_addr[p*LA_W+:LA_W]) &
          ~view_filled[cmd_ent] & (view_cnt[cmd_ent] != TGT_MAX) &
          ~(cmd_write[p] & view_has_read[cmd_ent]);
    end

    // alone; an empty pool is reported ahead of the partition quota, so the demand miss waits in
    // stage 5 and takes the next released entry instead of going round the refusal loop
    for (p = 0; p < PIPES; p = p + 1) begin
      cmd_part = tag_mcmd_part[p*PART_W+:PART_W];
      room_mshr = qos_mshr_room[cmd_part*2+:2];
      room_pf = qos_pf_room[cmd_part*2+:2];
      room_ok[p] = (room_mshr != 2'd0) & (~cmd_pf[p] | (room_pf != 2'd0));
      pool_ok[p] = cmd_pf[p] ? (free_cnt_q > POOL_RSV) : (free_cnt_q != {MSHR_CNT_W{1'b0}});
      mq_ok[p] = ~cmd_write[p] | (mq_used_pipe < MQ_LIMIT);
      if (cmd_merge[p]) begin
        nak_alone[p*NAK_W+:NAK_W] = !merge_ok[p] ? NAK_LINE : !mq_ok[p] ? NAK_POOL : NAK_NONE;
      end else begin
        nak_alone[p*NAK_W+:NAK_W] = !pool_ok[p] ? NAK_POOL : !room_ok[p] ? NAK_PART :
            !mq_ok[p] ? NAK_POOL : NAK_NONE;
      end
      claim_alloc[p] = cmd_alloc[p] & (nak_alone[p*NAK_W+:NAK_W] == NAK_NONE);
      claim_mq[p] = (cmd_alloc[p] | cmd_merge[p]) & cmd_write[p] &
          (nak_alone[p*NAK_W+:NAK_W] == NAK_NONE);
    end

    // after the other pipe's claim; a shortage caused only by that claim waits a cycle
    for (p = 0; p < PIPES; p = p + 1) begin
      cmd_part = tag_mcmd_part[p*PART_W+:PART_W];
      other_part = tag_mcmd_part[(PIPES-1-p)*PART_W+:PART_W];
      room_mshr = qos_mshr_room[cmd_part*2+:2];
      room_pf = qos_pf_room[cmd_part*2+:2];
      take_mshr = {1'b0, claim_alloc[PIPES-1-p] & (other_part == cmd_part)};
      take_pf = {1'b0, claim_alloc[PIPES-1-p] & cmd_pf[PIPES-1-p] & (other_part == cmd_part)};
      room_ok_shared[p] = (room_mshr > take_mshr) & (~cmd_pf[p] | (room_pf > take_pf));
      free_avail = free_cnt_q - {{(MSHR_CNT_W - 1) {1'b0}}, claim_alloc[PIPES-1-p]};
      mq_avail = mq_used_pipe + {{(MQ_CNT_W + 1) {1'b0}}, claim_mq[PIPES-1-p]};
      if (cmd_merge[p]) begin
        nak_shared[p*NAK_W+:NAK_W] = !merge_ok[p] ? NAK_LINE :
            (cmd_write[p] & (mq_avail >= MQ_LIMIT)) ? NAK_POOL : NAK_NONE;
      end else if (cmd_pf[p] ? (free_avail <= POOL_RSV) : (free_avail == {MSHR_CNT_W{1'b0}})) begin
        nak_shared[p*NAK_W+:NAK_W] = NAK_POOL;
      end else if (!room_ok[p]) begin
        nak_shared[p*NAK_W+:NAK_W] = NAK_PART;
      end else if (!room_ok_shared[p]) begin
        nak_shared[p*NAK_W+:NAK_W] = NAK_POOL;
      end else if (cmd_write[p] & (mq_avail >= MQ_LIMIT)) begin
        nak_shared[p*NAK_W+:NAK_W] = NAK_POOL;
      end else begin
        nak_shared[p*NAK_W+:NAK_W] = NAK_NONE;
      end
    end

    for (p = 0; p < PIPES; p = p + 1) begin
      nak[p*NAK_W+:NAK_W] = (prio_q == p[0]) ? nak_alone[p*NAK_W+:NAK_W] : nak_shared[p*NAK_W+:NAK_W];
    end
  end

  assign msh_mcmd_nak = nak;

  wire [PIPES-1:0] go_alloc = cmd_alloc & tag_mcmd_fire;
  wire [PIPES-1:0] go_merge = cmd_merge & tag_mcmd_fire;

  // a maintenance step refused because of a prefetch's way raises that read to demand order; the
  // entry stays a prefetch for lookups and events
  wire [MSHRS-1:0] ent_demand = ~ent_pf_q | ent_boost_q;
  reg  [MSHRS-1:0] promote_hit;

  always @(*) begin
    promote_hit = {MSHRS{1'b0}};
    for (p = 0; p < PIPES; p = p + 1) begin
      for (e = 0; e < MSHRS; e = e + 1) begin
        if (tag_mcmd_promote[p] && ent_busy[e] && ent_pf_q[e] &&
            (ent_set_q[e] == tag_mcmd_set[p*SET_W+:SET_W]) && (ent_way_q[e] == tag_mcmd_way[p*WAY_W+:WAY_W])) begin
          promote_hit[e] = 1'b1;
        end
      end
    end
  end

  // memory reads: one offer register, the offered entry sits out the next pick
  reg mrd_valid_q;
  reg [MSHR_W-1:0] mrd_idx_q;
  reg [LA_W-1:0] mrd_addr_q;
  reg [MSHRS-1:0] mrd_cand;
  reg [MSHRS-1:0] mrd_use;
  reg mrd_any;
  reg mrd_found_hi;
  reg [MSHR_W-1:0] mrd_pick;

  wire mrd_go = mrd_valid_q & mem_mrd_ready;

  always @(*) begin
    mrd_cand = ent_rd_pend_q;
    if (mrd_valid_q) mrd_cand[mrd_idx_q] = 1'b0;
    mrd_use = (|(mrd_cand & ent_demand)) ? (mrd_cand & ent_demand) : mrd_cand;
    mrd_any = |mrd_use;
    mrd_found_hi = 1'b0;
    mrd_pick = {MSHR_W{1'b0}};
    for (e = MSHRS - 1; e >= 0; e = e - 1) begin
      if (mrd_use[e]) mrd_pick = e[MSHR_W-1:0];
    end
    for (e = MSHRS - 1; e >= 0; e = e - 1) begin
      if (mrd_use[e] && (e[MSHR_W-1:0] > mrd_idx_q)) begin
        mrd_pick = e[MSHR_W-1:0];
        mrd_found_hi = 1'b1;
      end
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      mrd_valid_q <= 1'b0;
      mrd_idx_q   <= {MSHR_W{1'b0}};
    end else begin
      mrd_valid_q <= mrd_any;
      if (mrd_any) mrd_idx_q <= mrd_pick;
    end
  end

  always @(posedge clk) begin
    if (mrd_any) mrd_addr_q <= view_addr[mrd_pick];
  end

  assign msh_mrd_valid = mrd_valid_q;
  assign msh_mrd_idx = mrd_idx_q;
  assign msh_mrd_addr = mrd_addr_q;
  assign msh_mrd_demand = view_demand[mrd_idx_q];

  // fills and writes into the merge buffer
  wire [PUSHES-1:0] buf_push_valid;
  wire [PUSHES-1:0] buf_push_fill;
  wire [PUSHES*MSHR_W-1:0] buf_push_idx;
  wire [PUSHES*DATA_W-1:0] buf_push_data;
  wire [PUSHES*STRB_W-1:0] buf_push_strb;
  wire buf_done_valid;
  wire [MSHR_W-1:0] buf_done_idx;
  wire buf_rd_busy;
  wire buf_ans_ren;
  wire [MSHR_W-1:0] buf_ans_raddr;
  wire [DATA_W-1:0] buf_ans_rdata;
  wire [PIPES*MSHR_W-1:0] write_idx;

  generate
    for (g = 0; g < PIPES; g = g + 1) begin : g_push
      assign write_idx[g*MSHR_W+:MSHR_W] = cmd_alloc[g] ? msh_mcmd_alloc_idx[g*MSHR_W+:MSHR_W] :
          tag_mcmd_idx[g*MSHR_W+:MSHR_W];
      assign buf_push_valid[g] = (go_alloc[g] | go_merge[g]) & cmd_write[g];
      assign buf_push_fill[g] = 1'b0;
      assign buf_push_idx[g*MSHR_W+:MSHR_W] = write_idx[g*MSHR_W+:MSHR_W];
      assign buf_push_data[g*DATA_W+:DATA_W] = tag_mcmd_data[g*DATA_W+:DATA_W];
      assign buf_push_strb[g*STRB_W+:STRB_W] = tag_mcmd_strb[g*STRB_W+:STRB_W];
    end
  endgenerate

  assign buf_push_valid[PUSH_MEM] = mrsp_go;
  assign buf_push_fill[PUSH_MEM] = 1'b1;
  assign buf_push_idx[PUSH_MEM*MSHR_W+:MSHR_W] = mem_mrsp_idx;
  assign buf_push_data[PUSH_MEM*DATA_W+:DATA_W] = mem_mrsp_data;
  assign buf_push_strb[PUSH_MEM*STRB_W+:STRB_W] = {STRB_W{1'b0}};
  assign buf_push_valid[PUSH_FWD] = wbb_fwd_valid;
  assign buf_push_fill[PUSH_FWD] = 1'b1;
  assign buf_push_idx[PUSH_FWD*MSHR_W+:MSHR_W] = wbb_fwd_mshr;
  assign buf_push_data[PUSH_FWD*DATA_W+:DATA_W] = wbb_fwd_data;
  assign buf_push_strb[PUSH_FWD*STRB_W+:STRB_W] = {STRB_W{1'b0}};

  fl_msh_buf #(
      .BUILD(BUILD)
  ) u_buf (
      .clk(clk),
      .rst_n(rst_n),
      .buf_push_valid(buf_push_valid),
      .buf_push_fill(buf_push_fill),
      .buf_push_idx(buf_push_idx),
      .buf_push_data(buf_push_data),
      .buf_push_strb(buf_push_strb),
      .buf_count(mq_count),
      .buf_alloc_valid(go_alloc),
      .buf_alloc_idx(msh_mcmd_alloc_idx),
      .buf_done_valid(buf_done_valid),
      .buf_done_idx(buf_done_idx),
      .buf_rd_busy(buf_rd_busy),
      .buf_ans_ren(buf_ans_ren),
      .buf_ans_raddr(buf_ans_raddr),
      .buf_ans_rdata(buf_ans_rdata)
  );

  // answer engine: one filled entry at a time, targets in order, bank write alongside
  reg ans_act_q;
  reg ans_fresh_q;
  reg [MSHR_W-1:0] ans_idx_q;
  reg [DATA_W-1:0] ans_line_q;
  reg [TCNT_W-1:0] ans_k_q;
  reg [TCNT_W-1:0] ans_cnt_q;
  reg [TLIST_W-1:0] ans_tgt_q;
  reg ans_bw_q;
  reg ans_fu_q;
  reg ans_err_q;
  reg [1:0] ans_resp_q;
  reg [ECC_WORDS-1:0] ans_poison_q;
  reg [LA_W-1:0] ans_addr_q;
  reg [SET_W-1:0] ans_set_q;
  reg [WAY_W-1:0] ans_way_q;
  reg [PART_W-1:0] ans_part_q;
  reg ans_pf_q;
  reg [MSHR_W-1:0] ans_pick;
  reg ans_any;

  always @(*) begin
    ans_any  = |ent_ans_rdy_q;
    ans_pick = {MSHR_W{1'b0}};
    for (e = MSHRS - 1; e >= 0; e = e - 1) begin
      if (ent_ans_rdy_q[e]) ans_pick = e[MSHR_W-1:0];
    end
    for (e = MSHRS - 1; e >= 0; e = e - 1) begin
      if (ent_ans_rdy_q[e] && (e[MSHR_W-1:0] > ans_idx_q)) ans_pick = e[MSHR_W-1:0];
    end
  end

  wire [TGT_ENT_W-1:0] ans_cur = ans_tgt_q[ans_k_q[TGT_W-1:0]*TGT_ENT_W+:TGT_ENT_W];
  wire ans_cur_write = ans_cur[TIDX_W];
  wire ans_tgt_left = ans_k_q != ans_cnt_q;
  wire ans_rret = ans_act_q & ans_tgt_left & ~ans_cur_write;
  wire ans_wdone = ans_act_q & ans_tgt_left & ans_cur_write;
  wire ans_adv = ans_wdone | (ans_rret & axs_mret_ready);
  wire ans_tgts_done = ~ans_tgt_left | (ans_adv & ((ans_k_q + 1'b1) == ans_cnt_q));
  wire ans_fupd_ready = tag_fupd_ready[ans_set_q[0]];
  wire ans_bw_done = ~ans_bw_q | dat_fill_ready;
  wire ans_fu_done = ~ans_fu_q | ans_fupd_ready;
  wire ans_finish = ans_act_q & ans_tgts_done & ans_bw_done & ans_fu_done;
  wire ans_start = ans_any & ~buf_rd_busy & (~ans_act_q | ans_finish);
  wire ans_pick_err = view_resp[ans_pick][1];
  wire ans_written = ans_act_q & ((ans_bw_q & dat_fill_ready) | (ans_fu_q & ans_fupd_ready));
  wire [DATA_W-1:0] ans_line = ans_fresh_q ? buf_ans_rdata : ans_line_q;

  assign buf_ans_ren   = ans_start;
  assign buf_ans_raddr = ans_pick;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ans_act_q <= 1'b0;
      ans_fresh_q <= 1'b0;
      ans_idx_q <= {MSHR_W{1'b0}};
      ans_k_q <= {TCNT_W{1'b0}};
      ans_cnt_q <= {TCNT_W{1'b0}};
      ans_bw_q <= 1'b0;
      ans_fu_q <= 1'b0;
      ans_err_q <= 1'b0;
    end else begin
      ans_fresh_q <= ans_start;
      if (ans_start) begin
        ans_act_q <= 1'b1;
        ans_idx_q <= ans_pick;
        ans_k_q   <= {TCNT_W{1'b0}};
        ans_cnt_q <= view_cnt[ans_pick];
        ans_bw_q  <= ~view_noalloc[ans_pick] & ~ans_pick_err;
        ans_fu_q  <= ~view_noalloc[ans_pick] & ans_pick_err;
        ans_err_q <= ans_pick_err;
      end else begin
        if (ans_finish) ans_act_q <= 1'b0;
        if (ans_adv) ans_k_q <= ans_k_q + 1'b1;
        if (ans_act_q & dat_fill_ready) ans_bw_q <= 1'b0;
        if (ans_act_q & ans_fupd_ready) ans_fu_q <= 1'b0;
      end
    end
  end

  always @(posedge clk) begin
    if (ans_fresh_q) ans_line_q <= buf_ans_rdata;
    if (ans_start) begin
      ans_tgt_q <= view_tgt[ans_pick];
      ans_resp_q <= view_resp[ans_pick];
      ans_poison_q <= view_poison[ans_pick];
      ans_addr_q <= view_addr[ans_pick];
      ans_set_q <= view_set[ans_pick];
      ans_way_q <= view_way[ans_pick];
      ans_part_q <= view_part[ans_pick];
      ans_pf_q <= view_pf_alloc[ans_pick];
    end
  end

  // answers
  wire [1:0] ans_read_resp = ans_err_q ? ans_resp_q : (|ans_poison_q) ? RESP_SLVERR : RESP_OKAY;

  assign msh_rret_valid = ans_rret;
  assign msh_rret_rob = ans_cur[ROB_W-1:0];
  assign msh_rret_data = ans_line;
  assign msh_rret_resp = ans_read_resp;
  assign msh_wdone_valid = ans_wdone;
  assign msh_wdone_wdb = ans_cur[WDB_W-1:0];
  assign msh_wdone_resp = ans_err_q ? ans_resp_q : RESP_OKAY;

  // bank write
  assign msh_fill_valid = ans_act_q & ans_bw_q;
  assign msh_fill_bank = ans_set_q[1:0];
  assign msh_fill_data = ans_line;
  assign msh_fill_poison = ans_poison_q;

  generate
    if (SET_W > 2) begin : g_row_wide
      assign msh_fill_row = {ans_set_q[SET_W-1:2], ans_way_q};
    end else begin : g_row_way
      assign msh_fill_row = ans_way_q;
    end
  endgenerate

  // fill-side update after a fill error
  generate
    for (g = 0; g < PIPES; g = g + 1) begin : g_fupd
      assign msh_fupd_valid[g] = ans_act_q & ans_fu_q & (ans_set_q[0] == g[0]);
    end
  endgenerate

  assign msh_fupd_set = ans_set_q;
  assign msh_fupd_way = ans_way_q;
  assign msh_fupd_addr = ans_addr_q;

  assign msh_err_valid = ans_act_q & ans_fresh_q & ans_err_q;
  assign msh_err_code = ERR_FILL;
  assign msh_err_info = ans_addr_q;

  // events
  assign msh_free_cnt = free_cnt_q;
  assign msh_free_evt = ans_finish;
  assign msh_rel_evt = ans_finish;
  assign msh_rel_part = ans_part_q;
  assign msh_rel_pf = ans_pf_q;
  assign msh_alloc_evt = go_alloc;
  assign msh_alloc_part = tag_mcmd_part;
  assign msh_alloc_pf = tag_mcmd_prefetch & go_alloc;

  // entry updates
  reg [PIPES*TCNT_W-1:0] tgt_slot;
  reg [PIPES*TGT_ENT_W-1:0] tgt_new;
  reg [TIDX_W-1:0] tgt_tag;

  always @(*) begin
    for (p = 0; p < PIPES; p = p + 1) begin
      tgt_slot[p*TCNT_W+:TCNT_W] = cmd_alloc[p] ? {TCNT_W{1'b0}} :
          view_cnt[tag_mcmd_idx[p*MSHR_W+:MSHR_W]];
      tgt_tag = {TIDX_W{1'b0}};
      if (cmd_write[p]) tgt_tag[WDB_W-1:0] = tag_mcmd_wdb[p*WDB_W+:WDB_W];
      else tgt_tag[ROB_W-1:0] = tag_mcmd_rob[p*ROB_W+:ROB_W];
      tgt_new[p*TGT_ENT_W+:TGT_ENT_W] = {cmd_write[p], tgt_tag};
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
      prio_q <= 1'b0;
    end else begin
      prio_q <= ~prio_q;
      free_cnt_q <= free_cnt_q - {{(MSHR_CNT_W - 1) {1'b0}}, go_alloc[0]} -
          {{(MSHR_CNT_W - 1) {1'b0}}, go_alloc[1]} + {{(MSHR_CNT_W - 1) {1'b0}}, ans_finish};

      // memory read taken
      if (mrd_go) ent_rd_pend_q[mrd_idx_q] <= 1'b0;

      // promoted by maintenance
      ent_boost_q <= ent_boost_q | promote_hit;

      // fills arrive
      if (mrsp_go) ent_filled_q[mem_mrsp_idx] <= 1'b1;
      if (wbb_fwd_valid) ent_filled_q[wbb_fwd_mshr] <= 1'b1;
      if (buf_done_valid) ent_ans_rdy_q[buf_done_idx] <= 1'b1;

      // answer engine
      if (ans_start) ent_ans_rdy_q[ans_pick] <= 1'b0;
      if (ans_written) ent_written_q[ans_idx_q] <= 1'b1;
      if (ans_finish) ent_live_q[ans_idx_q] <= 1'b0;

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
      ent_resp_q[mem_mrsp_idx]   <= mem_mrsp_resp;
      ent_poison_q[mem_mrsp_idx] <= {ECC_WORDS{1'b0}};
    end
    if (wbb_fwd_valid) begin
      ent_resp_q[wbb_fwd_mshr]   <= RESP_OKAY;
      ent_poison_q[wbb_fwd_mshr] <= wbb_fwd_poison;
    end
    for (p = 0; p < PIPES; p = p + 1) begin
      if (go_alloc[p]) begin
        ent_addr_q[write_idx[p*MSHR_W+:MSHR_W]] <= tag_mcmd_addr[p*LA_W+:LA_W];
        ent_set_q[write_idx[p*MSHR_W+:MSHR_W]]  <= tag_mcmd_set[p*SET_W+:SET_W];
        ent_way_q[write_idx[p*MSHR_W+:MSHR_W]]  <= tag_mcmd_way[p*WAY_W+:WAY_W];
        ent_part_q[write_idx[p*MSHR_W+:MSHR_W]] <= tag_mcmd_part[p*PART_W+:PART_W];
      end
      if ((go_alloc[p] | go_merge[p]) & (cmd_read[p] | cmd_write[p])) begin
        ent_tgt_q[write_idx[p*MSHR_W+:MSHR_W]][tgt_slot[p*TCNT_W+:TGT_W]*TGT_ENT_W+:TGT_ENT_W] <=
            tgt_new[p*TGT_ENT_W+:TGT_ENT_W];
      end
    end
  end

  wire unused_ok = &{1'b0, mrd_found_hi};

endmodule
