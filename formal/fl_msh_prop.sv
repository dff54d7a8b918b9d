module fl_msh_prop #(
    parameter integer BUILD = 0
) (
    clk,
    rst_n,
    tag_mcmd_valid,
    tag_mcmd_op,
    tag_mcmd_addr,
    tag_mcmd_set,
    tag_mcmd_prefetch,
    tag_mcmd_tgt,
    tag_mcmd_rob,
    tag_mcmd_wdb,
    tag_mcmd_from_wbb,
    tag_mcmd_fire,
    tag_mcmd_idx,
    tag_mcmd_part,
    tag_s5_commit,
    tag_s5_leave,
    tag_s5_hold,
    tag_cand_valid,
    tag_cand_src,
    tag_cand_addr,
    tag_cand_part,
    tag_cand_mhit,
    tag_cand_midx,
    msh_ans_nak,
    msh_ans_idx,
    prom_q,
    prom_alloc_q,
    prom_write_q,
    mrsp_go,
    mrsp_idx,
    fwd_go,
    fwd_idx,
    mrsp_rx_count,
    mrsp_rx_head,
    mrsp_rx_tail,
    mrsp_rx_slot0,
    mrsp_rx_slot1,
    park_valid,
    park_idx0,
    park_idx1,
    park_overflow_w,
    ent_kind_q,
    ans_next_kind_q,
    ans_kind_q,
    ans_rret_q,
    ans_wdone_q,
    ans_cur,
    ans_next_tgt_q,
    ans_next_row_q,
    ans_next_hot_q,
    tgt_rdata0,
    tgt_rdata1,
    write_idx,
    tgt_wen,
    msh_mrd_valid,
    mem_mrd_ready,
    msh_mrd_idx,
    mem_mrsp_valid,
    msh_mrsp_ready,
    mem_mrsp_idx,
    wbb_fwd_valid,
    wbb_fwd_mshr,
    msh_rret_valid,
    axs_mret_ready,
    msh_rret_rob,
    msh_wdone_valid,
    msh_wdone_wdb,
    ans_finish,
    msh_free_cnt,
    ent_live_q,
    ent_addr_q,
    ans_idx_q,
    ent_filled_q,
    ent_ans_rdy_q,
    ent_cnt_q,
    ent_set_q,
    tgt_mem0,
    tgt_mem1,
    ans_act_q,
    ans_k_q,
    ans_cnt_q,
    ans_set_q,
    ans_tgt,
    ans_next_valid_q,
    ent_has_read_q,
    ans_next_idx_q,
    ans_next_cnt_q,
    ans_next_set_q,
    ent_rd_pend_q,
    mq_fill_q,
    mq_idx_q,
    mq_wr_ptr_q,
    mq_issue_ptr_q,
    mq_retire_ptr_q,
    mq_w_valid_q
);
  `include "fl_params.vh"
  `include "fl_defs.vh"

  localparam integer TIDX_W = (ROB_W > WDB_W) ? ROB_W : WDB_W;
  localparam integer TGT_ENT_W = TIDX_W + 1;
  localparam integer TLIST_W = TARGETS * TGT_ENT_W;
  localparam integer ROWS = 1 << MSHR_W;
  localparam integer MQ_DEPTH = 4;
  localparam integer MQ_CNT_W = 3;

  input logic clk;
  input logic rst_n;
  input logic [PIPES-1:0] tag_mcmd_valid;
  input logic [PIPES*MCMD_W-1:0] tag_mcmd_op;
  input logic [PIPES*LA_W-1:0] tag_mcmd_addr;
  input logic [PIPES*SET_W-1:0] tag_mcmd_set;
  input logic [PIPES-1:0] tag_mcmd_prefetch;
  input logic [PIPES*TGT_KIND_W-1:0] tag_mcmd_tgt;
  input logic [PIPES*ROB_W-1:0] tag_mcmd_rob;
  input logic [PIPES*WDB_W-1:0] tag_mcmd_wdb;
  input logic [PIPES-1:0] tag_mcmd_from_wbb;
  input logic [PIPES*MSHR_W-1:0] tag_mcmd_idx;
  input logic [PIPES*PART_W-1:0] tag_mcmd_part;
  input logic [PIPES-1:0] tag_s5_commit;
  input logic [PIPES-1:0] tag_s5_leave;
  input logic [PIPES-1:0] tag_s5_hold;
  input logic [PIPES-1:0] tag_cand_valid;
  input logic [PIPES*MSRC_W-1:0] tag_cand_src;
  input logic [PIPES*LA_W-1:0] tag_cand_addr;
  input logic [PIPES*PART_W-1:0] tag_cand_part;
  input logic [PIPES-1:0] tag_cand_mhit;
  input logic [PIPES*MSHR_W-1:0] tag_cand_midx;
  input logic [PIPES*NAK_W-1:0] msh_ans_nak;
  input logic [PIPES*MSHR_W-1:0] msh_ans_idx;
  input logic [PIPES-1:0] prom_q;
  input logic [PIPES-1:0] prom_alloc_q;
  input logic [PIPES-1:0] prom_write_q;
  input logic mrsp_go;
  input logic [MSHR_W-1:0] mrsp_idx;
  input logic fwd_go;
  input logic [MSHR_W-1:0] fwd_idx;
  input logic [1:0] mrsp_rx_count;
  input logic mrsp_rx_head;
  input logic mrsp_rx_tail;
  input logic [MSHR_W-1:0] mrsp_rx_slot0;
  input logic [MSHR_W-1:0] mrsp_rx_slot1;
  input logic [1:0] park_valid;
  input logic [MSHR_W-1:0] park_idx0;
  input logic [MSHR_W-1:0] park_idx1;
  input logic park_overflow_w;
  input logic [TARGETS-1:0] ent_kind_q[MSHRS];
  input logic [TARGETS-1:0] ans_next_kind_q;
  input logic [TARGETS-1:0] ans_kind_q;
  input logic ans_rret_q;
  input logic ans_wdone_q;
  input logic [TIDX_W-1:0] ans_cur;
  input logic [TLIST_W-1:0] ans_next_tgt_q;
  input logic ans_next_row_q;
  input logic [MSHRS-1:0] ans_next_hot_q;
  input logic [TLIST_W-1:0] tgt_rdata0;
  input logic [TLIST_W-1:0] tgt_rdata1;
  input logic [PIPES-1:0] tag_mcmd_fire;
  input logic [PIPES*MSHR_W-1:0] write_idx;
  input logic [PIPES-1:0] tgt_wen;
  input logic msh_mrd_valid;
  input logic mem_mrd_ready;
  input logic [MSHR_W-1:0] msh_mrd_idx;
  input logic mem_mrsp_valid;
  input logic msh_mrsp_ready;
  input logic [MSHR_W-1:0] mem_mrsp_idx;
  input logic wbb_fwd_valid;
  input logic [MSHR_W-1:0] wbb_fwd_mshr;
  input logic msh_rret_valid;
  input logic axs_mret_ready;
  input logic [ROB_W-1:0] msh_rret_rob;
  input logic msh_wdone_valid;
  input logic [WDB_W-1:0] msh_wdone_wdb;
  input logic ans_finish;
  input logic [MSHR_CNT_W-1:0] msh_free_cnt;
  input logic [MSHRS-1:0] ent_live_q;
  input logic [LA_W-1:0] ent_addr_q[MSHRS];
  input logic [MSHR_W-1:0] ans_idx_q;
  input logic [MSHRS-1:0] ent_filled_q;
  input logic [MSHRS-1:0] ent_ans_rdy_q;
  input logic [TGT_W:0] ent_cnt_q[MSHRS];
  input logic [SET_W-1:0] ent_set_q[MSHRS];
  input logic [TLIST_W-1:0] tgt_mem0[ROWS];
  input logic [TLIST_W-1:0] tgt_mem1[ROWS];
  input logic ans_act_q;
  input logic [TGT_W:0] ans_k_q;
  input logic [TGT_W:0] ans_cnt_q;
  input logic [SET_W-1:0] ans_set_q;
  input logic [TLIST_W-1:0] ans_tgt;
  input logic ans_next_valid_q;
  input logic [MSHRS-1:0] ent_has_read_q;
  input logic [MSHR_W-1:0] ans_next_idx_q;
  input logic [TGT_W:0] ans_next_cnt_q;
  input logic [SET_W-1:0] ans_next_set_q;
  input logic [MSHRS-1:0] ent_rd_pend_q;
  input logic [MQ_DEPTH-1:0] mq_fill_q;
  input logic [MSHR_W-1:0] mq_idx_q[MQ_DEPTH];
  input logic [MQ_CNT_W-1:0] mq_wr_ptr_q;
  input logic [MQ_CNT_W-1:0] mq_issue_ptr_q;
  input logic [MQ_CNT_W-1:0] mq_retire_ptr_q;
  input logic mq_w_valid_q;

  logic [PIPES-1:0] go;
  logic [PIPES-1:0] go_alloc;
  logic [PIPES-1:0] add_read;
  logic [PIPES-1:0] add_write;
  logic [PIPES-1:0] line_held;
  logic [PIPES*SET_W-1:0] line_set;

  for (genvar p = 0; p < PIPES; p++) begin : g_pipe
    wire [TGT_KIND_W-1:0] tgt = tag_mcmd_tgt[p*TGT_KIND_W+:TGT_KIND_W];
    assign go[p] = tag_mcmd_valid[p] && tag_mcmd_fire[p];
    assign go_alloc[p] = go[p] && tag_mcmd_op[p*MCMD_W+:MCMD_W] == MCMD_ALLOC;
    assign add_read[p] = go[p] && tgt == TGT_READ;
    assign add_write[p] = go[p] && tgt == TGT_WRITE;

    fl_set_hash #(
        .BUILD(BUILD)
    ) u_hash (
        .line_addr(tag_mcmd_addr[p*LA_W+:LA_W]),
        .set(line_set[p*SET_W+:SET_W])
    );
  end

  always_comb begin
    for (int p = 0; p < PIPES; p++) begin
      line_held[p] = 1'b0;
      for (int e = 0; e < MSHRS; e++) begin
        if (ent_live_q[e] && ent_addr_q[e] == tag_mcmd_addr[p*LA_W+:LA_W]) line_held[p] = 1'b1;
      end
    end
  end

  // targets owed an answer, and the mshr that holds each
  logic [ROBS-1:0] rd_owed_q;
  logic [WDBS-1:0] wr_owed_q;
  logic [MSHR_W-1:0] rd_mshr_q[ROBS];
  logic [MSHR_W-1:0] wr_mshr_q[WDBS];
  logic [TGT_W-1:0] rd_slot_q[ROBS];
  logic [TGT_W-1:0] wr_slot_q[WDBS];
  logic [PIPES*TGT_W-1:0] add_slot;

  always_comb begin
    for (int p = 0; p < PIPES; p++) begin
      add_slot[p*TGT_W+:TGT_W] = (tag_mcmd_op[p*MCMD_W+:MCMD_W] == MCMD_ALLOC) ? '0 :
          ent_cnt_q[write_idx[p*MSHR_W+:MSHR_W]][TGT_W-1:0];
    end
  end
  logic rd_answer;
  logic wr_answer;

  assign rd_answer = msh_rret_valid && axs_mret_ready;
  assign wr_answer = msh_wdone_valid;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rd_owed_q <= '0;
      wr_owed_q <= '0;
      for (int r = 0; r < ROBS; r++) rd_mshr_q[r] <= '0;
      for (int w = 0; w < WDBS; w++) wr_mshr_q[w] <= '0;
      for (int r = 0; r < ROBS; r++) rd_slot_q[r] <= '0;
      for (int w = 0; w < WDBS; w++) wr_slot_q[w] <= '0;
    end else begin
      if (rd_answer) rd_owed_q[msh_rret_rob] <= 1'b0;
      if (wr_answer) wr_owed_q[msh_wdone_wdb] <= 1'b0;
      for (int p = 0; p < PIPES; p++) begin
        if (add_read[p]) begin
          rd_owed_q[tag_mcmd_rob[p*ROB_W+:ROB_W]] <= 1'b1;
          rd_mshr_q[tag_mcmd_rob[p*ROB_W+:ROB_W]] <= write_idx[p*MSHR_W+:MSHR_W];
          rd_slot_q[tag_mcmd_rob[p*ROB_W+:ROB_W]] <= add_slot[p*TGT_W+:TGT_W];
        end
        if (add_write[p]) begin
          wr_owed_q[tag_mcmd_wdb[p*WDB_W+:WDB_W]] <= 1'b1;
          wr_mshr_q[tag_mcmd_wdb[p*WDB_W+:WDB_W]] <= write_idx[p*MSHR_W+:MSHR_W];
          wr_slot_q[tag_mcmd_wdb[p*WDB_W+:WDB_W]] <= add_slot[p*TGT_W+:TGT_W];
        end
      end
    end
  end

  // memory reads accepted and not answered, forwards owed by the write-back buffer
  logic [MSHRS-1:0] mem_owed_q;
  logic [MSHRS-1:0] fwd_owed_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      mem_owed_q <= '0;
      fwd_owed_q <= '0;
    end else begin
      if (mem_mrsp_valid && msh_mrsp_ready) mem_owed_q[mem_mrsp_idx] <= 1'b0;
      if (msh_mrd_valid && mem_mrd_ready) mem_owed_q[msh_mrd_idx] <= 1'b1;
      if (wbb_fwd_valid) fwd_owed_q[wbb_fwd_mshr] <= 1'b0;
      for (int p = 0; p < PIPES; p++) begin
        if (go_alloc[p] && tag_mcmd_from_wbb[p]) fwd_owed_q[write_idx[p*MSHR_W+:MSHR_W]] <= 1'b1;
      end
    end
  end

  // stage 5 as the candidates load it, kept for the promise invariant
  logic [PIPES-1:0] s5_valid_q;
  logic [PIPES*LA_W-1:0] s5_addr_q;
  logic [PIPES*PART_W-1:0] s5_part_q;
  logic [PIPES-1:0] s5_merge_q;
  logic [PIPES*MSHR_W-1:0] s5_idx_q;
  logic [PIPES-1:0] s5_pf_q;
  logic [PIPES-1:0] s5_write_q;
  logic [PIPES-1:0] s5_cmd_q;
  logic [PIPES*TGT_KIND_W-1:0] s5_tgt_q;
  logic [PIPES*ROB_W-1:0] s5_rob_q;
  logic [PIPES*WDB_W-1:0] s5_wdb_q;
  logic [PIPES*SET_W-1:0] s5_set_q;
  logic [PIPES-1:0] s5_wbb_q;
  logic [PIPES-1:0] s5_hold_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      s5_valid_q <= '0;
      s5_hold_q <= '0;
    end else begin
      s5_hold_q <= tag_s5_hold;
      for (int p = 0; p < PIPES; p++) begin
        if (!tag_s5_hold[p]) begin
          s5_valid_q[p] <= tag_cand_valid[p];
          s5_addr_q[p*LA_W+:LA_W] <= tag_cand_addr[p*LA_W+:LA_W];
          s5_part_q[p*PART_W+:PART_W] <= tag_cand_part[p*PART_W+:PART_W];
          s5_merge_q[p] <= tag_cand_mhit[p];
          s5_idx_q[p*MSHR_W+:MSHR_W] <= tag_cand_midx[p*MSHR_W+:MSHR_W];
          s5_pf_q[p] <= tag_cand_src[p*MSRC_W+:MSRC_W] == MSRC_PREFETCH;
          s5_write_q[p] <= tag_cand_src[p*MSRC_W+:MSRC_W] == MSRC_WRITE;
        end
        s5_cmd_q[p] <= tag_mcmd_valid[p];
        s5_tgt_q[p*TGT_KIND_W+:TGT_KIND_W] <= tag_mcmd_tgt[p*TGT_KIND_W+:TGT_KIND_W];
        s5_rob_q[p*ROB_W+:ROB_W] <= tag_mcmd_rob[p*ROB_W+:ROB_W];
        s5_wdb_q[p*WDB_W+:WDB_W] <= tag_mcmd_wdb[p*WDB_W+:WDB_W];
        s5_set_q[p*SET_W+:SET_W] <= tag_mcmd_set[p*SET_W+:SET_W];
        s5_wbb_q[p] <= tag_mcmd_from_wbb[p];
      end
    end
  end

`ifdef FORMAL
  // reset in the first cycle only
  logic init_q = 1'b1;
  always_ff @(posedge clk) init_q <= 1'b0;
  m_reset :
  assume property (@(posedge clk) disable iff (1'b0) rst_n == !init_q);

  for (genvar p = 0; p < PIPES; p++) begin : g_env
    wire [TGT_KIND_W-1:0] tgt = tag_mcmd_tgt[p*TGT_KIND_W+:TGT_KIND_W];
    // the pipe fires only a command every owner accepted
    m_fire_valid :
    assume property (@(posedge clk) !tag_mcmd_fire[p] || tag_mcmd_valid[p]);
    // a command names a line of the pipe's own sets and its set
    m_pipe_set :
    assume property (@(posedge clk) !tag_mcmd_valid[p] ||
        (line_set[p*SET_W+:SET_W] == tag_mcmd_set[p*SET_W+:SET_W] && line_set[p*SET_W] == p[0]));
    // target kinds: a prefetch has none, a merge brings one, the fill of a forward is not a prefetch
    m_op :
    assume property (@(posedge clk) !tag_mcmd_valid[p] || tag_mcmd_op[p*MCMD_W+:MCMD_W] <= MCMD_MERGE);
    m_tgt_kind :
    assume property (@(posedge clk) !tag_mcmd_valid[p] || (tgt != 2'd3 &&
        (tag_mcmd_prefetch[p] ? (tgt == TGT_NONE && !tag_mcmd_from_wbb[p] &&
                                 tag_mcmd_op[p*MCMD_W+:MCMD_W] == MCMD_ALLOC) :
                                (tgt != TGT_NONE))));
    m_from_wbb_alloc :
    assume property (@(posedge clk) !tag_mcmd_valid[p] || !tag_mcmd_from_wbb[p] ||
        tag_mcmd_op[p*MCMD_W+:MCMD_W] == MCMD_ALLOC);
    // an allocation is made only after the pipe's own lookup found no mshr of the line
    m_alloc_new :
    assume property (@(posedge clk) !go_alloc[p] || !line_held[p]);
    // the slave reuses a reorder or write-data index only after its answer
    m_rob_free :
    assume property (@(posedge clk) !add_read[p] || !rd_owed_q[tag_mcmd_rob[p*ROB_W+:ROB_W]]);
    m_wdb_free :
    assume property (@(posedge clk) !add_write[p] || !wr_owed_q[tag_mcmd_wdb[p*WDB_W+:WDB_W]]);
  end
  // Stage 5 as fl_tag keeps it: the next candidate loads it unless it holds, its command fields
  // come from the candidate and stay while it holds, exactly one status is raised while it is
  // valid, and a fire is a commit of a command whose registered answer is a promise.
  for (genvar p = 0; p < PIPES; p++) begin : g_stage
    wire [TGT_KIND_W-1:0] tgt = tag_mcmd_tgt[p*TGT_KIND_W+:TGT_KIND_W];
    m_status :
    assume property (@(posedge clk) disable iff (!rst_n)
        (tag_s5_commit[p] + tag_s5_leave[p] + tag_s5_hold[p]) == {1'b0, s5_valid_q[p]});
    m_fire :
    assume property (@(posedge clk) tag_mcmd_fire[p] == (tag_s5_commit[p] && tag_mcmd_valid[p]));
    m_fire_promised :
    assume property (@(posedge clk) disable iff (!rst_n) !tag_mcmd_fire[p] ||
        msh_ans_nak[p*NAK_W+:NAK_W] == NAK_NONE);
    m_cmd_empty :
    assume property (@(posedge clk) disable iff (!rst_n) !tag_mcmd_valid[p] || s5_valid_q[p]);
    m_cmd_fields :
    assume property (@(posedge clk) disable iff (!rst_n) !tag_mcmd_valid[p] ||
        (tag_mcmd_addr[p*LA_W+:LA_W] == s5_addr_q[p*LA_W+:LA_W] &&
         tag_mcmd_part[p*PART_W+:PART_W] == s5_part_q[p*PART_W+:PART_W] &&
         (tag_mcmd_op[p*MCMD_W+:MCMD_W] == MCMD_MERGE) == s5_merge_q[p] &&
         tag_mcmd_idx[p*MSHR_W+:MSHR_W] == s5_idx_q[p*MSHR_W+:MSHR_W] &&
         tag_mcmd_prefetch[p] == s5_pf_q[p] && (tgt == TGT_WRITE) == s5_write_q[p]));
    // a held command does not change
    m_cmd_hold :
    assume property (@(posedge clk) disable iff (!rst_n) !s5_hold_q[p] ||
        (tag_mcmd_valid[p] == s5_cmd_q[p] && tgt == s5_tgt_q[p*TGT_KIND_W+:TGT_KIND_W] &&
         tag_mcmd_rob[p*ROB_W+:ROB_W] == s5_rob_q[p*ROB_W+:ROB_W] &&
         tag_mcmd_wdb[p*WDB_W+:WDB_W] == s5_wdb_q[p*WDB_W+:WDB_W] &&
         tag_mcmd_set[p*SET_W+:SET_W] == s5_set_q[p*SET_W+:SET_W] &&
         tag_mcmd_from_wbb[p] == s5_wbb_q[p]));
    // the next candidate names a line of the pipe and never the line held in stage 5
    wire [SET_W-1:0] cand_set;

    fl_set_hash #(
        .BUILD(BUILD)
    ) u_cand_hash (
        .line_addr(tag_cand_addr[p*LA_W+:LA_W]),
        .set(cand_set)
    );

    // the stage-5 request is the candidate it loaded, so its line is of the pipe as well
    wire [SET_W-1:0] s5_set;

    fl_set_hash #(
        .BUILD(BUILD)
    ) u_s5_hash (
        .line_addr(s5_addr_q[p*LA_W+:LA_W]),
        .set(s5_set)
    );

    p_stage_line :
    assert property (@(posedge clk) disable iff (!rst_n) !s5_valid_q[p] || s5_set[0] == p[0]);

    m_cand_line :
    assume property (@(posedge clk) disable iff (!rst_n) !tag_cand_valid[p] ||
        (cand_set[0] == p[0] && !(s5_valid_q[p] && s5_addr_q[p*LA_W+:LA_W] == tag_cand_addr[p*LA_W+:LA_W])));
  end

  m_rob_pair :
  assume property (@(posedge clk) !(&add_read) || tag_mcmd_rob[0+:ROB_W] != tag_mcmd_rob[ROB_W+:ROB_W]);
  m_wdb_pair :
  assume property (@(posedge clk) !(&add_write) || tag_mcmd_wdb[0+:WDB_W] != tag_mcmd_wdb[WDB_W+:WDB_W]);

  // memory answers only reads it accepted, the buffer forwards only to mshrs that took an entry
  m_mem_answer :
  assume property (@(posedge clk) !mem_mrsp_valid || mem_owed_q[mem_mrsp_idx]);
  m_fwd_answer :
  assume property (@(posedge clk) !wbb_fwd_valid || fwd_owed_q[wbb_fwd_mshr]);
`endif

  logic two_per_line;
  logic rd_lost;
  logic wr_lost;

  always_comb begin
    two_per_line = 1'b0;
    for (int i = 0; i < MSHRS; i++) begin
      for (int j = i + 1; j < MSHRS; j++) begin
        if (ent_live_q[i] && ent_live_q[j] && ent_addr_q[i] == ent_addr_q[j]) two_per_line = 1'b1;
      end
    end
    rd_lost = 1'b0;
    for (int r = 0; r < ROBS; r++) begin
      if (ans_finish && rd_owed_q[r] && rd_mshr_q[r] == ans_idx_q &&
          !(rd_answer && msh_rret_rob == r[ROB_W-1:0]))
        rd_lost = 1'b1;
    end
    wr_lost = 1'b0;
    for (int w = 0; w < WDBS; w++) begin
      if (ans_finish && wr_owed_q[w] && wr_mshr_q[w] == ans_idx_q &&
          !(wr_answer && msh_wdone_wdb == w[WDB_W-1:0]))
        wr_lost = 1'b1;
    end
  end

  // one-expression forms, proved; the answer group is a proof of its own
`ifndef FL_ANSWERS
  p_one_per_line :
  assert property (@(posedge clk) disable iff (!rst_n) !two_per_line);
`endif
`ifndef FL_LINES
  p_read_answer_owed :
  assert property (@(posedge clk) disable iff (!rst_n) !rd_answer || rd_owed_q[msh_rret_rob]);
  p_write_answer_owed :
  assert property (@(posedge clk) disable iff (!rst_n) !wr_answer || wr_owed_q[msh_wdone_wdb]);
  p_read_not_lost :
  assert property (@(posedge clk) disable iff (!rst_n) !rd_lost);
  p_write_not_lost :
  assert property (@(posedge clk) disable iff (!rst_n) !wr_lost);
`endif
  // a list row is never written once its entry is ready to answer, so the row read at answer
  // start is the whole list
  logic tgt_write_late;

  always_comb begin
    tgt_write_late = 1'b0;
    for (int p = 0; p < PIPES; p++) begin
      if (tgt_wen[p] && (ent_ans_rdy_q[write_idx[p*MSHR_W+:MSHR_W]] ||
                         (ans_act_q && ans_idx_q == write_idx[p*MSHR_W+:MSHR_W])))
        tgt_write_late = 1'b1;
    end
  end

  p_target_write_early :
  assert property (@(posedge clk) disable iff (!rst_n) !tgt_write_late);
  p_engine_live :
  assert property (@(posedge clk) disable iff (!rst_n) !ans_act_q ||
      (ent_live_q[ans_idx_q] && ent_filled_q[ans_idx_q] && !ent_ans_rdy_q[ans_idx_q]));
  // the entry picked ahead is ready, not the one being answered, and its copied fields are current
  p_next_entry :
  assert property (@(posedge clk) disable iff (!rst_n) !ans_next_valid_q ||
      (ent_ans_rdy_q[ans_next_idx_q] && !(ans_act_q && ans_idx_q == ans_next_idx_q) &&
       ans_next_cnt_q == ent_cnt_q[ans_next_idx_q] && ans_next_set_q == ent_set_q[ans_next_idx_q] &&
       ans_next_hot_q == MSHRS'(1) << ans_next_idx_q));
  // a merge promise names a live entry of its line that is not filled, with a free target slot and
  // no read ahead of a write; an allocation promise names a free entry, never one of the other pipe
  logic prom_ok;

  always_comb begin
    prom_ok = !(prom_q[0] && prom_q[1] && msh_ans_idx[0+:MSHR_W] == msh_ans_idx[MSHR_W+:MSHR_W]);
    for (int p = 0; p < PIPES; p++) begin
      logic [MSHR_W-1:0] idx;
      idx = msh_ans_idx[p*MSHR_W+:MSHR_W];
      if (prom_q[p] != (msh_ans_nak[p*NAK_W+:NAK_W] == NAK_NONE)) prom_ok = 1'b0;
      if (prom_q[p] && !s5_valid_q[p]) prom_ok = 1'b0;
      if (prom_q[p] && !(idx < MSHRS)) prom_ok = 1'b0;
      if (prom_q[p] && prom_write_q[p] != s5_write_q[p]) prom_ok = 1'b0;
      if (prom_q[p] && prom_alloc_q[p] && (ent_live_q[idx] || s5_merge_q[p])) prom_ok = 1'b0;
      if (prom_q[p] && !prom_alloc_q[p] &&
          !(s5_merge_q[p] && idx == s5_idx_q[p*MSHR_W+:MSHR_W] && ent_live_q[idx] &&
            ent_addr_q[idx] == s5_addr_q[p*LA_W+:LA_W] && !ent_filled_q[idx] && ent_cnt_q[idx] != TARGETS &&
            !(s5_write_q[p] && ent_has_read_q[idx])))
        prom_ok = 1'b0;
    end
  end

  p_promises :
  assert property (@(posedge clk) disable iff (!rst_n) prom_ok);
  p_free_count :
  assert property (@(posedge clk) disable iff (!rst_n) msh_free_cnt == MSHRS - $countones(ent_live_q));

  // each entry's list is the row of its own pipe's ram, the pipe of the set of its line
  logic [TLIST_W-1:0] ent_tgt_q[MSHRS];
  logic [MSHRS*SET_W-1:0] ent_line_set;

  for (genvar m = 0; m < MSHRS; m++) begin : g_ent_set
    fl_set_hash #(
        .BUILD(BUILD)
    ) u_hash (
        .line_addr(ent_addr_q[m]),
        .set(ent_line_set[m*SET_W+:SET_W])
    );
  end

  always_comb begin
    for (int m = 0; m < MSHRS; m++) ent_tgt_q[m] = ent_set_q[m][0] ? tgt_mem1[m] : tgt_mem0[m];
  end

  // every owed target sits in its mshr's list and every listed target not yet answered is owed,
  // which makes the proof inductive
  logic list_ok;
  logic [TLIST_W-1:0] next_row;

  always_comb begin
    list_ok = !ans_act_q || (ent_live_q[ans_idx_q] && ent_filled_q[ans_idx_q] && !ent_ans_rdy_q[ans_idx_q] &&
                             ans_cnt_q == ent_cnt_q[ans_idx_q] && ans_k_q <= ans_cnt_q &&
                             ans_set_q == ent_set_q[ans_idx_q]);
    for (int k = 0; k < TARGETS; k++) begin
      if (ans_act_q && k < ans_cnt_q && ans_tgt[k*TGT_ENT_W+:TGT_ENT_W] !=
          ent_tgt_q[ans_idx_q][k*TGT_ENT_W+:TGT_ENT_W])
        list_ok = 1'b0;
    end
    // the target kinds kept beside the lists, and the answer valids that follow them
    if (ans_act_q && ans_k_q < ans_cnt_q && ans_cur != ans_tgt[ans_k_q[TGT_W-1:0]*TGT_ENT_W+:TIDX_W])
      list_ok = 1'b0;
    // the next entry's row, in the list ram's read register in the cycle after the pick and kept
    // from then on
    next_row = ans_next_row_q ? (ans_next_set_q[0] ? tgt_rdata1 : tgt_rdata0) : ans_next_tgt_q;
    for (int k = 0; k < TARGETS; k++) begin
      if (ans_next_valid_q && k < ans_next_cnt_q &&
          next_row[k*TGT_ENT_W+:TGT_ENT_W] != ent_tgt_q[ans_next_idx_q][k*TGT_ENT_W+:TGT_ENT_W])
        list_ok = 1'b0;
    end
    if (ans_rret_q != (ans_act_q && ans_k_q != ans_cnt_q && !ans_kind_q[ans_k_q[TGT_W-1:0]])) list_ok = 1'b0;
    if (ans_wdone_q != (ans_act_q && ans_k_q != ans_cnt_q && ans_kind_q[ans_k_q[TGT_W-1:0]])) list_ok = 1'b0;
    for (int k = 0; k < TARGETS; k++) begin
      if (ans_act_q && k < ans_cnt_q && ans_kind_q[k] != ans_tgt[k*TGT_ENT_W+TIDX_W]) list_ok = 1'b0;
      if (ans_next_valid_q && k < ans_next_cnt_q && ans_next_kind_q[k] != ent_kind_q[ans_next_idx_q][k])
        list_ok = 1'b0;
    end
    for (int m = 0; m < MSHRS; m++) begin
      for (int k = 0; k < TARGETS; k++) begin
        if (ent_live_q[m] && k < ent_cnt_q[m] && ent_kind_q[m][k] != ent_tgt_q[m][k*TGT_ENT_W+TIDX_W])
          list_ok = 1'b0;
      end
    end
    for (int m = 0; m < MSHRS; m++) begin
      if (ent_live_q[m] && ent_cnt_q[m] > TARGETS) list_ok = 1'b0;
`ifdef FORMAL
      // the unit testbench takes a line's set from its low bits rather than from the hash
      if (ent_live_q[m] && ent_set_q[m] != ent_line_set[m*SET_W+:SET_W]) list_ok = 1'b0;
`endif
      if (ent_ans_rdy_q[m] && !(ent_live_q[m] && ent_filled_q[m])) list_ok = 1'b0;
    end
    for (int r = 0; r < ROBS; r++) begin
      if (rd_owed_q[r] && !(ent_live_q[rd_mshr_q[r]] && {1'b0, rd_slot_q[r]} < ent_cnt_q[rd_mshr_q[r]] &&
          ent_tgt_q[rd_mshr_q[r]][rd_slot_q[r]*TGT_ENT_W+:TGT_ENT_W] == {1'b0, TIDX_W'(r)} &&
          !(ans_act_q && ans_idx_q == rd_mshr_q[r] && {1'b0, rd_slot_q[r]} < ans_k_q)))
        list_ok = 1'b0;
    end
    for (int w = 0; w < WDBS; w++) begin
      if (wr_owed_q[w] && !(ent_live_q[wr_mshr_q[w]] && {1'b0, wr_slot_q[w]} < ent_cnt_q[wr_mshr_q[w]] &&
          ent_tgt_q[wr_mshr_q[w]][wr_slot_q[w]*TGT_ENT_W+:TGT_ENT_W] == {1'b1, TIDX_W'(w)} &&
          !(ans_act_q && ans_idx_q == wr_mshr_q[w] && {1'b0, wr_slot_q[w]} < ans_k_q)))
        list_ok = 1'b0;
    end
    for (int m = 0; m < MSHRS; m++) begin
      for (int k = 0; k < TARGETS; k++) begin
        logic [TGT_ENT_W-1:0] entry;
        entry = ent_tgt_q[m][k*TGT_ENT_W+:TGT_ENT_W];
        if (ent_live_q[m] && k < ent_cnt_q[m] && !(ans_act_q && ans_idx_q == m && k < ans_k_q)) begin
          if (!entry[TIDX_W] && !(rd_owed_q[entry[ROB_W-1:0]] && rd_mshr_q[entry[ROB_W-1:0]] == m &&
                                  rd_slot_q[entry[ROB_W-1:0]] == k))
            list_ok = 1'b0;
          if (entry[TIDX_W] && !(wr_owed_q[entry[WDB_W-1:0]] && wr_mshr_q[entry[WDB_W-1:0]] == m &&
                                 wr_slot_q[entry[WDB_W-1:0]] == k))
            list_ok = 1'b0;
        end
      end
    end
  end

  // fills wait in the merge queue once per mshr, memory reads are outstanding once
  logic fill_ok;
  logic [MQ_CNT_W-1:0] mq_used;
  logic [MSHRS-1:0] fill_queued;

  always_comb begin
    mq_used = mq_wr_ptr_q - mq_retire_ptr_q;
    // the promised writes keep their queue slots, and a forward finds room once the entry retiring
    // now has gone
    fill_ok = mq_used + (prom_q[0] && prom_write_q[0]) + (prom_q[1] && prom_write_q[1]) <=
        MQ_DEPTH - 1 + mq_w_valid_q && (mq_issue_ptr_q - mq_retire_ptr_q) == {2'b00, mq_w_valid_q} &&
        (mq_issue_ptr_q - mq_retire_ptr_q) <= mq_used &&
        (!msh_mrd_valid || (ent_rd_pend_q[msh_mrd_idx] && ent_live_q[msh_mrd_idx]));
    fill_queued = '0;
    for (int k = 0; k < MQ_DEPTH; k++) begin
      logic [MQ_CNT_W-1:0] pos;
      logic [MSHR_W-1:0] idx;
      pos = mq_retire_ptr_q + k[MQ_CNT_W-1:0];
      idx = mq_idx_q[pos[1:0]];
      if (k < mq_used && mq_fill_q[pos[1:0]]) begin
        if (fill_queued[idx] || !ent_live_q[idx] || !ent_filled_q[idx] || ent_ans_rdy_q[idx] ||
            (ans_act_q && ans_idx_q == idx))
          fill_ok = 1'b0;
        fill_queued[idx] = 1'b1;
      end
    end
    for (int m = 0; m < MSHRS; m++) begin
      if (ent_rd_pend_q[m] && !(ent_live_q[m] && !ent_filled_q[m] && !mem_owed_q[m] && !fwd_owed_q[m]))
        fill_ok = 1'b0;
      if ((mem_owed_q[m] || fwd_owed_q[m]) && !(ent_live_q[m] && !ent_filled_q[m]))
        fill_ok = 1'b0;
      if (mem_owed_q[m] && fwd_owed_q[m]) fill_ok = 1'b0;
      if (ent_filled_q[m] && ent_live_q[m] && ent_ans_rdy_q[m] && (ans_act_q && ans_idx_q == m)) fill_ok = 1'b0;
    end
  end

  // fills waiting in the receive buffers: each for a live entry not yet filled, owed no more, and
  // once only over the buffers and the merge queue
  logic rx_ok;
  logic [MSHRS-1:0] rx_held;

  always_comb begin
    rx_ok = 1'b1;
    rx_held = fill_queued;
    for (int k = 0; k < 4; k++) begin
      logic [MSHR_W-1:0] idx;
      logic valid;
      case (k)
        0: begin
          valid = mrsp_rx_count >= 2'd1;
          idx = mrsp_rx_head ? mrsp_rx_slot1 : mrsp_rx_slot0;
        end
        1: begin
          valid = mrsp_rx_count == 2'd2;
          idx = mrsp_rx_head ? mrsp_rx_slot0 : mrsp_rx_slot1;
        end
        2: begin
          valid = park_valid[0];
          idx = park_idx0;
        end
        default: begin
          valid = park_valid[1];
          idx = park_idx1;
        end
      endcase
      if (valid) begin
        if (!(idx < MSHRS) || rx_held[idx] || !ent_live_q[idx] || ent_filled_q[idx] || ent_rd_pend_q[idx] ||
            mem_owed_q[idx] || fwd_owed_q[idx])
          rx_ok = 1'b0;
        rx_held[idx] = 1'b1;
      end
    end
    if (mrsp_rx_count == 2'd3 || mrsp_rx_tail != (mrsp_rx_head ^ mrsp_rx_count[0])) rx_ok = 1'b0;
  end

  p_fill_queue :
  assert property (@(posedge clk) disable iff (!rst_n) fill_ok);
  p_fill_buffers :
  assert property (@(posedge clk) disable iff (!rst_n) rx_ok);
  p_park_room :
  assert property (@(posedge clk) disable iff (!rst_n) !park_overflow_w);
  p_ready_live :
  assert property (@(posedge clk) disable iff (!rst_n) (ent_ans_rdy_q & ~(ent_live_q & ent_filled_q)) == '0);
`ifndef FL_LINES
  p_target_lists :
  assert property (@(posedge clk) disable iff (!rst_n) list_ok);
`endif

`ifndef FORMAL
  // concurrent forms for simulation
  s_read_once :
  assert property (@(posedge clk) disable iff (!rst_n)
      rd_answer |-> rd_owed_q[msh_rret_rob] ##1 !(rd_answer && msh_rret_rob == $past(msh_rret_rob)) ||
      rd_owed_q[msh_rret_rob]);
  s_write_once :
  assert property (@(posedge clk) disable iff (!rst_n) wr_answer |-> wr_owed_q[msh_wdone_wdb]);
  s_release_answered :
  assert property (@(posedge clk) disable iff (!rst_n) ans_finish |-> !rd_lost && !wr_lost);
  for (genvar p = 0; p < PIPES; p++) begin : g_sva
    s_alloc_new_line :
    assert property (@(posedge clk) disable iff (!rst_n) go_alloc[p] |-> !line_held[p]);
  end
`endif

endmodule

bind fl_msh fl_msh_prop #(
    .BUILD(BUILD)
) u_fl_msh_prop (
    .clk(clk),
    .rst_n(rst_n),
    .tag_mcmd_valid(tag_mcmd_valid),
    .tag_mcmd_op(tag_mcmd_op),
    .tag_mcmd_addr(tag_mcmd_addr),
    .tag_mcmd_set(tag_mcmd_set),
    .tag_mcmd_prefetch(tag_mcmd_prefetch),
    .tag_mcmd_tgt(tag_mcmd_tgt),
    .tag_mcmd_idx(tag_mcmd_idx),
    .tag_mcmd_part(tag_mcmd_part),
    .tag_s5_commit(tag_s5_commit),
    .tag_s5_leave(tag_s5_leave),
    .tag_s5_hold(tag_s5_hold),
    .tag_cand_valid(tag_cand_valid),
    .tag_cand_src(tag_cand_src),
    .tag_cand_addr(tag_cand_addr),
    .tag_cand_part(tag_cand_part),
    .tag_cand_mhit(tag_cand_mhit),
    .tag_cand_midx(tag_cand_midx),
    .msh_ans_nak(msh_ans_nak),
    .msh_ans_idx(msh_ans_idx),
    .prom_q(u_ent.prom_q),
    .prom_alloc_q(u_ent.prom_alloc_q),
    .prom_write_q(u_ent.prom_write_q),
    .mrsp_go(mrsp_go),
    .mrsp_idx(mrsp_idx),
    .fwd_go(fwd_go),
    .fwd_idx(fwd_idx),
    .mrsp_rx_count(u_mrsp_rx.count_q),
    .mrsp_rx_head(u_mrsp_rx.head_q),
    .mrsp_rx_tail(u_mrsp_rx.tail_q),
    .mrsp_rx_slot0(u_mrsp_rx.slot_q[0][MRSP_W-1-:MSHR_W]),
    .mrsp_rx_slot1(u_mrsp_rx.slot_q[1][MRSP_W-1-:MSHR_W]),
    .park_valid(park_valid_q),
    .park_idx0(park_idx0),
    .park_idx1(park_idx1),
    .park_overflow_w(park_overflow),
    .ent_kind_q(u_ent.ent_kind_q),
    .ans_next_kind_q(u_ans.ans_next_kind_q),
    .ans_kind_q(u_ans.ans_kind_q),
    .ans_rret_q(u_ans.ans_rret_q),
    .ans_wdone_q(u_ans.ans_wdone_q),
    .ans_cur(u_ans.ans_cur_q),
    .ans_next_tgt_q(u_ans.ans_next_tgt_q),
    .ans_next_row_q(u_ans.ans_next_row_q),
    .ans_next_hot_q(u_ans.ans_next_hot_q),
    .tgt_rdata0(u_tgt.g_pipe[0].u_list.g_model.ram_rdata_q),
    .tgt_rdata1(u_tgt.g_pipe[1].u_list.g_model.ram_rdata_q),
    .tag_mcmd_rob(tag_mcmd_rob),
    .tag_mcmd_wdb(tag_mcmd_wdb),
    .tag_mcmd_from_wbb(tag_mcmd_from_wbb),
    .tag_mcmd_fire(tag_mcmd_fire),
    .write_idx(write_idx),
    .tgt_wen(tgt_wen),
    .msh_mrd_valid(msh_mrd_valid),
    .mem_mrd_ready(mem_mrd_ready),
    .msh_mrd_idx(msh_mrd_idx),
    .mem_mrsp_valid(mem_mrsp_valid),
    .msh_mrsp_ready(msh_mrsp_ready),
    .mem_mrsp_idx(mem_mrsp_idx),
    .wbb_fwd_valid(wbb_fwd_valid),
    .wbb_fwd_mshr(wbb_fwd_mshr),
    .msh_rret_valid(msh_rret_valid),
    .axs_mret_ready(axs_mret_ready),
    .msh_rret_rob(msh_rret_rob),
    .msh_wdone_valid(msh_wdone_valid),
    .msh_wdone_wdb(msh_wdone_wdb),
    .ans_finish(u_ans.ans_finish),
    .msh_free_cnt(msh_free_cnt),
    .ent_live_q(u_ent.ent_live_q),
    .ent_addr_q(u_ent.ent_addr_q),
    .ans_idx_q(u_ans.ans_idx_q),
    .ent_filled_q(u_ent.ent_filled_q),
    .ent_ans_rdy_q(u_ent.ent_ans_rdy_q),
    .ent_cnt_q(u_ent.ent_cnt_q),
    .ent_set_q(u_ent.ent_set_q),
    .tgt_mem0(u_tgt.g_pipe[0].u_list.g_model.ram_mem),
    .tgt_mem1(u_tgt.g_pipe[1].u_list.g_model.ram_mem),
    .ans_act_q(u_ans.ans_act_q),
    .ans_k_q(u_ans.ans_k_q),
    .ans_cnt_q(u_ans.ans_cnt_q),
    .ans_set_q(u_ans.ans_set_q),
    .ans_tgt(u_ans.ans_tgt_q),
    .ans_next_valid_q(u_ans.ans_next_valid_q),
    .ent_has_read_q(u_ent.ent_has_read_q),
    .ans_next_idx_q(u_ans.ans_next_idx_q),
    .ans_next_cnt_q(u_ans.ans_next_cnt_q),
    .ans_next_set_q(u_ans.ans_next_set_q),
    .ent_rd_pend_q(u_ent.ent_rd_pend_q),
    .mq_fill_q(u_buf.mq_fill_q),
    .mq_idx_q(u_buf.mq_idx_q),
    .mq_wr_ptr_q(u_buf.mq_wr_ptr_q),
    .mq_issue_ptr_q(u_buf.mq_issue_ptr_q),
    .mq_retire_ptr_q(u_buf.mq_retire_ptr_q),
    .mq_w_valid_q(u_buf.w_valid_q)
);
