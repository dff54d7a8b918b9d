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
    axs_mshr_wait,
    msh_free_cnt,
    msh_free_evt,
    msh_wake_evt,
    msh_wake_part,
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

  // stage-5 status and the next request, answered a cycle ahead from registers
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

  // partition quotas
  input wire [PARTS*ROOM_W-1:0] qos_mshr_room;
  input wire [PARTS*ROOM_W-1:0] qos_pf_room;
  input wire [PARTS-1:0] qos_free_part;
  input wire [PARTS-1:0] axs_quota_wait;
  input wire [PARTS-1:0] axs_mshr_wait;

  // pool state and events
  output wire [MSHR_CNT_W-1:0] msh_free_cnt;
  output wire msh_free_evt;
  output wire msh_wake_evt;
  output wire [PARTS-1:0] msh_wake_part;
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
  localparam integer MQ_ROOM = MQ_DEPTH - 1;
  localparam [MQ_CNT_W+1:0] MQ_LIMIT = MQ_ROOM[MQ_CNT_W+1:0];
  localparam [MQ_CNT_W+1:0] MQ_ALL = MQ_DEPTH[MQ_CNT_W+1:0];
  localparam integer SLOTS = 1 << MSHR_W;
  localparam integer MRSP_W = MSHR_W + 2 + DATA_W;
  localparam integer FWD_W = MSHR_W + ECC_WORDS + DATA_W;

  wire [PIPES-1:0] go_alloc;
  wire [PIPES-1:0] go_merge;
  wire [PIPES-1:0] cmd_write;
  wire [PIPES*MSHR_W-1:0] write_idx;
  wire mrd_go;
  wire [MSHR_W-1:0] mrd_go_idx;
  wire [MSHRS-1:0] ent_rd_pend_q;
  wire [MSHRS-1:0] ent_ans_rdy_q;
  wire [MSHRS-1:0] ent_demand;
  wire [MSHRS-1:0] ent_demand_next;
  wire [SLOTS-1:0] view_noalloc;
  wire [SLOTS-1:0] view_pf_alloc;
  wire [SLOTS*LA_W-1:0] view_addr;
  wire [SLOTS*SET_W-1:0] view_set;
  wire [SLOTS*WAY_W-1:0] view_way;
  wire [SLOTS*PART_W-1:0] view_part;
  wire [SLOTS*TCNT_W-1:0] view_cnt;
  wire [PIPES-1:0] tgt_wen;
  wire [PIPES*TGT_W-1:0] tgt_wslot;
  wire [PIPES*TGT_ENT_W-1:0] tgt_wdata;
  wire [PIPES*TLIST_W-1:0] tgt_rdata;
  wire [SLOTS*2-1:0] view_resp;
  wire [SLOTS*ECC_WORDS-1:0] view_poison;
  wire ans_start;
  wire [MSHR_W-1:0] ans_pick;
  wire ans_written;
  wire ans_finish;
  wire [MSHR_W-1:0] ans_idx;
  wire buf_done_valid;
  wire [MSHR_W-1:0] buf_done_idx;
  wire buf_rd_busy;
  wire buf_ans_ren;
  wire [MSHR_W-1:0] buf_ans_raddr;
  wire [DATA_W-1:0] buf_ans_rdata;
  wire [MQ_CNT_W-1:0] mq_count;
  wire [PARTS-1:0] ans_rel_hot;

  wire [MQ_CNT_W-1:0] mq_ahead;
  wire mq_retire;
  wire [1:0] prom_writes;
  wire [PIPES-1:0] ans_merge_on;
  wire [PIPES*MSHR_W-1:0] ans_merge_idx;
  wire [DATA_W-1:0] buf_done_line;
  wire tgt_ren;
  wire [MSHR_W-1:0] tgt_raddr;
  wire [PART_W-1:0] ans_part;
  wire [SLOTS*TARGETS-1:0] view_kind;

  // A memory fill waits in a receive buffer, so msh_mrsp_ready leaves a flop. A fill for the entry
  // of a merge answered in this cycle, which a held merge is in every cycle, waits until the merge
  // commits or leaves, so the target is written before the fill can make the entry ready to
  // answer. A forward has no ready, so one for such an entry is parked in one of two slots while
  // other forwards pass it. Each entry has one fill, at most two entries are held and a forward
  // always finds queue room, so the slots never overflow.
  wire mrsp_valid;
  wire [MRSP_W-1:0] mrsp_data;
  wire [MSHR_W-1:0] mrsp_idx = mrsp_data[DATA_W+2+:MSHR_W];
  wire [1:0] mrsp_resp = mrsp_data[DATA_W+:2];

  reg [1:0] park_valid_q;
  reg [FWD_W-1:0] park_data_q[0:1];
  wire [MSHR_W-1:0] park_idx0 = park_data_q[0][FWD_W-1-:MSHR_W];
  wire [MSHR_W-1:0] park_idx1 = park_data_q[1][FWD_W-1-:MSHR_W];
  wire [FWD_W-1:0] fwd_in = {wbb_fwd_mshr, wbb_fwd_poison, wbb_fwd_data};

  // entries held back from their fill in this cycle
  reg [1:0] park_hold;
  reg fwd_in_hold;
  reg mrsp_hold;
  reg [MSHR_W-1:0] merge_idx;
  integer p;

  always @(*) begin
    park_hold = 2'b00;
    fwd_in_hold = 1'b0;
    mrsp_hold = 1'b0;
    for (p = 0; p < PIPES; p = p + 1) begin
      merge_idx = ans_merge_idx[p*MSHR_W+:MSHR_W];
      if (ans_merge_on[p]) begin
        park_hold = park_hold | {merge_idx == park_idx1, merge_idx == park_idx0};
        fwd_in_hold = fwd_in_hold | (merge_idx == wbb_fwd_mshr);
        mrsp_hold = mrsp_hold | (merge_idx == mrsp_idx);
      end
    end
  end

  // Merge queue room. The promised writes keep their slots, and a forward takes one before a
  // memory fill, which needs one more left over. The entry that retires in this cycle frees its
  // slot for a forward at once, which keeps a forward stream from waiting on promised writes.
  wire [MQ_CNT_W+1:0] mq_held = {2'b00, mq_count} + {{MQ_CNT_W{1'b0}}, prom_writes};
  wire [MQ_CNT_W+1:0] mq_left = mq_held - {{(MQ_CNT_W + 1) {1'b0}}, mq_retire};
  wire fwd_room = mq_left < MQ_ALL;
  wire [1:0] park_ready = park_valid_q & ~park_hold;
  wire park_go = (|park_ready) & fwd_room;
  wire park_sel = ~park_ready[0];
  wire fwd_new_go = wbb_fwd_valid & ~park_go & ~fwd_in_hold & fwd_room;
  wire fwd_new_park = wbb_fwd_valid & ~fwd_new_go;
  wire fwd_go = park_go | fwd_new_go;
  wire [FWD_W-1:0] fwd_data = park_go ? park_data_q[park_sel] : fwd_in;
  wire [MSHR_W-1:0] fwd_idx = fwd_data[DATA_W+ECC_WORDS+:MSHR_W];
  wire [ECC_WORDS-1:0] fwd_poison = fwd_data[DATA_W+:ECC_WORDS];
  wire [1:0] park_free = ~park_valid_q | ({2{park_go}} & {park_sel, ~park_sel});
  wire park_slot = ~park_free[0];
  wire park_overflow = fwd_new_park & ~(|park_free);

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      park_valid_q <= 2'b00;
    end else begin
      if (park_go) park_valid_q[park_sel] <= 1'b0;
      if (fwd_new_park) park_valid_q[park_slot] <= 1'b1;
    end
  end

  always @(posedge clk) begin
    if (fwd_new_park) park_data_q[park_slot] <= fwd_in;
  end

  wire [MQ_CNT_W+1:0] mq_used = mq_held + {{(MQ_CNT_W + 1) {1'b0}}, fwd_go};
  wire mrsp_go = mrsp_valid & ~mrsp_hold & (mq_used < MQ_LIMIT);

  // the queue as the answers count it: less the retiring entry, with any fill or forward offered
  assign mq_ahead = mq_count - {{(MQ_CNT_W - 1) {1'b0}}, mq_retire} + {{(MQ_CNT_W - 1) {1'b0}}, mrsp_valid} +
      {{(MQ_CNT_W - 1) {1'b0}}, wbb_fwd_valid | (|park_valid_q)};

  fl_rx_buf #(
      .WIDTH(MRSP_W)
  ) u_mrsp_rx (
      .clk(clk),
      .rst_n(rst_n),
      .in_valid(mem_mrsp_valid),
      .in_ready(msh_mrsp_ready),
      .in_data({mem_mrsp_idx, mem_mrsp_resp, mem_mrsp_data}),
      .out_valid(mrsp_valid),
      .out_ready(mrsp_go),
      .out_data(mrsp_data)
  );

  // the checker asserts that the slots never overflow
  wire unused_park = &{1'b0, park_overflow};

  // entries, lookup and commit answers
  fl_msh_ent #(
      .BUILD(BUILD)
  ) u_ent (
      .clk(clk),
      .rst_n(rst_n),
      .tag_mlk_valid(tag_mlk_valid),
      .tag_mlk_addr(tag_mlk_addr),
      .tag_mlk_set(tag_mlk_set),
      .msh_mlk_hit(msh_mlk_hit),
      .msh_mlk_idx(msh_mlk_idx),
      .msh_mlk_filling(msh_mlk_filling),
      .msh_mlk_prefetch(msh_mlk_prefetch),
      .msh_mlk_has_read(msh_mlk_has_read),
      .msh_mlk_tgt_full(msh_mlk_tgt_full),
      .msh_mlk_noalloc(msh_mlk_noalloc),
      .msh_mlk_busy(msh_mlk_busy),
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
      .tag_mcmd_from_wbb(tag_mcmd_from_wbb),
      .tag_mcmd_fire(tag_mcmd_fire),
      .tag_mcmd_promote(tag_mcmd_promote),
      .tag_s5_commit(tag_s5_commit),
      .tag_s5_leave(tag_s5_leave),
      .tag_s5_hold(tag_s5_hold),
      .tag_cand_valid(tag_cand_valid),
      .tag_cand_src(tag_cand_src),
      .tag_cand_addr(tag_cand_addr),
      .tag_cand_part(tag_cand_part),
      .tag_cand_miss(tag_cand_miss),
      .tag_cand_alloc(tag_cand_alloc),
      .tag_cand_mhit(tag_cand_mhit),
      .tag_cand_midx(tag_cand_midx),
      .wbb_push_nak(wbb_push_nak),
      .msh_ans_nak(msh_ans_nak),
      .msh_ans_room(msh_ans_room),
      .msh_ans_idx(msh_ans_idx),
      .qos_mshr_room(qos_mshr_room),
      .qos_pf_room(qos_pf_room),
      .qos_free_part(qos_free_part),
      .axs_quota_wait(axs_quota_wait),
      .ans_rel_hot(ans_rel_hot),
      .axs_mshr_wait(axs_mshr_wait),
      .msh_free_cnt(msh_free_cnt),
      .msh_free_evt(msh_free_evt),
      .msh_wake_part(msh_wake_part),
      .msh_alloc_evt(msh_alloc_evt),
      .msh_alloc_part(msh_alloc_part),
      .msh_alloc_pf(msh_alloc_pf),
      .msh_rel_part(msh_rel_part),
      .mq_ahead(mq_ahead),
      .prom_writes(prom_writes),
      .ans_merge_on(ans_merge_on),
      .ans_merge_idx(ans_merge_idx),
      .go_alloc(go_alloc),
      .go_merge(go_merge),
      .cmd_write(cmd_write),
      .write_idx(write_idx),
      .tgt_wen(tgt_wen),
      .tgt_wslot(tgt_wslot),
      .tgt_wdata(tgt_wdata),
      .mrd_go(mrd_go),
      .mrd_idx(mrd_go_idx),
      .mrsp_go(mrsp_go),
      .mrsp_idx(mrsp_idx),
      .mrsp_resp(mrsp_resp),
      .fwd_go(fwd_go),
      .fwd_idx(fwd_idx),
      .fwd_poison(fwd_poison),
      .buf_done_valid(buf_done_valid),
      .buf_done_idx(buf_done_idx),
      .ans_start(ans_start),
      .ans_pick(ans_pick),
      .ans_written(ans_written),
      .ans_finish(ans_finish),
      .ans_idx(ans_idx),
      .ans_part(ans_part),
      .ent_rd_pend_q(ent_rd_pend_q),
      .ent_ans_rdy_q(ent_ans_rdy_q),
      .ent_demand(ent_demand),
      .ent_demand_next(ent_demand_next),
      .view_noalloc(view_noalloc),
      .view_pf_alloc(view_pf_alloc),
      .view_addr(view_addr),
      .view_set(view_set),
      .view_way(view_way),
      .view_part(view_part),
      .view_cnt(view_cnt),
      .view_kind(view_kind),
      .view_resp(view_resp),
      .view_poison(view_poison)
  );

  // the wake pair raises with every free event, per partition
  assign msh_wake_evt = msh_free_evt;

  // memory reads
  fl_msh_mrd #(
      .BUILD(BUILD)
  ) u_mrd (
      .clk(clk),
      .rst_n(rst_n),
      .ent_rd_pend_q(ent_rd_pend_q),
      .ent_demand(ent_demand),
      .view_addr(view_addr[MSHRS*LA_W-1:0]),
      .ent_demand_next(ent_demand_next),
      .msh_mrd_valid(msh_mrd_valid),
      .mem_mrd_ready(mem_mrd_ready),
      .msh_mrd_idx(msh_mrd_idx),
      .msh_mrd_addr(msh_mrd_addr),
      .msh_mrd_demand(msh_mrd_demand),
      .mrd_go(mrd_go),
      .mrd_go_idx(mrd_go_idx)
  );

  // fills and writes into the merge buffer
  wire [PUSHES-1:0] buf_push_valid;
  wire [PUSHES-1:0] buf_push_fill;
  wire [PUSHES*MSHR_W-1:0] buf_push_idx;
  wire [PUSHES*DATA_W-1:0] buf_push_data;
  wire [PUSHES*STRB_W-1:0] buf_push_strb;

  genvar g;
  generate
    for (g = 0; g < PIPES; g = g + 1) begin : g_push
      assign buf_push_valid[g] = (go_alloc[g] | go_merge[g]) & cmd_write[g];
      assign buf_push_fill[g] = 1'b0;
      assign buf_push_idx[g*MSHR_W+:MSHR_W] = write_idx[g*MSHR_W+:MSHR_W];
      assign buf_push_data[g*DATA_W+:DATA_W] = tag_mcmd_data[g*DATA_W+:DATA_W];
      assign buf_push_strb[g*STRB_W+:STRB_W] = tag_mcmd_strb[g*STRB_W+:STRB_W];
    end
  endgenerate

  assign buf_push_valid[PUSH_MEM] = mrsp_go;
  assign buf_push_fill[PUSH_MEM] = 1'b1;
  assign buf_push_idx[PUSH_MEM*MSHR_W+:MSHR_W] = mrsp_idx;
  assign buf_push_data[PUSH_MEM*DATA_W+:DATA_W] = mrsp_data[DATA_W-1:0];
  assign buf_push_strb[PUSH_MEM*STRB_W+:STRB_W] = {STRB_W{1'b0}};
  assign buf_push_valid[PUSH_FWD] = fwd_go;
  assign buf_push_fill[PUSH_FWD] = 1'b1;
  assign buf_push_idx[PUSH_FWD*MSHR_W+:MSHR_W] = fwd_idx;
  assign buf_push_data[PUSH_FWD*DATA_W+:DATA_W] = fwd_data[DATA_W-1:0];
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
      .buf_alloc_idx(write_idx),
      .buf_done_valid(buf_done_valid),
      .buf_done_idx(buf_done_idx),
      .buf_done_line(buf_done_line),
      .buf_retire(mq_retire),
      .buf_rd_busy(buf_rd_busy),
      .buf_ans_ren(buf_ans_ren),
      .buf_ans_raddr(buf_ans_raddr),
      .buf_ans_rdata(buf_ans_rdata)
  );

  // target lists, read with the merged line
  fl_msh_tgt #(
      .BUILD(BUILD)
  ) u_tgt (
      .clk(clk),
      .tgt_wen(tgt_wen),
      .tgt_widx(write_idx),
      .tgt_wslot(tgt_wslot),
      .tgt_wdata(tgt_wdata),
      .tgt_ren(tgt_ren),
      .tgt_raddr(tgt_raddr),
      .tgt_rdata(tgt_rdata)
  );

  // answer engine
  fl_msh_ans #(
      .BUILD(BUILD)
  ) u_ans (
      .clk(clk),
      .rst_n(rst_n),
      .ent_ans_rdy_q(ent_ans_rdy_q),
      .view_noalloc(view_noalloc),
      .view_pf_alloc(view_pf_alloc),
      .view_addr(view_addr),
      .view_set(view_set),
      .view_way(view_way),
      .view_part(view_part),
      .view_cnt(view_cnt),
      .view_kind(view_kind),
      .view_resp(view_resp),
      .view_poison(view_poison),
      .buf_done_valid(buf_done_valid),
      .buf_done_idx(buf_done_idx),
      .buf_rd_busy(buf_rd_busy),
      .buf_ans_ren(buf_ans_ren),
      .buf_ans_raddr(buf_ans_raddr),
      .buf_ans_rdata(buf_ans_rdata),
      .buf_done_line(buf_done_line),
      .tgt_ren(tgt_ren),
      .tgt_raddr(tgt_raddr),
      .tgt_rdata(tgt_rdata),
      .ans_start(ans_start),
      .ans_pick(ans_pick),
      .ans_written(ans_written),
      .ans_finish(ans_finish),
      .ans_idx(ans_idx),
      .msh_fill_valid(msh_fill_valid),
      .dat_fill_ready(dat_fill_ready),
      .msh_fill_bank(msh_fill_bank),
      .msh_fill_row(msh_fill_row),
      .msh_fill_data(msh_fill_data),
      .msh_fill_poison(msh_fill_poison),
      .msh_rret_valid(msh_rret_valid),
      .axs_mret_ready(axs_mret_ready),
      .msh_rret_rob(msh_rret_rob),
      .msh_rret_data(msh_rret_data),
      .msh_rret_resp(msh_rret_resp),
      .msh_wdone_valid(msh_wdone_valid),
      .msh_wdone_wdb(msh_wdone_wdb),
      .msh_wdone_resp(msh_wdone_resp),
      .msh_fupd_valid(msh_fupd_valid),
      .tag_fupd_ready(tag_fupd_ready),
      .msh_fupd_set(msh_fupd_set),
      .msh_fupd_way(msh_fupd_way),
      .msh_fupd_addr(msh_fupd_addr),
      .msh_err_valid(msh_err_valid),
      .msh_err_code(msh_err_code),
      .msh_err_info(msh_err_info),
      .msh_rel_evt(msh_rel_evt),
      .msh_rel_pf(msh_rel_pf),
      .ans_part(ans_part),
      .ans_rel_hot(ans_rel_hot)
  );

endmodule
