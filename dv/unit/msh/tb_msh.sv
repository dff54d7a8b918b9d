`timescale 1ns / 1ps
`ifndef FL_BUILD
`define FL_BUILD 1
`endif

module tb_msh;
  parameter integer BUILD = `FL_BUILD;

  `include "fl_params.vh"
  `include "fl_defs.vh"

  localparam int LINES_PER_PIPE = 24;
  localparam int RUN_CYCLES = 30000;
  localparam int WATCHDOG = 4000;
  // memory takes a read at random, so a promoted read has no bound on its send in the large pool; it is
  // bounded instead by the read picker's lap, one offer per entry with a spare cycle each
  localparam int OFFER_LAP = 2 * MSHRS + 4;
  localparam int TIDX_W = (ROB_W > WDB_W) ? ROB_W : WDB_W;

  logic clk = 1'b0;
  logic rst_n = 1'b0;
  always #1 clk = ~clk;

  // dut ports
  logic [PIPES-1:0] tag_mlk_valid;
  logic [PIPES*LA_W-1:0] tag_mlk_addr;
  logic [PIPES*SET_W-1:0] tag_mlk_set;
  logic [PIPES-1:0] msh_mlk_hit;
  logic [PIPES*MSHR_W-1:0] msh_mlk_idx;
  logic [PIPES-1:0] msh_mlk_filling;
  logic [PIPES-1:0] msh_mlk_prefetch;
  logic [PIPES-1:0] msh_mlk_has_read;
  logic [PIPES-1:0] msh_mlk_tgt_full;
  logic [PIPES-1:0] msh_mlk_noalloc;
  logic [PIPES*WAYS-1:0] msh_mlk_busy;
  logic [PIPES-1:0] tag_mcmd_valid;
  logic [PIPES*MCMD_W-1:0] tag_mcmd_op;
  logic [PIPES*MSHR_W-1:0] tag_mcmd_idx;
  logic [PIPES*LA_W-1:0] tag_mcmd_addr;
  logic [PIPES*SET_W-1:0] tag_mcmd_set;
  logic [PIPES*WAY_W-1:0] tag_mcmd_way;
  logic [PIPES-1:0] tag_mcmd_noalloc;
  logic [PIPES-1:0] tag_mcmd_prefetch;
  logic [PIPES*PART_W-1:0] tag_mcmd_part;
  logic [PIPES*TGT_KIND_W-1:0] tag_mcmd_tgt;
  logic [PIPES*ROB_W-1:0] tag_mcmd_rob;
  logic [PIPES*WDB_W-1:0] tag_mcmd_wdb;
  logic [PIPES*DATA_W-1:0] tag_mcmd_data;
  logic [PIPES*STRB_W-1:0] tag_mcmd_strb;
  logic [PIPES-1:0] tag_mcmd_from_wbb;
  logic [PIPES-1:0] tag_mcmd_fire;
  logic [PIPES-1:0] tag_mcmd_promote;
  logic [PIPES-1:0] tag_s5_commit;
  logic [PIPES-1:0] tag_s5_leave;
  logic [PIPES-1:0] tag_s5_hold;
  logic [PIPES-1:0] tag_cand_valid;
  logic [PIPES*MSRC_W-1:0] tag_cand_src;
  logic [PIPES*LA_W-1:0] tag_cand_addr;
  logic [PIPES*PART_W-1:0] tag_cand_part;
  logic [PIPES-1:0] tag_cand_miss;
  logic [PIPES-1:0] tag_cand_alloc;
  logic [PIPES*NAK_W-1:0] wbb_push_nak;
  logic msh_wake_evt;
  logic [PIPES-1:0] tag_cand_mhit;
  logic [PIPES*MSHR_W-1:0] tag_cand_midx;
  logic [PIPES*NAK_W-1:0] msh_ans_nak;
  logic [PIPES-1:0] msh_ans_room;
  logic [PIPES*MSHR_W-1:0] msh_ans_idx;
  logic [PARTS*ROOM_W-1:0] qos_mshr_room;
  logic [PARTS*ROOM_W-1:0] qos_pf_room;
  logic [PARTS-1:0] qos_free_part;
  logic [PARTS-1:0] msh_wake_part;
  logic [PARTS-1:0] axs_quota_wait;
  logic [PARTS-1:0] axs_mshr_wait;
  logic [MSHR_CNT_W-1:0] msh_free_cnt;
  logic msh_free_evt;
  logic [PIPES-1:0] msh_alloc_evt;
  logic [PIPES*PART_W-1:0] msh_alloc_part;
  logic [PIPES-1:0] msh_alloc_pf;
  logic msh_rel_evt;
  logic [PART_W-1:0] msh_rel_part;
  logic msh_rel_pf;
  logic msh_mrd_valid;
  logic mem_mrd_ready;
  logic [MSHR_W-1:0] msh_mrd_idx;
  logic [LA_W-1:0] msh_mrd_addr;
  logic msh_mrd_demand;
  logic mem_mrsp_valid;
  logic msh_mrsp_ready;
  logic [MSHR_W-1:0] mem_mrsp_idx;
  logic [DATA_W-1:0] mem_mrsp_data;
  logic [1:0] mem_mrsp_resp;
  logic wbb_fwd_valid;
  logic [MSHR_W-1:0] wbb_fwd_mshr;
  logic [DATA_W-1:0] wbb_fwd_data;
  logic [ECC_WORDS-1:0] wbb_fwd_poison;
  logic msh_fill_valid;
  logic dat_fill_ready;
  logic [1:0] msh_fill_bank;
  logic [DROW_W-1:0] msh_fill_row;
  logic [DATA_W-1:0] msh_fill_data;
  logic [ECC_WORDS-1:0] msh_fill_poison;
  logic msh_rret_valid;
  logic axs_mret_ready;
  logic [ROB_W-1:0] msh_rret_rob;
  logic [DATA_W-1:0] msh_rret_data;
  logic [1:0] msh_rret_resp;
  logic msh_wdone_valid;
  logic [WDB_W-1:0] msh_wdone_wdb;
  logic [1:0] msh_wdone_resp;
  logic [PIPES-1:0] msh_fupd_valid;
  logic [PIPES-1:0] tag_fupd_ready;
  logic [SET_W-1:0] msh_fupd_set;
  logic [WAY_W-1:0] msh_fupd_way;
  logic [LA_W-1:0] msh_fupd_addr;
  logic msh_err_valid;
  logic [ERR_W-1:0] msh_err_code;
  logic [LA_W-1:0] msh_err_info;

  // requests: the next one shown as the candidate, and the one in stage 5
  typedef struct {
    bit valid;
    int kind;  // 0 read, 1 write, 2 prefetch
    logic [LA_W-1:0] line;
    int part;
    bit hit;
    int idx;
    logic [WAY_W-1:0] way;
    bit noalloc;
    bit from_wbb;
    int rob;
    int wdb;
    logic [DATA_W-1:0] data;
    logic [STRB_W-1:0] strb;
    bit use_cmd;
    bit force_commit;
    bit push_part;
    int holds;
    bit end_leave;
    int held_n;
    bit tag_miss;
    bit drop_promise;
    int kept_n;
  } req_t;

  req_t nx[PIPES];
  req_t s5[PIPES];
  int act[PIPES];  // 0 commit, 1 hold, 2 leave, drawn each cycle
  int fire_cnt[PIPES];
  int d_holds[PIPES];
  bit d_leave[PIPES];
  bit gen_pf_only;
  bit gen_one_part;
  // directed controls: forwards instead of memory reads, promises dropped, fills held back
  bit d_from_wbb;
  bit d_drop[PIPES];
  bit rsp_hold;
  bit drop_first;
  int dropped_pipe;
  bit fwd_hold;
  // the merge of the fill sweep: its first answer and what the model said then
  int sw_e = -1;
  int sw_ans_cycle;
  bit sw_line_ok;
  bit sw_pending;
  int stat_skip;
  logic [NAK_W-1:0] d_naks[PIPES][$];
  bit force_hold[PIPES];

  // stage-5 outcome from the registered answer, as the pipe decides it
  always_comb begin
    for (int p = 0; p < PIPES; p++) begin
      automatic logic [NAK_W-1:0] nak = msh_ans_nak[p*NAK_W+:NAK_W];
      tag_s5_commit[p] = 1'b0;
      tag_s5_hold[p] = 1'b0;
      tag_s5_leave[p] = 1'b0;
      if (s5[p].valid) begin
        if (force_hold[p]) tag_s5_hold[p] = 1'b1;
        else if (s5[p].force_commit) begin
          // directed: hold a given number of cycles, then leave or commit as the answer allows;
          // the first request told to drop its promise keeps it two cycles and leaves
          if (s5[p].drop_promise && drop_first && nak == NAK_NONE) begin
            if (s5[p].kept_n < 2) tag_s5_hold[p] = 1'b1;
            else tag_s5_leave[p] = 1'b1;
          end else if (s5[p].held_n < s5[p].holds) tag_s5_hold[p] = 1'b1;
          else if (s5[p].end_leave) tag_s5_leave[p] = 1'b1;
          else if (nak == NAK_NONE) tag_s5_commit[p] = 1'b1;
          else if (nak == NAK_POOL && s5[p].kind != 2) tag_s5_hold[p] = 1'b1;
          else tag_s5_leave[p] = 1'b1;
        end else if (!s5[p].use_cmd || nak == NAK_NONE) begin
          if (s5[p].force_commit || act[p] == 0) tag_s5_commit[p] = 1'b1;
          else if (act[p] == 1) tag_s5_hold[p] = 1'b1;
          else tag_s5_leave[p] = 1'b1;
        end else if (nak == NAK_POOL && s5[p].kind != 2 && act[p] != 2) tag_s5_hold[p] = 1'b1;
        else tag_s5_leave[p] = 1'b1;
      end
      tag_mcmd_fire[p] = tag_s5_commit[p] && tag_mcmd_valid[p];
    end
  end

  fl_msh #(
      .BUILD(BUILD)
  ) dut (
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
      .tag_mcmd_data(tag_mcmd_data),
      .tag_mcmd_strb(tag_mcmd_strb),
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
      .wbb_push_nak(wbb_push_nak),
      .tag_cand_mhit(tag_cand_mhit),
      .tag_cand_midx(tag_cand_midx),
      .msh_ans_nak(msh_ans_nak),
      .msh_ans_room(msh_ans_room),
      .msh_ans_idx(msh_ans_idx),
      .qos_mshr_room(qos_mshr_room),
      .qos_pf_room(qos_pf_room),
      .qos_free_part(qos_free_part),
      .axs_quota_wait(axs_quota_wait),
      .axs_mshr_wait(axs_mshr_wait),
      .msh_free_cnt(msh_free_cnt),
      .msh_free_evt(msh_free_evt),
      .msh_wake_evt(msh_wake_evt),
      .msh_wake_part(msh_wake_part),
      .msh_alloc_evt(msh_alloc_evt),
      .msh_alloc_part(msh_alloc_part),
      .msh_alloc_pf(msh_alloc_pf),
      .msh_rel_evt(msh_rel_evt),
      .msh_rel_part(msh_rel_part),
      .msh_rel_pf(msh_rel_pf),
      .msh_mrd_valid(msh_mrd_valid),
      .mem_mrd_ready(mem_mrd_ready),
      .msh_mrd_idx(msh_mrd_idx),
      .msh_mrd_addr(msh_mrd_addr),
      .msh_mrd_demand(msh_mrd_demand),
      .mem_mrsp_valid(mem_mrsp_valid),
      .msh_mrsp_ready(msh_mrsp_ready),
      .mem_mrsp_idx(mem_mrsp_idx),
      .mem_mrsp_data(mem_mrsp_data),
      .mem_mrsp_resp(mem_mrsp_resp),
      .wbb_fwd_valid(wbb_fwd_valid),
      .wbb_fwd_mshr(wbb_fwd_mshr),
      .wbb_fwd_data(wbb_fwd_data),
      .wbb_fwd_poison(wbb_fwd_poison),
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
      .msh_err_info(msh_err_info)
  );

  int cycle;
  int errors;
  int seed;

  function automatic void fail(string msg);
    $error("cycle %0d: %s", cycle, msg);
    errors++;
  endfunction

  function automatic logic [DATA_W-1:0] rand_line();
    logic [DATA_W-1:0] d;
    for (int i = 0; i < DATA_W / 32; i++) d[i*32+:32] = $urandom;
    return d;
  endfunction

  // lines: pipe = set bit 0, set taken from the low address bits
  logic [LA_W-1:0] lines[PIPES][LINES_PER_PIPE];
  logic [DATA_W-1:0] mem_image[logic [LA_W-1:0]];

  function automatic logic [SET_W-1:0] set_of(logic [LA_W-1:0] line);
    return line[SET_W-1:0];
  endfunction

  function automatic logic [DROW_W-1:0] row_of(logic [SET_W-1:0] set, logic [WAY_W-1:0] way);
    logic [DROW_W-1:0] r;
    if (SET_W > 2) r = DROW_W'({set >> 2, way});
    else r = DROW_W'(way);
    return r;
  endfunction

  // reference mshrs
  typedef struct {
    bit write;
    int tag;
    logic [DATA_W-1:0] data;
    logic [STRB_W-1:0] strb;
    bit answered;
  } target_t;

  typedef struct {
    bit live;
    logic [LA_W-1:0] line;
    logic [SET_W-1:0] set;
    logic [WAY_W-1:0] way;
    bit noalloc;
    bit pf;
    bit boost;
    bit pf_alloc;
    bit from_wbb;
    int part;
    bit rd_pend;
    int pend_since;
    bit arrived;
    bit filled;
    int fill_cycle;
    bit written;
    bit written_late;
    logic [DATA_W-1:0] base;
    logic [1:0] resp;
    logic [ECC_WORDS-1:0] poison;
    target_t tgts[$];
  } ent_t;

  ent_t ents[MSHRS];
  int held[PARTS];
  int part_max[PARTS];
  int free_model;
  bit rob_busy[ROBS];
  bit wdb_busy[WDBS];

  function automatic logic [DATA_W-1:0] merged(int e);
    logic [DATA_W-1:0] d = ents[e].base;
    foreach (ents[e].tgts[k]) begin
      if (ents[e].tgts[k].write) begin
        for (int b = 0; b < STRB_W; b++) begin
          if (ents[e].tgts[k].strb[b]) d[b*8+:8] = ents[e].tgts[k].data[b*8+:8];
        end
      end
    end
    return d;
  endfunction

  function automatic bit has_read(int e);
    foreach (ents[e].tgts[k]) if (!ents[e].tgts[k].write) return 1;
    return 0;
  endfunction

  function automatic bit all_answered(int e);
    foreach (ents[e].tgts[k]) if (!ents[e].tgts[k].answered) return 0;
    return 1;
  endfunction

  function automatic int next_target(int e);
    foreach (ents[e].tgts[k]) if (!ents[e].tgts[k].answered) return k;
    return -1;
  endfunction

  // an accepted fill-side update keeps the way busy one cycle beyond the finish
  function automatic bit way_busy(int e);
    return !ents[e].noalloc && (!ents[e].written || ents[e].written_late);
  endfunction

  // the quota count lags the release by a cycle; the owner adds it to a room of one or more, and
  // a room of zero waits a cycle for the count, since the partition may be above a lowered MSHR_MAX
  function automatic int room_now(int part);
    automatic int room = qos_mshr_room[part*ROOM_W+:ROOM_W];
    if (msh_rel_evt && msh_rel_part == part && room != 0) room++;
    return room;
  endfunction

  function automatic bit room_soon(int part);
    return msh_rel_evt && msh_rel_part == part && qos_mshr_room[part*ROOM_W+:ROOM_W] == 0;
  endfunction

  function automatic bit ent_done(int e);
    return ents[e].live && ents[e].filled && all_answered(e) &&
        (ents[e].noalloc || ents[e].written);
  endfunction

  // memory responses and forwards waiting to be delivered
  typedef struct {
    int idx;
    int due;
  } due_t;
  due_t rsp_q[$];
  due_t fwd_q[$];
  logic [DATA_W-1:0] fwd_data[MSHRS];
  logic [ECC_WORDS-1:0] fwd_poison[MSHRS];

  // per-pipe request generator
  typedef enum {
    G_IDLE,
    G_LOOKED,
    G_WAIT,
    G_STAGE,
    G_CMD
  } gen_state_t;
  gen_state_t gen_state[PIPES];
  logic [LA_W-1:0] gen_line[PIPES];
  int gen_kind[PIPES];  // 0 read, 1 write, 2 prefetch
  int gen_part[PIPES];
  int gen_delay[PIPES];
  bit lk_hit_c[PIPES];
  int lk_idx_c[PIPES];
  bit lk_filling_c[PIPES];
  logic [WAYS-1:0] lk_busy_c[PIPES];

  // expected lookup answers, compared the cycle after
  bit exp_lk_valid[PIPES];
  bit exp_hit[PIPES];
  int exp_idx[PIPES];
  bit exp_filling[PIPES];
  bit exp_pf[PIPES];
  bit exp_has_read[PIPES];
  bit exp_full[PIPES];
  bit exp_noalloc[PIPES];
  logic [WAYS-1:0] exp_busy[PIPES];

  bit mrsp_taken;
  int stat_alloc;
  int stat_merge;
  int stat_nak[5];
  int stat_rret;
  int stat_wdone;
  int stat_err;
  int stat_fwd;
  int stat_promote;
  int stat_mnt_promote;
  int stat_contest;
  int stat_soon;
  int stat_room_alone;
  int stat_room_shared;
  int stat_deep;
  int stat_wait_promote;
  int stat_wait_raise;
  int stat_wait_pf_nak;
  int prio_pipe;
  // the senior pipe resets to pipe 0 and changes when its stage 5 commits or leaves
  int senior;
  // a held request's allocation promise, given back, raises the free event unless it is taken again
  bit held_rel[PIPES];
  int held_rel_part[PIPES];
  bit directed_on;
  int max_fill_to_rel;
  // the release is seen a cycle after the entry finishes, an update a cycle after its handshake
  int rel_due_e = -1;
  int rel_due_part;
  bit rel_due_pf;
  int fu_taken_e = -1;
  int fu_late_e = -1;
  int max_fill_to_write;
  int last_progress;
  int last_mrd_offer;
  bit generate_on;
  int err_pct;
  int rdy_pct;
  int mrd_pct;

  // lookup expectation from the model as it stands before this edge
  task automatic expect_lookup(int p, logic [LA_W-1:0] line, logic [SET_W-1:0] set);
    exp_lk_valid[p] = 1;
    exp_hit[p] = 0;
    exp_idx[p] = 0;
    exp_filling[p] = 0;
    exp_pf[p] = 0;
    exp_has_read[p] = 0;
    exp_full[p] = 0;
    exp_noalloc[p] = 0;
    exp_busy[p] = '0;
    for (int e = 0; e < MSHRS; e++) begin
      if (!ents[e].live) continue;
      if (ents[e].line == line) begin
        exp_hit[p] = 1;
        exp_idx[p] = e;
        exp_filling[p] = ents[e].filled;
        exp_pf[p] = ents[e].pf;
        exp_has_read[p] = has_read(e);
        exp_full[p] = ents[e].tgts.size() == TARGETS;
        exp_noalloc[p] = ents[e].noalloc;
      end
      if (way_busy(e) && ents[e].set == set) exp_busy[p][ents[e].way] = 1;
    end
  endtask

  task automatic check_lookup(int p);
    if (!exp_lk_valid[p]) return;
    if (msh_mlk_hit[p] !== exp_hit[p])
      fail($sformatf("pipe %0d lookup hit %b, model %b", p, msh_mlk_hit[p], exp_hit[p]));
    if (msh_mlk_busy[p*WAYS+:WAYS] !== exp_busy[p])
      fail($sformatf("pipe %0d busy %b, model %b", p, msh_mlk_busy[p*WAYS+:WAYS], exp_busy[p]));
    if (exp_hit[p] && msh_mlk_hit[p]) begin
      if (msh_mlk_idx[p*MSHR_W+:MSHR_W] != exp_idx[p]) fail($sformatf("pipe %0d lookup idx", p));
      if (msh_mlk_filling[p] !== exp_filling[p]) fail($sformatf("pipe %0d lookup filling", p));
      if (msh_mlk_prefetch[p] !== exp_pf[p]) fail($sformatf("pipe %0d lookup prefetch", p));
      if (msh_mlk_has_read[p] !== exp_has_read[p]) fail($sformatf("pipe %0d lookup has_read", p));
      if (msh_mlk_tgt_full[p] !== exp_full[p]) fail($sformatf("pipe %0d lookup tgt_full", p));
      if (msh_mlk_noalloc[p] !== exp_noalloc[p]) fail($sformatf("pipe %0d lookup noalloc", p));
    end
  endtask

  function automatic int room_of(int part);
    int r = part_max[part] - held[part];
    return (r > ROOM_TOP) ? ROOM_TOP : (r < 0) ? 0 : r;
  endfunction

  // checks and model updates at each edge, on the values the dut shows before it
  // promises as the answers show them, and the facts each answer was made on
  bit prom_v[PIPES];
  bit prom_alloc[PIPES];
  int prom_idx[PIPES];
  int prom_part[PIPES];
  bit prom_pf[PIPES];
  typedef struct {
    bit valid;
    bit merge;
    bit pf;
    bit wr;
    int idx;
    int part;
    bit line_ok;
    int free_after;
    int room;
    int pend;
    bit firm;
    int tokens;
    int pend_pf;
    bit waiting;
    bit first;
    bit other_claim;
    int other_part;
    bit skip;
  } fact_t;
  fact_t fact[PIPES];
  bit fired_prev[PIPES];
  int fired_part_prev[PIPES];
  bit fired_pf_prev[PIPES];
  bit free_due;
  logic [PARTS-1:0] free_part_due;
  logic [PARTS-1:0] qos_free_prev;
  int frozen_fills;
  bit soon[PARTS];
  int soon_age[PARTS];
  int stat_hold;
  int stat_leave;
  int stat_release;
  int stat_token;
  int promo_e = -1;
  int promo_offer;
  int promo_sent;
  int promo_gap;

  // checks and model updates at each edge, on the values the dut shows before it
  always @(posedge clk) begin
    if (rst_n) begin
      bit grant[PIPES];
      bit rel[PIPES];
      bit answered[PIPES];
      bit soon_now[PARTS];
      cycle++;
      if (fu_late_e >= 0) begin
        ents[fu_late_e].written_late = 0;
        fu_late_e = -1;
      end
      if (fu_taken_e >= 0) begin
        ents[fu_taken_e].written = 1;
        ents[fu_taken_e].written_late = 1;
        fu_late_e = fu_taken_e;
        fu_taken_e = -1;
      end

      for (int p = 0; p < PIPES; p++) check_lookup(p);
      for (int p = 0; p < PIPES; p++) begin
        exp_lk_valid[p] = 0;
        if (tag_mlk_valid[p])
          expect_lookup(p, tag_mlk_addr[p*LA_W+:LA_W], tag_mlk_set[p*SET_W+:SET_W]);
      end

      // promises shown now
      for (int p = 0; p < PIPES; p++) begin
        prom_v[p] = s5[p].valid && msh_ans_nak[p*NAK_W+:NAK_W] == NAK_NONE;
        prom_alloc[p] = !s5[p].hit;
        prom_idx[p] = msh_ans_idx[p*MSHR_W+:MSHR_W];
        prom_part[p] = s5[p].part;
        prom_pf[p] = s5[p].kind == 2;
      end
      begin
        automatic int promised = 0;
        automatic int live = 0;
        for (int p = 0; p < PIPES; p++) if (prom_v[p] && prom_alloc[p]) promised++;
        for (int e = 0; e < MSHRS; e++) live += ents[e].live;
        free_model = MSHRS - live - promised;
        if (msh_free_cnt != MSHRS - live)
          fail($sformatf("free count %0d, model %0d (%0d live, %0d promised)", msh_free_cnt, free_model, live,
                         promised));
        if (prom_v[0] && prom_v[1] && prom_idx[0] == prom_idx[1]) fail("one entry promised to both pipes");
      end

      prio_pipe = senior;

      // answers against the facts they were made on
      for (int p = 0; p < PIPES; p++) begin
        automatic logic [NAK_W-1:0] nak = msh_ans_nak[p*NAK_W+:NAK_W];
        // a tag hit outside the mshrs and a probe that hit one need no answer and get no promise
        if (s5[p].valid && fact[p].skip) begin
          stat_skip++;
          if (nak == NAK_NONE) fail($sformatf("pipe %0d promise for a request that needs no mshr", p));
        end
        if (msh_ans_room[p] && !(s5[p].valid && fact[p].valid && !fact[p].merge && nak == NAK_POOL))
          fail($sformatf("pipe %0d room cause on answer %0d", p, nak));
        if (!s5[p].valid || !fact[p].valid) continue;
        if (nak > NAK_TOKEN) begin
          fail($sformatf("pipe %0d answer %0d is no answer code", p, nak));
          continue;
        end
        stat_nak[nak]++;
        if (fact[p].merge) begin
          if (!fact[p].line_ok && nak != NAK_LINE)
            fail($sformatf("pipe %0d merge into %0d should be refused, answered %0d", p, fact[p].idx, nak));
          if (fact[p].line_ok && !(nak == NAK_NONE || (fact[p].wr && nak == NAK_POOL)))
            fail($sformatf("pipe %0d merge into %0d refused with %0d", p, fact[p].idx, nak));
          if (nak == NAK_NONE && prom_idx[p] != fact[p].idx) fail("merge promise names another entry");
        end else begin
          automatic bit pf = fact[p].pf;
          automatic bit pool = pf ? fact[p].free_after > MSHR_RSV : fact[p].free_after > 0;
          automatic bit room = fact[p].room - fact[p].pend >= 1;
          automatic bit tok = fact[p].tokens - fact[p].pend_pf >= 1;
          automatic bit all_ok = pool && room && !(pf && fact[p].waiting) && (!pf || tok);
          automatic logic [NAK_W-1:0] pool_cause = (pf && fact[p].waiting) ? NAK_PART : (pf && !tok) ? NAK_TOKEN :
              NAK_POOL;
          automatic bit tok_taken = !fact[p].first && fact[p].other_claim && fact[p].tokens - fact[p].pend_pf < 2;
          if (nak == NAK_LINE) fail($sformatf("pipe %0d alloc answered NAK_LINE", p));
          if (nak == NAK_NONE && !all_ok)
            fail($sformatf("pipe %0d alloc promised: free %0d room %0d-%0d tokens %0d-%0d waiting %b", p,
                           fact[p].free_after, fact[p].room, fact[p].pend, fact[p].tokens, fact[p].pend_pf,
                           fact[p].waiting));
          // an empty pool makes a demand miss wait in stage 5 even at its quota, and a probe's quota wait
          // and token are judged ahead of the pool, also of the other pipe's claim on the last token
          if (!pool && nak != pool_cause)
            fail($sformatf("pipe %0d alloc with an empty pool answered %0d", p, nak));
          if (pf && fact[p].waiting && nak != NAK_PART)
            fail($sformatf("pipe %0d probe of a waiting partition answered %0d", p, nak));
          if (pf && !fact[p].waiting && !tok && nak != NAK_TOKEN)
            fail($sformatf("pipe %0d probe without a token answered %0d", p, nak));
          if (nak == NAK_PART && !((pf && fact[p].waiting) || (!room && fact[p].firm)))
            fail($sformatf("pipe %0d NAK_PART with room", p));
          // past the pool, wait and token, a partition at its quota waits, or is refused where its room is
          // firmly gone (an answer that finishes in the same cycle also makes it wait, which the facts lack)
          if (pool && !room && !(pf && (fact[p].waiting || !tok)) && !(nak == NAK_POOL || (fact[p].firm && nak == NAK_PART)))
            fail($sformatf("pipe %0d alloc over its quota (firm %b) answered %0d", p, fact[p].firm, nak));
          if (nak == NAK_TOKEN && !(pf && (!tok || tok_taken))) fail($sformatf("pipe %0d NAK_TOKEN with a token", p));
          if (nak == NAK_TOKEN) stat_token++;
          if (nak == NAK_PART && pf && fact[p].waiting && room) stat_wait_pf_nak++;
          if (nak == NAK_POOL && pool && !room && !fact[p].firm) stat_soon++;
          if (nak == NAK_NONE && fact[p].pend >= 2) stat_deep++;
          // The room cause marks exactly the pool answers given on the partition's room, alone or
          // after the other pipe claimed the same partition. A write may lose it to a merge queue
          // that the model does not keep, and a probe's token row stands ahead of the shared room.
          begin
            automatic int o = 1 - p;
            automatic bit claim = fact[o].valid && !fact[o].merge && msh_ans_nak[o*NAK_W+:NAK_W] == NAK_NONE;
            automatic bit pool_shared = pf ? fact[p].free_after > MSHR_RSV + 1 : fact[p].free_after > 1;
            automatic bit room_alone = nak == NAK_POOL && pool && !room && fact[p].room != 0 &&
                !(pf && (fact[p].waiting || !tok));
            automatic bit room_shared = !fact[p].first && claim && fact[p].other_part == fact[p].part && all_ok &&
                fact[p].room - fact[p].pend < 2 && pool_shared;
            automatic bit exact = !fact[p].wr && !(pf && room_shared);
            if (msh_ans_room[p] && !(room_alone || room_shared))
              fail($sformatf("pipe %0d room cause without a short room: answer %0d free %0d room %0d-%0d", p, nak,
                             fact[p].free_after, fact[p].room, fact[p].pend));
            if (exact && !msh_ans_room[p] && (room_alone || room_shared))
              fail($sformatf("pipe %0d pool answer on a short room without the room cause: free %0d room %0d-%0d",
                             p, fact[p].free_after, fact[p].room, fact[p].pend));
            if (msh_ans_room[p] && room_alone) stat_room_alone++;
            if (msh_ans_room[p] && room_shared && !room_alone) stat_room_shared++;
          end
          if (nak == NAK_POOL && all_ok && !fact[p].wr) begin
            if (fact[p].first) fail($sformatf("pipe %0d NAK_POOL with room while judged first", p));
            else if (!fact[p].other_claim) fail($sformatf("pipe %0d NAK_POOL with room", p));
            else stat_contest++;
          end
        end
      end
      for (int p = 0; p < PIPES; p++) begin
        fact[p].valid = 0;
        fact[p].skip = 0;
      end
      for (int p = 0; p < PIPES; p++) if (s5[p].valid && s5[p].force_commit) d_naks[p].push_back(msh_ans_nak[p*NAK_W+:NAK_W]);

      // allocation events a cycle after the fire
      for (int p = 0; p < PIPES; p++) begin
        if (msh_alloc_evt[p] != fired_prev[p]) fail("alloc event does not follow the fire");
        else if (msh_alloc_evt[p] && (msh_alloc_part[p*PART_W+:PART_W] != fired_part_prev[p] ||
                                      msh_alloc_pf[p] != fired_pf_prev[p]))
          fail("alloc event fields");
        if (msh_alloc_evt[p]) begin
          held[msh_alloc_part[p*PART_W+:PART_W]]++;
          if (msh_alloc_pf[p]) tok_spent(msh_alloc_part[p*PART_W+:PART_W]);
        end
      end

      // free events of the last cycle's releases
      for (int p = 0; p < PIPES; p++) begin
        if (held_rel[p] && !(prom_v[p] && prom_alloc[p])) begin
          free_due = 1;
          free_part_due[held_rel_part[p]] = 1'b1;
          stat_release++;
        end
        held_rel[p] = 0;
      end
      if (msh_free_evt != (free_due || rel_due_e >= 0 || |qos_free_prev))
        fail($sformatf("free event %b, model %b", msh_free_evt, free_due || rel_due_e >= 0));
      begin
        automatic logic [PARTS-1:0] exp_part = free_part_due | qos_free_prev;
        if (rel_due_e >= 0) exp_part[rel_due_part] = 1'b1;
        if (msh_wake_part !== exp_part) fail($sformatf("wake partitions %b, model %b", msh_wake_part, exp_part));
        if (msh_wake_evt !== msh_free_evt) fail("wake and free events differ");
      end
      free_due = 0;
      free_part_due = '0;
      qos_free_prev = qos_free_part;

      // memory reads
      if (msh_mrd_valid) begin
        automatic int e = msh_mrd_idx;
        if (!ents[e].live || !ents[e].rd_pend)
          fail($sformatf("read offered for mshr %0d not waiting", e));
        else begin
          if (msh_mrd_addr != ents[e].line) fail("read address");
          if (msh_mrd_demand != (!ents[e].pf || ents[e].boost))
            fail($sformatf(
                 "read %0d demand %b, model pf %b promoted %b",
                 e,
                 msh_mrd_demand,
                 ents[e].pf,
                 ents[e].boost
                 ));
          if (!msh_mrd_demand) begin
            for (int d = 0; d < MSHRS; d++) begin
              if (ents[d].live && ents[d].rd_pend && (!ents[d].pf || ents[d].boost) && ents[d].pend_since < cycle - 3 &&
                  d != last_mrd_offer)
                fail($sformatf("prefetch read %0d offered ahead of demand %0d", e, d));
            end
          end
          if (mem_mrd_ready) begin
            due_t r;
            ents[e].rd_pend = 0;
            r.idx = e;
            r.due = rsp_hold ? 1 << 30 : cycle + $urandom_range(4, 40);
            rsp_q.push_back(r);
          end
        end
      end
      last_mrd_offer = msh_mrd_valid ? int'(msh_mrd_idx) : -1;

      // directed promotion: the raised read is offered every lap until memory takes it
      if (promo_e >= 0) begin
        if (msh_mrd_valid && int'(msh_mrd_idx) == promo_e) begin
          if (cycle - promo_offer > promo_gap) promo_gap = cycle - promo_offer;
          promo_offer = cycle;
        end
        if (!ents[promo_e].rd_pend) begin
          promo_sent = cycle;
          promo_e = -1;
        end else if (cycle - promo_offer > OFFER_LAP) begin
          fail($sformatf("directed promotion: read of mshr %0d not offered for %0d cycles", promo_e, OFFER_LAP));
          promo_e = -1;
        end
      end

      // a refused maintenance step raises the prefetch that holds its way to demand order
      for (int p = 0; p < PIPES; p++) begin
        if (!tag_mcmd_promote[p]) continue;
        for (int e = 0; e < MSHRS; e++) begin
          if (ents[e].live && way_busy(e) && ents[e].pf && !ents[e].boost &&
              ents[e].set == tag_mcmd_set[p*SET_W+:SET_W] && ents[e].way == tag_mcmd_way[p*WAY_W+:WAY_W]) begin
            ents[e].boost = 1;
            ents[e].pend_since = cycle;
            if (ents[e].rd_pend) stat_mnt_promote++;
          end
        end
      end

      // the prefetches of a partition whose demand lines wait on its MSHR_MAX are raised as well
      for (int e = 0; e < MSHRS; e++) begin
        if (ents[e].live && ents[e].pf && !ents[e].boost && axs_mshr_wait[ents[e].part]) begin
          ents[e].boost = 1;
          ents[e].pend_since = cycle;
          stat_wait_raise++;
          if (ents[e].rd_pend) stat_wait_promote++;
        end
      end

      // a demand refused on its quota marks its partition waiting until axs_quota_wait shows it
      begin
        automatic bit mark[PARTS];
        for (int q = 0; q < PARTS; q++) mark[q] = 0;
        for (int p = 0; p < PIPES; p++) begin
          if (s5[p].valid && tag_s5_leave[p] && tag_mcmd_valid[p] && s5[p].kind != 2 &&
              (msh_ans_nak[p*NAK_W+:NAK_W] == NAK_PART || msh_ans_room[p] || s5[p].push_part))
            mark[s5[p].part] = 1;
        end
        for (int q = 0; q < PARTS; q++) begin
          soon_now[q] = mark[q] || soon[q];
          if (mark[q]) begin
            soon[q] = 1;
            soon_age[q] = 0;
          end else if (axs_quota_wait[q] || soon_age[q] == 3) soon[q] = 0;
          else if (soon[q]) soon_age[q]++;
        end
      end

      // stage-5 outcomes: fires take their promise, a leave or an unused commit releases it
      for (int p = 0; p < PIPES; p++) begin
        grant[p] = 0;
        rel[p] = 0;
        fired_prev[p] = 0;
        if (!s5[p].valid) continue;
        if (tag_s5_hold[p]) begin
          stat_hold++;
          s5[p].held_n++;
          if (prom_v[p]) s5[p].kept_n++;
        end
        if (tag_s5_leave[p]) stat_leave++;
        if (tag_s5_leave[p] && prom_v[p] && s5[p].drop_promise && drop_first) begin
          drop_first = 0;
          dropped_pipe = p;
        end
        if (prom_v[p] && prom_alloc[p] && tag_s5_hold[p]) begin
          held_rel[p] = 1;
          held_rel_part[p] = prom_part[p];
        end
        if (prom_v[p] && !tag_s5_hold[p] && !tag_mcmd_fire[p]) rel[p] = 1;
        if (!tag_s5_hold[p] && !tag_mcmd_fire[p]) begin
          if (s5[p].kind == 0 && s5[p].rob >= 0) rob_busy[s5[p].rob] = 0;
          if (s5[p].kind == 1 && s5[p].wdb >= 0) wdb_busy[s5[p].wdb] = 0;
        end
        if (tag_mcmd_fire[p]) fire_cnt[p]++;
        if (rel[p] && prom_alloc[p]) begin
          free_due = 1;
          free_part_due[prom_part[p]] = 1'b1;
          stat_release++;
        end
        if (tag_mcmd_fire[p]) begin
          automatic int kind = s5[p].kind;
          automatic int e = prom_idx[p];
          target_t t;
          if (!prom_v[p]) fail("fired without a promise");
          t.write = kind == 1;
          t.tag = t.write ? s5[p].wdb : s5[p].rob;
          t.data = s5[p].data;
          t.strb = s5[p].strb;
          t.answered = 0;
          if (!s5[p].hit) begin
            if (ents[e].live) fail($sformatf("allocated live mshr %0d", e));
            grant[p] = 1;
            fired_prev[p] = 1;
            fired_part_prev[p] = s5[p].part;
            fired_pf_prev[p] = kind == 2;
            ents[e].live = 1;
            ents[e].line = s5[p].line;
            ents[e].set = set_of(s5[p].line);
            ents[e].way = s5[p].way;
            ents[e].noalloc = s5[p].noalloc;
            ents[e].pf = kind == 2;
            ents[e].boost = 0;
            ents[e].pf_alloc = kind == 2;
            ents[e].from_wbb = s5[p].from_wbb;
            ents[e].part = s5[p].part;
            ents[e].rd_pend = !s5[p].from_wbb;
            ents[e].pend_since = cycle;
            ents[e].arrived = 0;
            ents[e].filled = 0;
            ents[e].written = 0;
            ents[e].written_late = 0;
            ents[e].poison = '0;
            ents[e].resp = RESP_OKAY;
            ents[e].tgts.delete();
            if (kind != 2) ents[e].tgts.push_back(t);
            stat_alloc++;
            if (s5[p].from_wbb) begin
              due_t d;
              d.idx = e;
              d.due = fwd_hold ? 1 << 30 : cycle + 2 + $urandom_range(0, 8);
              fwd_data[e] = rand_line();
              fwd_poison[e] = ($urandom_range(0, 9) == 0) ? ECC_WORDS'($urandom) : '0;
              fwd_q.push_back(d);
            end
          end else begin
            if (e != s5[p].idx) fail("merge fired into another entry than its lookup");
            ents[e].tgts.push_back(t);
            if (kind != 2 && ents[e].pf) begin
              ents[e].pf = 0;
              ents[e].pend_since = cycle;
              if (ents[e].rd_pend) stat_promote++;
            end
            stat_merge++;
          end
          if (kind == 0) rob_busy[s5[p].rob] = 1;
          if (kind == 1) wdb_busy[s5[p].wdb] = 1;
        end
      end
      if (grant[0] && grant[1] && prom_idx[0] == prom_idx[1]) fail("both pipes got one index");

      // fills: taken into the receive buffers at the handshake, into the merge queue later
      mrsp_taken = mem_mrsp_valid && msh_mrsp_ready;
      if (mrsp_taken) begin
        automatic int e = mem_mrsp_idx;
        if (!ents[e].live || ents[e].arrived) fail("memory fill for an mshr not waiting for it");
        ents[e].arrived = 1;
        ents[e].base = mem_mrsp_data;
        ents[e].resp = mem_mrsp_resp;
        ents[e].poison = '0;
        foreach (rsp_q[i])
        if (rsp_q[i].idx == e) begin
          rsp_q.delete(i);
          break;
        end
      end
      if (wbb_fwd_valid) begin
        automatic int e = wbb_fwd_mshr;
        if (!ents[e].live || !ents[e].from_wbb || ents[e].arrived)
          fail("forward to an mshr not waiting for it");
        ents[e].arrived = 1;
        ents[e].base = wbb_fwd_data;
        ents[e].resp = RESP_OKAY;
        ents[e].poison = wbb_fwd_poison;
        stat_fwd++;
      end
      // the queue entry is an internal event; it must not reach an entry under a merge promise
      for (int f = 0; f < 2; f++) begin
        automatic bit go = f ? dut.fwd_go : dut.mrsp_go;
        automatic int e = f ? int'(dut.fwd_idx) : int'(dut.mrsp_idx);
        if (!go) continue;
        if (!ents[e].arrived || ents[e].filled) fail($sformatf("fill of mshr %0d queued twice or early", e));
        for (int p = 0; p < PIPES; p++) begin
          if (prom_v[p] && !prom_alloc[p] && prom_idx[p] == e && tag_s5_hold[p] && tag_mcmd_valid[p])
            fail($sformatf("fill of frozen mshr %0d queued", e));
        end
        ents[e].filled = 1;
        ents[e].fill_cycle = cycle;
      end
      for (int e = 0; e < MSHRS; e++) begin
        for (int p = 0; p < PIPES; p++) begin
          if (ents[e].live && ents[e].arrived && !ents[e].filled && prom_v[p] && !prom_alloc[p] && prom_idx[p] == e)
            frozen_fills++;
        end
      end

      // bank write
      if (msh_fill_valid && dat_fill_ready) begin
        automatic int found = -1;
        for (int e = 0; e < MSHRS; e++) begin
          if (ents[e].live && ents[e].filled && !ents[e].noalloc && !ents[e].written && ents[e].resp[1] == 0 &&
              ents[e].set[1:0] == msh_fill_bank && row_of(
                  ents[e].set, ents[e].way
              ) == msh_fill_row)
            found = e;
        end
        if (found < 0) fail("bank write for no filled mshr");
        else begin
          if (msh_fill_data !== merged(found))
            fail($sformatf("bank write data of mshr %0d", found));
          if (msh_fill_poison !== ents[found].poison) fail("bank write poison");
          ents[found].written = 1;
          if (cycle - ents[found].fill_cycle > max_fill_to_write)
            max_fill_to_write = cycle - ents[found].fill_cycle;
        end
      end

      // fill-side update
      for (int p = 0; p < PIPES; p++) begin
        if (msh_fupd_valid[p] && tag_fupd_ready[p]) begin
          automatic int found = -1;
          for (int e = 0; e < MSHRS; e++) begin
            if (ents[e].live && ents[e].filled && !ents[e].noalloc && !ents[e].written && ents[e].resp[1] &&
                ents[e].line == msh_fupd_addr)
              found = e;
          end
          if (found < 0) fail("fill-side update for no failed fill");
          else begin
            if (msh_fupd_set != ents[found].set || msh_fupd_way != ents[found].way || ents[found].set[0] != p)
              fail("fill-side update fields");
            fu_taken_e = found;
          end
        end
      end

      // answers
      if (msh_rret_valid && axs_mret_ready) begin
        automatic int found = -1;
        for (int e = 0; e < MSHRS; e++) begin
          automatic int k = next_target(e);
          if (ents[e].live && ents[e].filled && k >= 0 && !ents[e].tgts[k].write && ents[e].tgts[k].tag == msh_rret_rob)
            found = e;
        end
        if (found < 0) fail($sformatf("read answer rob %0d out of order or unknown", msh_rret_rob));
        else begin
          automatic
          logic [1:0]
          exp_resp = ents[found].resp[1] ? ents[found].resp : (|ents[found].poison) ? RESP_SLVERR : RESP_OKAY;
          if (msh_rret_resp != exp_resp)
            fail($sformatf("read answer resp %0d, model %0d", msh_rret_resp, exp_resp));
          if (!ents[found].resp[1] && msh_rret_data !== merged(found))
            fail($sformatf("read answer data of mshr %0d", found));
          ents[found].tgts[next_target(found)].answered = 1;
          rob_busy[msh_rret_rob] = 0;
          stat_rret++;
        end
      end
      if (msh_wdone_valid) begin
        automatic int found = -1;
        for (int e = 0; e < MSHRS; e++) begin
          automatic int k = next_target(e);
          if (ents[e].live && ents[e].filled && k >= 0 && ents[e].tgts[k].write && ents[e].tgts[k].tag == msh_wdone_wdb)
            found = e;
        end
        if (found < 0) fail($sformatf("write done wdb %0d out of order or unknown", msh_wdone_wdb));
        else begin
          automatic logic [1:0] exp_resp = ents[found].resp[1] ? ents[found].resp : RESP_OKAY;
          if (msh_wdone_resp != exp_resp) fail("write done resp");
          ents[found].tgts[next_target(found)].answered = 1;
          wdb_busy[msh_wdone_wdb] = 0;
          stat_wdone++;
        end
      end
      if (msh_err_valid) begin
        stat_err++;
        if (msh_err_code != ERR_FILL) fail("error code");
      end

      // release exactly when an entry is done
      begin
        automatic int done_n = 0;
        automatic int done_e = -1;
        for (int e = 0; e < MSHRS; e++) begin
          if (ent_done(e)) begin
            done_n++;
            done_e = e;
          end
        end
        if (msh_rel_evt != (rel_due_e >= 0))
          fail(msh_rel_evt ? "release with no finished mshr" :
                             $sformatf("mshr %0d finished but not released", rel_due_e));
        else if (msh_rel_evt && (msh_rel_part != rel_due_part || msh_rel_pf != rel_due_pf))
          fail("release event fields");
        if (rel_due_e >= 0) held[rel_due_part]--;
        rel_due_e = -1;
        if (done_n > 1) fail($sformatf("%0d mshrs finished in one cycle", done_n));
        else if (done_n == 1) begin
          if (ents[done_e].fill_cycle > 0 && cycle - ents[done_e].fill_cycle > max_fill_to_rel)
            max_fill_to_rel = cycle - ents[done_e].fill_cycle;
          ents[done_e].live = 0;
          free_model++;
          last_progress = cycle;
          rel_due_e = done_e;
          rel_due_part = ents[done_e].part;
          rel_due_pf = ents[done_e].pf_alloc;
        end
      end

      // facts for the answers registered at this edge, on the state after this cycle's events
      begin
        automatic bit hq[PIPES];
        automatic int first_pipe;
        for (int p = 0; p < PIPES; p++) begin
          automatic req_t r;
          answered[p] = 0;
          fact[p].skip = 0;
          hq[p] = 0;
          if (tag_s5_hold[p]) begin
            r = s5[p];
            answered[p] = r.use_cmd;
            hq[p] = r.use_cmd;
          end else begin
            r = nx[p];
            answered[p] = r.valid && !(r.kind == 2 && r.hit) && (r.hit || r.tag_miss);
          end
          fact[p].valid = answered[p];
          fact[p].skip = r.valid && !answered[p];
          if (!answered[p]) continue;
          fact[p].merge = r.hit;
          fact[p].pf = r.kind == 2;
          fact[p].wr = r.kind == 1;
          fact[p].idx = r.idx;
          fact[p].part = r.part;
          begin
            automatic int e = r.idx;
            fact[p].line_ok = ents[e].live && ents[e].line == r.line && !ents[e].filled &&
                ents[e].tgts.size() < TARGETS && !(r.kind == 1 && has_read(e));
            if (r.hit && e == sw_e && sw_ans_cycle < 0) begin
              sw_ans_cycle = cycle;
              sw_line_ok = fact[p].line_ok;
              sw_pending = ents[e].arrived && !ents[e].filled;
            end
          end
          begin
            automatic int live = 0;
            automatic int raw = qos_mshr_room[r.part*ROOM_W+:ROOM_W];
            automatic bit rel_now = msh_rel_evt && msh_rel_part == r.part;
            for (int e = 0; e < MSHRS; e++) live += ents[e].live;
            fact[p].free_after = MSHRS - live;
            fact[p].room = (raw != 0 && rel_now) ? raw + 1 : raw;
            fact[p].firm = raw == 0 && !rel_now;
            fact[p].tokens = qos_pf_room[r.part*ROOM_W+:ROOM_W];
            fact[p].waiting = axs_quota_wait[r.part] || soon_now[r.part];
            fact[p].pend = 0;
            fact[p].pend_pf = 0;
            for (int q = 0; q < PIPES; q++) begin
              if (msh_alloc_evt[q] && msh_alloc_part[q*PART_W+:PART_W] == r.part) begin
                fact[p].pend++;
                if (msh_alloc_pf[q]) fact[p].pend_pf++;
              end
              if (grant[q] && prom_part[q] == r.part) begin
                fact[p].pend++;
                if (prom_pf[q]) fact[p].pend_pf++;
              end
            end
          end
        end
        first_pipe = (hq[0] != hq[1]) ? (hq[1] ? 1 : 0) : prio_pipe;
        for (int p = 0; p < PIPES; p++) begin
          fact[p].first = p == first_pipe;
          fact[p].other_claim = answered[1-p];
          fact[p].other_part = answered[1-p] ? fact[1-p].part : -1;
        end
      end

      if (tag_s5_commit[senior] || tag_s5_leave[senior]) senior = 1 - senior;

      // stage 5 loads the next request unless it holds
      for (int p = 0; p < PIPES; p++) begin
        if (s5[p].valid && tag_s5_hold[p]) continue;
        s5[p] = nx[p];
        nx[p].valid = 0;
      end
    end
  end

  // stimulus, driven away from the sampling edge
  int tok_n[PARTS];
  int tok_p[PARTS];
  int tok_left[PARTS];
  int tok_win[PARTS];
  bit tok_model_on;
  int qos_free_pct;

  // token windows as the partition controls keep them: the spend of a reload cycle is not counted
  function automatic void tok_spent(int part);
    if (!tok_model_on) return;
    if (tok_left[part] == 0) fail($sformatf("partition %0d spent a prefetch token it did not have", part));
    else tok_left[part]--;
  endfunction

  function automatic int src_of(int kind);
    return (kind == 0) ? MSRC_READ : (kind == 1) ? MSRC_WRITE : MSRC_PREFETCH;
  endfunction

  // stage 5 and the next request, driven after every step of the falling edge has placed them
  always @(negedge clk) begin
    #0.2;
    if (rst_n) begin
      for (int p = 0; p < PIPES; p++) begin
        tag_mcmd_valid[p] <= s5[p].valid && s5[p].use_cmd;
        tag_mcmd_op[p*MCMD_W+:MCMD_W] <= s5[p].hit ? MCMD_MERGE : MCMD_ALLOC;
        tag_mcmd_idx[p*MSHR_W+:MSHR_W] <= MSHR_W'(s5[p].idx);
        tag_mcmd_addr[p*LA_W+:LA_W] <= s5[p].line;
        if (s5[p].valid) begin
          tag_mcmd_set[p*SET_W+:SET_W] <= set_of(s5[p].line);
          tag_mcmd_way[p*WAY_W+:WAY_W] <= s5[p].way;
        end
        tag_mcmd_noalloc[p] <= s5[p].noalloc;
        tag_mcmd_prefetch[p] <= s5[p].kind == 2;
        tag_mcmd_part[p*PART_W+:PART_W] <= PART_W'(s5[p].part);
        tag_mcmd_tgt[p*TGT_KIND_W+:TGT_KIND_W] <= (s5[p].kind == 0) ? TGT_READ : (s5[p].kind == 1) ? TGT_WRITE : TGT_NONE;
        tag_mcmd_rob[p*ROB_W+:ROB_W] <= ROB_W'(s5[p].rob < 0 ? 0 : s5[p].rob);
        tag_mcmd_wdb[p*WDB_W+:WDB_W] <= WDB_W'(s5[p].wdb < 0 ? 0 : s5[p].wdb);
        tag_mcmd_data[p*DATA_W+:DATA_W] <= s5[p].data;
        tag_mcmd_strb[p*STRB_W+:STRB_W] <= s5[p].strb;
        tag_mcmd_from_wbb[p] <= s5[p].from_wbb;
        tag_cand_valid[p] <= nx[p].valid;
        tag_cand_src[p*MSRC_W+:MSRC_W] <= MSRC_W'(src_of(nx[p].kind));
        tag_cand_addr[p*LA_W+:LA_W] <= nx[p].line;
        tag_cand_part[p*PART_W+:PART_W] <= PART_W'(nx[p].part);
        tag_cand_miss[p] <= nx[p].tag_miss;
        tag_cand_alloc[p] <= !nx[p].hit;
        wbb_push_nak[p*NAK_W+:NAK_W] <= s5[p].push_part ? NAK_PART : NAK_NONE;
        tag_cand_mhit[p] <= nx[p].hit;
        tag_cand_midx[p*MSHR_W+:MSHR_W] <= MSHR_W'(nx[p].idx);
      end
    end
  end

  always @(negedge clk) begin
    if (!rst_n) begin
      tag_mlk_valid <= '0;
      tag_mcmd_valid <= '0;
      tag_mcmd_promote <= '0;
      tag_cand_valid <= '0;
      tag_cand_miss <= '0;
      tag_cand_mhit <= '0;
      tag_cand_midx <= '0;
      tag_cand_src <= '0;
      tag_cand_addr <= '0;
      tag_cand_part <= '0;
      qos_free_part <= '0;
      mem_mrsp_valid <= 1'b0;
      wbb_fwd_valid <= 1'b0;
    end else begin
      // quotas from the model counts, and now and then a partition whose demand lines wait
      for (int q = 0; q < PARTS; q++) begin
        qos_mshr_room[q*ROOM_W+:ROOM_W] <= ROOM_W'(room_of(q));
        if (tok_model_on) begin
          if (tok_win[q] >= tok_p[q] - 1) begin
            tok_win[q] = 0;
            tok_left[q] = tok_n[q];
          end else tok_win[q]++;
          qos_pf_room[q*ROOM_W+:ROOM_W] <= ROOM_W'((tok_left[q] > ROOM_TOP) ? ROOM_TOP : tok_left[q]);
        end else if ($urandom_range(0, 63) == 0 && !directed_on)
          qos_pf_room[q*ROOM_W+:ROOM_W] <= ROOM_W'($urandom_range(0, ROOM_TOP));
        qos_free_part[q] <= $urandom_range(0, 999) < qos_free_pct;
        // a wait on the write-back quota alone raises no prefetch
        if (!generate_on || directed_on) begin
          axs_quota_wait[q] <= 1'b0;
          axs_mshr_wait[q]  <= 1'b0;
        end else if ($urandom_range(0, 127) == 0) begin
          automatic bit waits = ($urandom_range(0, 3) == 0);
          axs_quota_wait[q] <= waits;
          axs_mshr_wait[q]  <= waits && ($urandom_range(0, 2) != 0);
        end
      end

      for (int p = 0; p < PIPES; p++) begin
        automatic int r = $urandom_range(0, 99);
        act[p] = (r < 80) ? 0 : (r < 92) ? 1 : 2;
      end

      // requesters
      for (int p = 0; p < PIPES && !directed_on; p++) begin
        tag_mlk_valid[p] <= 1'b0;
        tag_mcmd_promote[p] <= 1'b0;
        case (gen_state[p])
          G_IDLE: begin
            // now and then a refused maintenance step names a way: mostly one a prefetch holds
            if (generate_on && !s5[p].valid && $urandom_range(0, 5) == 0) begin
              automatic int pick = -1;
              for (int e = 0; e < MSHRS; e++) begin
                if (ents[e].live && ents[e].pf && !ents[e].noalloc && ents[e].set[0] == p && $urandom_range(
                        0, 2
                    ) == 0)
                  pick = e;
              end
              tag_mcmd_promote[p] <= 1'b1;
              if (pick >= 0 && $urandom_range(0, 3) != 0) begin
                tag_mcmd_set[p*SET_W+:SET_W] <= ents[pick].set;
                tag_mcmd_way[p*WAY_W+:WAY_W] <= ents[pick].way;
              end else begin
                tag_mcmd_set[p*SET_W+:SET_W] <= set_of(
                    lines[p][$urandom_range(0, LINES_PER_PIPE-1)]
                );
                tag_mcmd_way[p*WAY_W+:WAY_W] <= WAY_W'($urandom_range(0, WAYS - 1));
              end
            end
            if (generate_on && !nx[p].valid && $urandom_range(0, 3) != 0) begin
              automatic int r = $urandom_range(0, 99);
              gen_line[p] = lines[p][$urandom_range(0, LINES_PER_PIPE-1)];
              // the older request of the pipe never holds the line of a younger one's lookup
              if (!(s5[p].valid && s5[p].line == gen_line[p])) begin
                gen_kind[p] = gen_pf_only ? 2 : (r < 45) ? 0 : (r < 80) ? 1 : 2;
                gen_part[p] = gen_pf_only ? PARTS - 1 : gen_one_part ? 1 : $urandom_range(0, PARTS - 1);
                tag_mlk_valid[p] <= 1'b1;
                tag_mlk_addr[p*LA_W+:LA_W] <= gen_line[p];
                tag_mlk_set[p*SET_W+:SET_W] <= set_of(gen_line[p]);
                gen_state[p] = G_LOOKED;
              end
            end
          end
          G_LOOKED: begin
            lk_hit_c[p] = msh_mlk_hit[p];
            lk_idx_c[p] = msh_mlk_idx[p*MSHR_W+:MSHR_W];
            lk_filling_c[p] = msh_mlk_filling[p];
            lk_busy_c[p] = msh_mlk_busy[p*WAYS+:WAYS];
            gen_delay[p] = ($urandom_range(0, 1) == 0 || gen_one_part) ? 1 : $urandom_range(1, 9);
            gen_state[p] = G_WAIT;
          end
          G_WAIT: begin
            gen_delay[p]--;
            if (gen_delay[p] <= 0) begin
              automatic int rob = -1;
              automatic int wdb = -1;
              automatic int kind = gen_kind[p];
              automatic bit noalloc = $urandom_range(0, 6) == 0;
              automatic bit from_wbb = $urandom_range(0, 9) == 0;
              automatic logic [WAY_W-1:0] way = WAY_W'($urandom_range(0, WAYS - 1));
              gen_state[p] = G_IDLE;
              // the way also avoids the request ahead in stage 5, as victim selection does
              if (s5[p].valid && set_of(s5[p].line) == set_of(gen_line[p]) && !s5[p].noalloc)
                lk_busy_c[p][s5[p].way] = 1'b1;
              for (int e = 0; e < MSHRS; e++)
                if (ents[e].live && way_busy(e) && ents[e].set == set_of(gen_line[p])) lk_busy_c[p][ents[e].way] = 1'b1;
              for (int i = 0; i < WAYS && lk_busy_c[p][way]; i++) way = WAY_W'((way + 1) % WAYS);
              if (lk_busy_c[p][way]) noalloc = 1;
              if (kind == 0) begin
                for (int i = 0; i < ROBS; i++) begin
                  automatic int c = (i * PIPES + p) % ROBS;
                  if (!rob_busy[c]) begin
                    rob = c;
                    break;
                  end
                end
              end
              if (kind == 1) begin
                for (int i = 0; i < WDBS; i++) begin
                  automatic int c = (i * PIPES + p) % WDBS;
                  if (!wdb_busy[c]) begin
                    wdb = c;
                    break;
                  end
                end
              end
              // a probe with no free way is dropped, as stage 4 drops it
              if (!((kind == 0 && rob < 0) || (kind == 1 && wdb < 0) || (lk_hit_c[p] && (lk_filling_c[p] || kind == 2)) ||
                    (kind == 2 && lk_busy_c[p][way]))) begin
                nx[p].valid = 1;
                nx[p].kind = kind;
                nx[p].line = gen_line[p];
                nx[p].part = gen_part[p];
                nx[p].hit = lk_hit_c[p];
                nx[p].idx = lk_idx_c[p];
                nx[p].way = way;
                nx[p].noalloc = (kind != 2) && noalloc;
                nx[p].from_wbb = (kind != 2) && from_wbb;
                nx[p].rob = rob;
                nx[p].wdb = wdb;
                nx[p].data = rand_line();
                nx[p].strb = {$urandom, $urandom} & {$urandom, $urandom};
                nx[p].use_cmd = $urandom_range(0, 29) != 0;
                nx[p].push_part = kind != 2 && $urandom_range(0, 49) == 0;
                nx[p].force_commit = 0;
                nx[p].holds = 0;
                nx[p].end_leave = 0;
                nx[p].held_n = 0;
                nx[p].drop_promise = 0;
                nx[p].kept_n = 0;
                // a merge mostly hits in the tags, since its line was allocated a way; a request
                // without a command now and then hits a line no mshr holds
                nx[p].tag_miss = lk_hit_c[p] ? ($urandom_range(0, 3) == 0) :
                    (nx[p].use_cmd || $urandom_range(0, 1) == 0);
                if (rob >= 0) rob_busy[rob] = 1;
                if (wdb >= 0) wdb_busy[wdb] = 1;
              end
            end
          end
          default: gen_state[p] = G_IDLE;
        endcase
      end

      // memory read acceptance and fill handshakes
      mem_mrd_ready  <= $urandom_range(0, 99) < mrd_pct;
      dat_fill_ready <= $urandom_range(0, 99) < rdy_pct;
      axs_mret_ready <= $urandom_range(0, 99) < rdy_pct;
      tag_fupd_ready <= {$urandom_range(0, 99) < rdy_pct, $urandom_range(0, 99) < rdy_pct};

      if (!mem_mrsp_valid || mrsp_taken) begin
        mem_mrsp_valid <= 1'b0;
        foreach (rsp_q[i]) begin
          if (rsp_q[i].due <= cycle) begin
            automatic int e = rsp_q[i].idx;
            automatic int r = $urandom_range(0, 99);
            rsp_q[i].due = 1 << 30;
            mem_mrsp_valid <= 1'b1;
            mem_mrsp_idx   <= MSHR_W'(e);
            if (!mem_image.exists(ents[e].line)) mem_image[ents[e].line] = rand_line();
            mem_mrsp_data <= mem_image[ents[e].line];
            mem_mrsp_resp <= (r < err_pct) ? RESP_SLVERR : (r < 2 * err_pct) ? RESP_DECERR : (r < 50) ? RESP_OKAY : RESP_EXOKAY;
            break;
          end
        end
      end

      wbb_fwd_valid <= 1'b0;
      foreach (fwd_q[i]) begin
        if (fwd_q[i].due <= cycle) begin
          wbb_fwd_valid  <= 1'b1;
          wbb_fwd_mshr   <= MSHR_W'(fwd_q[i].idx);
          wbb_fwd_data   <= fwd_data[fwd_q[i].idx];
          wbb_fwd_poison <= fwd_poison[fwd_q[i].idx];
          fwd_q.delete(i);
          break;
        end
      end
    end
  end

  // directed steps: one request on one pipe, committed when its answer allows
  task automatic directed_req(input int p, input int kind, input logic [LA_W-1:0] line, input int part,
                              input bit hit, input int idx, input logic [WAY_W-1:0] way, input bit noalloc,
                              input int tag, output bit fired);
    int fires;
    while (nx[p].valid) @(negedge clk);
    fires = fire_cnt[p];
    nx[p].valid = 1;
    nx[p].kind = kind;
    nx[p].line = line;
    nx[p].part = part;
    nx[p].hit = hit;
    nx[p].idx = idx;
    nx[p].way = way;
    nx[p].noalloc = noalloc;
    nx[p].from_wbb = 0;
    nx[p].rob = (kind == 0) ? tag : -1;
    nx[p].wdb = (kind == 1) ? tag : -1;
    nx[p].data = rand_line();
    nx[p].strb = {$urandom, $urandom};
    nx[p].use_cmd = 1;
    nx[p].force_commit = 1;
    nx[p].push_part = 0;
    nx[p].holds = d_holds[p];
    nx[p].end_leave = d_leave[p];
    nx[p].held_n = 0;
    nx[p].tag_miss = !hit;
    nx[p].drop_promise = 0;
    nx[p].kept_n = 0;
    if (kind == 0 && tag >= 0) rob_busy[tag] = 1;
    if (kind == 1 && tag >= 0) wdb_busy[tag] = 1;
    do @(negedge clk); while (nx[p].valid || (s5[p].valid && s5[p].line == line));
    fired = fire_cnt[p] != fires;
  endtask

  task automatic directed_alloc(input int p, input logic [LA_W-1:0] line,
                                input logic [WAY_W-1:0] way, input bit noalloc, input bit pf,
                                input int rob, output bit fired);
    directed_req(p, pf ? 2 : 0, line, 1, 0, 0, way, noalloc, rob, fired);
  endtask

  function automatic int free_rob();
    for (int i = 0; i < ROBS; i++) if (!rob_busy[i]) return i;
    return -1;
  endfunction

  function automatic int live_at(logic [LA_W-1:0] line);
    for (int e = 0; e < MSHRS; e++) if (ents[e].live && ents[e].line == line) return e;
    return -1;
  endfunction


  function automatic int live_count();
    int n = 0;
    for (int e = 0; e < MSHRS; e++) n += ents[e].live;
    return n;
  endfunction

  function automatic int free_wdb();
    for (int i = 0; i < WDBS; i++) if (!wdb_busy[i]) return i;
    return -1;
  endfunction

  // waits until no mshr is live and both pipes are empty
  task automatic directed_quiet();
    int t0 = cycle;
    do @(negedge clk);
    while ((live_count() != 0 || nx[0].valid || nx[1].valid || s5[0].valid || s5[1].valid) &&
           cycle - t0 < WATCHDOG);
    if (cycle - t0 >= WATCHDOG) fail("directed step did not drain");
  endtask

  // places a request as the next candidate of its pipe without waiting for it
  task automatic directed_launch(input int p, input int kind, input logic [LA_W-1:0] line, input int part,
                                 input bit hit, input int idx, input bit noalloc, input int tag,
                                 input int holds, input bit leave);
    nx[p].valid = 1;
    nx[p].kind = kind;
    nx[p].line = line;
    nx[p].part = part;
    nx[p].hit = hit;
    nx[p].idx = idx;
    nx[p].way = '0;
    nx[p].noalloc = noalloc;
    nx[p].from_wbb = d_from_wbb && !hit;
    nx[p].rob = (kind == 0) ? tag : -1;
    nx[p].wdb = (kind == 1) ? tag : -1;
    nx[p].data = rand_line();
    nx[p].strb = {$urandom, $urandom};
    nx[p].use_cmd = 1;
    nx[p].force_commit = 1;
    nx[p].push_part = 0;
    nx[p].holds = holds;
    nx[p].end_leave = leave;
    nx[p].held_n = 0;
    nx[p].tag_miss = !hit;
    nx[p].drop_promise = d_drop[p];
    nx[p].kept_n = 0;
    if (kind == 0 && tag >= 0) rob_busy[tag] = 1;
    if (kind == 1 && tag >= 0) wdb_busy[tag] = 1;
    d_naks[p].delete();
  endtask

  function automatic int tag_for(int kind);
    return (kind == 0) ? free_rob() : (kind == 1) ? free_wdb() : -1;
  endfunction

  // The fill of an mshr, from memory or forwarded from the write-back buffer, arrives from three
  // cycles before to three cycles after the cycle in which a read or write merge into it is
  // answered. The model decides each outcome: a fill already in the merge queue refuses the
  // merge, a later one waits for the commit, and every target is answered once.
  task automatic directed_fill_sweep();
    int merged_n = 0;
    int refused_n = 0;
    int pending_n = 0;
    directed_on = 1;
    mrd_pct = 100;
    rdy_pct = 100;
    qos_pf_room = '1;
    for (int src = 0; src < 2; src++) begin
      for (int kind = 0; kind < 2; kind++) begin
        for (int off = -3; off <= 3; off++) begin
          automatic logic [LA_W-1:0] line = lines[0][(src * 14 + kind * 7 + off + 3) % LINES_PER_PIPE];
          automatic int e;
          automatic int k0;
          automatic int merges;
          automatic int t0;
          directed_quiet();
          rsp_hold = 1;
          fwd_hold = 1;
          d_from_wbb = src == 1;
          directed_launch(0, kind, line, 1, 0, 0, 0, tag_for(kind), 0, 0);
          d_from_wbb = 0;
          directed_quiet_pipe(0);
          e = live_at(line);
          if (e < 0) begin
            fail("fill sweep: allocation refused");
            rsp_hold = 0;
            fwd_hold = 0;
            continue;
          end
          t0 = cycle;
          while (ents[e].rd_pend && cycle - t0 < 100) @(negedge clk);
          @(negedge clk);
          k0 = cycle;
          foreach (rsp_q[i]) if (rsp_q[i].idx == e) rsp_q[i].due = k0 + 3 + off;
          foreach (fwd_q[i]) if (fwd_q[i].idx == e) fwd_q[i].due = k0 + 3 + off;
          rsp_hold = 0;
          fwd_hold = 0;
          repeat (3) @(negedge clk);
          merges = stat_merge;
          sw_e = e;
          sw_ans_cycle = -1;
          directed_launch(0, kind, line, 1, 1, e, 0, tag_for(kind), 0, 0);
          directed_quiet();
          sw_e = -1;
          if (sw_ans_cycle < 0) fail("fill sweep: the merge was never answered");
          else if ((stat_merge != merges) != sw_line_ok)
            fail($sformatf("fill sweep: %s %s merge with the fill %0d cycles from its answer %s, model %s",
                           src ? "forward" : "memory", kind ? "write" : "read", off,
                           (stat_merge != merges) ? "merged" : "refused", sw_line_ok ? "merge" : "refuse"));
          if (stat_merge != merges) merged_n++;
          else refused_n++;
          if (sw_line_ok && sw_pending) pending_n++;
        end
      end
    end
    $display("fill sweep: %0d merges taken, %0d refused, %0d with the fill waiting at the answer", merged_n,
             refused_n, pending_n);
    if (merged_n < 4 || refused_n < 4 || pending_n < 2) fail("fill sweep: the fills did not span the answers");
    directed_on = 0;
  endtask

  task automatic directed_quiet_pipe(input int p);
    int t0 = cycle;
    do @(negedge clk); while ((nx[p].valid || s5[p].valid) && cycle - t0 < WATCHDOG);
  endtask

  // Both pipes answer at once, a read on pipe 0 and a write on pipe 1, each an allocation or a
  // merge into an entry of its own pipe, each holding 0 to 2 cycles and then committing or
  // leaving. The fill of a merge's entry arrives while the merge is held, so a leave must free
  // it and a commit must land the target first.
  task automatic directed_orders();
    int n = 0;
    directed_on = 1;
    mrd_pct = 100;
    rdy_pct = 100;
    for (int kinds = 0; kinds < 4; kinds++) begin
      for (int a = 0; a < 6; a++) begin
        for (int b = 0; b < 6; b++) begin
          automatic int fires0;
          automatic int fires1;
          automatic int idx[PIPES];
          automatic bit merge[PIPES];
          automatic logic [LA_W-1:0] line[PIPES];
          automatic int slot = (kinds * 36 + a * 6 + b) % (LINES_PER_PIPE / 2);
          merge[0] = kinds[0];
          merge[1] = kinds[1];
          directed_quiet();
          for (int p = 0; p < PIPES; p++) begin
            line[p] = lines[p][2 * slot + 1];
            idx[p] = 0;
            if (!merge[p]) continue;
            rsp_hold = 1;
            // the entry takes the kind of the merge, since a write may not merge behind a read
            directed_launch(p, p, line[p], 1, 0, 0, 0, tag_for(p), 0, 0);
            directed_quiet_pipe(p);
            idx[p] = live_at(line[p]);
            while (idx[p] >= 0 && ents[idx[p]].rd_pend) @(negedge clk);
          end
          rsp_hold = 0;
          if ((merge[0] && idx[0] < 0) || (merge[1] && idx[1] < 0)) begin
            fail("orders: the entry to merge into was not allocated");
            continue;
          end
          foreach (rsp_q[i]) rsp_q[i].due = cycle + 1 + (a + b) % 3;
          fires0 = fire_cnt[0];
          fires1 = fire_cnt[1];
          directed_launch(0, 0, merge[0] ? line[0] : lines[0][2 * slot], 1, merge[0], idx[0], 1, free_rob(),
                          a / 2, a % 2);
          directed_launch(1, 1, merge[1] ? line[1] : lines[1][2 * slot], 1, merge[1], idx[1], 1, free_wdb(),
                          b / 2, b % 2);
          directed_quiet();
          if ((fire_cnt[0] != fires0) == (a % 2) || (fire_cnt[1] != fires1) == (b % 2))
            fail($sformatf("orders: pipe 0 %s %0d holds %s, pipe 1 %s %0d holds %s, fired %0d %0d",
                           merge[0] ? "merge" : "alloc", a / 2, a % 2 ? "leave" : "commit",
                           merge[1] ? "merge" : "alloc", b / 2, b % 2 ? "leave" : "commit",
                           fire_cnt[0] - fires0, fire_cnt[1] - fires1));
          n++;
        end
      end
    end
    $display("orders: %0d pairs of commit, hold and leave", n);
    directed_on = 0;
  endtask

  // The pool is full and partition PARTS-1 has MSHR_MAX = 1. Demand reads of that partition wait
  // in both pipes. One entry is freed, and whichever request is promised it keeps the promise
  // two cycles and leaves. The other must then be promised the entry and commit.
  task automatic directed_full_pool();
    automatic int part = PARTS - 1;
    automatic int filled_n = 0;
    automatic int fires[PIPES];
    automatic int releases;
    automatic int t0;
    bit fired;
    directed_on = 1;
    mrd_pct = 100;
    rdy_pct = 100;
    automatic int fill_max = part_max[0];
    directed_quiet();
    part_max[part] = 1;
    part_max[0] = MSHRS;
    rsp_hold = 1;
    for (int i = 0; i < MSHRS; i++) begin
      // pipe 0 sends reads and pipe 1 writes while write tags last; the large build has fewer
      // write tags than half its MSHRs, so the rest of the pool is filled with reads
      automatic int p = i % PIPES;
      automatic int kind = p;
      automatic int tag = tag_for(kind);
      if (tag < 0) begin
        kind = 1 - kind;
        tag = tag_for(kind);
      end
      if (tag < 0) break;
      directed_req(p, kind, LA_W'(64'h200000 + 2 * i + p), 0, 0, 0, '0, 1, tag, fired);
      if (fired) filled_n++;
    end
    t0 = cycle;
    while (cycle - t0 < 200 && rsp_q.size() != MSHRS) @(negedge clk);
    if (live_count() != MSHRS || rsp_q.size() != MSHRS) fail($sformatf("full pool: %0d entries live", live_count()));
    for (int p = 0; p < PIPES; p++) fires[p] = fire_cnt[p];
    releases = stat_release;
    drop_first = 1;
    dropped_pipe = -1;
    d_drop[0] = 1;
    d_drop[1] = 1;
    directed_launch(0, 0, lines[0][5], part, 0, 0, 1, free_rob(), 0, 0);
    directed_launch(1, 0, lines[1][5], part, 0, 0, 1, free_rob(), 0, 0);
    d_drop[0] = 0;
    d_drop[1] = 0;
    repeat (6) @(negedge clk);
    // free one entry
    rsp_q[0].due = cycle;
    t0 = cycle;
    while (cycle - t0 < WATCHDOG && fire_cnt[0] == fires[0] && fire_cnt[1] == fires[1]) @(negedge clk);
    foreach (rsp_q[i]) rsp_q[i].due = cycle + 1 + i % 5;
    rsp_hold = 0;
    directed_quiet();
    drop_first = 0;
    if (dropped_pipe < 0) fail("full pool: no request was promised the freed entry");
    else if (stat_release != releases + 1) fail("full pool: the dropped promise was not released once");
    else if (fire_cnt[dropped_pipe] != fires[dropped_pipe]) fail("full pool: the request that dropped its promise fired");
    else if (fire_cnt[1-dropped_pipe] == fires[1-dropped_pipe])
      fail("full pool: the other request was not promised the released entry");
    else if (d_naks[1-dropped_pipe][0] != NAK_POOL || d_naks[1-dropped_pipe][d_naks[1-dropped_pipe].size()-1] != NAK_NONE)
      fail($sformatf("full pool: pipe %0d answers %p", 1 - dropped_pipe, d_naks[1-dropped_pipe]));
    $display("full pool, MSHR_MAX of one: %0d entries filled, pipe %0d dropped its promise, pipe %0d answered %0d times",
             filled_n, dropped_pipe, 1 - dropped_pipe, d_naks[1-dropped_pipe].size());
    part_max[part] = MSHRS;
    part_max[0] = fill_max;
    directed_on = 0;
  endtask

  // MSHR_MAX = 1: a probe's promise makes a demand of its partition wait in stage 5, and the
  // release of that promise wakes it
  task automatic directed_part_max();
    automatic int fires1;
    automatic int part = PARTS - 1;
    directed_on = 1;
    qos_pf_room = '1;
    directed_quiet();
    part_max[part] = 1;
    repeat (3) @(negedge clk);
    fires1 = fire_cnt[1];
    directed_launch(0, 2, lines[0][3], part, 0, 0, 0, -1, 2, 1);
    @(negedge clk);
    directed_launch(1, 0, lines[1][3], part, 0, 0, 0, free_rob(), 0, 0);
    directed_quiet();
    if (fire_cnt[1] == fires1) fail("MSHR_MAX of one: the demand was not woken by the released probe");
    else if (d_naks[1].size() < 2 || d_naks[1][0] != NAK_POOL || d_naks[1][d_naks[1].size()-1] != NAK_NONE)
      fail($sformatf("MSHR_MAX of one: demand answers %p", d_naks[1]));
    else $display("MSHR_MAX of one: demand waited %0d cycles on the probe's promise", d_naks[1].size() - 1);
    part_max[part] = MSHRS;
    directed_on = 0;
  endtask

  // PF_TOKENS of one per window with probes of one partition in both pipes
  task automatic directed_tokens();
    automatic int tokens_before = stat_token;
    automatic int allocs_before = stat_alloc;
    for (int q = 0; q < PARTS; q++) begin
      tok_n[q] = 1;
      tok_p[q] = 6;
      tok_left[q] = 1;
      tok_win[q] = 0;
    end
    tok_model_on = 1;
    gen_pf_only = 1;
    generate_on = 1;
    repeat (600) @(negedge clk);
    generate_on = 0;
    directed_quiet();
    gen_pf_only = 0;
    tok_model_on = 0;
    $display("tokens: %0d probes allocated, %0d token refusals", stat_alloc - allocs_before,
             stat_token - tokens_before);
    if (stat_token == tokens_before || stat_alloc == allocs_before) fail("tokens: no probe refused or allocated");
  endtask

  task automatic directed_promote();
    bit fired;
    int pf_e = -1;
    int k = 0;
    int t0;
    bit promoted = 0;
    bit raised = 0;
    int t_prom = 0;
    logic [LA_W-1:0] pf_line = lines[0][0];
    directed_on = 1;
    qos_pf_room = '1;
    mrd_pct = 25;
    rdy_pct = 100;
    @(negedge clk);
    tag_mlk_valid = '0;
    tag_mcmd_promote = '0;
    t0 = cycle;

    // demand reads first, so that several wait when the prefetch arrives
    while (cycle - t0 < 950) begin
      automatic int rob = free_rob();
      tag_mcmd_promote[0] = 1'b0;
      if (cycle - t0 >= 50 && pf_e < 0) begin
        directed_alloc(0, pf_line, '0, 0, 1, -1, fired);
        pf_e = live_at(pf_line);
        if (!fired || pf_e < 0) begin
          fail("directed promotion: prefetch not allocated");
          break;
        end
        continue;
      end
      if (cycle - t0 >= 350 && !promoted) begin
        if (!ents[pf_e].rd_pend)
          if (BUILD == FL_SMALL) fail("directed promotion: the prefetch read was not held back by demand reads");
        while (s5[0].valid || nx[0].valid) @(negedge clk);
        tag_mcmd_set[0+:SET_W] = set_of(pf_line);
        tag_mcmd_way[0+:WAY_W] = '0;
        tag_mcmd_promote[0] = 1'b1;
        promoted = 1;
        t_prom = cycle;
        promo_sent = -1;
        promo_gap = 0;
        if (ents[pf_e].rd_pend) begin
          promo_offer = cycle;
          promo_e = pf_e;
          raised = 1;
        end
        @(negedge clk);
        tag_mcmd_promote[0] = 1'b0;
      end
      if (rob >= 0 && free_model > MSHR_RSV + 1) begin
        directed_alloc(1, LA_W'(64'h100001 + 2 * k), '0, 1, 0, rob, fired);
        if (fired) k++;
      end else @(negedge clk);
    end
    tag_mcmd_promote = '0;
    mrd_pct = 100;
    while (promo_e >= 0) @(negedge clk);
    directed_on = 0;
    if (!raised)
      $display("directed promotion: %0d demand reads, prefetch read sent before the promotion", k);
    else if (promo_sent >= 0)
      $display(
          "directed promotion: %0d demand reads, prefetch read sent %0d cycles after the promotion, at most %0d between offers",
          k, promo_sent - t_prom, promo_gap);
  endtask

  int live_n;
  initial begin
    if ($value$plusargs("seed=%d", seed)) void'($urandom(seed));
    errors = 0;
    cycle = 0;
    free_model = MSHRS;
    generate_on = 1;
    directed_on = 0;
    tag_mcmd_promote = '0;
    err_pct = 4;
    rdy_pct = 85;
    mrd_pct = 85;
    last_mrd_offer = -1;
    for (int q = 0; q < PARTS; q++) begin
      soon[q] = 0;
      soon_age[q] = 0;
      held[q] = 0;
      part_max[q] = (q == 0) ? 2 : (q == 1) ? MSHRS : $urandom_range(3, MSHRS);
    end
    qos_mshr_room = '1;
    qos_pf_room = '1;
    axs_quota_wait = '0;
    axs_mshr_wait = '0;
    mem_mrd_ready = 1'b0;
    dat_fill_ready = 1'b0;
    axs_mret_ready = 1'b0;
    tag_fupd_ready = '0;
    tok_model_on = 0;
    gen_pf_only = 0;
    gen_one_part = 0;
    qos_free_pct = 3;
    free_due = 0;
    free_part_due = '0;
    qos_free_prev = '0;
    for (int p = 0; p < PIPES; p++) begin
      nx[p].valid = 0;
      s5[p].valid = 0;
      force_hold[p] = 0;
      d_drop[p] = 0;
      fact[p].valid = 0;
      fired_prev[p] = 0;
      fire_cnt[p] = 0;
      act[p] = 0;
      gen_state[p] = G_IDLE;
      exp_lk_valid[p] = 0;
      for (int i = 0; i < LINES_PER_PIPE; i++) begin
        lines[p][i] = LA_W'((i % 6) * 4 + p + (i / 6 + 1) * (1 << SET_W));
        if (set_of(lines[p][i]) % 2 != p) $fatal(1, "line pipe");
      end
    end
    for (int e = 0; e < MSHRS; e++) ents[e].live = 0;
    repeat (4) @(posedge clk);
    @(negedge clk);
    rst_n = 1'b1;

    // traffic moods: normal, error-heavy with slow consumers, slow memory reads, then clean and fast
    repeat (RUN_CYCLES / 3) @(posedge clk);
    err_pct = 15;
    rdy_pct = 50;
    mrd_pct = 50;
    repeat (RUN_CYCLES / 3) @(posedge clk);
    mrd_pct = 8;
    repeat (RUN_CYCLES / 12) @(posedge clk);
    // MSHR_MAX lowered under a full pool, so releases meet a partition above its quota
    part_max[1] = MSHRS / 4;
    repeat (RUN_CYCLES / 12) @(posedge clk);
    part_max[1] = MSHRS;
    err_pct = 0;
    rdy_pct = 100;
    mrd_pct = 100;
    repeat (RUN_CYCLES / 4) @(posedge clk);
    // one partition with a high quota on both pipes, so several of its allocations are uncounted
    gen_one_part = 1;
    repeat (RUN_CYCLES / 12) @(posedge clk);
    gen_one_part = 0;
    generate_on   = 0;

    // drain
    last_progress = cycle;
    do begin
      @(posedge clk);
      live_n = 0;
      for (int e = 0; e < MSHRS; e++) live_n += ents[e].live;
      if (cycle - last_progress > WATCHDOG) begin
        fail($sformatf("watchdog: %0d mshrs stuck", live_n));
        break;
      end
    end while (live_n != 0 || gen_state[0] != G_IDLE || gen_state[1] != G_IDLE || nx[0].valid || nx[1].valid ||
               s5[0].valid || s5[1].valid);
    repeat (4) @(posedge clk);
    directed_fill_sweep();
    directed_orders();
    directed_full_pool();
    directed_part_max();
    directed_tokens();
    directed_promote();
    last_progress = cycle;
    do begin
      @(posedge clk);
      live_n = 0;
      for (int e = 0; e < MSHRS; e++) live_n += ents[e].live;
      if (cycle - last_progress > WATCHDOG) begin
        fail($sformatf("watchdog after the directed steps: %0d mshrs stuck", live_n));
        break;
      end
    end while (live_n != 0);
    repeat (4) @(posedge clk);
    if (msh_free_cnt != MSHRS) fail("pool not empty at the end");

    $display(
        "allocs %0d merges %0d reads answered %0d writes done %0d fill errors %0d forwards %0d promotions %0d",
        stat_alloc, stat_merge, stat_rret, stat_wdone, stat_err, stat_fwd, stat_promote);
    $display("prefetch reads raised by maintenance %0d", stat_mnt_promote);
    $display("allocations waiting on the other pipe's claim %0d", stat_contest);
    $display("holds %0d leaves %0d released allocation promises %0d token refusals %0d fills held by a merge promise %0d",
             stat_hold, stat_leave, stat_release, stat_token, frozen_fills);
    $display("allocations waiting a cycle on an uncounted release %0d", stat_soon);
    $display("pool answers on the partition's room %0d alone, %0d after the other pipe's claim", stat_room_alone,
             stat_room_shared);
    $display("allocations promised behind two or more uncounted ones %0d", stat_deep);
    $display("requests that needed no answer %0d", stat_skip);
    $display(
        "prefetches raised while their partition waits %0d (%0d with the read unsent), prefetches refused for it %0d",
        stat_wait_raise, stat_wait_promote, stat_wait_pf_nak);
    // the traffic is sized for the small build; the others run the same checks without the counts
    if (BUILD == FL_SMALL) begin
      if (stat_contest < 10) fail("too few allocations waiting on the other pipe's claim");
      if (stat_room_alone < 10 || stat_room_shared < 10) fail("too few pool answers on the partition's room");
      if (stat_deep < 10) fail("too few allocations promised behind two or more uncounted ones");
      if (stat_wait_raise < 10 || stat_wait_promote < 2)
        fail("too few prefetches raised while their partition waits");
      if (stat_wait_pf_nak < 10) fail("too few prefetches refused while their partition waits");
      if (stat_mnt_promote < 10) fail("too few prefetch reads raised by maintenance");
      if (stat_skip < 100) fail("too few requests that needed no answer");
      if (stat_hold < 100 || stat_leave < 100 || stat_release < 100 || stat_token < 10 || frozen_fills < 5)
        fail("too few holds, leaves, released promises, token refusals or held fills");
    end
    $display(
        "naks none %0d pool %0d part %0d line %0d, fill to bank write max %0d, fill to release max %0d",
        stat_nak[0], stat_nak[1], stat_nak[2], stat_nak[3], max_fill_to_write, max_fill_to_rel);
    if (BUILD == FL_SMALL && (stat_alloc < 1000 || stat_merge < 100 || stat_rret < 500 || stat_wdone < 200 ||
        stat_err < 10 || stat_fwd < 50 || stat_promote < 2 || stat_nak[1] < 10 || stat_nak[2] < 10 ||
        stat_nak[3] < 10))
      fail("coverage of the run too low");
    if (errors == 0) $display("TEST PASSED");
    else $display("TEST FAILED: %0d errors", errors);
    $finish;
  end

  // the whole run is bounded
  initial begin
    #(2 * (RUN_CYCLES + 20 * WATCHDOG) + 100);
    $display("TEST FAILED: cycle watchdog");
    $finish;
  end

endmodule
