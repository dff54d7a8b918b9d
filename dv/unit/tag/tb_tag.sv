`timescale 1ns / 1ps

module tb_tag;
  parameter integer BUILD = 1;

  `include "fl_params.vh"
  `include "fl_defs.vh"
  `include "fl_tag_req.vh"

  localparam int WATCHDOG = 200000;
  localparam int TP_OWNER = TAG_W;
  localparam int TP_RETAINED = TAG_W + PART_W + 1;
  localparam int TP_DIRTY = TAG_W + PART_W + 2;
  localparam int TP_VALID = TAG_W + PART_W + 3;
  localparam int SETS_USED = (SETS / 2 < 4) ? SETS / 2 : 4;

  logic clk = 1'b0;
  logic rst_n = 1'b0;
  always #1 clk = ~clk;

  // dut ports
  logic mnt_init_start;
  logic tag_init_done;
  logic axs_rd_valid;
  logic tag_rd_ready;
  logic [LA_W-1:0] axs_rd_addr;
  logic [PART_W-1:0] axs_rd_part;
  logic [ROB_W-1:0] axs_rd_rob;
  logic axs_wr_valid;
  logic tag_wr_ready;
  logic [LA_W-1:0] axs_wr_addr;
  logic [PART_W-1:0] axs_wr_part;
  logic [WDB_W-1:0] axs_wr_wdb;
  logic axs_wr_full;
  logic tag_wdb_rd_en;
  logic [WDB_W-1:0] tag_wdb_rd_idx;
  logic [DATA_W-1:0] axs_wdb_rd_data;
  logic [STRB_W-1:0] axs_wdb_rd_strb;
  logic tag_rans_valid;
  logic [ROB_W-1:0] tag_rans_rob;
  logic [1:0] tag_rans_kind;
  logic [1:0] tag_rans_resp;
  logic [WAKE_W-1:0] tag_rans_wake;
  logic tag_rans_now;
  logic tag_rans_quota;
  logic tag_wans_valid;
  logic [WDB_W-1:0] tag_wans_wdb;
  logic [1:0] tag_wans_kind;
  logic [1:0] tag_wans_resp;
  logic [WAKE_W-1:0] tag_wans_wake;
  logic tag_wans_now;
  logic tag_wans_quota;
  logic msh_fupd_valid;
  logic tag_s5_commit;
  logic tag_s5_leave;
  logic tag_s5_hold;
  logic tag_cand_valid;
  logic [MSRC_W-1:0] tag_cand_src;
  logic [LA_W-1:0] tag_cand_addr;
  logic [PART_W-1:0] tag_cand_part;
  logic tag_cand_miss;
  logic tag_cand_alloc;
  logic tag_cand_push;
  logic tag_cand_mhit;
  logic [MSHR_W-1:0] tag_cand_midx;
  logic tag_cand_bhit;
  logic [WBB_W-1:0] tag_cand_bidx;
  logic tag_cand_bfull;
  logic tag_fupd_ready;
  logic [SET_W-1:0] msh_fupd_set;
  logic [WAY_W-1:0] msh_fupd_way;
  logic [LA_W-1:0] msh_fupd_addr;
  logic mnt_req_valid;
  logic tag_mreq_ready;
  logic [MOP_W-1:0] mnt_req_op;
  logic [LA_W-1:0] mnt_req_addr;
  logic [SET_W-1:0] mnt_req_set;
  logic [WAY_W-1:0] mnt_req_way;
  logic [PART_W-1:0] mnt_req_part;
  logic mnt_req_part_only;
  logic mnt_rng_active;
  logic [LA_W-1:0] mnt_rng_base;
  logic [LA_W-1:0] mnt_rng_limit;
  logic tag_mans_valid;
  logic tag_mans_retry;
  logic pfe_prb_valid;
  logic tag_prb_ready;
  logic [LA_W-1:0] pfe_prb_addr;
  logic [PART_W-1:0] pfe_prb_part;
  logic tag_prb_done;
  logic tag_prb_alloc;
  logic tag_prb_retry;
  logic [LA_W-1:0] tag_prb_addr;
  logic tag_trig_valid;
  logic [LA_W-1:0] tag_trig_addr;
  logic [PART_W-1:0] tag_trig_part;
  logic tag_mlk_valid;
  logic [LA_W-1:0] tag_mlk_addr;
  logic [SET_W-1:0] tag_mlk_set;
  logic msh_mlk_hit;
  logic [MSHR_W-1:0] msh_mlk_idx;
  logic msh_mlk_filling;
  logic msh_mlk_prefetch;
  logic msh_mlk_has_read;
  logic msh_mlk_tgt_full;
  logic msh_mlk_noalloc;
  logic [WAYS-1:0] msh_mlk_busy;
  logic [MSHR_CNT_W-1:0] msh_free_cnt;
  logic msh_free_evt;
  logic tag_mcmd_valid;
  logic [MCMD_W-1:0] tag_mcmd_op;
  logic [MSHR_W-1:0] tag_mcmd_idx;
  logic [LA_W-1:0] tag_mcmd_addr;
  logic [SET_W-1:0] tag_mcmd_set;
  logic [WAY_W-1:0] tag_mcmd_way;
  logic tag_mcmd_noalloc;
  logic tag_mcmd_prefetch;
  logic [PART_W-1:0] tag_mcmd_part;
  logic [TGT_KIND_W-1:0] tag_mcmd_tgt;
  logic [ROB_W-1:0] tag_mcmd_rob;
  logic [WDB_W-1:0] tag_mcmd_wdb;
  logic [DATA_W-1:0] tag_mcmd_data;
  logic [STRB_W-1:0] tag_mcmd_strb;
  logic tag_mcmd_from_wbb;
  logic tag_mcmd_fire;
  logic tag_mcmd_promote;
  logic [NAK_W-1:0] msh_ans_nak;
  logic msh_ans_room;
  logic [MSHR_W-1:0] msh_ans_idx;
  logic tag_blk_valid;
  logic [LA_W-1:0] tag_blk_addr;
  logic tag_blk_mnt;
  logic wbb_blk_hit;
  logic [WBB_W-1:0] wbb_blk_idx;
  logic wbb_blk_full;
  logic wbb_free_evt;
  logic tag_bcmd_valid;
  logic [BCMD_W-1:0] tag_bcmd_op;
  logic [WBB_W-1:0] tag_bcmd_idx;
  logic [LA_W-1:0] tag_bcmd_addr;
  logic [PART_W-1:0] tag_bcmd_part;
  logic [DATA_W-1:0] tag_bcmd_data;
  logic [STRB_W-1:0] tag_bcmd_strb;
  logic tag_bcmd_fire;
  logic tag_bcmd_mnt;
  logic [NAK_W-1:0] wbb_ans_nak;
  logic [NAK_W-1:0] wbb_push_nak;
  logic wbb_credit_valid;
  logic [WBB_W-1:0] wbb_credit_idx;
  logic tag_drd_valid;
  logic [1:0] dat_drd_credit;
  logic tag_drd_bank;
  logic [DROW_W-1:0] tag_drd_row;
  logic [ROB_W-1:0] tag_drd_rob;
  logic [LA_W-1:0] tag_drd_addr;
  logic tag_dop_valid;
  logic [1:0] dat_dop_credit;
  logic tag_dop_bank;
  logic [DROW_W-1:0] tag_dop_row;
  logic tag_dop_rd;
  logic tag_dop_wr;
  logic [DATA_W-1:0] tag_dop_data;
  logic [STRB_W-1:0] tag_dop_strb;
  logic [LA_W-1:0] tag_dop_addr;
  logic tag_dop_fire;
  logic [PARTS*WAYS-1:0] qos_way_mask;
  logic [PARTS*2-1:0] qos_ret_quota;
  logic [PARTS*2-1:0] qos_ret_mode;
  logic [PARTS-1:0] qos_pf_near;
  logic [PARTS-1:0] axs_quota_wait;
  logic [15:0] qos_lfsr;
  logic qos_lfsr_loaded = 1'b0;
  logic tag_lfsr_step;
  logic tag_ev_valid;
  logic [PART_W-1:0] tag_ev_part;
  logic tag_ev_hit;
  logic tag_ev_miss;
  logic tag_ev_pf_issue;
  logic tag_ev_pf_used;
  logic tag_ev_alloc;
  logic tag_ev_evict;
  logic [PART_W-1:0] tag_ev_vpart;
  logic tag_ev_vtouched;
  logic tag_ev_vunused;
  logic tag_ev_inval;
  logic tag_ev_retain;
  logic tag_ev_release;
  logic tag_err_valid;
  logic [ERR_W-1:0] tag_err_code;
  logic [LA_W-1:0] tag_err_info;
  logic [WAY_W:0] tag_err_ce_cnt;
  logic [WAY_W:0] tag_err_ue_cnt;
  logic tag_mon_valid;
  logic [MSRC_W-1:0] tag_mon_src;
  logic [MOUT_W-1:0] tag_mon_out;
  logic [LA_W-1:0] tag_mon_addr;
  logic [PART_W-1:0] tag_mon_part;
  logic [WAY_W-1:0] tag_mon_way;
  logic tag_mon_vvalid;
  logic [LA_W-1:0] tag_mon_vaddr;
  logic [PART_W-1:0] tag_mon_vpart;
  logic tag_mon_vdirty;
  logic [WAYS-1:0] tag_mon_busy;
  logic [SET_W-1:0] tag_mon_set;
  logic tag_mon_retained;
  logic [ROB_W-1:0] tag_mon_rob;
  logic [WDB_W-1:0] tag_mon_wdb;

  fl_tag #(
      .BUILD(BUILD),
      .PIPE (0)
  ) dut (
      .*
  );

  // bookkeeping
  int cycle;
  int errors;
  int n_checked;
  int n_refused;
  int n_ce_log;
  int n_ue_log;
  int n_rs_log;
  int n_now;
  int n_out[16];

  function automatic void fail(string msg);
    $error("cycle %0d: %s", cycle, msg);
    errors++;
  endfunction

  // set hash, written from the interface document
  function automatic logic [SET_W-1:0] set_of(logic [LA_W-1:0] la);
    logic [SET_W-1:0] s;
    s = la[SET_W-1:0];
    for (int b = SET_W; b < LA_W; b += SET_W) begin
      for (int i = 0; i < SET_W; i++) if (b + i < LA_W) s[i] = s[i] ^ la[b+i];
    end
    return s;
  endfunction

  function automatic logic [LA_W-1:0] line_of(logic [TAG_W-1:0] tag, logic [SET_W-1:0] set);
    logic [LA_W-1:0] la;
    la = {tag, {SET_W{1'b0}}};
    la[SET_W-1:0] = set ^ set_of(la);
    return la;
  endfunction

  // sets of pipe 0 that the test uses: 0, 2, 4, 6 (both tag banks)
  function automatic logic [SET_W-1:0] test_set(int i);
    return SET_W'(2 * (i % SETS_USED));
  endfunction

  // reference cache state
  typedef struct {
    bit valid;
    bit dirty;
    bit retained;
    bit lost;
    int owner;
    logic [TAG_W-1:0] tag;
    int rrpv;
    bit accessed;
    bit prefetched;
  } way_t;
  way_t ref_way[SETS][WAYS];
  logic [15:0] ref_lfsr;
  logic [15:0] lfsr_q;

  // partition controls
  logic [WAYS-1:0] cfg_mask[PARTS];
  int cfg_quota[PARTS];
  int cfg_mode[PARTS];
  bit cfg_near[PARTS];
  bit cfg_qwait[PARTS];

  always_comb begin
    for (int p = 0; p < PARTS; p++) begin
      qos_way_mask[p*WAYS+:WAYS] = cfg_mask[p];
      qos_ret_quota[p*2+:2] = 2'(cfg_quota[p]);
      qos_ret_mode[p*2+:2] = 2'(cfg_mode[p]);
      qos_pf_near[p] = cfg_near[p];
      axs_quota_wait[p] = cfg_qwait[p];
    end
  end

  // lfsr as the partition block keeps it
  function automatic logic [15:0] lfsr_adv(logic [15:0] s);
    return {s[14:0], s[15] ^ s[13] ^ s[12] ^ s[10]};
  endfunction

  assign qos_lfsr = lfsr_q;
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) lfsr_q <= 16'hACE1;
    else if (tag_lfsr_step) lfsr_q <= lfsr_adv(lfsr_q);
  end

  // mshr model
  typedef struct {
    bit valid;
    logic [LA_W-1:0] line;
    logic [SET_W-1:0] set;
    int way;
    bit noalloc;
    bit prefetch;
    bit has_read;
    int timer;
  } mshr_t;
  mshr_t mshr[MSHRS];
  bit mshr_promised[MSHRS];
  bit mshr_frozen[MSHRS];
  int fill_lat_min = 4;
  int fill_lat_max = 20;
  int force_mnak;
  int force_mnak_cycles;
  bit force_mroom;
  int force_bnak;
  int force_bnak_cycles;
  bit saw_nak;

  // owner knobs: chance in percent per cycle of a bank slot or a write-back credit coming back,
  // and of a transient pool refusal by the mshr owner or of the push room
  int dop_credit_pct = 90;
  int drd_credit_pct = 90;
  int wbb_credit_pct = 90;
  int mnak_pool_pct = 0;
  int pnak_pool_pct = 0;

  function automatic int mshr_find(logic [LA_W-1:0] la);
    for (int i = 0; i < MSHRS; i++) if (mshr[i].valid && mshr[i].line == la) return i;
    return -1;
  endfunction

  function automatic int mshr_free();
    for (int i = 0; i < MSHRS; i++) if (!mshr[i].valid && !mshr_promised[i]) return i;
    return -1;
  endfunction

  function automatic logic [WAYS-1:0] busy_of(logic [SET_W-1:0] set);
    logic [WAYS-1:0] b = '0;
    for (int i = 0; i < MSHRS; i++)
    if (mshr[i].valid && !mshr[i].noalloc && mshr[i].set == set) b[mshr[i].way] = 1'b1;
    return b;
  endfunction

  // write-back buffer model
  typedef struct {
    bit valid;
    logic [LA_W-1:0] line;
    bit full;
    int timer;
  } wbe_t;
  wbe_t wbe[WBBS];
  int wb_lat = 30;
  bit wbe_held[WBBS];
  bit wbe_frozen[WBBS];

  function automatic int wbe_find(logic [LA_W-1:0] la);
    for (int i = 0; i < WBBS; i++) if (wbe[i].valid && wbe[i].line == la) return i;
    return -1;
  endfunction

  function automatic int wbe_free();
    for (int i = 0; i < WBBS; i++) if (!wbe[i].valid && !(wbb_credit_valid && wbb_credit_idx == WBB_W'(i))) return i;
    return -1;
  endfunction

  // lookup answers as the pipe saw them, per set
  logic [WAYS-1:0] seen_busy[SETS];
  bit seen_mhit[SETS];
  bit seen_whit[SETS];
  bit seen_wfull[SETS];

  always_ff @(posedge clk) begin
    int m;
    int e;
    if (tag_mlk_valid) begin
      m = mshr_find(tag_mlk_addr);
      msh_mlk_hit <= (m >= 0);
      msh_mlk_idx <= (m >= 0) ? MSHR_W'(m) : '0;
      msh_mlk_filling <= 1'b0;
      msh_mlk_prefetch <= (m >= 0) ? mshr[m].prefetch : 1'b0;
      msh_mlk_has_read <= (m >= 0) ? mshr[m].has_read : 1'b0;
      msh_mlk_tgt_full <= 1'b0;
      msh_mlk_noalloc <= (m >= 0) ? mshr[m].noalloc : 1'b0;
      msh_mlk_busy <= busy_of(tag_mlk_set);
      seen_busy[tag_mlk_set] <= busy_of(tag_mlk_set);
      seen_mhit[tag_mlk_set] <= (m >= 0);
    end else begin
      msh_mlk_hit  <= 1'b0;
      msh_mlk_busy <= '0;
    end
    if (tag_blk_valid) begin
      e = wbe_find(tag_blk_addr);
      wbb_blk_hit <= (e >= 0);
      wbb_blk_idx <= (e >= 0) ? WBB_W'(e) : '0;
      wbb_blk_full <= (e >= 0) ? wbe[e].full : 1'b0;
      seen_whit[tag_mlk_set] <= (e >= 0);
      seen_wfull[tag_mlk_set] <= (e >= 0) ? wbe[e].full : 1'b0;
    end else begin
      wbb_blk_hit <= 1'b0;
    end
  end

  always_comb begin
    msh_free_cnt = '0;
    for (int i = 0; i < MSHRS; i++) if (!mshr[i].valid) msh_free_cnt = msh_free_cnt + 1'b1;
  end

  // What the owners answered for the request now in stage 5: the kind of request, the entry
  // promised and the line it was answered for. The held request is answered again from these.
  typedef enum int {
    ANS_NONE,
    ANS_ALLOC,
    ANS_MERGE
  } ans_kind_t;
  ans_kind_t mans_kind;
  logic [LA_W-1:0] mans_addr;
  int mans_midx;
  bit bans_hit;
  int bans_bidx;
  logic [LA_W-1:0] bans_addr;
  int bans_src;
  bit pans_room;
  bit pans_kept;
  int n_unused_nak;

  // mshr answer: a merge into the looked-up entry, or an allocation of a free entry
  function automatic void msh_answer(ans_kind_t kind, int midx, logic [LA_W-1:0] addr, bit keep);
    int m;
    if (kind == ANS_NONE) begin
      msh_ans_nak <= NAK_NONE;
      msh_ans_room <= 1'b0;
      return;
    end
    if (keep) return;
    msh_ans_room <= 1'b0;
    if (force_mnak_cycles > 0) begin
      msh_ans_nak <= NAK_W'(force_mnak);
      msh_ans_room <= force_mroom && force_mnak == NAK_POOL;
    end else if ($urandom_range(99) < mnak_pool_pct) begin
      msh_ans_nak <= NAK_POOL;
    end else if (kind == ANS_MERGE) begin
      if (mshr[midx].valid && mshr[midx].line == addr) begin
        msh_ans_nak <= NAK_NONE;
        msh_ans_idx <= MSHR_W'(midx);
        mshr_frozen[midx] = 1'b1;
      end else begin
        msh_ans_nak <= NAK_LINE;
      end
    end else begin
      m = mshr_free();
      if (m >= 0) begin
        msh_ans_nak <= NAK_NONE;
        msh_ans_idx <= MSHR_W'(m);
        mshr_promised[m] = 1'b1;
      end else begin
        msh_ans_nak <= NAK_POOL;
      end
    end
  endfunction

  // buffer answer for a TAKE, COPY or DROP of the looked-up entry: the op is not known before
  // stage 5, so an entry held for maintenance is refused for all three
  function automatic void wbb_answer(bit hit, int bidx, logic [LA_W-1:0] addr, bit keep);
    if (keep) return;
    if (!hit) begin
      wbb_ans_nak <= NAK_NONE;
    end else if (force_bnak_cycles > 0) begin
      wbb_ans_nak <= NAK_W'(force_bnak);
    end else if (wbe[bidx].valid && wbe[bidx].line == addr && !wbe_held[bidx]) begin
      wbb_ans_nak <= NAK_NONE;
      wbe_frozen[bidx] = 1'b1;
    end else begin
      wbb_ans_nak <= NAK_LINE;
    end
  endfunction

  // partition room for a push; maintenance is charged to no partition
  function automatic void push_answer(bit room, bit keep);
    automatic bit pool = $urandom_range(99) < pnak_pool_pct;
    if (keep) return;
    if (!room) begin
      wbb_push_nak <= NAK_NONE;
      pans_kept = 1'b0;
    end else if (force_bnak_cycles > 0) begin
      wbb_push_nak <= NAK_W'(force_bnak);
      pans_kept = (force_bnak == NAK_NONE);
    end else begin
      wbb_push_nak <= pool ? NAK_POOL : NAK_NONE;
      pans_kept = !pool;
    end
  endfunction

  // data-bank queues per bank select: occupancy in the model, credit pulse when a slot issues
  int dop_occ[2];
  int drd_occ[2];
  int n_dop_over;
  int n_drd_over;
  int n_dop_credit;
  int n_drd_credit;
  int n_wbb_credit_wait;
  logic [SET_W-1:0] drd_queue[2][$];

  // owners' state changes, answers, credits, fills, drains
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      foreach (mshr[i]) mshr[i].valid <= 1'b0;
      foreach (wbe[i]) wbe[i].valid <= 1'b0;
      foreach (mshr_promised[i]) mshr_promised[i] = 1'b0;
      foreach (mshr_frozen[i]) mshr_frozen[i] = 1'b0;
      foreach (wbe_frozen[i]) wbe_frozen[i] = 1'b0;
      msh_free_evt <= 1'b0;
      wbb_free_evt <= 1'b0;
      msh_ans_nak <= NAK_NONE;
      msh_ans_room <= 1'b0;
      msh_ans_idx <= '0;
      wbb_ans_nak <= NAK_NONE;
      wbb_push_nak <= NAK_NONE;
      wbb_credit_valid <= 1'b0;
      wbb_credit_idx <= '0;
      dat_dop_credit <= '0;
      dat_drd_credit <= '0;
      dop_occ = '{0, 0};
      drd_occ = '{0, 0};
      drd_queue[0].delete();
      drd_queue[1].delete();
      mans_kind = ANS_NONE;
      bans_hit = 1'b0;
      pans_room = 1'b0;
      pans_kept = 1'b0;
    end else begin
      msh_free_evt <= 1'b0;
      wbb_free_evt <= 1'b0;
      if (force_mnak_cycles > 0) force_mnak_cycles <= force_mnak_cycles - 1;
      if (force_bnak_cycles > 0) force_bnak_cycles <= force_bnak_cycles - 1;
      foreach (mshr[i]) begin
        if (mshr[i].valid && !mshr_frozen[i]) begin
          if (mshr[i].timer <= 1) begin
            mshr[i].valid <= 1'b0;
            msh_free_evt  <= 1'b1;
          end else begin
            mshr[i].timer <= mshr[i].timer - 1;
          end
        end
      end
      foreach (wbe[i]) begin
        if (wbe[i].valid && !wbe_frozen[i]) begin
          if (wbe[i].timer <= 1) begin
            wbe[i].valid <= 1'b0;
            wbb_free_evt <= 1'b1;
          end else begin
            wbe[i].timer <= wbe[i].timer - 1;
          end
        end
      end

      // the stage-5 outcome against the registered answers
      if (tag_mcmd_fire) begin
        if (msh_ans_nak != NAK_NONE) fail("mshr command fired on a refused answer");
        if (tag_mcmd_op == MCMD_ALLOC) begin
          if (mans_kind != ANS_ALLOC || !mshr_promised[msh_ans_idx])
            fail("allocation fired without an allocation promise");
          mshr[msh_ans_idx].valid <= 1'b1;
          mshr[msh_ans_idx].line <= tag_mcmd_addr;
          mshr[msh_ans_idx].set <= tag_mcmd_set;
          mshr[msh_ans_idx].way <= int'(tag_mcmd_way);
          mshr[msh_ans_idx].noalloc <= tag_mcmd_noalloc;
          mshr[msh_ans_idx].prefetch <= tag_mcmd_prefetch;
          mshr[msh_ans_idx].has_read <= (tag_mcmd_tgt == TGT_READ);
          mshr[msh_ans_idx].timer <= $urandom_range(fill_lat_max, fill_lat_min);
        end else begin
          if (mans_kind != ANS_MERGE || msh_ans_idx != tag_mcmd_idx)
            fail("merge fired without a merge promise on its entry");
          if (tag_mcmd_tgt == TGT_READ) mshr[tag_mcmd_idx].has_read <= 1'b1;
        end
      end
      if (tag_bcmd_fire) begin
        if (tag_bcmd_op == BCMD_PUSH_VICTIM || tag_bcmd_op == BCMD_PUSH_PARTIAL) begin
          if (!wbb_credit_valid || wbb_push_nak != NAK_NONE) fail("push fired without credit and room");
          if (!tag_bcmd_mnt && !pans_kept) fail("push fired without a promise of partition room");
          wbe[wbb_credit_idx].valid <= 1'b1;
          wbe[wbb_credit_idx].line  <= tag_bcmd_addr;
          wbe[wbb_credit_idx].full  <= (tag_bcmd_op == BCMD_PUSH_VICTIM) || (&tag_bcmd_strb);
          wbe[wbb_credit_idx].timer <= wb_lat;
          wbe_held[wbb_credit_idx]  <= tag_bcmd_mnt;
          wbb_credit_valid <= 1'b0;
        end else begin
          if (wbb_ans_nak != NAK_NONE || !bans_hit || WBB_W'(bans_bidx) != tag_bcmd_idx)
            fail("buffer command fired without a promise on its entry");
          if (tag_bcmd_op == BCMD_TAKE || tag_bcmd_op == BCMD_DROP) begin
            wbe[tag_bcmd_idx].valid <= 1'b0;
            wbb_free_evt <= 1'b1;
          end
        end
      end
      if (!tag_s5_hold) begin
        // release what the request leaving stage 5 was promised and did not use
        if (mans_kind == ANS_ALLOC && msh_ans_nak == NAK_NONE) begin
          mshr_promised[msh_ans_idx] = 1'b0;
          if (!tag_mcmd_fire) msh_free_evt <= 1'b1;
        end
        if (mans_kind == ANS_MERGE && msh_ans_nak == NAK_NONE) mshr_frozen[msh_ans_idx] = 1'b0;
        if (bans_hit && wbb_ans_nak == NAK_NONE) wbe_frozen[bans_bidx] = 1'b0;
      end

      // Answers for the request in stage 5 next cycle, with promises kept on hold. The owners
      // answer the candidate's flags, so they may promise more than the decision uses.
      if (tag_s5_hold) begin
        msh_answer(mans_kind, mans_midx, mans_addr, msh_ans_nak == NAK_NONE);
        wbb_answer(bans_hit, bans_bidx, bans_addr, wbb_ans_nak == NAK_NONE);
        push_answer(pans_room, pans_kept);
      end else if (tag_cand_valid) begin
        mans_kind = tag_cand_mhit ? ANS_MERGE : (tag_cand_miss && tag_cand_alloc) ? ANS_ALLOC : ANS_NONE;
        mans_addr = tag_cand_addr;
        mans_midx = int'(tag_cand_midx);
        bans_hit  = tag_cand_bhit;
        bans_bidx = int'(tag_cand_bidx);
        bans_addr = tag_cand_addr;
        bans_src  = int'(tag_cand_src);
        pans_room = tag_cand_push && tag_cand_src != MSRC_MAINT;
        msh_answer(mans_kind, mans_midx, mans_addr, 1'b0);
        wbb_answer(bans_hit, bans_bidx, bans_addr, 1'b0);
        push_answer(pans_room, 1'b0);
      end else begin
        mans_kind = ANS_NONE;
        bans_hit  = 1'b0;
        pans_room = 1'b0;
        pans_kept = 1'b0;
        msh_ans_nak <= NAK_NONE;
        msh_ans_room <= 1'b0;
        wbb_ans_nak <= NAK_NONE;
        wbb_push_nak <= NAK_NONE;
      end

      // write-back credit: a free entry granted at the earliest the cycle after a spend
      if (!wbb_credit_valid && !(tag_bcmd_fire && tag_bcmd_op inside {BCMD_PUSH_VICTIM, BCMD_PUSH_PARTIAL})) begin
        automatic int f = wbe_free();
        if (f >= 0 && $urandom_range(99) < wbb_credit_pct) begin
          wbb_credit_valid <= 1'b1;
          wbb_credit_idx <= WBB_W'(f);
        end else begin
          n_wbb_credit_wait++;
        end
      end

      // bank queues: a fire takes a slot, an issue frees one and returns its credit
      for (int b = 0; b < 2; b++) begin
        automatic bit dop_take = tag_dop_fire && tag_dop_bank == b;
        automatic bit drd_take = tag_drd_valid && tag_drd_bank == b;
        automatic bit dop_give = dop_occ[b] > 0 && $urandom_range(99) < dop_credit_pct;
        automatic bit drd_give = drd_occ[b] > 0 && $urandom_range(99) < drd_credit_pct;
        // a bank operation or allocation of a set never passes a queued read of that set
        if ((tag_dop_fire || tag_mcmd_fire) && tag_mcmd_set[1] == b && (tag_mcmd_set inside {drd_queue[b]}))
          fail($sformatf("commit to set %h passed a queued read of the set", tag_mcmd_set));
        if (drd_give) void'(drd_queue[b].pop_front());
        if (drd_take) drd_queue[b].push_back(set_of(tag_drd_addr));
        dop_occ[b] = dop_occ[b] + int'(dop_take) - int'(dop_give);
        drd_occ[b] = drd_occ[b] + int'(drd_take) - int'(drd_give);
        if (dop_occ[b] > DOP_SLOTS) begin
          n_dop_over++;
          fail($sformatf("data operation slot of bank select %0d over-spent", b));
        end
        if (drd_occ[b] > DRD_SLOTS) begin
          n_drd_over++;
          fail($sformatf("data read slot of bank select %0d over-spent", b));
        end
        dat_dop_credit[b] <= dop_give;
        dat_drd_credit[b] <= drd_give;
        n_dop_credit += int'(dop_give);
        n_drd_credit += int'(drd_give);
      end
    end
  end

  // commit-cycle nak record for the refusal check
  always_ff @(posedge clk) begin
    saw_nak <= dut.tag_valid_s5 && (
        (tag_mcmd_valid && msh_ans_nak != NAK_NONE) ||
        (tag_bcmd_valid && (tag_bcmd_op inside {BCMD_PUSH_VICTIM, BCMD_PUSH_PARTIAL}) &&
         (wbb_push_nak != NAK_NONE || !wbb_credit_valid)) ||
        (tag_bcmd_valid && !(tag_bcmd_op inside {BCMD_PUSH_VICTIM, BCMD_PUSH_PARTIAL}) && wbb_ans_nak != NAK_NONE) ||
        (tag_mcmd_valid && tag_mcmd_prefetch && axs_quota_wait[tag_mcmd_part]));
  end

  // Stage-5 status against the owners' answers. Every request that leaves stage 5 is counted by
  // how it left (commit or leave), whether it was held first, and which answer held or refused
  // it: mshr answer, missing write-back credit, push room, buffer entry answer, data-bank slot
  // and tag write buffer room.
  localparam int CAUSES = 6;
  localparam int C_MSH = 0;
  localparam int C_CREDIT = 1;
  localparam int C_PUSH = 2;
  localparam int C_ENTRY = 3;
  localparam int C_SLOT = 4;
  localparam int C_TWB = 5;
  int cov_now_commit[CAUSES];
  int cov_now_leave[CAUSES];
  int cov_hold_commit[CAUSES];
  int cov_hold_leave[CAUSES];
  logic [CAUSES-1:0] held_by;
  bit was_held;
  logic [MSRC_W-1:0] cand_src_q;
  logic [LA_W-1:0] cand_addr_q;
  logic [PART_W-1:0] cand_part_q;
  bit cand_load_q;

  function automatic logic [CAUSES-1:0] s5_causes();
    logic [CAUSES-1:0] c;
    automatic bit push = tag_bcmd_op inside {BCMD_PUSH_VICTIM, BCMD_PUSH_PARTIAL};
    c[C_MSH] = tag_mcmd_valid && msh_ans_nak != NAK_NONE;
    c[C_CREDIT] = tag_bcmd_valid && push && !wbb_credit_valid;
    c[C_PUSH] = tag_bcmd_valid && push && wbb_push_nak != NAK_NONE;
    c[C_ENTRY] = tag_bcmd_valid && !push && wbb_ans_nak != NAK_NONE;
    c[C_SLOT] = tag_dop_valid && !dut.u_s5.u_commit.tag_dop_slot;
    c[C_TWB] = dut.u_s5.u_commit.tag_tag_we_s5 && !dut.tag_twb_room;
    return c;
  endfunction

  function automatic bit s5_unused_nak();
    automatic bit push = tag_bcmd_valid && (tag_bcmd_op inside {BCMD_PUSH_VICTIM, BCMD_PUSH_PARTIAL});
    return (!tag_mcmd_valid && msh_ans_nak != NAK_NONE) || (!push && wbb_push_nak != NAK_NONE) ||
        (!(tag_bcmd_valid && !push) && wbb_ans_nak != NAK_NONE);
  endfunction

  function automatic logic [CAUSES-1:0] s5_users();
    logic [CAUSES-1:0] c;
    automatic bit push = tag_bcmd_op inside {BCMD_PUSH_VICTIM, BCMD_PUSH_PARTIAL};
    c = '0;
    c[C_MSH] = tag_mcmd_valid;
    c[C_CREDIT] = tag_bcmd_valid && push;
    c[C_PUSH] = tag_bcmd_valid && push;
    c[C_ENTRY] = tag_bcmd_valid && !push;
    c[C_SLOT] = tag_dop_valid;
    c[C_TWB] = dut.u_s5.u_commit.tag_tag_we_s5;
    return c;
  endfunction

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      held_by = '0;
      was_held = 1'b0;
      cand_load_q <= 1'b0;
    end else begin
      automatic logic [CAUSES-1:0] now = s5_causes();
      if (dut.tag_valid_s5 != (tag_s5_commit || tag_s5_leave || tag_s5_hold) ||
          (int'(tag_s5_commit) + int'(tag_s5_leave) + int'(tag_s5_hold) > 1))
        fail("stage-5 status is not exactly one of commit, leave and hold");
      if ((tag_mcmd_fire || tag_bcmd_fire || tag_dop_fire) && !tag_s5_commit) fail("fire without a commit");
      if (tag_s5_commit && (tag_mcmd_fire != tag_mcmd_valid || tag_bcmd_fire != tag_bcmd_valid ||
                            tag_dop_fire != tag_dop_valid))
        fail("commit without firing every command it presents");
      // the candidate of the last cycle is what stage 5 holds now
      if (cand_load_q && !(dut.tag_valid_s5 && dut.tag_req_s5[0+:MSRC_W] == cand_src_q &&
                           tag_mcmd_addr == cand_addr_q && tag_mcmd_part == cand_part_q))
        fail($sformatf("candidate %h did not load stage 5", cand_addr_q));
      cand_load_q <= tag_cand_valid && !tag_s5_hold;
      cand_src_q <= tag_cand_src;
      cand_addr_q <= tag_cand_addr;
      cand_part_q <= tag_cand_part;
      // an answer for a command that stage 5 does not present neither holds nor refuses it
      if (dut.tag_valid_s5 && s5_unused_nak()) n_unused_nak++;
      if (tag_s5_hold && now == 0)
        fail($sformatf("stage 5 of %h held without a refused answer or a missing slot for its commands",
                       tag_mcmd_addr));
      if (tag_s5_hold) begin
        held_by = held_by | now;
        was_held = 1'b1;
      end else if (dut.tag_valid_s5) begin
        for (int c = 0; c < CAUSES; c++) begin
          if (!was_held && tag_s5_commit && s5_users()[c]) cov_now_commit[c]++;
          if (!was_held && tag_s5_leave && now[c]) cov_now_leave[c]++;
          if (was_held && tag_s5_commit && held_by[c]) cov_hold_commit[c]++;
          if (was_held && tag_s5_leave && (held_by[c] || now[c])) cov_hold_leave[c]++;
        end
        held_by = '0;
        was_held = 1'b0;
      end
    end
  end

  // write data buffer, registered read
  logic [DATA_W-1:0] wdb_data[WDBS];
  logic [STRB_W-1:0] wdb_strb[WDBS];
  always_ff @(posedge clk) begin
    if (tag_wdb_rd_en) begin
      axs_wdb_rd_data <= wdb_data[tag_wdb_rd_idx];
      axs_wdb_rd_strb <= wdb_strb[tag_wdb_rd_idx];
    end
  end

  // request sources with retry on refusal
  typedef struct {
    int src;
    logic [LA_W-1:0] addr;
    int part;
    bit full;
    int op;
    logic [SET_W-1:0] set;
    int way;
    bit only;
  } req_t;
  req_t q_rd[$];
  req_t q_wr[$];
  req_t q_prb[$];
  req_t q_mnt[$];
  req_t q_fupd[$];
  int outstanding;
  int n_wr_done;
  int rd_rob;
  int wr_wdb;
  req_t rd_pending[ROBS];
  req_t wr_pending[WDBS];
  req_t mnt_cur;
  bit mnt_busy;
  int prb_part_of[logic [LA_W-1:0]];
  int n_prb_back;
  int n_prb_drop;
  int n_rng_drop;

  task automatic rd(logic [LA_W-1:0] a, int p);
    automatic
    req_t
    r = '{src: MSRC_READ, addr: a, part: p, full: 0, op: 0, set: 0, way: 0, only: 0};
    q_rd.push_back(r);
    outstanding++;
  endtask

  task automatic wr(logic [LA_W-1:0] a, int p, bit full);
    automatic
    req_t
    r = '{src: MSRC_WRITE, addr: a, part: p, full: full, op: 0, set: 0, way: 0, only: 0};
    q_wr.push_back(r);
    outstanding++;
  endtask

  task automatic prb(logic [LA_W-1:0] a, int p);
    automatic
    req_t
    r = '{src: MSRC_PREFETCH, addr: a, part: p, full: 0, op: 0, set: 0, way: 0, only: 0};
    q_prb.push_back(r);
    prb_part_of[a] = p;
    outstanding++;
  endtask

  task automatic mnt(int op, logic [LA_W-1:0] a, logic [SET_W-1:0] s, int w, int p, bit only);
    automatic
    req_t
    r = '{src: MSRC_MAINT, addr: a, part: p, full: 0, op: op, set: s, way: w, only: only};
    q_mnt.push_back(r);
    outstanding++;
  endtask

  task automatic fupd(logic [SET_W-1:0] s, int w, logic [LA_W-1:0] a);
    automatic
    req_t
    r = '{src: MSRC_FILLUPD, addr: a, part: 0, full: 0, op: 0, set: s, way: w, only: 0};
    q_fupd.push_back(r);
  endtask

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      axs_rd_valid <= 1'b0;
      axs_wr_valid <= 1'b0;
      pfe_prb_valid <= 1'b0;
      mnt_req_valid <= 1'b0;
      msh_fupd_valid <= 1'b0;
      rd_rob <= 0;
      wr_wdb <= 0;
      mnt_busy <= 1'b0;
    end else begin
      // reads
      if (axs_rd_valid && tag_rd_ready) axs_rd_valid <= 1'b0;
      if ((!axs_rd_valid || tag_rd_ready) && q_rd.size() > 0 && $urandom_range(3) != 0) begin
        automatic req_t r = q_rd.pop_front();
        axs_rd_valid <= 1'b1;
        axs_rd_addr <= r.addr;
        axs_rd_part <= PART_W'(r.part);
        axs_rd_rob <= ROB_W'(rd_rob);
        rd_pending[rd_rob] <= r;
        rd_rob <= (rd_rob + 1) % ROBS;
      end
      // writes, one per line at a time as the slave issues them
      if (axs_wr_valid && tag_wr_ready) axs_wr_valid <= 1'b0;
      if ((!axs_wr_valid || tag_wr_ready) && q_wr.size() > 0 && $urandom_range(3) != 0) begin
        automatic req_t r = q_wr.pop_front();
        axs_wr_valid <= 1'b1;
        axs_wr_addr <= r.addr;
        axs_wr_part <= PART_W'(r.part);
        axs_wr_wdb <= WDB_W'(wr_wdb);
        axs_wr_full <= r.full;
        wdb_data[wr_wdb] <= {DATA_W / 32{$urandom}};
        wdb_strb[wr_wdb] <= r.full ? '1 : STRB_W'(64'h00FF);
        wr_pending[wr_wdb] <= r;
        wr_wdb <= (wr_wdb + 1) % WDBS;
      end
      if (pfe_prb_valid && tag_prb_ready) pfe_prb_valid <= 1'b0;
      if ((!pfe_prb_valid || tag_prb_ready) && q_prb.size() > 0) begin
        automatic req_t r = q_prb.pop_front();
        pfe_prb_valid <= 1'b1;
        pfe_prb_addr  <= r.addr;
        pfe_prb_part  <= PART_W'(r.part);
      end
      if (msh_fupd_valid && tag_fupd_ready) msh_fupd_valid <= 1'b0;
      if ((!msh_fupd_valid || tag_fupd_ready) && q_fupd.size() > 0) begin
        automatic req_t r = q_fupd.pop_front();
        msh_fupd_valid <= 1'b1;
        msh_fupd_set   <= r.set;
        msh_fupd_way   <= WAY_W'(r.way);
        msh_fupd_addr  <= r.addr;
      end
      // maintenance, one at a time, retried by itself
      if (mnt_req_valid && tag_mreq_ready) mnt_req_valid <= 1'b0;
      if (!mnt_busy && q_mnt.size() > 0) begin
        automatic req_t r = q_mnt.pop_front();
        mnt_cur <= r;
        mnt_busy <= 1'b1;
        mnt_req_valid <= 1'b1;
        mnt_req_op <= MOP_W'(r.op);
        mnt_req_addr <= r.addr;
        mnt_req_set <= r.set;
        mnt_req_way <= WAY_W'(r.way);
        mnt_req_part <= PART_W'(r.part);
        mnt_req_part_only <= r.only;
      end
      if (tag_mans_valid) begin
        if (tag_mans_retry) mnt_req_valid <= 1'b1;
        else begin
          mnt_busy <= 1'b0;
          outstanding--;
        end
      end
      // answers
      if (tag_rans_valid) begin
        if (tag_rans_kind == RANS_REFUSE) q_rd.push_front(rd_pending[tag_rans_rob]);
        else outstanding--;
      end
      if (tag_wans_valid) begin
        if (tag_wans_kind == WANS_REFUSE) q_wr.push_front(wr_pending[tag_wans_wdb]);
        else begin
          outstanding--;
          n_wr_done++;
        end
      end
      // a probe sent back is offered again, as the prefetcher would
      if (tag_prb_done && tag_prb_retry) begin
        n_prb_back++;
        q_prb.push_front('{src: MSRC_PREFETCH, addr: tag_prb_addr,
                         part: prb_part_of[tag_prb_addr], full: 0, op: 0, set: 0, way: 0,
                         only: 0});
      end else if (tag_prb_done) begin
        if (!tag_prb_alloc) n_prb_drop++;
        outstanding--;
      end
    end
  end

  // reference model: expected commit of one monitored request
  function automatic int hit_way(logic [SET_W-1:0] s, logic [TAG_W-1:0] t);
    for (int w = 0; w < WAYS; w++)
    if (ref_way[s][w].valid && !ref_way[s][w].lost && ref_way[s][w].tag == t) return w;
    return -1;
  endfunction

  function automatic bit any_lost(logic [SET_W-1:0] s);
    for (int w = 0; w < WAYS; w++) if (ref_way[s][w].lost) return 1;
    return 0;
  endfunction

  // srrip victim; ages the candidates in the model when it picks a valid way
  function automatic int pick_victim(logic [SET_W-1:0] s, int p, logic [WAYS-1:0] busy, bit commit);
    int m;
    int v;
    logic [WAYS-1:0] cand;
    for (int w = 0; w < WAYS; w++)
    cand[w] = cfg_mask[p][w] && !(ref_way[s][w].valid && ref_way[s][w].retained) && !busy[w] && !ref_way[s][w].lost;
    if (cand == 0) return -1;
    for (int w = 0; w < WAYS; w++) if (cand[w] && !ref_way[s][w].valid) return w;
    m = 0;
    for (int w = 0; w < WAYS; w++) if (cand[w] && ref_way[s][w].rrpv > m) m = ref_way[s][w].rrpv;
    v = -1;
    for (int w = 0; w < WAYS; w++) if (cand[w] && ref_way[s][w].rrpv == m && v < 0) v = w;
    if (commit) for (int w = 0; w < WAYS; w++) if (cand[w]) ref_way[s][w].rrpv += 3 - m;
    return v;
  endfunction

  function automatic void check_record();
    logic [SET_W-1:0] s;
    logic [TAG_W-1:0] t;
    int p;
    int h;
    int v;
    int exp_out;
    bit lost;
    bit mhit;
    bit whit;
    bit wfull;
    bit wr_full;
    logic [WAYS-1:0] busy;
    int nret;
    int nfree;
    bit adopt;
    bit prefetch;
    string what;

    s = set_of(tag_mon_addr);
    t = tag_mon_addr[LA_W-1:SET_W];
    p = int'(tag_mon_part);
    h = hit_way(s, t);
    lost = any_lost(s);
    mhit = seen_mhit[s];
    whit = seen_whit[s];
    wfull = seen_wfull[s];
    busy = seen_busy[s];
    n_checked++;
    if (tag_mon_out <= MOUT_FULLWRITE) n_out[tag_mon_out]++;
    what = $sformatf("src %0d addr %h", tag_mon_src, tag_mon_addr);

    if (tag_mon_out == MOUT_REFUSE && tag_mon_src != MSRC_MAINT) begin
      n_refused++;
      // refused at stage 4 only for a write-back hazard or a blocked merge, otherwise an owner said no
      if (!saw_nak && !whit && !mhit) fail({"refusal without cause: ", what});
      return;
    end

    case (tag_mon_src)
      MSRC_READ, MSRC_WRITE: begin
        wr_full = (tag_mon_src == MSRC_WRITE) && wr_pending[tag_mon_wdb].full;
        if (h < 0 && lost) exp_out = MOUT_ERROR;
        else if (h >= 0) exp_out = mhit ? MOUT_MERGE : MOUT_HIT;
        else if (mhit) exp_out = MOUT_MERGE;
        else begin
          v = pick_victim(s, p, busy, 0);
          if (v >= 0) exp_out = wr_full ? MOUT_FULLWRITE : MOUT_ALLOC;
          else exp_out = MOUT_NOALLOC;
        end
        if (tag_mon_out != exp_out) begin
          fail($sformatf("%s: outcome %0d, model %0d", what, tag_mon_out, exp_out));
          return;
        end
        if (h >= 0) begin
          if (tag_mon_way != WAY_W'(h))
            fail($sformatf("%s: hit way %0d, model %0d", what, tag_mon_way, h));
          ref_way[s][h].rrpv = 0;
          ref_way[s][h].accessed = 1;
          ref_way[s][h].prefetched = 0;
          if (tag_mon_src == MSRC_WRITE) ref_way[s][h].dirty = 1;
        end else if (exp_out == MOUT_ALLOC || exp_out == MOUT_FULLWRITE) begin
          v = pick_victim(s, p, busy, 1);
          if (tag_mon_way != WAY_W'(v))
            fail($sformatf("%s: victim %0d, model %0d", what, tag_mon_way, v));
          if (tag_mon_vvalid != ref_way[s][v].valid) fail({"victim valid differs: ", what});
          if (ref_way[s][v].valid && tag_mon_vaddr != line_of(ref_way[s][v].tag, s))
            fail($sformatf(
                 "%s: victim line %h, model %h", what, tag_mon_vaddr, line_of(ref_way[s][v].tag, s)
                 ));
          if (ref_way[s][v].valid && tag_mon_vdirty != ref_way[s][v].dirty)
            fail({"victim dirty differs: ", what});
          // adoption
          nret  = 0;
          nfree = 0;
          for (int w = 0; w < WAYS; w++) begin
            if (ref_way[s][w].valid && !ref_way[s][w].lost && ref_way[s][w].retained && ref_way[s][w].owner == p)
              nret++;
            if (cfg_mask[p][w] && !(ref_way[s][w].valid && ref_way[s][w].retained) && !ref_way[s][w].lost)
              nfree++;
          end
          adopt = 0;
          if (nret < ((cfg_quota[p] == 3) ? 2 : cfg_quota[p]) && nfree >= 2) begin
            ref_lfsr = lfsr_adv(ref_lfsr);
            adopt = (cfg_mode[p] == 0) || (cfg_mode[p] == 1 && ref_lfsr[0]) || (cfg_mode[p] >= 2 && ref_lfsr[1:0] == 2'b11);
          end
          if (tag_mon_retained != adopt)
            fail($sformatf("%s: retained %0d, model %0d", what, tag_mon_retained, adopt));
          ref_way[s][v] = '{
              valid: 1,
              dirty: (tag_mon_src == MSRC_WRITE) || whit,
              retained: adopt,
              lost: 0,
              owner: p,
              tag: t,
              rrpv: 2,
              accessed: 0,
              prefetched: 0
          };
        end
      end
      MSRC_PREFETCH: begin
        v = (h >= 0 || mhit || whit || lost) ? -1 : pick_victim(s, p, busy, 0);
        if (mnt_rng_active && tag_mon_addr >= mnt_rng_base && tag_mon_addr <= mnt_rng_limit) begin
          if (tag_mon_out != MOUT_DROP) fail({"prefetch in a running maintenance range not dropped: ", what});
          n_rng_drop++;
        end else if (tag_mon_out == MOUT_DROP) begin
          if (v >= 0 && !saw_nak) fail({"prefetch dropped, model allocates: ", what});
        end else if (v < 0) begin
          fail({"prefetch allocated, model drops: ", what});
        end else begin
          v = pick_victim(s, p, busy, 1);
          if (tag_mon_way != WAY_W'(v))
            fail($sformatf("%s: victim %0d, model %0d", what, tag_mon_way, v));
          if (tag_mon_retained) fail({"prefetch adopted: ", what});
          ref_way[s][v] = '{
              valid: 1,
              dirty: 0,
              retained: 0,
              lost: 0,
              owner: p,
              tag: t,
              rrpv: cfg_near[p] ? 2 : 3,
              accessed: 0,
              prefetched: 1
          };
        end
      end
      MSRC_MAINT: begin
        // the stimulus applies maintenance to the model when the answer is final
      end
      MSRC_FILLUPD: begin
        if (tag_mon_vvalid) begin
          v = int'(tag_mon_way);
          if (!(ref_way[s][v].valid && ref_way[s][v].tag == t))
            fail({"fill-side update invalidated a foreign line: ", what});
          ref_way[s][v].valid = 0;
          ref_way[s][v].retained = 0;
        end
      end
      default: fail({"unknown source: ", what});
    endcase
  endfunction

  // maintenance in the model, applied at its monitor record
  function automatic void check_maint();
    logic [SET_W-1:0] s;
    logic [LA_W-1:0] la;
    int w;
    int op;
    op = mnt_cur.op;
    if (tag_mon_out == MOUT_REFUSE) return;
    if (op == MOP_INV_ADDR || op == MOP_CINV_ADDR || op == MOP_CLEAN_ADDR) begin
      s = set_of(mnt_cur.addr);
      w = hit_way(s, mnt_cur.addr[LA_W-1:SET_W]);
    end else begin
      s = mnt_cur.set;
      w = (op == MOP_SCRUB_SET) ? scrub_way_ref : mnt_cur.way;
    end
    if (tag_mon_set != s)
      fail($sformatf("maintenance op %0d reported set %h, model %h", op, tag_mon_set, s));
    if (w < 0) return;
    // the record names the line in the way, whether or not the step acts on it
    if (ref_way[s][w].valid && !ref_way[s][w].lost) begin
      la = line_of(ref_way[s][w].tag, s);
      if (!tag_mon_vvalid || tag_mon_vaddr != la || tag_mon_addr != la)
        fail($sformatf(
             "maintenance op %0d way %0d reported line %h (victim %0b %h), model %h",
             op,
             w,
             tag_mon_addr,
             tag_mon_vvalid,
             tag_mon_vaddr,
             la
             ));
      if (tag_mon_vpart != PART_W'(ref_way[s][w].owner) || tag_mon_vdirty != ref_way[s][w].dirty)
        fail($sformatf(
             "maintenance op %0d way %0d reported owner %0d dirty %0b",
             op,
             w,
             tag_mon_vpart,
             tag_mon_vdirty
             ));
    end else if (tag_mon_vvalid) begin
      fail($sformatf("maintenance op %0d way %0d reported a line in an empty way", op, w));
    end
    if (op == MOP_RELEASE_WAY) begin
      if (ref_way[s][w].valid && ref_way[s][w].owner == mnt_cur.part) ref_way[s][w].retained = 0;
      return;
    end
    if (ref_way[s][w].lost) begin
      if (op == MOP_INV_WAY || op == MOP_CINV_WAY) ref_way[s][w] = '{default: 0, tag: '0};
      return;
    end
    if (mnt_cur.only && ref_way[s][w].owner != mnt_cur.part) return;
    if (op == MOP_CLEAN_ADDR || op == MOP_CLEAN_WAY || op == MOP_CINV_ADDR || op == MOP_CINV_WAY)
      ref_way[s][w].dirty = 0;
    if (op == MOP_INV_ADDR || op == MOP_INV_WAY || op == MOP_CINV_ADDR || op == MOP_CINV_WAY) begin
      ref_way[s][w].valid = 0;
      ref_way[s][w].retained = 0;
      ref_way[s][w].dirty = 0;
    end
  endfunction

  always @(posedge clk) begin
    if (rst_n && tag_mon_valid) begin
      if (tag_mon_src == MSRC_MAINT) check_maint();
      else check_record();
    end
    if (rst_n && tag_err_valid) begin
      if (tag_err_code == ERR_TAG_CE) n_ce_log++;
      if (tag_err_code == ERR_TAG_UE) n_ue_log++;
      if (tag_err_code == ERR_RSTATE) n_rs_log++;
    end
    if (rst_n && ((tag_rans_valid && tag_rans_now) || (tag_wans_valid && tag_wans_now))) n_now++;
  end

  // maintenance flags, promotion, data scrub and error counts
  int n_bcmd_mnt;
  int n_blk_mnt;
  int n_promote;
  int n_scrub;
  int n_mnt_retry;
  int n_err_ce;
  int n_err_ue;
  int last_refuse_now;
  int last_refuse_wake;
  int last_refuse_quota;

  always @(posedge clk) begin
    if (rst_n && tag_bcmd_fire) begin
      if (tag_bcmd_mnt) begin
        n_bcmd_mnt++;
        if (!mnt_busy || tag_bcmd_op != BCMD_PUSH_VICTIM)
          fail($sformatf("maintenance flag on buffer command %0d", tag_bcmd_op));
      end
    end
    if (rst_n && tag_blk_valid && tag_blk_mnt) begin
      n_blk_mnt++;
      if (!mnt_busy || tag_blk_addr != mnt_cur.addr || mnt_cur.op > MOP_CINV_ADDR)
        fail($sformatf("maintenance lookup flag on line %h", tag_blk_addr));
    end
    // the mshr seen at the lookup may have been released by the commit
    if (rst_n && tag_mcmd_promote) begin
      n_promote++;
      if (!mnt_busy || !seen_busy[tag_mcmd_set][tag_mcmd_way])
        fail($sformatf("promotion of set %h way %0d holds no mshr", tag_mcmd_set, tag_mcmd_way));
    end
    if (rst_n && tag_mans_valid && tag_mans_retry) n_mnt_retry++;
    if (rst_n && tag_dop_fire && tag_dop_wr && !tag_dop_rd && tag_dop_strb == '0) begin
      automatic logic [SET_W-1:0] s = set_of(tag_dop_addr);
      automatic int w = int'(tag_dop_row[WAY_W-1:0]);
      n_scrub++;
      if (!mnt_busy || mnt_cur.op != MOP_SCRUB_SET || s != mnt_cur.set)
        fail($sformatf("scrub write of %h outside a scrub step", tag_dop_addr));
      if (w != scrub_way_ref) fail($sformatf("scrub of way %0d, model way %0d", w, scrub_way_ref));
      if (!ref_way[s][w].valid || ref_way[s][w].lost || line_of(
              ref_way[s][w].tag, s
          ) != tag_dop_addr)
        fail($sformatf("scrub of way %0d reads line %h", w, tag_dop_addr));
      if (tag_dop_bank != s[1] || (tag_dop_row >> WAY_W) != DROW_W'(s >> 2))
        fail($sformatf("scrub of %h on bank %0d row %h", tag_dop_addr, tag_dop_bank, tag_dop_row));
    end
    if (rst_n && tag_err_valid) begin
      n_err_ce += int'(tag_err_ce_cnt);
      n_err_ue += int'(tag_err_ue_cnt);
    end else if (rst_n && (tag_err_ce_cnt != 0 || tag_err_ue_cnt != 0)) begin
      fail("error counts without an error record");
    end
    if (rst_n && ((tag_rans_valid && tag_rans_kind == RANS_REFUSE) ||
                  (tag_wans_valid && tag_wans_kind == WANS_REFUSE))) begin
      last_refuse_now   = tag_rans_valid ? tag_rans_now : tag_wans_now;
      last_refuse_wake  = tag_rans_valid ? tag_rans_wake : tag_wans_wake;
      last_refuse_quota = tag_rans_valid ? tag_rans_quota : tag_wans_quota;
    end
    if (rst_n && ((tag_rans_valid && tag_rans_quota && tag_rans_kind != RANS_REFUSE) ||
                  (tag_wans_valid && tag_wans_quota && tag_wans_kind != WANS_REFUSE)))
      fail("quota cause on an answer that is not a refusal");
  end

  // the scrub way as the interface document walks it: one way per pass over the pipe's sets
  int scrub_way_ref;
  always @(posedge clk) begin
    if (!rst_n) scrub_way_ref <= 0;
    else if (tag_mans_valid && mnt_cur.op == MOP_SCRUB_SET && (&mnt_cur.set[SET_W-1:1]))
      scrub_way_ref <= (scrub_way_ref + 1) % WAYS;
  end

  // prefetch triggers carry the line and partition of the demand request answered with them
  int n_trig;

  always @(posedge clk) begin
    if (rst_n && tag_trig_valid) begin
      automatic req_t r;
      n_trig++;
      if (tag_rans_valid) r = rd_pending[tag_rans_rob];
      else if (tag_wans_valid) r = wr_pending[tag_wans_wdb];
      else fail($sformatf("trigger of %h without a demand answer", tag_trig_addr));
      if (tag_trig_addr != r.addr || int'(tag_trig_part) != r.part)
        fail($sformatf("trigger %h partition %0d, request %h partition %0d", tag_trig_addr,
                       tag_trig_part, r.addr, r.part));
    end
  end

  // data reads: bank and row of the line's way, one per accepted read
  bit drd_seen[ROBS];
  int n_drd;

  always @(posedge clk) begin
    if (rst_n && axs_rd_valid && tag_rd_ready) drd_seen[axs_rd_rob] <= 1'b0;
    if (rst_n && tag_drd_valid) begin
      automatic logic [SET_W-1:0] s = set_of(tag_drd_addr);
      automatic int h = hit_way(s, tag_drd_addr[LA_W-1:SET_W]);
      n_drd++;
      if (tag_drd_bank != s[1])
        fail($sformatf("data read of %h on bank %0d", tag_drd_addr, tag_drd_bank));
      if ((tag_drd_row >> WAY_W) != DROW_W'(s >> 2))
        fail($sformatf("data read of %h on row %h", tag_drd_addr, tag_drd_row));
      if (h >= 0 && tag_drd_row[WAY_W-1:0] != WAY_W'(h))
        fail($sformatf(
             "data read of %h from way %0d, model %0d", tag_drd_addr, tag_drd_row[WAY_W-1:0], h));
      if (drd_seen[tag_drd_rob]) fail($sformatf("second data read for rob %0d", tag_drd_rob));
      drd_seen[tag_drd_rob] <= 1'b1;
    end
  end

  // tag array access for error injection
  function automatic void tag_flip(logic [SET_W-1:0] s, int w, int bit_index);
    int row = (SET_W > 2) ? int'(s >> 2) : 0;
    int b = int'(s[1]);
    int pos = w * TCODE_W + bit_index;
    if (b == 0)
      dut.g_bank[0].u_ram.g_model.ram_mem[row][pos] = ~dut.g_bank[0].u_ram.g_model.ram_mem[row][pos];
    else
      dut.g_bank[1].u_ram.g_model.ram_mem[row][pos] = ~dut.g_bank[1].u_ram.g_model.ram_mem[row][pos];
  endfunction

  function automatic logic [TCODE_W-1:0] tag_code(logic [SET_W-1:0] s, int w);
    int row = (SET_W > 2) ? int'(s >> 2) : 0;
    if (s[1] == 0) return dut.g_bank[0].u_ram.g_model.ram_mem[row][w*TCODE_W+:TCODE_W];
    return dut.g_bank[1].u_ram.g_model.ram_mem[row][w*TCODE_W+:TCODE_W];
  endfunction

  function automatic void rs_flip(logic [SET_W-1:0] s);
    dut.u_rstate.g_model.ram_mem[s>>1][0] = ~dut.u_rstate.g_model.ram_mem[s>>1][0];
  endfunction

  task automatic quiesce();
    automatic int n = 0;
    while ((outstanding != 0 || dut.tag_valid_s5 || dut.tag_valid_s2 || dut.tag_valid_s3 || dut.tag_valid_s4 ||
            q_fupd.size() != 0 || msh_fupd_valid || dut.tag_twb_entry_valid != 0) && n < 20000) begin
      @(posedge clk);
      n++;
    end
    if (n >= 20000) fail($sformatf("no quiescence, %0d requests open", outstanding));
    repeat (4) @(posedge clk);
  endtask

  task automatic wait_fills();
    automatic int n = 0;
    while (n < 5000) begin
      automatic bit any = 0;
      foreach (mshr[i]) if (mshr[i].valid) any = 1;
      foreach (wbe[i]) if (wbe[i].valid) any = 1;
      if (!any) break;
      @(posedge clk);
      n++;
    end
  endtask

  function automatic logic [LA_W-1:0] addr_in(logic [SET_W-1:0] s, int tag);
    return line_of(TAG_W'(tag), s);
  endfunction

  // next-candidate model
  // requests leave stage 2 and load stage 5 in one order, so the candidate is always the oldest
  // request past stage 2 that has not loaded stage 5
  typedef struct {
    logic [MSRC_W-1:0] src;
    logic [LA_W-1:0] addr;
    logic [PART_W-1:0] part;
    bit mhit;
    int midx;
    bit bhit;
    int bidx;
    bit bfull;
    bit miss;
  } cand_t;
  cand_t cand_model[$];
  typedef struct {
    logic [MSRC_W-1:0] src;
    logic [LA_W-1:0] addr;
    logic [PART_W-1:0] part;
  } accepted_t;
  accepted_t accepted[MSRC_FILLUPD+1][$];
  cand_t cand_loaded[$];
  int n_cand_checked;
  int n_cand_park;
  int n_cand_park_mhit;

  function automatic void check_cand(cand_t c);
    string what = $sformatf("candidate %h", tag_cand_addr);
    if (tag_cand_src != c.src) fail($sformatf("%s: source %0d, model %0d", what, tag_cand_src, c.src));
    if (tag_cand_addr != c.addr) fail($sformatf("%s: model line %h", what, c.addr));
    if (c.src != MSRC_FILLUPD && tag_cand_part != c.part)
      fail($sformatf("%s: partition %0d, model %0d", what, tag_cand_part, c.part));
    if (tag_cand_mhit != c.mhit) fail($sformatf("%s: mshr hit %0d, model %0d", what, tag_cand_mhit, c.mhit));
    if (c.mhit && int'(tag_cand_midx) != c.midx)
      fail($sformatf("%s: mshr %0d, model %0d", what, tag_cand_midx, c.midx));
    if (tag_cand_bhit != c.bhit) fail($sformatf("%s: buffer hit %0d, model %0d", what, tag_cand_bhit, c.bhit));
    if (c.bhit && (int'(tag_cand_bidx) != c.bidx || tag_cand_bfull != c.bfull))
      fail($sformatf("%s: buffer entry %0d full %0d, model %0d full %0d", what, tag_cand_bidx,
                     tag_cand_bfull, c.bidx, c.bfull));
    if (tag_cand_alloc != (c.src inside {MSRC_READ, MSRC_WRITE, MSRC_PREFETCH}))
      fail({what, ": alloc flag does not follow the source"});
    if (tag_cand_push != (tag_cand_miss && tag_cand_alloc)) fail({what, ": push flag is not miss and alloc"});
    n_cand_checked++;
  endfunction

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      cand_model.delete();
      cand_loaded.delete();
      foreach (accepted[q]) accepted[q].delete();
    end else begin
      if (tag_cand_valid) begin
        if (cand_model.size() == 0) fail($sformatf("candidate %h with no request past stage 2", tag_cand_addr));
        else check_cand(cand_model[0]);
        if (tag_s5_hold && dut.tag_park_valid_q) n_cand_park++;
        if (tag_s5_hold && dut.tag_park_valid_q && tag_cand_mhit) n_cand_park_mhit++;
        if (!tag_s5_hold && cand_model.size() > 0) begin
          automatic cand_t c = cand_model.pop_front();
          c.miss = tag_cand_miss;
          cand_loaded.push_back(c);
        end
      end

      // requests accepted by the receive buffers, in order per source (reads in order per
      // partition)
      if (axs_rd_valid && tag_rd_ready) accepted[MSRC_READ].push_back('{MSRC_READ, axs_rd_addr, axs_rd_part});
      if (axs_wr_valid && tag_wr_ready) accepted[MSRC_WRITE].push_back('{MSRC_WRITE, axs_wr_addr, axs_wr_part});
      if (pfe_prb_valid && tag_prb_ready)
        accepted[MSRC_PREFETCH].push_back('{MSRC_PREFETCH, pfe_prb_addr, pfe_prb_part});
      if (mnt_req_valid && tag_mreq_ready) accepted[MSRC_MAINT].push_back('{MSRC_MAINT, mnt_req_addr, mnt_req_part});
      if (msh_fupd_valid && tag_fupd_ready)
        accepted[MSRC_FILLUPD].push_back('{MSRC_FILLUPD, msh_fupd_addr, PART_W'(0)});

      // the request leaving stage 2 is a buffer head of its line, or for reads the oldest read of
      // its partition; the stage-2 source and partition are read only to choose when two sources
      // or two partitions hold the line
      if (dut.tag_valid_s2 && dut.tag_adv) begin
        automatic cand_t c;
        automatic int m = tag_mlk_valid ? mshr_find(tag_mlk_addr) : -1;
        automatic int e = tag_mlk_valid ? wbe_find(tag_mlk_addr) : -1;
        automatic int from = -1;
        automatic int heads = 0;
        automatic int at[MSRC_FILLUPD+1];
        foreach (at[q]) at[q] = 0;
        if (!tag_mlk_valid) begin
          from = MSRC_FILLUPD;
          heads = 1;
        end else begin
          for (int q = MSRC_READ; q <= MSRC_MAINT; q++) begin
            automatic int hit = -1;
            if (q == MSRC_READ) begin
              for (int i = 0; i < accepted[q].size(); i++) begin
                automatic bit first = 1;
                for (int j = 0; j < i; j++) if (accepted[q][j].part == accepted[q][i].part) first = 0;
                if (first && accepted[q][i].addr == tag_mlk_addr &&
                    (hit < 0 || accepted[q][i].part == dut.tag_req_s2[R_PART+:PART_W]))
                  hit = i;
              end
            end else if (accepted[q].size() > 0 && accepted[q][0].addr == tag_mlk_addr) begin
              hit = 0;
            end
            if (hit >= 0) begin
              heads++;
              at[q] = hit;
              if (from < 0 || q == dut.tag_req_s2[0+:MSRC_W]) from = q;
            end
          end
        end
        if (heads == 0 || accepted[from].size() == 0) begin
          fail($sformatf("line %h left stage 2 and heads no receive buffer", tag_mlk_addr));
          from = MSRC_FILLUPD;
          c.addr = tag_mlk_addr;
          c.part = '0;
        end else begin
          automatic accepted_t r = accepted[from][at[from]];
          accepted[from].delete(at[from]);
          c.addr = r.addr;
          c.part = r.part;
        end
        c.src = MSRC_W'(from);
        c.mhit = (m >= 0);
        c.midx = m;
        c.bhit = (e >= 0);
        c.bidx = e;
        c.bfull = (e >= 0) ? wbe[e].full : 1'b0;
        c.miss = 1'b0;
        cand_model.push_back(c);
      end

      // the tag miss flag against the outcome of the same request
      if (tag_mon_valid && cand_loaded.size() > 0) begin
        automatic cand_t c = cand_loaded.pop_front();
        if (tag_mon_out == MOUT_HIT && c.miss)
          fail($sformatf("candidate %h showed a tag miss and hit", c.addr));
        if (tag_mon_out inside {MOUT_ALLOC, MOUT_NOALLOC, MOUT_FULLWRITE} && !c.miss)
          fail($sformatf("candidate %h showed a tag hit and missed", c.addr));
      end
    end
  end

  // mshr commands carry the request the testbench sent
  int n_mcmd_write;
  always @(posedge clk) begin
    if (rst_n && tag_mcmd_fire && tag_mcmd_tgt == TGT_WRITE) begin
      automatic req_t r = wr_pending[tag_mcmd_wdb];
      n_mcmd_write++;
      if (tag_mcmd_addr != r.addr || int'(tag_mcmd_part) != r.part)
        fail($sformatf("write command for %h, slot %0d sent %h", tag_mcmd_addr, tag_mcmd_wdb, r.addr));
      if (tag_mcmd_data != wdb_data[tag_mcmd_wdb]) fail($sformatf("write command for %h with other data", r.addr));
      if (tag_mcmd_strb != wdb_strb[tag_mcmd_wdb])
        fail($sformatf("write command for %h with strobes %h, sent %h", r.addr, tag_mcmd_strb,
                       wdb_strb[tag_mcmd_wdb]));
      if (tag_mcmd_prefetch) fail($sformatf("write command for %h marked prefetch", r.addr));
    end
    if (rst_n && tag_mcmd_fire && tag_mcmd_tgt == TGT_READ) begin
      automatic req_t r = rd_pending[tag_mcmd_rob];
      if (tag_mcmd_addr != r.addr || int'(tag_mcmd_part) != r.part)
        fail($sformatf("read command for %h, entry %0d sent %h", tag_mcmd_addr, tag_mcmd_rob, r.addr));
    end
  end

  // outcomes per line for the directed tests
  int mon_log[logic [LA_W-1:0]][$];
  always @(posedge clk) if (rst_n && tag_mon_valid) mon_log[tag_mon_addr].push_back(int'(tag_mon_out));

  task automatic wait_held(logic [LA_W-1:0] a, string what);
    automatic int n = 0;
    while (!(dut.tag_valid_s5 && tag_s5_hold && dut.tag_req_s5[MSRC_W+:LA_W] == a) && n < 2000) begin
      @(posedge clk);
      n++;
    end
    if (n >= 2000) fail({what, ": never held in stage 5"});
  endtask

  // the first outcome of a line, then the outcome it finally commits with
  task automatic expect_outs(logic [LA_W-1:0] a, string what, int first, int last);
    if (!mon_log.exists(a) || mon_log[a].size() == 0) begin
      fail({what, ": no monitor record"});
      return;
    end
    if (mon_log[a][0] != first) fail($sformatf("%s: first outcome %0d, rule %0d", what, mon_log[a][0], first));
    if (mon_log[a][$] != last) fail($sformatf("%s: final outcome %0d, rule %0d", what, mon_log[a][$], last));
    if (first == last && mon_log[a].size() != 1)
      fail($sformatf("%s: %0d records, the rule commits it at once", what, mon_log[a].size()));
  endtask

  // every way of a set valid and dirty, so a miss there pushes its victim
  task automatic make_dirty(logic [SET_W-1:0] s, int p, int base);
    for (int k = 0; k < 4 * WAYS; k++) begin
      automatic bit all = 1;
      for (int w = 0; w < WAYS; w++) if (!(ref_way[s][w].valid && ref_way[s][w].dirty)) all = 0;
      if (all) return;
      wr(addr_in(s, base + k), p, 1);
      quiesce();
    end
    fail($sformatf("set %h not made dirty", s));
  endtask

  // cycle watchdog
  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (cycle > WATCHDOG) begin
      $error("watchdog: %0d cycles", cycle);
      $display("TEST FAILED");
      $finish;
    end
  end

  int ce0;
  int ue0;
  int rs0;
  int n_before;
  int now0;
  logic [SET_W-1:0] s0;
  logic [SET_W-1:0] s1;

  initial begin
    cycle = 0;
    errors = 0;
    ref_lfsr = 16'hACE1;
    force_mnak_cycles = 0;
    force_bnak_cycles = 0;
    mnt_init_start = 0;
    mnt_rng_active = 1'b0;
    mnt_rng_base = '0;
    mnt_rng_limit = '0;
    for (int p = 0; p < PARTS; p++) begin
      cfg_mask[p]  = '1;
      cfg_quota[p] = 0;
      cfg_mode[p]  = 0;
      cfg_near[p]  = 0;
      cfg_qwait[p] = 0;
    end
    for (int s = 0; s < SETS; s++)
    for (int w = 0; w < WAYS; w++) ref_way[s][w] = '{default: 0, tag: '0, rrpv: 3};
    repeat (5) @(posedge clk);
    rst_n <= 1'b1;
    repeat (3) @(posedge clk);

    // initialization: nothing started before done
    rd(addr_in(test_set(0), 1), 0);
    mnt_init_start <= 1'b1;
    @(posedge clk);
    mnt_init_start <= 1'b0;
    begin
      automatic int n = 0;
      while (!tag_init_done) begin
        // the receive buffer may take the read, but the pipe must not start it
        if (tag_mlk_valid) fail("request started during initialization");
        @(posedge clk);
        n++;
      end
      if (n > RSTATE_ROWS + 2) fail($sformatf("initialization took %0d cycles", n));
    end
    quiesce();

    // misses fill invalid ways from way 0, then hits
    s0 = test_set(0);
    for (int i = 2; i < WAYS + 1; i++) rd(addr_in(s0, i), 0);
    quiesce();
    wait_fills();
    for (int i = 1; i < WAYS + 1; i += 2) rd(addr_in(s0, i), 0);
    quiesce();

    // full set: srrip victims and aging, writes and hits mixed
    for (int i = 0; i < 3 * WAYS; i++) begin
      if ($urandom_range(2) == 0)
        wr(addr_in(s0, 1 + $urandom_range(2 * WAYS)), 0, $urandom_range(1));
      else rd(addr_in(s0, 1 + $urandom_range(2 * WAYS)), 0);
      if (i % 4 == 3) begin
        quiesce();
        wait_fills();
      end
    end
    quiesce();
    wait_fills();

    // way masks: partition 1 owns the upper half
    s1 = test_set(1);
    cfg_mask[1] = '0;
    for (int w = WAYS / 2; w < WAYS; w++) cfg_mask[1][w] = 1'b1;
    for (int i = 0; i < 2 * WAYS; i++) begin
      rd(addr_in(s1, 100 + $urandom_range(3 * WAYS)), 1 - (i % 2));
      if (i % 3 == 2) begin
        quiesce();
        wait_fills();
      end
    end
    quiesce();
    wait_fills();
    cfg_mask[1] = '0;
    rd(addr_in(s1, 500), 1);
    quiesce();
    cfg_mask[1] = '1;

    // retention quota and adoption in each mode
    for (int mode = 0; mode < 3; mode++) begin
      automatic logic [SET_W-1:0] sr = test_set(2 + mode);
      cfg_quota[2%PARTS] = 2;
      cfg_mode[2%PARTS]  = mode;
      for (int i = 0; i < 2 * WAYS; i++) begin
        rd(addr_in(sr, 1000 + 50 * mode + i), 2 % PARTS);
        if (i % 3 == 2) begin
          quiesce();
          wait_fills();
        end
      end
      quiesce();
      wait_fills();
      for (int w = 0; w < WAYS; w++) mnt(MOP_RELEASE_WAY, '0, sr, w, 2 % PARTS, 1);
      quiesce();
    end
    cfg_quota[2%PARTS] = 0;

    // set/way steps over lines of other partitions, and a scrub
    for (int w = 0; w < WAYS; w++) mnt(MOP_CLEAN_WAY, '0, s1, w, 1, 1);
    for (int w = 0; w < WAYS; w++) mnt(MOP_SCRUB_SET, '0, s0, w, 0, 0);
    quiesce();
    if (lfsr_q != ref_lfsr) fail($sformatf("lfsr %h after adoption, model %h", lfsr_q, ref_lfsr));

    // prefetch probes, near and distant
    cfg_near[3%PARTS] = 1;
    for (int i = 0; i < WAYS; i++) begin
      prb(addr_in(test_set(3), 2000 + $urandom_range(2 * WAYS)), 3 % PARTS);
      if (i % 4 == 3) begin
        quiesce();
        wait_fills();
        rd(addr_in(test_set(3), 2000 + $urandom_range(2 * WAYS)), 0);
      end
    end
    quiesce();
    wait_fills();

    // correctable tag error: corrected, logged, written back
    ce0 = n_ce_log;
    tag_flip(s0, 0, 0);
    rd(addr_in(s0, 3000), 0);
    quiesce();
    wait_fills();
    if (n_ce_log != ce0 + 1) fail("tag correctable error not logged once");
    begin
      automatic logic [TCODE_W-1:0] code = tag_code(s0, 0);
      logic [TCHK_W-1:0] chk;
      chk = '0;
      // re-read: the row must decode clean now
      ce0 = n_ce_log;
      rd(addr_in(s0, 3001), 0);
      quiesce();
      wait_fills();
      if (n_ce_log != ce0) fail($sformatf("corrected row not written back (code %h)", code));
    end

    // uncorrectable tag error: misses in the set answer slverr, hits go on, set/way invalidate clears
    ue0 = n_ue_log;
    begin
      automatic int lw = 1;
      automatic int hw = -1;
      logic [TAG_W-1:0] other;
      for (int w = 0; w < WAYS; w++) if (w != lw && ref_way[s0][w].valid && hw < 0) hw = w;
      other = ref_way[s0][hw].tag;
      tag_flip(s0, lw, 0);
      tag_flip(s0, lw, 1);
      ref_way[s0][lw].lost = 1;
      rd(addr_in(s0, 4000), 0);
      wr(addr_in(s0, 4001), 0, 0);
      rd(line_of(other, s0), 0);
      quiesce();
      if (n_ue_log < ue0 + 1) fail("tag uncorrectable error not logged");
      if (n_out[MOUT_ERROR] < 2) fail("lost way did not answer slverr");
      mnt(MOP_INV_WAY, '0, s0, lw, 0, 0);
      quiesce();
      n_before = n_out[MOUT_ERROR];
      rd(addr_in(s0, 4002), 0);
      quiesce();
      wait_fills();
      if (n_out[MOUT_ERROR] != n_before) fail("lost way not cleared by set/way invalidate");
    end

    // replacement-state parity error resets the set to distant
    rs0 = n_rs_log;
    rs_flip(s1);
    for (int w = 0; w < WAYS; w++) begin
      ref_way[s1][w].rrpv = 3;
      ref_way[s1][w].accessed = 0;
      ref_way[s1][w].prefetched = 0;
    end
    rd(addr_in(s1, 5000), 0);
    quiesce();
    wait_fills();
    if (n_rs_log != rs0 + 1) fail("replacement-state parity error not logged");

    // two correctable ways and a parity error in one commit: the parity record, all three counted
    begin
      automatic int fw[2] = '{-1, -1};
      automatic int ce_before = n_err_ce;
      automatic int ue_before = n_err_ue;
      automatic int tce_before = n_ce_log;
      rs0 = n_rs_log;
      for (int w = 0; w < WAYS; w++) begin
        if (ref_way[s1][w].valid && !ref_way[s1][w].lost) begin
          if (fw[0] < 0) fw[0] = w;
          else if (fw[1] < 0) fw[1] = w;
        end
      end
      tag_flip(s1, fw[0], 3);
      tag_flip(s1, fw[1], 5);
      rs_flip(s1);
      for (int w = 0; w < WAYS; w++) begin
        ref_way[s1][w].rrpv = 3;
        ref_way[s1][w].accessed = 0;
        ref_way[s1][w].prefetched = 0;
      end
      rd(line_of(ref_way[s1][fw[0]].tag, s1), 0);
      quiesce();
      wait_fills();
      if (n_rs_log != rs0 + 1 || n_ce_log != tce_before)
        fail("parity error not the reported record of a commit with tag errors");
      if (n_err_ce != ce_before + 3 || n_err_ue != ue_before)
        fail($sformatf(
             "commit with three errors counted %0d/%0d", n_err_ce - ce_before, n_err_ue - ue_before
             ));
    end

    // clean by address of a dirty line: the lookup and the push carry the maintenance flag
    begin
      automatic logic [LA_W-1:0] la = addr_in(test_set(2), 7777);
      automatic int b0 = n_bcmd_mnt;
      automatic int l0 = n_blk_mnt;
      wr(la, 0, 1);
      quiesce();
      wait_fills();
      if (n_bcmd_mnt != b0) fail("demand push carried the maintenance flag");
      mnt(MOP_CLEAN_ADDR, la, '0, 0, 0, 0);
      quiesce();
      wait_fills();
      if (n_bcmd_mnt != b0 + 1) fail("maintenance push without the maintenance flag");
      if (n_blk_mnt != l0 + 1) fail("maintenance lookup without the maintenance flag");
    end

    // an entry held for maintenance refuses the miss that would take it over, with the buffer
    // wake class, until it has left
    begin
      automatic logic [LA_W-1:0] la = addr_in(test_set(2), 7778);
      wr(la, 0, 1);
      quiesce();
      wait_fills();
      wb_lat = 200;
      mnt(MOP_CINV_ADDR, la, '0, 0, 0, 0);
      quiesce();
      wb_lat = 30;
      if (wbe_find(la) < 0 || !wbe_held[wbe_find(la)]) fail("maintenance entry not held");
      n_before = n_refused;
      last_refuse_wake = 0;
      rd(la, 0);
      while (n_refused == n_before && cycle < WATCHDOG) @(posedge clk);
      if (last_refuse_wake != (1 << WAKE_WBB)) fail("held entry refusal without the buffer wake");
      quiesce();
      wait_fills();
      if (hit_way(test_set(2), la[LA_W-1:SET_W]) < 0) fail("read of a held line never allocated");
    end

    // a miss that would take over a full entry and also push a dirty victim is refused with the
    // buffer wake class, and allocates once the entry has left
    begin
      automatic logic [SET_W-1:0] sx = test_set(1);
      automatic logic [ LA_W-1:0] la = addr_in(sx, 7800);
      for (int i = 0; i < WAYS; i++) wr(addr_in(sx, 7810 + i), 0, 1);
      quiesce();
      wait_fills();
      cfg_mask[1] = '0;
      wb_lat = 200;
      wr(la, 1, 1);
      quiesce();
      cfg_mask[1] = '1;
      wb_lat = 30;
      if (wbe_find(la) < 0 || !wbe[wbe_find(la)].full) fail("no full entry for the take-over test");
      n_before = n_refused;
      last_refuse_wake = 0;
      rd(la, 0);
      while (n_refused == n_before && cycle < WATCHDOG) @(posedge clk);
      if (last_refuse_wake != (1 << WAKE_WBB))
        fail("take-over with a dirty victim not refused for the buffer");
      quiesce();
      wait_fills();
      if (hit_way(sx, la[LA_W-1:SET_W]) < 0) fail("refused take-over never allocated");
    end

    // Maintenance is charged no partition room, so a clean waits in stage 5 only for its
    // write-back credit. Without refill the first clean spends the credit and the second waits.
    begin
      automatic logic [LA_W-1:0] la = addr_in(test_set(1), 7780);
      automatic logic [LA_W-1:0] lb = addr_in(test_set(1), 7781);
      automatic int r0;
      automatic int b0;
      automatic int held = 0;
      wr(la, 0, 1);
      wr(lb, 0, 1);
      quiesce();
      wait_fills();
      r0 = n_mnt_retry;
      b0 = n_bcmd_mnt;
      force_bnak = NAK_POOL;
      force_bnak_cycles = 100000;
      wbb_credit_pct = 0;
      mnt(MOP_CLEAN_ADDR, la, '0, 0, 0, 0);
      mnt(MOP_CLEAN_ADDR, lb, '0, 0, 0, 0);
      for (int n = 0; n < 80; n++) begin
        @(posedge clk);
        if (tag_s5_hold && tag_bcmd_valid && tag_bcmd_mnt) held++;
      end
      wbb_credit_pct = 90;
      quiesce();
      wait_fills();
      force_bnak_cycles = 0;
      if (held == 0) fail("maintenance push did not wait for its write-back credit");
      if (n_mnt_retry != r0) fail("maintenance retried on a missing write-back credit");
      if (n_bcmd_mnt != b0 + 2) fail("maintenance pushes did not both commit");
    end

    // maintenance that meets a waiting prefetch read promotes it, by address and by set and way
    fill_lat_min = 300;
    fill_lat_max = 300;
    for (int k = 0; k < 2; k++) begin
      automatic logic [LA_W-1:0] la = addr_in(test_set(3), 7790 + k);
      automatic int p0 = n_promote;
      automatic int r0 = n_mnt_retry;
      automatic int hw;
      prb(la, 0);
      quiesce();
      hw = hit_way(test_set(3), la[LA_W-1:SET_W]);
      if (mshr_find(la) < 0 || hw < 0) fail("probe did not allocate");
      if (k == 0) mnt(MOP_CLEAN_ADDR, la, '0, 0, 0, 0);
      else mnt(MOP_CLEAN_WAY, '0, test_set(3), hw, 0, 0);
      repeat (30) @(posedge clk);
      if (n_promote == p0 || n_mnt_retry == r0)
        fail("refused maintenance did not promote the prefetch");
      quiesce();
      wait_fills();
    end
    fill_lat_min = 4;
    fill_lat_max = 20;

    // data scrub: one valid way per step, moved on after the last set of the pipe
    begin
      automatic int exp_scrub = 0;
      automatic int n0 = n_scrub;
      automatic int wp = scrub_way_ref;
      automatic logic [SET_W-1:0] last = SET_W'(SETS - 2);
      for (int pass = 0; pass < WAYS + 1; pass++) begin
        if (ref_way[s0][wp].valid && !ref_way[s0][wp].lost) exp_scrub++;
        if (ref_way[last][wp].valid && !ref_way[last][wp].lost) exp_scrub++;
        mnt(MOP_SCRUB_SET, '0, s0, 0, 0, 0);
        mnt(MOP_SCRUB_SET, '0, last, 0, 0, 0);
        wp = (wp + 1) % WAYS;
      end
      quiesce();
      if (n_scrub != n0 + exp_scrub)
        fail($sformatf("%0d data scrubs, model %0d", n_scrub - n0, exp_scrub));
    end

    // stage-5 wait on a pool nak, then a partition nak refused with wake and now
    force_mnak = NAK_POOL;
    force_mnak_cycles = 400;
    rd(addr_in(test_set(2), 6000), 0);
    rd(addr_in(test_set(1), 6001), 0);
    quiesce();
    wait_fills();
    n_before = n_refused;
    now0 = n_now;
    force_mnak = NAK_PART;
    force_mnak_cycles = 100000;
    last_refuse_quota = 0;
    rd(addr_in(test_set(2), 6100), 0);
    while (n_refused == n_before && cycle < WATCHDOG) @(posedge clk);
    force_mnak_cycles = 0;
    quiesce();
    wait_fills();
    if (n_refused == n_before) fail("partition nak did not refuse");
    if (last_refuse_quota != 1) fail("demand refusal on the partition nak without the quota cause");
    // a pool wait gives way to a fill-side update, once the update waits for the held set
    force_mnak = NAK_POOL;
    force_mnak_cycles = 100000;
    n_before = n_refused;
    rd(addr_in(test_set(3), 6200), 0);
    while (!(dut.tag_valid_s5 && tag_mcmd_valid) && cycle < WATCHDOG) @(posedge clk);
    repeat (5) @(posedge clk);
    if (!(dut.tag_valid_s5 && tag_mcmd_valid)) fail("pool nak did not hold stage 5");
    fupd(test_set(3), 0, addr_in(test_set(3), 9999));
    last_refuse_quota = 1;
    while (n_refused == n_before && cycle < WATCHDOG) @(posedge clk);
    force_mnak_cycles = 0;
    if (n_refused == n_before) fail("pool wait not refused for a fill-side update");
    if (last_refuse_quota != 0) fail("pool refusal carries the quota cause");
    if (last_refuse_now != 1) fail("refusal for a fill-side update does not retry at once");
    quiesce();
    wait_fills();
    // fill-side update that matches invalidates the way
    begin
      automatic int fw = -1;
      for (int w = 0; w < WAYS; w++) if (ref_way[s0][w].valid && fw < 0) fw = w;
      fupd(s0, fw, line_of(ref_way[s0][fw].tag, s0));
      quiesce();
    end

    // A pool answer on the partition's room waits while only its own partition follows, and
    // leaves as a quota refusal with the MSHR wake when another partition's demand request is
    // parked behind it. A pool answer without the room cause waits behind either.
    for (int step = 0; step < 3; step++) begin
      automatic bit room = step < 2;
      automatic int behind = (step == 0) ? 0 : 1;
      automatic logic [LA_W-1:0] a = addr_in(test_set(1), 6900 + 10 * step);
      force_mnak = NAK_POOL;
      force_mroom = room;
      force_mnak_cycles = 100000;
      n_before = n_refused;
      last_refuse_quota = 0;
      last_refuse_wake = 0;
      rd(a, 0);
      wait_held(a, "miss short of an mshr");
      rd(addr_in(test_set(2), 6901 + 10 * step), behind);
      if (room && behind != 0) begin
        while (n_refused == n_before && cycle < WATCHDOG) @(posedge clk);
        force_mnak_cycles = 0;
        if (!mon_log.exists(a) || mon_log[a][0] != MOUT_REFUSE)
          fail("pool answer on the room did not give way to another partition");
        if (last_refuse_quota != 1) fail("room refusal without the quota cause");
        if (last_refuse_wake != (1 << WAKE_MSHR)) fail($sformatf("room refusal with wake %0d", last_refuse_wake));
      end else begin
        repeat (30) @(posedge clk);
        if (n_refused != n_before || !(dut.tag_valid_s5 && tag_s5_hold && dut.tag_req_s5[MSRC_W+:LA_W] == a))
          fail($sformatf("pool answer (room cause %0d) with partition %0d behind did not wait", room, behind));
        force_mnak_cycles = 0;
      end
      force_mroom = 0;
      quiesce();
      wait_fills();
    end

    // The room answer also gives way to another partition's read that waits in the read buffer,
    // here behind the held request's own set, with nothing of that partition in the pipe.
    begin
      automatic logic [LA_W-1:0] a = addr_in(test_set(1), 6940);
      automatic logic [LA_W-1:0] b = addr_in(test_set(1), 6941);
      automatic bit stored = 0;
      force_mnak = NAK_POOL;
      force_mroom = 1;
      force_mnak_cycles = 100000;
      n_before = n_refused;
      last_refuse_quota = 0;
      rd(a, 0);
      wait_held(a, "miss short of an mshr, read buffer behind");
      rd(b, 1);
      while (n_refused == n_before && cycle < WATCHDOG) begin
        @(posedge clk);
        if (dut.tag_rd_stored_valid != 0) stored = 1;
      end
      force_mnak_cycles = 0;
      if (!stored) fail("read of the held set was not kept in the read buffer");
      if (!mon_log.exists(a) || mon_log[a][0] != MOUT_REFUSE)
        fail("pool answer on the room did not give way to a read in the read buffer");
      if (last_refuse_quota != 1) fail("room refusal for the read buffer without the quota cause");
      force_mroom = 0;
      quiesce();
      wait_fills();
    end

    // A read blocked by its set in the read buffer lets a read of another partition go first,
    // and a younger read of its own partition waits behind it.
    begin
      automatic logic [LA_W-1:0] x = addr_in(test_set(1), 6950);
      automatic logic [LA_W-1:0] y = addr_in(test_set(1), 6951);
      automatic logic [LA_W-1:0] y2 = addr_in(test_set(2), 6952);
      automatic logic [LA_W-1:0] z = addr_in(test_set(3), 6953);
      automatic bit z_in = 0;
      automatic bit y_in = 0;
      automatic bit y2_first = 0;
      force_mnak = NAK_POOL;
      force_mroom = 0;
      force_mnak_cycles = 100000;
      rd(x, 0);
      wait_held(x, "miss held for the read pass");
      rd(y, 0);
      rd(z, 1);
      rd(y2, 0);
      repeat (20) begin
        @(posedge clk);
        if (dut.tag_valid_s2 && dut.tag_req_s2[MSRC_W+:LA_W] == z) z_in = 1;
        if (dut.tag_valid_s2 && dut.tag_req_s2[MSRC_W+:LA_W] == y) y_in = 1;
        if (dut.tag_valid_s2 && dut.tag_req_s2[MSRC_W+:LA_W] == y2 && !y_in) y2_first = 1;
      end
      force_mnak_cycles = 0;
      if (!z_in) fail("read of another partition did not pass a read blocked by its set");
      if (y_in) fail("read entered the pipe while its set was held in stage 5");
      while (outstanding != 0 && cycle < WATCHDOG) begin
        @(posedge clk);
        if (dut.tag_valid_s2 && dut.tag_req_s2[MSRC_W+:LA_W] == y) y_in = 1;
        if (dut.tag_valid_s2 && dut.tag_req_s2[MSRC_W+:LA_W] == y2 && !y_in) y2_first = 1;
      end
      if (y2_first) fail("read passed an older read of its own partition");
      quiesce();
      wait_fills();
    end

    // same-bank stream keeps stage 2 busy while tag writes wait: the buffer must still drain
    for (int i = 0; i < 6 * WAYS; i++) begin
      rd(addr_in(test_set(i % 2 * 2), 7000 + i), 0);
      wr(addr_in(test_set(i % 2 * 2), 7000 + $urandom_range(i)), 0, 1);
    end
    quiesce();
    wait_fills();

    // probes refused for the pool or a token go back to the prefetcher, one over MSHR_MAX is dropped
    begin
      automatic int back0 = n_prb_back;
      automatic int drop0 = n_prb_drop;
      force_mnak = NAK_POOL;
      force_mnak_cycles = 60;
      prb(addr_in(test_set(1), 6300), 1);
      while (n_prb_back == back0 && cycle < WATCHDOG) @(posedge clk);
      quiesce();
      wait_fills();
      if (n_prb_back == back0 + 0) fail("probe refused for the pool was not sent back");
      if (hit_way(test_set(1), TAG_W'(6300)) < 0)
        fail("probe sent back for the pool never allocated");
      back0 = n_prb_back;
      force_mnak = NAK_TOKEN;
      force_mnak_cycles = 60;
      prb(addr_in(test_set(1), 6301), 1);
      quiesce();
      wait_fills();
      if (n_prb_back == back0) fail("probe refused for a token was not sent back");
      if (hit_way(test_set(1), TAG_W'(6301)) < 0)
        fail("probe sent back for a token never allocated");
      // the cause is the owner's: a partition refusal drops the probe, whatever room the
      // partition is known to have elsewhere
      back0 = n_prb_back;
      drop0 = n_prb_drop;
      force_mnak = NAK_PART;
      force_mnak_cycles = 60;
      prb(addr_in(test_set(1), 6302), 1);
      quiesce();
      force_mnak_cycles = 0;
      if (n_prb_back != back0) fail("probe refused for its partition was sent back");
      if (n_prb_drop == drop0) fail("probe refused for its partition was not dropped");
      if (hit_way(test_set(1), TAG_W'(6302)) >= 0) fail("probe refused for its partition allocated");
      // a probe promised its mshr is still dropped when its partition starts to wait on the
      // quota before it commits
      back0 = n_prb_back;
      drop0 = n_prb_drop;
      cfg_qwait[1] = 1;
      prb(addr_in(test_set(1), 6303), 1);
      quiesce();
      cfg_qwait[1] = 0;
      if (n_prb_back != back0) fail("probe of a waiting partition was sent back");
      if (n_prb_drop == drop0) fail("probe of a waiting partition was not dropped");
      if (hit_way(test_set(1), TAG_W'(6303)) >= 0) fail("probe of a waiting partition allocated");
    end

    // a miss held in stage 5 across a WAYS change commits with the new mask
    begin
      automatic int ref0 = n_refused;
      automatic int now1 = n_now;
      automatic logic [SET_W-1:0] sm = test_set(2);
      for (int w = 0; w < WAYS; w++)
      if (!ref_way[sm][w].valid) $display("note: way %0d of the mask test set is free", w);
      cfg_mask[2] = '0;
      cfg_mask[2][0] = 1'b1;
      force_mnak = NAK_POOL;
      force_mnak_cycles = 100000;
      rd(addr_in(sm, 6400), 2);
      while (!(dut.tag_valid_s5 && tag_mcmd_valid) && cycle < WATCHDOG) @(posedge clk);
      repeat (3) @(posedge clk);
      cfg_mask[2] = '0;
      cfg_mask[2][WAYS-1] = 1'b1;
      repeat (6) @(posedge clk);
      force_mnak_cycles = 0;
      quiesce();
      wait_fills();
      cfg_mask[2] = '1;
      if (n_refused == ref0) fail("miss held across a WAYS change was not refused");
      if (n_now == now1) fail("refusal for a WAYS change does not retry at once");
      if (hit_way(sm, TAG_W'(6400)) != WAYS - 1)
        fail("miss held across a WAYS change used the old mask");
    end

    // a probe in a running maintenance range is dropped at commit, also one that waits in
    // stage 5 for the data bank while the range starts
    begin
      automatic int drop0 = n_rng_drop;
      automatic logic [SET_W-1:0] sr = test_set(3);
      automatic int held = 0;
      mnt_rng_base = addr_in(sr, 6500);
      mnt_rng_limit = addr_in(sr, 6500);
      mnt_rng_active = 1'b1;
      repeat (2) @(posedge clk);
      prb(addr_in(sr, 6500), 1);
      prb(addr_in(sr, 6501), 1);
      quiesce();
      wait_fills();
      mnt_rng_active = 1'b0;
      if (n_rng_drop == drop0) fail("probe in a running maintenance range was not dropped");
      if (hit_way(sr, TAG_W'(6500)) >= 0) fail("probe in a running maintenance range allocated");
      if (hit_way(sr, TAG_W'(6501)) < 0) fail("probe outside the running maintenance range did not allocate");

      for (int w = 0; w < WAYS; w++) wr(addr_in(sr, 6600 + w), 1, 1);
      quiesce();
      wait_fills();
      drop0 = n_rng_drop;
      mnt_rng_base = addr_in(sr, 6700);
      mnt_rng_limit = addr_in(sr, 6700);
      // two write hits of the set take both data slots of its bank select, which come back only
      // once the range has started
      dop_credit_pct = 0;
      wr(addr_in(sr, 6600), 1, 1);
      wr(addr_in(sr, 6601), 1, 1);
      quiesce();
      prb(addr_in(sr, 6700), 1);
      while (!(dut.tag_valid_s5 && dut.u_s5.u_commit.tag_is_prb_s5) && cycle < WATCHDOG) @(posedge clk);
      while (dut.tag_valid_s5 && dut.u_s5.u_commit.tag_is_prb_s5 && held < 4) begin
        @(posedge clk);
        held++;
      end
      mnt_rng_active = 1'b1;
      repeat (4) @(posedge clk);
      dop_credit_pct = 90;
      quiesce();
      wait_fills();
      mnt_rng_active = 1'b0;
      $display("probe held %0d cycles in stage 5 before the range started", held);
      if (held < 4) fail("probe did not wait in stage 5 for the data bank");
      if (n_rng_drop == drop0) fail("probe held in stage 5 as a range started was not dropped");
      if (hit_way(sr, TAG_W'(6700)) >= 0) fail("probe held in stage 5 as a range started allocated");
    end

    // a push held in stage 5 for its write-back credit, and one held for the push room, gives
    // way to a fill-side update
    for (int k = 0; k < 2; k++) begin
      automatic logic [SET_W-1:0] sp = test_set(2);
      automatic int ref0 = n_refused;
      automatic bit held = 0;
      for (int w = 0; w < WAYS; w++) wr(addr_in(sp, 5000 + 40 * k + w), 0, 1);
      quiesce();
      wait_fills();
      // partial write misses of the dirty set push victims until one waits; without credit
      // refill the first push spends the credit and the next one finds none
      if (k == 0) wbb_credit_pct = 0;
      else begin
        force_bnak = NAK_POOL;
        force_bnak_cycles = 100000;
      end
      for (int i = 0; i < 2 * WAYS && !held; i++) begin
        wr(addr_in(sp, 5020 + 40 * k + i), 0, 0);
        for (int n = 0; n < 60 && !held; n++) begin
          @(posedge clk);
          held = dut.tag_valid_s5 && tag_bcmd_valid && tag_s5_hold &&
              (tag_bcmd_op inside {BCMD_PUSH_VICTIM, BCMD_PUSH_PARTIAL});
        end
      end
      if (!held) fail($sformatf("push without %s did not hold stage 5", k == 0 ? "credit" : "room"));
      ref0 = n_refused;
      repeat (5) @(posedge clk);
      fupd(sp, 0, addr_in(sp, 9998));
      for (int n = 0; n < 200 && n_refused == ref0; n++) @(posedge clk);
      wbb_credit_pct = 90;
      force_bnak_cycles = 0;
      if (n_refused == ref0) fail("push wait not refused for a fill-side update");
      else if (last_refuse_wake != (1 << WAKE_WBB) || last_refuse_now != 1)
        fail("push refused for a fill-side update without the buffer wake and now");
      quiesce();
      wait_fills();
    end

    // a write hit of a set does not commit while a read hit of that set is queued in the bank
    begin
      automatic logic [SET_W-1:0] sq = test_set(1);
      automatic logic [LA_W-1:0] la = addr_in(sq, 5100);
      automatic int w0;
      wr(la, 0, 1);
      quiesce();
      wait_fills();
      // the bank issues no read, so the read hit stays queued
      drd_credit_pct = 0;
      rd(la, 0);
      while (!(sq inside {drd_queue[sq[1]]}) && cycle < WATCHDOG) @(posedge clk);
      w0 = n_wr_done;
      wr(la, 0, 1);
      repeat (60) @(posedge clk);
      if (!(sq inside {drd_queue[sq[1]]})) fail("read hit of the set not held in its bank queue");
      if (n_wr_done != w0) fail("write committed while a read hit of its set was queued");
      drd_credit_pct = 90;
      quiesce();
      wait_fills();
      if (n_wr_done != w0 + 1) fail("write behind a queued read of its set never committed");
    end

    // credit spend and refill under random backpressure of every credit, with transient pool
    // refusals of the mshr owner and of the push room
    wbb_credit_pct = 25;
    dop_credit_pct = 30;
    drd_credit_pct = 30;
    mnak_pool_pct = 15;
    pnak_pool_pct = 15;
    for (int i = 0; i < 400; i++) begin
      automatic int k = $urandom_range(9);
      automatic logic [SET_W-1:0] s = test_set($urandom_range(SETS_USED - 1));
      automatic logic [LA_W-1:0] a = addr_in(s, 8500 + $urandom_range(2 * WAYS));
      if (k < 4) rd(a, $urandom_range(PARTS - 1));
      else if (k < 7) wr(a, $urandom_range(PARTS - 1), $urandom_range(1));
      else if (k < 9) prb(a, $urandom_range(PARTS - 1));
      else mnt($urandom_range(2), a, '0, 0, 0, 0);
      if (i % 32 == 31) quiesce();
    end
    quiesce();
    wait_fills();
    wbb_credit_pct = 90;
    mnak_pool_pct = 0;
    pnak_pool_pct = 0;

    // random traffic on the test sets
    drd_credit_pct = 60;
    dop_credit_pct = 60;
    for (int i = 0; i < 400; i++) begin
      automatic int k = $urandom_range(9);
      automatic logic [SET_W-1:0] s = test_set($urandom_range(SETS_USED - 1));
      automatic logic [LA_W-1:0] a = addr_in(s, 8000 + $urandom_range(2 * WAYS));
      if (k < 4) rd(a, $urandom_range(PARTS - 1));
      else if (k < 7) wr(a, $urandom_range(PARTS - 1), $urandom_range(1));
      else if (k < 9) prb(a, $urandom_range(PARTS - 1));
      else mnt($urandom_range(2), a, '0, 0, 0, 0);
      if (i % 16 == 15) quiesce();
    end
    quiesce();
    wait_fills();

    // partition controls changed while a request waits in stage 5
    begin
      automatic logic [SET_W-1:0] sm = test_set(2);
      automatic logic [SET_W-1:0] sd = test_set(3);
      automatic logic [LA_W-1:0] a;
      automatic int now0;
      automatic int back0;
      automatic int park0;

      // no-allocate miss across a way-mask change
      a = addr_in(sm, 6700);
      now0 = n_now;
      cfg_mask[2] = '0;
      force_mnak = NAK_POOL;
      force_mnak_cycles = 100000;
      rd(a, 2);
      wait_held(a, "no-allocate miss");
      repeat (3) @(posedge clk);
      cfg_mask[2] = '1;
      repeat (6) @(posedge clk);
      force_mnak_cycles = 0;
      quiesce();
      wait_fills();
      expect_outs(a, "no-allocate miss across a mask change", MOUT_REFUSE, MOUT_ALLOC);
      if (n_now == now0) fail("refusal of a stale no-allocate miss does not retry at once");

      // merge across a way-mask change is left alone
      a = addr_in(sm, 6701);
      fill_lat_min = 300;
      fill_lat_max = 300;
      rd(a, 2);
      quiesce();
      if (mshr_find(a) < 0) fail("merge test: no mshr for the first read");
      // the merge waits in the parking slot behind a held miss before it reaches stage 5
      park0 = n_cand_park_mhit;
      force_mnak = NAK_POOL;
      force_mnak_cycles = 100000;
      rd(addr_in(test_set(0), 6702), 2);
      wait_held(addr_in(test_set(0), 6702), "miss ahead of the merge");
      rd(a, 2);
      repeat (12) @(posedge clk);
      cfg_mask[2] = '0;
      cfg_mask[2][0] = 1'b1;
      wait_held(a, "merge");
      repeat (6) @(posedge clk);
      force_mnak_cycles = 0;
      quiesce();
      cfg_mask[2] = '1;
      fill_lat_min = 4;
      fill_lat_max = 20;
      wait_fills();
      if (n_cand_park_mhit == park0) fail("merge never shown as a parked candidate");
      expect_outs(addr_in(test_set(0), 6702), "miss ahead of the merge", MOUT_REFUSE, MOUT_ALLOC);
      if (mon_log[a].size() != 2 || mon_log[a][1] != MOUT_MERGE)
        fail($sformatf("merge across a mask change: outcomes %p, rule commits the merge", mon_log[a]));

      make_dirty(sd, 1, 6710);

      // full-line write across a retention-quota change, waiting on the push room
      a = addr_in(sd, 6750);
      pnak_pool_pct = 100;
      wr(a, 2, 1);
      wait_held(a, "full-line write");
      repeat (3) @(posedge clk);
      cfg_quota[2] = 1;
      repeat (6) @(posedge clk);
      pnak_pool_pct = 0;
      quiesce();
      wait_fills();
      cfg_quota[2] = 0;
      expect_outs(a, "full-line write across a quota change", MOUT_REFUSE, MOUT_FULLWRITE);

      // allocating read across a near-bit change, waiting on the push room
      make_dirty(sd, 1, 6760);
      a = addr_in(sd, 6751);
      pnak_pool_pct = 100;
      rd(a, 2);
      wait_held(a, "allocating read");
      repeat (3) @(posedge clk);
      cfg_near[2] = !cfg_near[2];
      repeat (6) @(posedge clk);
      pnak_pool_pct = 0;
      quiesce();
      wait_fills();
      cfg_near[2] = !cfg_near[2];
      expect_outs(a, "allocating read across a near change", MOUT_REFUSE, MOUT_ALLOC);

      // probe across a near-bit change, waiting on the write-back credit
      // the write first spends the credit already granted, or the probe would not wait
      make_dirty(sd, 1, 6770);
      wbb_credit_pct = 0;
      wr(addr_in(sd, 6752), 1, 1);
      quiesce();
      back0 = n_prb_back;
      a = addr_in(sd, 6753);
      prb(a, 2);
      wait_held(a, "probe");
      repeat (3) @(posedge clk);
      cfg_near[2] = !cfg_near[2];
      repeat (6) @(posedge clk);
      wbb_credit_pct = 90;
      quiesce();
      wait_fills();
      cfg_near[2] = !cfg_near[2];
      if (n_prb_back == back0) fail("probe across a near change was not sent back");
      expect_outs(a, "probe across a near change", MOUT_REFUSE, MOUT_ALLOC);
    end

    quiesce();
    wait_fills();

    $display(
        "checked %0d commits: hit %0d alloc %0d noalloc %0d merge %0d refuse %0d error %0d drop %0d fullwrite %0d",
        n_checked, n_out[MOUT_HIT], n_out[MOUT_ALLOC], n_out[MOUT_NOALLOC], n_out[MOUT_MERGE],
        n_refused, n_out[MOUT_ERROR], n_out[MOUT_DROP], n_out[MOUT_FULLWRITE]);
    if (n_out[MOUT_HIT] == 0 || n_out[MOUT_ALLOC] == 0 || n_out[MOUT_FULLWRITE] == 0)
      fail("outcome not exercised");
    $display("data reads %0d, prefetch triggers %0d", n_drd, n_trig);
    $display("candidates checked %0d, %0d behind a held stage 5, write commands %0d", n_cand_checked,
             n_cand_park, n_mcmd_write);
    if (n_cand_park == 0 || n_mcmd_write == 0) fail("no candidate behind a held stage 5 or no write command");
    if (n_drd == 0) fail("no data reads");
    if (n_trig == 0) fail("no prefetch triggers");
    // every owner's answer seen to commit and to leave stage 5, at once and after a hold
    $display("stage 5 by cause (mshr, credit, push room, entry, slot, tag write):");
    $display("  commit at once %p", cov_now_commit);
    $display("  leave at once  %p", cov_now_leave);
    $display("  commit on hold %p", cov_hold_commit);
    $display("  leave on hold  %p", cov_hold_leave);
    $display("credits: %0d operation slots, %0d read slots returned, %0d cycles without a write-back credit",
             n_dop_credit, n_drd_credit, n_wbb_credit_wait);
    foreach (cov_now_commit[c]) if (cov_now_commit[c] == 0) fail($sformatf("no commit at once using cause %0d", c));
    foreach (cov_hold_commit[c])
      if (c != C_ENTRY && c != C_TWB && cov_hold_commit[c] == 0)
        fail($sformatf("no commit after a hold on cause %0d", c));
    if (cov_now_leave[C_MSH] == 0 || cov_now_leave[C_ENTRY] == 0) fail("no leave at once on an owner's refusal");
    if (cov_hold_leave[C_MSH] == 0 || cov_hold_leave[C_CREDIT] == 0 || cov_hold_leave[C_PUSH] == 0 ||
        cov_hold_leave[C_SLOT] == 0)
      fail("no leave after a hold on every owner");
    if (n_dop_over != 0 || n_drd_over != 0) fail("a data-bank slot was over-spent");
    $display("%0d stage-5 cycles with a refused answer for a command not presented", n_unused_nak);
    if (n_unused_nak == 0) fail("no refused answer for a command that stage 5 does not present");
    if (errors == 0) $display("TEST PASSED");
    else $display("TEST FAILED");
    $finish;
  end

endmodule
