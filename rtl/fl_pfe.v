module fl_pfe (
    clk,
    rst_n,
    tag_trig_valid,
    tag_trig_addr,
    tag_trig_part,
    thr_level,
    qos_pf_token,
    msh_free_cnt,
    mnt_rng_active,
    mnt_rng_base,
    mnt_rng_limit,
    pfe_prb_valid,
    tag_prb_ready,
    pfe_prb_addr,
    pfe_prb_part,
    tag_prb_done,
    tag_prb_alloc,
    tag_prb_retry,
    tag_prb_addr
);
  parameter integer BUILD = 0;

  `include "fl_params.vh"
  `include "fl_defs.vh"

  input wire clk;
  input wire rst_n;

  // triggers per pipe
  input wire [PIPES-1:0] tag_trig_valid;
  input wire [PIPES*LA_W-1:0] tag_trig_addr;
  input wire [PIPES*PART_W-1:0] tag_trig_part;

  // limits
  input wire [PARTS*LEVEL_W-1:0] thr_level;
  input wire [PARTS-1:0] qos_pf_token;
  input wire [MSHR_CNT_W-1:0] msh_free_cnt;

  // active maintenance range
  input wire mnt_rng_active;
  input wire [LA_W-1:0] mnt_rng_base;
  input wire [LA_W-1:0] mnt_rng_limit;

  // probes, valid one-hot by pipe
  output wire [PIPES-1:0] pfe_prb_valid;
  input wire [PIPES-1:0] tag_prb_ready;
  output wire [LA_W-1:0] pfe_prb_addr;
  output wire [PART_W-1:0] pfe_prb_part;
  input wire [PIPES-1:0] tag_prb_done;
  input wire [PIPES-1:0] tag_prb_alloc;
  input wire [PIPES-1:0] tag_prb_retry;
  input wire [PIPES*LA_W-1:0] tag_prb_addr;

  localparam integer LINE_W = PAGE_W - OFF_W;
  localparam integer PNUM_W = LA_W - LINE_W;
  localparam integer NEXT_W = LINE_W + 1;
  localparam integer RANK_W = STREAM_W;
  localparam integer PQ_DEPTH = (BUILD == FL_FORMAL) ? 4 : 16;
  localparam integer PQ_W = $clog2(PQ_DEPTH);
  localparam integer PQ_CNT_W = $clog2(PQ_DEPTH + 1);

  localparam [LINE_W-1:0] LINE_LAST = {LINE_W{1'b1}};
  localparam integer LRU_POS = STREAMS - 1;
  localparam integer NEXT_LRU_POS = STREAMS - 2;
  localparam [RANK_W-1:0] RANK_LRU = LRU_POS[RANK_W-1:0];
  localparam [RANK_W-1:0] RANK_NEXT_LRU = NEXT_LRU_POS[RANK_W-1:0];
  localparam [PQ_CNT_W-1:0] PQ_FULL = PQ_DEPTH[PQ_CNT_W-1:0];
  localparam [MSHR_CNT_W-1:0] MSHR_RESERVE = MSHR_RSV[MSHR_CNT_W-1:0];

  // one span is longer than the longest token window (PF_TOKENS.P is 16 bits)
  localparam integer SPAN_W = 16;

  // prefetch queue entry states
  localparam [1:0] PQ_FREE = 2'd0;
  localparam [1:0] PQ_WAIT = 2'd1;
  localparam [1:0] PQ_SENT = 2'd2;
  localparam [1:0] PQ_HOLD = 2'd3;

  genvar q;
  genvar i;
  integer n;

  // depth of each level, clipped at the page end
  function automatic [NEXT_W-1:0] level_depth;
    input [LEVEL_W-1:0] level;
    begin
      case (level)
        3'd0: level_depth = 7'd0;
        3'd1: level_depth = 7'd4;
        3'd2: level_depth = 7'd8;
        3'd3: level_depth = 7'd16;
        3'd4: level_depth = 7'd32;
        default: level_depth = 7'd64;
      endcase
    end
  endfunction

  // trigger stage: page, line and target of each pipe's trigger
  reg [PIPES-1:0] trg_valid_q;
  reg [PIPES*PNUM_W-1:0] trg_page_q;
  reg [PIPES*LINE_W-1:0] trg_line_q;
  reg [PIPES*PART_W-1:0] trg_part_q;
  reg [PIPES*LINE_W-1:0] trg_target_q;

  generate
    for (q = 0; q < PIPES; q = q + 1) begin : g_trig
      wire [  LA_W-1:0] addr = tag_trig_addr[q*LA_W+:LA_W];
      wire [PART_W-1:0] part = tag_trig_part[q*PART_W+:PART_W];
      wire [NEXT_W-1:0] depth = level_depth(thr_level[part*LEVEL_W+:LEVEL_W]);
      wire [NEXT_W-1:0] reach = {1'b0, addr[LINE_W-1:0]} + depth;
      wire [LINE_W-1:0] target = reach[LINE_W] ? LINE_LAST : reach[LINE_W-1:0];

      always @(posedge clk or negedge rst_n) begin
        if (!rst_n) trg_valid_q[q] <= 1'b0;
        else trg_valid_q[q] <= tag_trig_valid[q];
      end

      always @(posedge clk) begin
        if (tag_trig_valid[q]) begin
          trg_page_q[q*PNUM_W+:PNUM_W]   <= addr[LA_W-1:LINE_W];
          trg_line_q[q*LINE_W+:LINE_W]   <= addr[LINE_W-1:0];
          trg_part_q[q*PART_W+:PART_W]   <= part;
          trg_target_q[q*LINE_W+:LINE_W] <= target;
        end
      end
    end
  endgenerate

  wire t0_valid = trg_valid_q[0];
  wire t1_valid = trg_valid_q[1];
  wire [PNUM_W-1:0] t0_page = trg_page_q[0+:PNUM_W];
  wire [PNUM_W-1:0] t1_page = trg_page_q[PNUM_W+:PNUM_W];
  wire [NEXT_W-1:0] t0_first = {1'b0, trg_line_q[0+:LINE_W]} + 1'b1;
  wire [NEXT_W-1:0] t1_first = {1'b0, trg_line_q[LINE_W+:LINE_W]} + 1'b1;

  // stream table
  reg [STREAMS-1:0] st_valid_q;
  reg [STREAMS*PNUM_W-1:0] st_page_q;
  reg [STREAMS*NEXT_W-1:0] st_next_q;
  reg [STREAMS*LINE_W-1:0] st_target_q;
  reg [STREAMS*PART_W-1:0] st_part_q;
  reg [STREAMS*RANK_W-1:0] st_rank_q;
  reg [STREAMS-1:0] st_kill_q;

  // page match of both triggers, and the replacement choices of this cycle
  reg [STREAMS-1:0] match0;
  reg [STREAMS-1:0] match1;
  reg [STREAMS-1:0] lru_first;
  reg [STREAMS-1:0] lru_second;

  always @(*) begin
    for (n = 0; n < STREAMS; n = n + 1) begin
      match0[n] = st_valid_q[n] && st_page_q[n*PNUM_W+:PNUM_W] == t0_page;
      match1[n] = st_valid_q[n] && st_page_q[n*PNUM_W+:PNUM_W] == t1_page;
      lru_first[n] = st_rank_q[n*RANK_W+:RANK_W] == RANK_LRU;
      lru_second[n] = st_rank_q[n*RANK_W+:RANK_W] == RANK_NEXT_LRU;
    end
  end

  wire [STREAMS-1:0] st_free = ~st_valid_q;
  wire [STREAMS-1:0] free_first = st_free & (~st_free + 1'b1);
  wire [STREAMS-1:0] free_rest = st_free & ~free_first;
  wire [STREAMS-1:0] free_second = free_rest & (~free_rest + 1'b1);

  // pipe 0's trigger is applied first, then pipe 1's on the updated table
  wire hit0 = |match0;
  wire [STREAMS-1:0] entry0 = ~t0_valid ? {STREAMS{1'b0}} : hit0 ? match0 : (|st_free) ? free_first : lru_first;
  wire alloc0 = t0_valid & ~hit0;
  wire same_page = t0_valid & t1_valid & (t0_page == t1_page);
  wire [STREAMS-1:0] match1_left = match1 & ~(alloc0 ? entry0 : {STREAMS{1'b0}});
  wire hit1 = same_page | (|match1_left);
  wire [STREAMS-1:0] free1 = st_free & ~entry0;
  wire [STREAMS-1:0] free1_first = (|(entry0 & free_first)) ? free_second : free_first;
  wire [STREAMS-1:0] lru1 = (|(entry0 & lru_first)) ? lru_second : lru_first;
  wire [STREAMS-1:0] entry1 = ~t1_valid ? {STREAMS{1'b0}} : same_page ? entry0 :
      (|match1_left) ? match1_left : (|free1) ? free1_first : lru1;
  wire alloc1 = t1_valid & ~hit1;

  // ranks of the entries each trigger can take; every stream compares its rank with all of
  // them at once, and the choice of entry only selects among the results
  function automatic [RANK_W-1:0] rank_of;
    input [STREAMS-1:0] pick;
    input [STREAMS*RANK_W-1:0] ranks;
    integer k;
    begin
      rank_of = {RANK_W{1'b0}};
      for (k = 0; k < STREAMS; k = k + 1) begin
        if (pick[k]) rank_of = rank_of | ranks[k*RANK_W+:RANK_W];
      end
    end
  endfunction

  wire [RANK_W-1:0] rank_match0 = rank_of(match0, st_rank_q);
  wire [RANK_W-1:0] rank_match1 = rank_of(match1_left, st_rank_q);
  wire [RANK_W-1:0] rank_free_first = rank_of(free_first, st_rank_q);
  wire [RANK_W-1:0] rank_free_second = rank_of(free_second, st_rank_q);
  wire [RANK_W-1:0] rank_lru_first = rank_of(lru_first, st_rank_q);
  wire [RANK_W-1:0] rank_lru_second = rank_of(lru_second, st_rank_q);
  wire any_free = |st_free;
  wire any_match1 = |match1_left;
  wire any_free1 = |free1;
  wire free1_second = |(entry0 & free_first);
  wire lru1_second = |(entry0 & lru_first);

  // issue: round robin over active streams whose partition holds a token
  reg [STREAMS-1:0] st_ready;
  wire [STREAMS-1:0] issue_grant;
  wire [STREAM_W-1:0] issue_idx;
  wire issue_any;
  reg [PQ_CNT_W-1:0] pq_count_q;
  reg cand_valid_q;
  wire pool_open = msh_free_cnt > MSHR_RESERVE;
  wire queue_open = (pq_count_q + {{(PQ_CNT_W - 1) {1'b0}}, cand_valid_q}) < PQ_FULL;
  wire issue_go = issue_any & pool_open & queue_open;

  always @(*) begin
    for (n = 0; n < STREAMS; n = n + 1) begin
      st_ready[n] = st_valid_q[n] && (st_next_q[n*NEXT_W+:NEXT_W] <= {1'b0, st_target_q[n*LINE_W+:LINE_W]}) &&
          qos_pf_token[st_part_q[n*PART_W+:PART_W]];
    end
  end

  fl_axs_arb #(
      .N(STREAMS)
  ) u_issue_arb (
      .clk(clk),
      .rst_n(rst_n),
      .req(st_ready),
      .advance(pool_open & queue_open),
      .grant(issue_grant),
      .grant_idx(issue_idx),
      .any(issue_any)
  );

  // start of a maintenance range
  reg rng_active_q;
  reg [1:0] rng_start_q;
  wire [PNUM_W-1:0] rng_base_page = mnt_rng_base[LA_W-1:LINE_W];
  wire [PNUM_W-1:0] rng_limit_page = mnt_rng_limit[LA_W-1:LINE_W];
  wire rng_start = mnt_rng_active & ~rng_active_q;
  wire rng_trg_window = rng_start | (|rng_start_q);
  wire t0_kill = rng_trg_window & (t0_page >= rng_base_page) & (t0_page <= rng_limit_page);
  wire t1_kill = rng_trg_window & (t1_page >= rng_base_page) & (t1_page <= rng_limit_page);

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rng_active_q <= 1'b0;
      rng_start_q  <= 2'b00;
    end else begin
      rng_active_q <= mnt_rng_active;
      rng_start_q  <= {rng_start_q[0], rng_start};
    end
  end

  // table update
  generate
    for (i = 0; i < STREAMS; i = i + 1) begin : g_stream
      wire [NEXT_W-1:0] next_now = st_next_q[i*NEXT_W+:NEXT_W];
      wire [RANK_W-1:0] rank_now = st_rank_q[i*RANK_W+:RANK_W];
      wire [NEXT_W-1:0] next_issued = next_now + {{(NEXT_W - 1) {1'b0}}, issue_go & issue_grant[i]};
      wire [NEXT_W-1:0] next_t0 = ~entry0[i] ? next_issued : alloc0 ? t0_first :
          (next_issued > t0_first) ? next_issued : t0_first;
      wire [NEXT_W-1:0] next_t1 = ~entry1[i] ? next_t0 : alloc1 ? t1_first : (next_t0 > t1_first) ? next_t0 : t1_first;
      wire below_match0 = rank_now < rank_match0;
      wire below_match1 = rank_now < rank_match1;
      wire below_free_first = rank_now < rank_free_first;
      wire below_free_second = rank_now < rank_free_second;
      wire below_lru_first = rank_now < rank_lru_first;
      wire below_lru_second = rank_now < rank_lru_second;
      wire behind0 = t0_valid && (hit0 ? below_match0 : any_free ? below_free_first : below_lru_first);
      wire behind1 = t1_valid && !same_page && (any_match1 ? below_match1 :
          any_free1 ? (free1_second ? below_free_second : below_free_first) :
          (lru1_second ? below_lru_second : below_lru_first));
      wire [RANK_W-1:0] rank_next = entry1[i] ? {RANK_W{1'b0}} :
          entry0[i] ? {{(RANK_W - 1) {1'b0}}, t1_valid & ~same_page} :
          rank_now + {{(RANK_W - 1) {1'b0}}, behind0} + {{(RANK_W - 1) {1'b0}}, behind1};

      always @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          st_valid_q[i] <= 1'b0;
          st_next_q[i*NEXT_W+:NEXT_W] <= {NEXT_W{1'b0}};
          st_target_q[i*LINE_W+:LINE_W] <= {LINE_W{1'b0}};
          st_rank_q[i*RANK_W+:RANK_W] <= i[RANK_W-1:0];
        end else begin
          st_valid_q[i] <= entry1[i] ? ~t1_kill : entry0[i] ? ~t0_kill : (st_valid_q[i] & ~st_kill_q[i]);
          st_next_q[i*NEXT_W+:NEXT_W] <= next_t1;
          st_rank_q[i*RANK_W+:RANK_W] <= rank_next;
          if (entry1[i]) st_target_q[i*LINE_W+:LINE_W] <= trg_target_q[LINE_W+:LINE_W];
          else if (entry0[i]) st_target_q[i*LINE_W+:LINE_W] <= trg_target_q[0+:LINE_W];
        end
      end

      always @(posedge clk) begin
        if (entry1[i]) st_part_q[i*PART_W+:PART_W] <= trg_part_q[PART_W+:PART_W];
        else if (entry0[i]) st_part_q[i*PART_W+:PART_W] <= trg_part_q[0+:PART_W];
        if (entry1[i] && alloc1) st_page_q[i*PNUM_W+:PNUM_W] <= t1_page;
        else if (entry0[i] && alloc0) st_page_q[i*PNUM_W+:PNUM_W] <= t0_page;
      end
    end
  endgenerate

  // Streams whose page meets a starting maintenance range are dropped: those in the table
  // when the range starts, and those that the triggers of that cycle and the next two make or
  // refresh. A trigger arrives two cycles after its commit, so every trigger committed up to the
  // cycle before the range reaches the tag pipes is covered.
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      st_kill_q <= {STREAMS{1'b0}};
    end else begin
      for (n = 0; n < STREAMS; n = n + 1) begin
        st_kill_q[n] <= rng_start && st_valid_q[n] && !entry0[n] && !entry1[n] &&
            st_page_q[n*PNUM_W+:PNUM_W] >= rng_base_page && st_page_q[n*PNUM_W+:PNUM_W] <= rng_limit_page;
      end
    end
  end

  // candidate of the granted stream
  reg [LA_W-1:0] cand_addr_q;
  reg [PART_W-1:0] cand_part_q;
  wire [LA_W-1:0] grant_addr = {
    st_page_q[issue_idx*PNUM_W+:PNUM_W], st_next_q[issue_idx*NEXT_W+:LINE_W]
  };

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) cand_valid_q <= 1'b0;
    else cand_valid_q <= issue_go;
  end

  always @(posedge clk) begin
    if (issue_go) begin
      cand_addr_q <= grant_addr;
      cand_part_q <= st_part_q[issue_idx*PART_W+:PART_W];
    end
  end

  // Partitions with no token through a whole span: every window start shows N, and a write of
  // a nonzero N shows it at once, so only N = 0 makes a partition dry.
  reg [SPAN_W-1:0] span_q;
  reg [PARTS-1:0] token_seen_q;
  reg [PARTS-1:0] dry_q;
  wire span_end = (span_q == {SPAN_W{1'b1}});
  wire [PARTS-1:0] part_dry = dry_q & ~qos_pf_token;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      span_q <= {SPAN_W{1'b0}};
      token_seen_q <= {PARTS{1'b0}};
      dry_q <= {PARTS{1'b0}};
    end else begin
      span_q <= span_q + 1'b1;
      token_seen_q <= span_end ? {PARTS{1'b0}} : (token_seen_q | qos_pf_token);
      dry_q <= span_end ? ~(token_seen_q | qos_pf_token) : (dry_q & ~qos_pf_token);
    end
  end

  // prefetch queue: a line waits here until its probe has committed
  reg [PQ_DEPTH*2-1:0] pq_state_q;
  reg [PQ_DEPTH*LA_W-1:0] pq_addr_q;
  reg [PQ_DEPTH*PART_W-1:0] pq_part_q;
  reg [PQ_DEPTH-1:0] pq_pipe_q;
  reg [PQ_DEPTH*PQ_W-1:0] sendq_idx_q;
  reg [PQ_W-1:0] sendq_head_q;
  reg [PQ_W-1:0] sendq_tail_q;
  reg [PQ_CNT_W-1:0] sendq_count_q;
  reg [PQ_DEPTH-1:0] pq_busy;
  reg [PQ_DEPTH-1:0] pq_dup;
  reg [PQ_DEPTH-1:0] pq_done;
  reg [PQ_DEPTH-1:0] pq_back;
  reg [PQ_DEPTH-1:0] pq_hold_ready;
  reg [PQ_DEPTH-1:0] pq_hold_dry;
  reg [PQ_DEPTH-1:0] pq_idle;
  reg [PQ_DEPTH-1:0] pq_held;
  reg [PQ_DEPTH*PARTS-1:0] pq_claim_q;
  reg [PQ_W-1:0] pq_free_idx;
  reg [PQ_W-1:0] dup_idx;
  reg [PQ_W-1:0] hold_idx;
  reg [PQ_CNT_W-1:0] pq_sent_count;

  wire [SET_W-1:0] cand_set;

  fl_set_hash #(
      .BUILD(BUILD)
  ) u_cand_hash (
      .line_addr(cand_addr_q),
      .set(cand_set)
  );

  always @(*) begin
    pq_free_idx = {PQ_W{1'b0}};
    hold_idx = {PQ_W{1'b0}};
    dup_idx = {PQ_W{1'b0}};
    pq_sent_count = {PQ_CNT_W{1'b0}};
    for (n = PQ_DEPTH - 1; n >= 0; n = n - 1) begin
      if (pq_state_q[n*2+:2] == PQ_FREE) pq_free_idx = n[PQ_W-1:0];
    end
    for (n = 0; n < PQ_DEPTH; n = n + 1) begin
      pq_busy[n] = pq_state_q[n*2+:2] != PQ_FREE;
      pq_dup[n] = pq_busy[n] && pq_addr_q[n*LA_W+:LA_W] == cand_addr_q;
      pq_done[n] = pq_state_q[n*2+:2] == PQ_SENT && (
          (tag_prb_done[0] && !pq_pipe_q[n] && pq_addr_q[n*LA_W+:LA_W] == tag_prb_addr[0+:LA_W]) ||
          (tag_prb_done[1] && pq_pipe_q[n] && pq_addr_q[n*LA_W+:LA_W] == tag_prb_addr[LA_W+:LA_W]));
      pq_back[n] = pq_done[n] && (pq_pipe_q[n] ? tag_prb_retry[1] : tag_prb_retry[0]);
      pq_hold_ready[n] = pq_state_q[n*2+:2] == PQ_HOLD && qos_pf_token[pq_part_q[n*PART_W+:PART_W]];
      pq_hold_dry[n] = pq_state_q[n*2+:2] == PQ_HOLD && part_dry[pq_part_q[n*PART_W+:PART_W]] &&
          (pq_claim_q[n*PARTS+:PARTS] & ~({{(PARTS - 1) {1'b0}}, 1'b1} << pq_part_q[n*PART_W+:PART_W])) ==
          {PARTS{1'b0}};
      pq_held[n] = pq_state_q[n*2+:2] == PQ_HOLD;
      pq_idle[n] = (pq_state_q[n*2+:2] == PQ_WAIT || pq_held[n]) &&
          !qos_pf_token[pq_part_q[n*PART_W+:PART_W]] && !dry_q[pq_part_q[n*PART_W+:PART_W]];
      if (pq_dup[n]) dup_idx = dup_idx | n[PQ_W-1:0];
      pq_sent_count = pq_sent_count + {{(PQ_CNT_W - 1) {1'b0}}, pq_state_q[n*2+:2] == PQ_SENT};
    end
    for (n = PQ_DEPTH - 1; n >= 0; n = n - 1) begin
      if (pq_hold_ready[n]) hold_idx = n[PQ_W-1:0];
    end
  end

  wire pq_alloc = cand_valid_q & ~(|pq_dup);

  // range test of every queued line at once, so that a pick only selects a result
  reg [PQ_DEPTH-1:0] pq_in_range;
  always @(*) begin
    for (n = 0; n < PQ_DEPTH; n = n + 1) begin
      pq_in_range[n] = mnt_rng_active && pq_addr_q[n*LA_W+:LA_W] >= mnt_rng_base &&
          pq_addr_q[n*LA_W+:LA_W] <= mnt_rng_limit;
    end
  end

  // A line inserted or found in a running range stays marked until it leaves the queue, so that
  // a line still queued at DONE is dropped rather than sent into the range afterwards.
  reg [PQ_DEPTH-1:0] pq_dead_q;
  wire [PQ_DEPTH-1:0] pq_gone = pq_in_range | pq_dead_q;
  wire cand_in_range = mnt_rng_active && cand_addr_q >= mnt_rng_base && cand_addr_q <= mnt_rng_limit;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pq_dead_q <= {PQ_DEPTH{1'b0}};
    end else begin
      for (n = 0; n < PQ_DEPTH; n = n + 1) begin
        if (pq_alloc && pq_free_idx == n[PQ_W-1:0]) pq_dead_q[n] <= cand_in_range;
        else if (pq_in_range[n]) pq_dead_q[n] <= 1'b1;
      end
    end
  end

  // probe register toward the pipes
  reg prb_valid_q;
  reg [LA_W-1:0] prb_addr_q;
  reg [PART_W-1:0] prb_part_q;
  reg prb_pipe_q;
  reg [PQ_W-1:0] prb_idx_q;

  // a probe not yet taken never enters a running maintenance range
  wire prb_taken = prb_valid_q & tag_prb_ready[prb_pipe_q];
  wire prb_in_range = mnt_rng_active && prb_addr_q >= mnt_rng_base && prb_addr_q <= mnt_rng_limit;
  wire prb_withdraw = prb_valid_q & ~prb_taken & prb_in_range;
  wire prb_open = ~prb_valid_q | prb_taken | prb_withdraw;

  // probes in flight count against the pool, so a burst cannot run past the reservation
  wire [MSHR_CNT_W+PQ_CNT_W-1:0] pool_need = {{PQ_CNT_W{1'b0}}, MSHR_RESERVE} +
      {{MSHR_CNT_W{1'b0}}, pq_sent_count};
  wire send_open = prb_open & ({{PQ_CNT_W{1'b0}}, msh_free_cnt} > pool_need);

  // lines sent back by the pipe go first, once their partition holds a token again
  wire hold_any = |pq_hold_ready;

  // Lines waiting for a partition without a token give way to the streams of other partitions.
  // A new line whose address such a line holds takes over its entry, because that line may be
  // dropped next and the new one would otherwise be lost as its duplicate.
  wire [PQ_DEPTH-1:0] pq_orphan = pq_idle & ~pq_gone;
  wire cand_adopt = cand_valid_q & (|(pq_dup & pq_orphan));
  wire adopt_push = cand_adopt & (pq_state_q[dup_idx*2+:2] == PQ_HOLD);

  // entries that join the send order
  wire pq_insert = pq_alloc | adopt_push;

  // With nothing left to send and a ready stream held back by a full queue, one held line of a
  // partition without a token is dropped. Lines of a dry partition are left to the dry drop, so
  // that no entry is released twice. Dead lines are taken too, because the hold pick that would
  // drop them waits for a token.
  wire [PQ_DEPTH-1:0] cand_dup = cand_valid_q ? pq_dup : {PQ_DEPTH{1'b0}};

  // Claims. A line dropped as the duplicate of another partition's queued line records its
  // partition on that entry. A held entry passes to a claimer with a token once its own partition
  // has none, or at once when its own partition is dry; a probe that came back done without an
  // allocation passes to a claimer at once, so the line is probed again for it. A takeover of the
  // entry in the same cycle wins and clears the claims.
  reg [PQ_DEPTH*PARTS-1:0] claim_other;
  reg [PQ_DEPTH*PART_W-1:0] claim_to;
  reg [PQ_DEPTH-1:0] pq_shift;
  reg [PQ_DEPTH-1:0] pq_keep;
  reg [PQ_DEPTH-1:0] claim_set;

  // first partition of a mask after a given one, preferring those of a second mask
  function automatic [PART_W-1:0] next_claimer;
    input [PARTS-1:0] mask;
    input [PARTS-1:0] prefer;
    input [PART_W-1:0] after;
    reg [PARTS-1:0] pool;
    reg [PART_W-1:0] try;
    reg found;
    integer step;
    begin
      pool = ((mask & prefer) != {PARTS{1'b0}}) ? (mask & prefer) : mask;
      next_claimer = after;
      found = 1'b0;
      for (step = 1; step <= PARTS; step = step + 1) begin
        try = after + step[PART_W-1:0];
        if (!found && pool[try]) begin
          next_claimer = try;
          found = 1'b1;
        end
      end
    end
  endfunction

  always @(*) begin
    for (n = 0; n < PQ_DEPTH; n = n + 1) begin
      claim_other[n*PARTS+:PARTS] = pq_claim_q[n*PARTS+:PARTS] &
          ~({{(PARTS - 1) {1'b0}}, 1'b1} << pq_part_q[n*PART_W+:PART_W]);
      claim_to[n*PART_W+:PART_W] = next_claimer(claim_other[n*PARTS+:PARTS], qos_pf_token,
                                                pq_part_q[n*PART_W+:PART_W]);
      pq_keep[n] = pq_done[n] && !pq_back[n] && !(pq_pipe_q[n] ? tag_prb_alloc[1] : tag_prb_alloc[0]) &&
          (claim_other[n*PARTS+:PARTS] != {PARTS{1'b0}});
      pq_shift[n] = pq_held[n] && !(cand_adopt && pq_dup[n]) &&
          ((((claim_other[n*PARTS+:PARTS] & qos_pf_token) != {PARTS{1'b0}}) &&
            !qos_pf_token[pq_part_q[n*PART_W+:PART_W]]) ||
           ((claim_other[n*PARTS+:PARTS] != {PARTS{1'b0}}) && part_dry[pq_part_q[n*PART_W+:PART_W]]));
      claim_set[n] = cand_valid_q && pq_dup[n] && !cand_adopt &&
          (pq_part_q[n*PART_W+:PART_W] != cand_part_q);
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pq_claim_q <= {(PQ_DEPTH * PARTS) {1'b0}};
    end else begin
      for (n = 0; n < PQ_DEPTH; n = n + 1) begin
        if ((pq_alloc && pq_free_idx == n[PQ_W-1:0]) || (cand_adopt && pq_dup[n])) begin
          pq_claim_q[n*PARTS+:PARTS] <= {PARTS{1'b0}};
        end else begin
          pq_claim_q[n*PARTS+:PARTS] <= (pq_claim_q[n*PARTS+:PARTS] &
              ~(({{(PARTS - 1) {1'b0}}, pq_shift[n] || pq_keep[n]}) << claim_to[n*PART_W+:PART_W])) |
              (({{(PARTS - 1) {1'b0}}, claim_set[n]}) << cand_part_q);
        end
      end
    end
  end

  wire [PQ_DEPTH-1:0] pq_spare = pq_idle & pq_held & ~cand_dup & ~pq_shift;
  wire share_drop = issue_any & pool_open & ~queue_open & (sendq_count_q == {PQ_CNT_W{1'b0}}) &
      ~hold_any & (|pq_spare);
  reg [PQ_W-1:0] share_idx;

  always @(*) begin
    share_idx = {PQ_W{1'b0}};
    for (n = PQ_DEPTH - 1; n >= 0; n = n - 1) begin
      if (pq_spare[n]) share_idx = n[PQ_W-1:0];
    end
  end
  wire hold_in_range = pq_gone[hold_idx];
  wire hold_take = hold_any & send_open;
  wire hold_send = hold_take & ~hold_in_range;
  wire hold_drop = hold_take & hold_in_range;

  // a head whose partition has run out of tokens is parked beside the returned lines
  wire [PQ_W-1:0] head_idx = sendq_idx_q[sendq_head_q*PQ_W+:PQ_W];
  wire head_in_range = pq_gone[head_idx];
  wire head_park = ~qos_pf_token[pq_part_q[head_idx*PART_W+:PART_W]] & ~head_in_range;
  wire pq_pop = (sendq_count_q != {PQ_CNT_W{1'b0}}) & (head_park | head_in_range | (send_open & ~hold_take));
  wire pop_park = pq_pop & head_park;
  wire pop_drop = pq_pop & head_in_range;
  wire pop_send = pq_pop & ~head_park & ~head_in_range;
  wire prb_load = pop_send | hold_send;
  wire [PQ_W-1:0] load_idx = hold_send ? hold_idx : head_idx;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      prb_valid_q <= 1'b0;
    end else if (prb_load) begin
      prb_valid_q <= 1'b1;
    end else if (prb_taken || prb_withdraw) begin
      prb_valid_q <= 1'b0;
    end
  end

  always @(posedge clk) begin
    if (prb_load) begin
      prb_addr_q <= pq_addr_q[load_idx*LA_W+:LA_W];
      prb_part_q <= pq_part_q[load_idx*PART_W+:PART_W];
      prb_pipe_q <= pq_pipe_q[load_idx];
      prb_idx_q  <= load_idx;
    end
  end

  // queue entries and the send order
  reg [PQ_CNT_W-1:0] pq_released;

  always @(*) begin
    pq_released = {{(PQ_CNT_W - 1) {1'b0}}, pop_drop} + {{(PQ_CNT_W - 1) {1'b0}}, prb_withdraw} +
        {{(PQ_CNT_W - 1) {1'b0}}, hold_drop} + {{(PQ_CNT_W - 1) {1'b0}}, share_drop};
    for (n = 0; n < PQ_DEPTH; n = n + 1) begin
      pq_released = pq_released + {{(PQ_CNT_W - 1) {1'b0}}, pq_done[n] & ~pq_back[n] & ~pq_keep[n]} +
          {{(PQ_CNT_W - 1) {1'b0}}, pq_hold_dry[n]};
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pq_state_q <= {(PQ_DEPTH * 2) {1'b0}};
      pq_count_q <= {PQ_CNT_W{1'b0}};
      sendq_head_q <= {PQ_W{1'b0}};
      sendq_tail_q <= {PQ_W{1'b0}};
      sendq_count_q <= {PQ_CNT_W{1'b0}};
    end else begin
      for (n = 0; n < PQ_DEPTH; n = n + 1) begin
        if (pq_alloc && pq_free_idx == n[PQ_W-1:0]) pq_state_q[n*2+:2] <= PQ_WAIT;
        else if (pq_pop && head_idx == n[PQ_W-1:0])
          pq_state_q[n*2+:2] <= pop_drop ? PQ_FREE : pop_park ? PQ_HOLD : PQ_SENT;
        else if (hold_take && hold_idx == n[PQ_W-1:0])
          pq_state_q[n*2+:2] <= hold_drop ? PQ_FREE : PQ_SENT;
        else if (prb_withdraw && prb_idx_q == n[PQ_W-1:0]) pq_state_q[n*2+:2] <= PQ_FREE;
        else if (pq_done[n]) pq_state_q[n*2+:2] <= (pq_back[n] || pq_keep[n]) ? PQ_HOLD : PQ_FREE;
        else if (pq_hold_dry[n]) pq_state_q[n*2+:2] <= PQ_FREE;
        else if (share_drop && share_idx == n[PQ_W-1:0]) pq_state_q[n*2+:2] <= PQ_FREE;
        else if (adopt_push && dup_idx == n[PQ_W-1:0]) pq_state_q[n*2+:2] <= PQ_WAIT;
      end
      pq_count_q <= pq_count_q + {{(PQ_CNT_W - 1) {1'b0}}, pq_alloc} - pq_released;
      if (pq_insert) sendq_tail_q <= sendq_tail_q + 1'b1;
      if (pq_pop) sendq_head_q <= sendq_head_q + 1'b1;
      sendq_count_q <= sendq_count_q + {{(PQ_CNT_W - 1) {1'b0}}, pq_insert} - {{(PQ_CNT_W - 1) {1'b0}}, pq_pop};
    end
  end

  always @(posedge clk) begin
    if (pq_alloc) begin
      pq_addr_q[pq_free_idx*LA_W+:LA_W] <= cand_addr_q;
      pq_part_q[pq_free_idx*PART_W+:PART_W] <= cand_part_q;
      pq_pipe_q[pq_free_idx] <= cand_set[0];
      sendq_idx_q[sendq_tail_q*PQ_W+:PQ_W] <= pq_free_idx;
    end
    for (n = 0; n < PQ_DEPTH; n = n + 1) begin
      if (pq_shift[n] || pq_keep[n]) pq_part_q[n*PART_W+:PART_W] <= claim_to[n*PART_W+:PART_W];
    end
    if (cand_adopt) pq_part_q[dup_idx*PART_W+:PART_W] <= cand_part_q;
    if (adopt_push) sendq_idx_q[sendq_tail_q*PQ_W+:PQ_W] <= dup_idx;
  end

  assign pfe_prb_valid = {prb_valid_q & prb_pipe_q, prb_valid_q & ~prb_pipe_q};
  assign pfe_prb_addr  = prb_addr_q;
  assign pfe_prb_part  = prb_part_q;

  // the rest of the set index, and whether a probe allocated, carry nothing here
  /* verilator lint_off UNUSEDSIGNAL */
  wire unused_ok = &{1'b0, cand_set};
  /* verilator lint_on UNUSEDSIGNAL */

endmodule
