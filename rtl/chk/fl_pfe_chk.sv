// the checker samples rst_n in its disable condition beside the design's asynchronous use
/* verilator lint_off SYNCASYNCNET */
module fl_pfe_chk #(
    parameter integer BUILD = 0
) (
    clk,
    rst_n,
    pfe_prb_valid,
    tag_prb_ready,
    pfe_prb_addr,
    pfe_prb_part,
    tag_prb_done,
    tag_prb_retry,
    tag_prb_addr,
    qos_pf_token,
    msh_free_cnt,
    prb_load,
    load_part,
    mnt_rng_active,
    mnt_rng_base,
    mnt_rng_limit,
    st_valid_q,
    st_page_q,
    st_next_q,
    st_target_q,
    st_rank_q,
    st_part_q,
    issue_go,
    issue_grant,
    pq_state_q,
    pq_addr_q,
    pq_count_q,
    cand_valid_q,
    cand_addr_q,
    cand_part_q,
    pq_dead_q,
    sendq_count_q,
    pq_part_q,
    hold_take,
    hold_idx,
    tag_prb_alloc,
    pq_claim_q,
    pq_pipe_q
);
  `include "fl_params.vh"

  localparam int LINE_W = PAGE_W - OFF_W;
  localparam int PNUM_W = LA_W - LINE_W;
  localparam int NEXT_W = LINE_W + 1;
  localparam int RANK_W = STREAM_W;
  localparam int PQ_DEPTH = (BUILD == FL_FORMAL) ? 4 : 16;
  localparam int PQ_CNT_W = $clog2(PQ_DEPTH + 1);
  localparam int PQ_W = $clog2(PQ_DEPTH);
  localparam int DRY_MIN = 65536;
  localparam int DRY_MAX = 2 * DRY_MIN;
  localparam int RUN_W = 18;
  localparam logic [1:0] PQ_FREE = 2'd0;
  localparam logic [1:0] PQ_WAIT = 2'd1;
  localparam logic [1:0] PQ_SENT = 2'd2;
  localparam logic [1:0] PQ_HOLD = 2'd3;

  input logic clk;
  input logic rst_n;
  input logic [PIPES-1:0] pfe_prb_valid;
  input logic [PIPES-1:0] tag_prb_ready;
  input logic [LA_W-1:0] pfe_prb_addr;
  input logic [PART_W-1:0] pfe_prb_part;
  input logic [PIPES-1:0] tag_prb_done;
  input logic [PIPES-1:0] tag_prb_retry;
  input logic [PIPES*LA_W-1:0] tag_prb_addr;
  input logic [PARTS-1:0] qos_pf_token;
  input logic [MSHR_CNT_W-1:0] msh_free_cnt;
  input logic prb_load;
  input logic [PART_W-1:0] load_part;
  input logic mnt_rng_active;
  input logic [LA_W-1:0] mnt_rng_base;
  input logic [LA_W-1:0] mnt_rng_limit;
  input logic [STREAMS-1:0] st_valid_q;
  input logic [STREAMS*PNUM_W-1:0] st_page_q;
  input logic [STREAMS*NEXT_W-1:0] st_next_q;
  input logic [STREAMS*LINE_W-1:0] st_target_q;
  input logic [STREAMS*RANK_W-1:0] st_rank_q;
  input logic [STREAMS*PART_W-1:0] st_part_q;
  input logic issue_go;
  input logic [STREAMS-1:0] issue_grant;
  input logic [PQ_DEPTH*2-1:0] pq_state_q;
  input logic [PQ_DEPTH*LA_W-1:0] pq_addr_q;
  input logic [PQ_CNT_W-1:0] pq_count_q;
  input logic cand_valid_q;
  input logic [LA_W-1:0] cand_addr_q;
  input logic [PART_W-1:0] cand_part_q;
  input logic [PQ_DEPTH-1:0] pq_dead_q;
  input logic [PQ_CNT_W-1:0] sendq_count_q;
  input logic [PQ_DEPTH*PART_W-1:0] pq_part_q;
  input logic hold_take;
  input logic [PQ_W-1:0] hold_idx;
  input logic [PIPES-1:0] tag_prb_alloc;
  input logic [PQ_DEPTH*PARTS-1:0] pq_claim_q;
  input logic [PQ_DEPTH-1:0] pq_pipe_q;

  default clocking cb @(posedge clk);
  endclocking
  default disable iff (!rst_n);

  function automatic logic in_range(input logic [LA_W-1:0] addr, input logic [LA_W-1:0] base,
                                    input logic [LA_W-1:0] limit);
    in_range = addr >= base && addr <= limit;
  endfunction

  // probe handshake: one pipe at a time, held until taken unless a range covers it
  wire prb_any = |pfe_prb_valid;
  wire prb_taken = |(pfe_prb_valid & tag_prb_ready);
  wire prb_may_leave = mnt_rng_active && in_range(pfe_prb_addr, mnt_rng_base, mnt_rng_limit);
  // only set bit 0, the pipe, is checked
  /* verilator lint_off UNUSEDSIGNAL */
  wire [SET_W-1:0] prb_set;
  /* verilator lint_on UNUSEDSIGNAL */

  fl_set_hash #(
      .BUILD(BUILD)
  ) u_prb_hash (
      .line_addr(pfe_prb_addr),
      .set(prb_set)
  );

  a_prb_onehot :
  assert property ($onehot0(pfe_prb_valid));
  a_prb_stable :
  assert property (prb_any && !prb_taken && !prb_may_leave |=> pfe_prb_valid == $past(
      pfe_prb_valid
  ) && $stable(
      pfe_prb_addr
  ) && $stable(
      pfe_prb_part
  ));
  a_prb_pipe :
  assert property (prb_any |-> pfe_prb_valid[prb_set[0]]);
  a_prb_outside_range :
  assert property (prb_any |-> !($past(
      mnt_rng_active
  ) && in_range(
      pfe_prb_addr, $past(mnt_rng_base), $past(mnt_rng_limit)
  )));

  // stream table: distinct pages, ranks a permutation, issue never past the target
  logic table_bad;
  logic issue_bad;

  always_comb begin
    logic [STREAMS-1:0] rank_seen;
    table_bad = 1'b0;
    issue_bad = 1'b0;
    rank_seen = '0;
    for (int i = 0; i < STREAMS; i++) begin
      rank_seen[st_rank_q[i*RANK_W+:RANK_W]] = 1'b1;
      for (int j = i + 1; j < STREAMS; j++) begin
        if (st_valid_q[i] && st_valid_q[j] && st_page_q[i*PNUM_W+:PNUM_W] == st_page_q[j*PNUM_W+:PNUM_W])
          table_bad = 1'b1;
      end
      if (st_next_q[i*NEXT_W+:NEXT_W] > 64) table_bad = 1'b1;
      if (issue_go && issue_grant[i] && (!st_valid_q[i] ||
          st_next_q[i*NEXT_W+:NEXT_W] > {1'b0, st_target_q[i*LINE_W+:LINE_W]}))
        issue_bad = 1'b1;
    end
    if (!(&rank_seen)) table_bad = 1'b1;
  end

  a_table :
  assert property (!table_bad);
  a_issue_in_page :
  assert property (!issue_bad);
  a_issue_onehot :
  assert property (issue_go |-> $onehot(issue_grant));

  // prefetch queue: counts agree with the entries, lines distinct, completions known
  logic queue_bad;
  logic [PIPES-1:0] done_known;

  always_comb begin
    int busy, waiting;
    queue_bad = 1'b0;
    busy = 0;
    waiting = 0;
    done_known = '0;
    for (int e = 0; e < PQ_DEPTH; e++) begin
      if (pq_state_q[e*2+:2] != PQ_FREE) busy++;
      if (pq_state_q[e*2+:2] == PQ_WAIT) waiting++;
      for (int f = e + 1; f < PQ_DEPTH; f++) begin
        if (pq_state_q[e*2+:2] != PQ_FREE && pq_state_q[f*2+:2] != PQ_FREE &&
            pq_addr_q[e*LA_W+:LA_W] == pq_addr_q[f*LA_W+:LA_W])
          queue_bad = 1'b1;
      end
      for (int q = 0; q < PIPES; q++) begin
        if (pq_state_q[e*2+:2] == PQ_SENT && pq_addr_q[e*LA_W+:LA_W] == tag_prb_addr[q*LA_W+:LA_W])
          done_known[q] = 1'b1;
      end
    end
    if (busy != int'(pq_count_q) || waiting != int'(sendq_count_q)) queue_bad = 1'b1;
  end

  a_queue :
  assert property (!queue_bad);
  a_done_known :
  assert property ((tag_prb_done & ~done_known) == '0);

  // a probe leaves only with a token and pool room, and a line sent back stays queued
  a_load_token :
  assert property (prb_load |-> qos_pf_token[load_part] && msh_free_cnt > MSHR_RSV);

  for (genvar g = 0; g < PIPES; g++) begin : g_back
    logic held;
    logic [LA_W-1:0] back_addr;
    always_ff @(posedge clk) back_addr <= tag_prb_addr[g*LA_W+:LA_W];
    always_comb begin
      held = 1'b0;
      for (int e = 0; e < PQ_DEPTH; e++) begin
        if (pq_state_q[e*2+:2] == PQ_HOLD && pq_addr_q[e*LA_W+:LA_W] == back_addr) held = 1'b1;
      end
    end
    a_retry_held :
    assert property (tag_prb_done[g] && tag_prb_retry[g] |=> held);
  end

  // a line waiting for a token leaves without a probe only after a long run with no token
  // for its partition, and never waits through a run of DRY_MAX cycles
  logic [PARTS*RUN_W-1:0] no_token_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      no_token_q <= '0;
    end else begin
      for (int p = 0; p < PARTS; p++) begin
        if (qos_pf_token[p]) no_token_q[p*RUN_W+:RUN_W] <= '0;
        else if (no_token_q[p*RUN_W+:RUN_W] != '1)
          no_token_q[p*RUN_W+:RUN_W] <= no_token_q[p*RUN_W+:RUN_W] + 1'b1;
      end
    end
  end

  // a stream of a partition with a token that could issue but for a full queue, while no queued
  // line can be sent
  logic share_need;

  always_comb begin
    logic ready_any;
    logic sendable;
    ready_any = 1'b0;
    sendable  = 1'b0;
    for (int i = 0; i < STREAMS; i++) begin
      if (st_valid_q[i] && st_next_q[i*NEXT_W+:NEXT_W] <= {1'b0, st_target_q[i*LINE_W+:LINE_W]} &&
          qos_pf_token[st_part_q[i*PART_W+:PART_W]])
        ready_any = 1'b1;
    end
    for (int e = 0; e < PQ_DEPTH; e++) begin
      if (pq_state_q[e*2+:2] == PQ_WAIT) sendable = 1'b1;
      if (pq_state_q[e*2+:2] == PQ_HOLD && qos_pf_token[pq_part_q[e*PART_W+:PART_W]])
        sendable = 1'b1;
    end
    share_need = ready_any && !sendable && msh_free_cnt > MSHR_RSV &&
        int'(pq_count_q) + int'(cand_valid_q) >= PQ_DEPTH;
  end

  // held lines of a partition without a token, those of them that cannot be dry yet and are not
  // the new line's address, and those that left the queue
  logic [PQ_DEPTH-1:0] held_idle;
  logic [PQ_DEPTH-1:0] held_spare;
  logic [PQ_DEPTH-1:0] held_idle_q;
  logic [PQ_DEPTH-1:0] held_old_q;
  logic [PQ_DEPTH-1:0] share_q;
  logic [PQ_DEPTH-1:0] left_idle;
  logic [PQ_DEPTH-1:0] adopt_held_q;

  for (genvar e = 0; e < PQ_DEPTH; e++) begin : g_hold
    wire held_now = pq_state_q[e*2+:2] == PQ_HOLD;
    wire waiting_now = pq_state_q[e*2+:2] == PQ_WAIT;
    wire [LA_W-1:0] addr = pq_addr_q[e*LA_W+:LA_W];
    wire [PART_W-1:0] part = pq_part_q[e*PART_W+:PART_W];
    wire [RUN_W-1:0] dry_run = no_token_q[part*RUN_W+:RUN_W];
    wire in_range_now = mnt_rng_active && in_range(addr, mnt_rng_base, mnt_rng_limit);
    wire live = !pq_dead_q[e] && !in_range_now && !qos_pf_token[part] && dry_run < DRY_MIN;
    wire adoptable = cand_valid_q && addr == cand_addr_q && (held_now || waiting_now) && live;
    logic held_quiet_q;
    logic [RUN_W-1:0] dry_run_q;
    logic adopt_q;
    logic [PART_W-1:0] adopt_part_q;
    assign held_idle[e] = held_now && !qos_pf_token[part];
    assign held_spare[e] = held_now && !qos_pf_token[part] && dry_run < DRY_MIN &&
        !(cand_valid_q && addr == cand_addr_q);
    assign left_idle[e] = held_idle_q[e] && pq_state_q[e*2+:2] == PQ_FREE;
    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        held_quiet_q <= 1'b0;
        dry_run_q <= '0;
        held_idle_q[e] <= 1'b0;
        held_old_q[e] <= 1'b0;
        share_q[e] <= 1'b0;
        adopt_q <= 1'b0;
        adopt_held_q[e] <= 1'b0;
        adopt_part_q <= '0;
      end else begin
        held_quiet_q <= held_now && !(hold_take && hold_idx == PQ_W'(e));
        dry_run_q <= dry_run;
        held_idle_q[e] <= held_idle[e];
        held_old_q[e] <= held_idle[e] && dry_run >= DRY_MIN;
        share_q[e] <= held_idle[e] && share_need;
        adopt_q <= adoptable;
        adopt_held_q[e] <= adoptable && held_now;
        adopt_part_q <= cand_part_q;
      end
    end
    a_hold_dry_drop :
    assert property (held_quiet_q && pq_state_q[e*2+:2] == PQ_FREE |-> dry_run_q >= DRY_MIN || share_q[e]);
    a_hold_dry_bound :
    assert property (held_now |-> dry_run < DRY_MAX);
    // a new line on the address of a line waiting for a partition without a token takes it over
    a_adopt_part :
    assert property (adopt_q |-> pq_state_q[e*2+:2] != PQ_FREE && pq_part_q[e*PART_W+:PART_W] == adopt_part_q);
    a_adopt_send :
    assert property (adopt_held_q[e] |-> pq_state_q[e*2+:2] == PQ_WAIT);
  end

  // claims: a line dropped as the duplicate of a queued line of another partition is recorded on
  // it; a held line passes to a claimer with a token when its own partition has none, and a
  // probe done without an allocation passes to a claimer and is held
  for (genvar e = 0; e < PQ_DEPTH; e++) begin : g_claim
    wire [PART_W-1:0] part = pq_part_q[e*PART_W+:PART_W];
    wire [PARTS-1:0] others = pq_claim_q[e*PARTS+:PARTS] & ~(PARTS'(1) << part);
    wire busy = pq_state_q[e*2+:2] != PQ_FREE;
    wire held = pq_state_q[e*2+:2] == PQ_HOLD;
    wire sent = pq_state_q[e*2+:2] == PQ_SENT;
    wire same = cand_valid_q && busy && pq_addr_q[e*LA_W+:LA_W] == cand_addr_q;
    wire pipe = pq_pipe_q[e];
    wire done = sent && tag_prb_done[pipe] && tag_prb_addr[pipe*LA_W+:LA_W] == pq_addr_q[e*LA_W+:LA_W];
    wire kept = done && !tag_prb_retry[pipe] && !tag_prb_alloc[pipe] && (others != '0);
    wire pass = held && !same && !qos_pf_token[part] && ((others & qos_pf_token) != '0);
    logic kept_q;
    logic pass_q;
    logic [PARTS-1:0] others_q;
    logic [PART_W-1:0] cand_part_q1;
    logic claim_q;
    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        kept_q <= 1'b0;
        pass_q <= 1'b0;
        others_q <= '0;
        claim_q <= 1'b0;
        cand_part_q1 <= '0;
      end else begin
        kept_q <= kept;
        pass_q <= pass;
        others_q <= others;
        claim_q <= same && part != cand_part_q && !(held || pq_state_q[e*2+:2] == PQ_WAIT);
        cand_part_q1 <= cand_part_q;
      end
    end
    a_claim_recorded :
    assert property (claim_q |-> pq_claim_q[e*PARTS+cand_part_q1]);
    a_claim_kept :
    assert property (kept_q |-> pq_state_q[e*2+:2] == PQ_HOLD && others_q[pq_part_q[e*PART_W+:PART_W]]);
    a_claim_pass :
    assert property (pass_q |-> pq_state_q[e*2+:2] != PQ_FREE && others_q[pq_part_q[e*PART_W+:PART_W]]);
  end

  // held lines of partitions without a token never keep a stream with a token from the queue once
  // nothing else can be sent: one of them leaves in each cycle of need, and never more than one
  // that is not dry
  a_share_drop :
  assert property (share_need && |held_spare |=> |left_idle);
  a_share_one :
  assert property ($countones(left_idle & ~held_old_q) <= 1);
  c_share_drop :
  cover property (share_need && |held_spare ##1 |left_idle);
  c_adopt :
  cover property (|adopt_held_q);
endmodule

bind fl_pfe fl_pfe_chk #(
    .BUILD(BUILD)
) u_fl_pfe_chk (
    .clk(clk),
    .rst_n(rst_n),
    .pfe_prb_valid(pfe_prb_valid),
    .tag_prb_ready(tag_prb_ready),
    .pfe_prb_addr(pfe_prb_addr),
    .pfe_prb_part(pfe_prb_part),
    .tag_prb_done(tag_prb_done),
    .tag_prb_retry(tag_prb_retry),
    .tag_prb_addr(tag_prb_addr),
    .qos_pf_token(qos_pf_token),
    .msh_free_cnt(msh_free_cnt),
    .prb_load(prb_load),
    .load_part(pq_part_q[load_idx*PART_W+:PART_W]),
    .mnt_rng_active(mnt_rng_active),
    .mnt_rng_base(mnt_rng_base),
    .mnt_rng_limit(mnt_rng_limit),
    .st_valid_q(st_valid_q),
    .st_page_q(st_page_q),
    .st_next_q(st_next_q),
    .st_target_q(st_target_q),
    .st_rank_q(st_rank_q),
    .st_part_q(st_part_q),
    .issue_go(issue_go),
    .issue_grant(issue_grant),
    .pq_state_q(pq_state_q),
    .pq_addr_q(pq_addr_q),
    .pq_count_q(pq_count_q),
    .cand_valid_q(cand_valid_q),
    .cand_addr_q(cand_addr_q),
    .cand_part_q(cand_part_q),
    .pq_dead_q(pq_dead_q),
    .sendq_count_q(sendq_count_q),
    .pq_part_q(pq_part_q),
    .hold_take(hold_take),
    .hold_idx(hold_idx),
    .tag_prb_alloc(tag_prb_alloc),
    .pq_claim_q(pq_claim_q),
    .pq_pipe_q(pq_pipe_q)
);
