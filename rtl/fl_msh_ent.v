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
    tag_mcmd_fresh,
    tag_mchk_idx,
    tag_mchk_addr,
    tag_mchk_write,
    tag_mchk_part,
    msh_mcmd_nak,
    msh_mcmd_alloc_idx,
    qos_mshr_room,
    qos_pf_room,
    axs_quota_wait,
    ans_rel_hot,
    axs_mshr_wait,
    msh_free_cnt,
    mq_used_pipe,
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
    mem_mrsp_idx,
    mem_mrsp_resp,
    wbb_fwd_valid,
    wbb_fwd_mshr,
    wbb_fwd_poison,
    buf_done_valid,
    buf_done_idx,
    ans_start,
    ans_pick,
    ans_written,
    ans_finish,
    ans_idx,
    ent_rd_pend_q,
    ent_ans_rdy_q,
    ent_demand,
    view_demand,
    view_noalloc,
    view_pf_alloc,
    view_addr,
    view_set,
    view_way,
    view_part,
    view_cnt,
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
  localparam [FREE_CNT_X_W-1:0] FREE_STEP = 1;
  localparam [FREE_CNT_X_W-1:0] FREE_TWO = 2;
  localparam [FREE_CNT_X_W-1:0] FREE_PF_ONE = FREE_PF_ONE_N[FREE_CNT_X_W-1:0];
  localparam [FREE_CNT_X_W-1:0] FREE_PF_TWO = FREE_PF_TWO_N[FREE_CNT_X_W-1:0];
  localparam [3:0] FREE_FLAGS_RESET = {
    MSHRS >= FREE_PF_TWO_N, MSHRS >= FREE_PF_ONE_N, MSHRS >= 2, MSHRS >= 1
  };
  localparam integer MQ_ROOM = MQ_DEPTH - 1;
  localparam [MQ_CNT_W+1:0] MQ_LIMIT = MQ_ROOM[MQ_CNT_W+1:0];
  localparam [WAYS-1:0] WAY_ONE = 1;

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
  input wire [PIPES-1:0] tag_mcmd_fresh;
  input wire [PIPES*MSHR_W-1:0] tag_mchk_idx;
  input wire [PIPES*LA_W-1:0] tag_mchk_addr;
  input wire [PIPES-1:0] tag_mchk_write;
  input wire [PIPES*PART_W-1:0] tag_mchk_part;
  output wire [PIPES*NAK_W-1:0] msh_mcmd_nak;
  output wire [PIPES*MSHR_W-1:0] msh_mcmd_alloc_idx;

  // partition quotas and merge queue use
  input wire [PARTS*2-1:0] qos_mshr_room;
  input wire [PARTS*2-1:0] qos_pf_room;
  input wire [PARTS-1:0] axs_quota_wait;
  input wire [PARTS-1:0] ans_rel_hot;
  input wire [PARTS-1:0] axs_mshr_wait;
  output wire [MSHR_CNT_W-1:0] msh_free_cnt;
  input wire [MQ_CNT_W+1:0] mq_used_pipe;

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
  input wire [MSHR_W-1:0] mem_mrsp_idx;
  input wire [1:0] mem_mrsp_resp;
  input wire wbb_fwd_valid;
  input wire [MSHR_W-1:0] wbb_fwd_mshr;
  input wire [ECC_WORDS-1:0] wbb_fwd_poison;
  input wire buf_done_valid;
  input wire [MSHR_W-1:0] buf_done_idx;

  // answer engine
  input wire ans_start;
  input wire [MSHR_W-1:0] ans_pick;
  input wire ans_written;
  input wire ans_finish;
  input wire [MSHR_W-1:0] ans_idx;

  // entry state for the pickers
  output reg [MSHRS-1:0] ent_rd_pend_q;
  output reg [MSHRS-1:0] ent_ans_rdy_q;
  output wire [MSHRS-1:0] ent_demand;
  output wire [SLOTS-1:0] view_demand;
  output wire [SLOTS-1:0] view_noalloc;
  output wire [SLOTS-1:0] view_pf_alloc;
  output wire [SLOTS*LA_W-1:0] view_addr;
  output wire [SLOTS*SET_W-1:0] view_set;
  output wire [SLOTS*WAY_W-1:0] view_way;
  output wire [SLOTS*PART_W-1:0] view_part;
  output wire [SLOTS*TCNT_W-1:0] view_cnt;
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
  reg [MSHR_CNT_W-1:0] free_cnt_q;
  reg prio_q;

  wire [SLOTS-1:0] view_live;
  wire [SLOTS-1:0] view_filled;
  wire [SLOTS-1:0] view_has_read;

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
        assign view_addr[g*LA_W+:LA_W] = ent_addr_q[g];
        assign view_set[g*SET_W+:SET_W] = ent_set_q[g];
        assign view_way[g*WAY_W+:WAY_W] = ent_way_q[g];
        assign view_part[g*PART_W+:PART_W] = ent_part_q[g];
        assign view_cnt[g*TCNT_W+:TCNT_W] = ent_cnt_q[g];
        assign view_resp[g*2+:2] = ent_resp_q[g];
        assign view_poison[g*ECC_WORDS+:ECC_WORDS] = ent_poison_q[g];
      end else begin : g_pad
        assign view_live[g] = 1'b0;
        assign view_noalloc[g] = 1'b0;
        assign view_demand[g] = 1'b0;
        assign view_pf_alloc[g] = 1'b0;
        assign view_filled[g] = 1'b0;
        assign view_has_read[g] = 1'b0;
        assign view_addr[g*LA_W+:LA_W] = {LA_W{1'b0}};
        assign view_set[g*SET_W+:SET_W] = {SET_W{1'b0}};
        assign view_way[g*WAY_W+:WAY_W] = {WAY_W{1'b0}};
        assign view_part[g*PART_W+:PART_W] = {PART_W{1'b0}};
        assign view_cnt[g*TCNT_W+:TCNT_W] = {TCNT_W{1'b0}};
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

  // free list: pipe 0 takes the lowest free entry, pipe 1 the highest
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
      .pick_req(~ent_live_q),
      .pick_hot(free_lo_hot),
      .pick_idx(free_lo),
      .pick_any(free_lo_any)
  );

  fl_msh_pick #(
      .WIDTH  (MSHRS),
      .IDX_W  (MSHR_W),
      .HIGHEST(1)
  ) u_free_hi (
      .pick_req(~ent_live_q),
      .pick_hot(free_hi_hot),
      .pick_idx(free_hi),
      .pick_any(free_hi_any)
  );

  assign msh_mcmd_alloc_idx = {free_hi, free_lo};

  // the allocation index goes out in binary, the one-hot forms and the flags are not needed
  wire unused_ok = &{1'b0, free_lo_hot, free_hi_hot, free_lo_any, free_hi_any};

  // The quota count in fl_qos drops a cycle after the release leaves here. A room of one becomes
  // two with that release, but a room of zero may stay zero when the partition is above a lowered
  // MSHR_MAX, so such a request waits a cycle for the count instead of being judged now.
  reg [PARTS-1:0] room_one;
  reg [PARTS-1:0] room_two;
  reg [PARTS-1:0] room_soon;
  reg [PARTS-1:0] pf_room_one;
  reg [PARTS-1:0] pf_room_two;

  always @(*) begin
    for (p = 0; p < PARTS; p = p + 1) begin
      room_one[p] = qos_mshr_room[p*2+:2] != 2'd0;
      room_soon[p] = (qos_mshr_room[p*2+:2] == 2'd0) & ans_rel_hot[p];
      room_two[p] = qos_mshr_room[p*2+1] | (qos_mshr_room[p*2] & ans_rel_hot[p]);
      pf_room_one[p] = qos_pf_room[p*2+:2] != 2'd0;
      pf_room_two[p] = qos_pf_room[p*2+1];
    end
  end

  // The partitions of the candidates and the free count of the commit cycle are found a cycle
  // ahead, so the answer needs only the rooms of this cycle. The flags follow the next free count,
  // with this cycle's allocations and release, and so equal the tests on free_cnt_q.
  reg [PIPES*PARTS-1:0] part_next_hot_q;
  reg [PIPES*PARTS-1:0] part_hold_hot_q;
  reg [PIPES*PARTS-1:0] part_hot;
  reg [3:0] free_flags_q;
  reg [3:0] free_flags_d;
  wire [FREE_CNT_X_W-1:0] free_cnt_x = {2'b00, free_cnt_q};
  wire [FREE_CNT_X_W-1:0] free_cnt_up = free_cnt_x + FREE_STEP;
  wire [1:0] alloc_cnt = {1'b0, go_alloc[0]} + {1'b0, go_alloc[1]};

  always @(*) begin
    case ({alloc_cnt, ans_finish})
      3'b001: begin
        free_flags_d = {free_cnt_up >= FREE_PF_TWO, free_cnt_up >= FREE_PF_ONE,
                        free_cnt_up >= FREE_TWO, free_cnt_up >= FREE_ONE};
      end
      3'b010, 3'b101: begin
        free_flags_d = {free_cnt_x > FREE_PF_TWO, free_cnt_x > FREE_PF_ONE, free_cnt_x > FREE_TWO,
                        free_cnt_x > FREE_ONE};
      end
      3'b100: begin
        free_flags_d = {free_cnt_x > FREE_PF_TWO + FREE_STEP, free_cnt_x > FREE_PF_ONE + FREE_STEP,
                        free_cnt_x > FREE_TWO + FREE_STEP, free_cnt_x > FREE_ONE + FREE_STEP};
      end
      default: begin
        free_flags_d = {free_cnt_x >= FREE_PF_TWO, free_cnt_x >= FREE_PF_ONE,
                        free_cnt_x >= FREE_TWO, free_cnt_x >= FREE_ONE};
      end
    endcase
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      part_next_hot_q <= {(PIPES * PARTS) {1'b0}};
      part_hold_hot_q <= {(PIPES * PARTS) {1'b0}};
      free_flags_q <= FREE_FLAGS_RESET;
    end else begin
      for (p = 0; p < PIPES; p = p + 1) begin
        for (e = 0; e < PARTS; e = e + 1) begin
          part_next_hot_q[p*PARTS+e] <= tag_mchk_part[p*PART_W+:PART_W] == e[PART_W-1:0];
          part_hold_hot_q[p*PARTS+e] <= tag_mcmd_part[p*PART_W+:PART_W] == e[PART_W-1:0];
        end
      end
      free_flags_q <= free_flags_d;
    end
  end

  wire free_one = free_flags_q[0];
  wire free_two = free_flags_q[1];
  wire free_pf_one = free_flags_q[2];
  wire free_pf_two = free_flags_q[3];

  // The merge is re-checked a cycle ahead for the request that loads stage 5 next (from stage 4
  // or the parking slot) and for a waiting stage 5.
  // A fill taken in the check cycle refuses it, and nothing else can change the answer because
  // stage 5 never holds the set of stage 4.
  wire [PIPES-1:0] chk_next_ok;
  wire [PIPES-1:0] chk_hold_ok;
  reg [PIPES-1:0] chk_next_ok_q;
  reg [PIPES-1:0] chk_hold_ok_q;

  generate
    for (g = 0; g < PIPES; g = g + 1) begin : g_chk
      wire [MSHR_W-1:0] next_ent = tag_mchk_idx[g*MSHR_W+:MSHR_W];
      wire [MSHR_W-1:0] hold_ent = tag_mcmd_idx[g*MSHR_W+:MSHR_W];
      wire hold_write = tag_mcmd_tgt[g*TGT_KIND_W+:TGT_KIND_W] == TGT_WRITE;

      assign chk_next_ok[g] = view_live[next_ent] &
          (view_addr[next_ent*LA_W+:LA_W] == tag_mchk_addr[g*LA_W+:LA_W]) & ~view_filled[next_ent] &
          (view_cnt[next_ent*TCNT_W+:TCNT_W] != TGT_MAX) & ~(tag_mchk_write[g] & view_has_read[next_ent]) &
          ~(mrsp_go & (mem_mrsp_idx == next_ent)) & ~(wbb_fwd_valid & (wbb_fwd_mshr == next_ent));
      assign chk_hold_ok[g] = view_live[hold_ent] &
          (view_addr[hold_ent*LA_W+:LA_W] == tag_mcmd_addr[g*LA_W+:LA_W]) & ~view_filled[hold_ent] &
          (view_cnt[hold_ent*TCNT_W+:TCNT_W] != TGT_MAX) & ~(hold_write & view_has_read[hold_ent]) &
          ~(mrsp_go & (mem_mrsp_idx == hold_ent)) & ~(wbb_fwd_valid & (wbb_fwd_mshr == hold_ent));
    end
  endgenerate

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      chk_next_ok_q <= {PIPES{1'b0}};
      chk_hold_ok_q <= {PIPES{1'b0}};
    end else begin
      chk_next_ok_q <= chk_next_ok;
      chk_hold_ok_q <= chk_hold_ok;
    end
  end

  // commit answers: the pipe named by prio_q is judged alone, the other one after its claim;
  // the merge re-check and the other pipe's queue claim are applied last
  reg [PIPES-1:0] cmd_alloc;
  reg [PIPES-1:0] cmd_merge;
  reg [PIPES-1:0] cmd_read;
  reg [PIPES-1:0] cmd_pf;
  reg [PIPES-1:0] merge_ok;
  reg [PIPES-1:0] room_ok;
  reg [PIPES-1:0] room_ok_shared;
  reg [PIPES-1:0] pool_ok;
  reg [PIPES-1:0] pool_ok_shared;
  reg [PIPES-1:0] mq_ok;
  reg [PIPES-1:0] sel_room_one;
  reg [PIPES-1:0] sel_room_two;
  reg [PIPES-1:0] sel_pf_one;
  reg [PIPES-1:0] sel_pf_two;
  reg [PIPES-1:0] sel_wait;
  reg [PIPES-1:0] sel_soon;
  reg [PIPES-1:0] part_firm;
  reg [NAK_W-1:0] nak_room;
  reg [PIPES*NAK_W-1:0] nak_alone;
  reg [PIPES*NAK_W-1:0] nak_shared;
  reg [PIPES*NAK_W-1:0] nak;
  reg [PIPES-1:0] claim_alloc;
  reg [PIPES-1:0] claim_mq;
  reg same_part;
  reg take_mshr;
  reg take_pf;
  reg mq_full;

  always @(*) begin
    for (p = 0; p < PIPES; p = p + 1) begin
      cmd_alloc[p] = tag_mcmd_valid[p] & (tag_mcmd_op[p*MCMD_W+:MCMD_W] == MCMD_ALLOC);
      cmd_merge[p] = tag_mcmd_valid[p] & (tag_mcmd_op[p*MCMD_W+:MCMD_W] == MCMD_MERGE);
      cmd_write[p] = tag_mcmd_tgt[p*TGT_KIND_W+:TGT_KIND_W] == TGT_WRITE;
      cmd_read[p] = tag_mcmd_tgt[p*TGT_KIND_W+:TGT_KIND_W] == TGT_READ;
      cmd_pf[p] = tag_mcmd_prefetch[p];
      merge_ok[p] = tag_mcmd_fresh[p] ? chk_next_ok_q[p] : chk_hold_ok_q[p];
      part_hot[p*PARTS+:PARTS] = tag_mcmd_fresh[p] ? part_next_hot_q[p*PARTS+:PARTS] :
          part_hold_hot_q[p*PARTS+:PARTS];
      sel_room_one[p] = |(part_hot[p*PARTS+:PARTS] & room_one);
      sel_room_two[p] = |(part_hot[p*PARTS+:PARTS] & room_two);
      sel_pf_one[p] = |(part_hot[p*PARTS+:PARTS] & pf_room_one);
      sel_pf_two[p] = |(part_hot[p*PARTS+:PARTS] & pf_room_two);
      sel_wait[p] = |(part_hot[p*PARTS+:PARTS] & axs_quota_wait);
      sel_soon[p] = |(part_hot[p*PARTS+:PARTS] & room_soon);
    end
    same_part = |(part_hot[0+:PARTS] & part_hot[PARTS+:PARTS]);

    // alone; an empty pool is reported ahead of the partition quota, so the demand miss waits in
    // stage 5 and takes the next released entry instead of going round the refusal loop
    for (p = 0; p < PIPES; p = p + 1) begin
      room_ok[p] = sel_room_one[p] & (~cmd_pf[p] | (sel_pf_one[p] & ~sel_wait[p]));
      part_firm[p] = ~(sel_room_one[p] | sel_soon[p]) | (cmd_pf[p] & ~(sel_pf_one[p] & ~sel_wait[p]));
      pool_ok[p] = cmd_pf[p] ? free_pf_one : free_one;
      mq_ok[p] = ~cmd_write[p] | (mq_used_pipe < MQ_LIMIT);
      nak_room = part_firm[p] ? NAK_PART : NAK_POOL;
      if (cmd_merge[p]) begin
        nak_alone[p*NAK_W+:NAK_W] = !mq_ok[p] ? NAK_POOL : NAK_NONE;
      end else begin
        nak_alone[p*NAK_W+:NAK_W] = !pool_ok[p] ? NAK_POOL : !room_ok[p] ? nak_room :
            !mq_ok[p] ? NAK_POOL : NAK_NONE;
      end
      claim_alloc[p] = cmd_alloc[p] & (nak_alone[p*NAK_W+:NAK_W] == NAK_NONE);
      claim_mq[p] = (cmd_alloc[p] | cmd_merge[p]) & cmd_write[p] &
          (nak_alone[p*NAK_W+:NAK_W] == NAK_NONE) & (~cmd_merge[p] | merge_ok[p]);
    end

    // after the other pipe's claim; a shortage caused only by that claim waits a cycle
    for (p = 0; p < PIPES; p = p + 1) begin
      take_mshr = claim_alloc[PIPES-1-p] & same_part;
      take_pf = take_mshr & cmd_pf[PIPES-1-p];
      room_ok_shared[p] = (take_mshr ? sel_room_two[p] : sel_room_one[p]) &
          (~cmd_pf[p] | (take_pf ? sel_pf_two[p] : sel_pf_one[p]));
      pool_ok_shared[p] = claim_alloc[PIPES-1-p] ? (cmd_pf[p] ? free_pf_two : free_two) : pool_ok[p];
      mq_full = claim_mq[PIPES-1-p] ? (mq_used_pipe >= MQ_LIMIT - 1'b1) : (mq_used_pipe >= MQ_LIMIT);
      if (cmd_merge[p]) begin
        nak_shared[p*NAK_W+:NAK_W] = (cmd_write[p] & mq_full) ? NAK_POOL : NAK_NONE;
      end else if (!pool_ok_shared[p]) begin
        nak_shared[p*NAK_W+:NAK_W] = NAK_POOL;
      end else if (!room_ok[p]) begin
        nak_shared[p*NAK_W+:NAK_W] = part_firm[p] ? NAK_PART : NAK_POOL;
      end else if (!room_ok_shared[p]) begin
        nak_shared[p*NAK_W+:NAK_W] = NAK_POOL;
      end else if (cmd_write[p] & mq_full) begin
        nak_shared[p*NAK_W+:NAK_W] = NAK_POOL;
      end else begin
        nak_shared[p*NAK_W+:NAK_W] = NAK_NONE;
      end
    end

    for (p = 0; p < PIPES; p = p + 1) begin
      nak[p*NAK_W+:NAK_W] = (prio_q == p[0]) ? nak_alone[p*NAK_W+:NAK_W] : nak_shared[p*NAK_W+:NAK_W];
      if (cmd_merge[p] && !merge_ok[p]) nak[p*NAK_W+:NAK_W] = NAK_LINE;
    end
  end

  assign msh_mcmd_nak = nak;

  assign go_alloc = cmd_alloc & tag_mcmd_fire;
  assign go_merge = cmd_merge & tag_mcmd_fire;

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
  end


  // write index: the offered free entry for an allocation, the looked-up entry for a merge
  generate
    for (g = 0; g < PIPES; g = g + 1) begin : g_widx
      assign write_idx[g*MSHR_W+:MSHR_W] = cmd_alloc[g] ? msh_mcmd_alloc_idx[g*MSHR_W+:MSHR_W] :
          tag_mcmd_idx[g*MSHR_W+:MSHR_W];
    end
  endgenerate

  assign msh_free_cnt = free_cnt_q;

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
      prio_q <= 1'b0;
    end else begin
      prio_q <= ~prio_q;
      free_cnt_q <= free_cnt_q - {{(MSHR_CNT_W - 1) {1'b0}}, go_alloc[0]} -
          {{(MSHR_CNT_W - 1) {1'b0}}, go_alloc[1]} + {{(MSHR_CNT_W - 1) {1'b0}}, ans_finish};

      // memory read taken
      if (mrd_go) ent_rd_pend_q[mrd_idx] <= 1'b0;

      // promoted by maintenance
      ent_boost_q <= ent_boost_q | promote_hit;

      // fills arrive
      if (mrsp_go) ent_filled_q[mem_mrsp_idx] <= 1'b1;
      if (wbb_fwd_valid) ent_filled_q[wbb_fwd_mshr] <= 1'b1;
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
    end
  end

endmodule
