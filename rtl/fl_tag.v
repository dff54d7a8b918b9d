module fl_tag (
    clk,
    rst_n,
    mnt_init_start,
    tag_init_done,
    axs_rd_valid,
    tag_rd_ready,
    axs_rd_addr,
    axs_rd_part,
    axs_rd_rob,
    axs_wr_valid,
    tag_wr_ready,
    axs_wr_addr,
    axs_wr_part,
    axs_wr_wdb,
    axs_wr_full,
    tag_wdb_rd_en,
    tag_wdb_rd_idx,
    axs_wdb_rd_data,
    axs_wdb_rd_strb,
    tag_rans_valid,
    tag_rans_rob,
    tag_rans_kind,
    tag_rans_resp,
    tag_rans_wake,
    tag_rans_now,
    tag_wans_valid,
    tag_wans_wdb,
    tag_wans_kind,
    tag_wans_resp,
    tag_wans_wake,
    tag_wans_now,
    msh_fupd_valid,
    tag_fupd_ready,
    msh_fupd_set,
    msh_fupd_way,
    msh_fupd_addr,
    mnt_req_valid,
    tag_mreq_ready,
    mnt_req_op,
    mnt_req_addr,
    mnt_req_set,
    mnt_req_way,
    mnt_req_part,
    mnt_req_part_only,
    tag_mans_valid,
    tag_mans_retry,
    pfe_prb_valid,
    tag_prb_ready,
    pfe_prb_addr,
    pfe_prb_part,
    tag_prb_done,
    tag_prb_alloc,
    tag_prb_retry,
    tag_prb_addr,
    tag_trig_valid,
    tag_trig_addr,
    tag_trig_part,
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
    msh_free_cnt,
    msh_free_evt,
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
    tag_blk_valid,
    tag_blk_addr,
    tag_blk_mnt,
    wbb_blk_hit,
    wbb_blk_idx,
    wbb_blk_full,
    wbb_free_evt,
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
    tag_drd_valid,
    dat_drd_ready,
    tag_drd_bank,
    tag_drd_row,
    tag_drd_rob,
    tag_drd_addr,
    tag_dop_valid,
    dat_dop_ready,
    tag_dop_bank,
    tag_dop_row,
    tag_dop_rd,
    tag_dop_wbb,
    tag_dop_wr,
    tag_dop_data,
    tag_dop_strb,
    tag_dop_addr,
    tag_dop_fire,
    qos_way_mask,
    qos_ret_quota,
    qos_ret_mode,
    qos_pf_near,
    qos_mshr_room,
    qos_lfsr,
    tag_lfsr_step,
    tag_ev_valid,
    tag_ev_part,
    tag_ev_hit,
    tag_ev_miss,
    tag_ev_pf_issue,
    tag_ev_pf_used,
    tag_ev_alloc,
    tag_ev_evict,
    tag_ev_vpart,
    tag_ev_vtouched,
    tag_ev_vunused,
    tag_ev_inval,
    tag_ev_retain,
    tag_ev_release,
    tag_err_valid,
    tag_err_code,
    tag_err_info,
    tag_err_ce_cnt,
    tag_err_ue_cnt,
    tag_mon_valid,
    tag_mon_src,
    tag_mon_out,
    tag_mon_addr,
    tag_mon_set,
    tag_mon_part,
    tag_mon_way,
    tag_mon_vvalid,
    tag_mon_vaddr,
    tag_mon_vpart,
    tag_mon_vdirty,
    tag_mon_busy,
    tag_mon_retained,
    tag_mon_rob,
    tag_mon_wdb
);
  parameter integer BUILD = 0;
  // the sets of this pipe are picked upstream, and the bound checker reads PIPE
  /* verilator lint_off UNUSEDPARAM */
  parameter integer PIPE = 0;
  /* verilator lint_on UNUSEDPARAM */

  `include "fl_params.vh"
  `include "fl_defs.vh"

  input wire clk;
  input wire rst_n;

  // initialization
  input wire mnt_init_start;
  output wire tag_init_done;

  // demand reads
  input wire axs_rd_valid;
  output wire tag_rd_ready;
  input wire [LA_W-1:0] axs_rd_addr;
  input wire [PART_W-1:0] axs_rd_part;
  input wire [ROB_W-1:0] axs_rd_rob;

  // demand writes
  input wire axs_wr_valid;
  output wire tag_wr_ready;
  input wire [LA_W-1:0] axs_wr_addr;
  input wire [PART_W-1:0] axs_wr_part;
  input wire [WDB_W-1:0] axs_wr_wdb;
  input wire axs_wr_full;

  // write data buffer read
  output wire tag_wdb_rd_en;
  output wire [WDB_W-1:0] tag_wdb_rd_idx;
  input wire [DATA_W-1:0] axs_wdb_rd_data;
  input wire [STRB_W-1:0] axs_wdb_rd_strb;

  // read answers
  output wire tag_rans_valid;
  output wire [ROB_W-1:0] tag_rans_rob;
  output wire [1:0] tag_rans_kind;
  output wire [1:0] tag_rans_resp;
  output wire [WAKE_W-1:0] tag_rans_wake;
  output wire tag_rans_now;

  // write answers
  output wire tag_wans_valid;
  output wire [WDB_W-1:0] tag_wans_wdb;
  output wire [1:0] tag_wans_kind;
  output wire [1:0] tag_wans_resp;
  output wire [WAKE_W-1:0] tag_wans_wake;
  output wire tag_wans_now;

  // fill-side updates
  input wire msh_fupd_valid;
  output wire tag_fupd_ready;
  input wire [SET_W-1:0] msh_fupd_set;
  input wire [WAY_W-1:0] msh_fupd_way;
  input wire [LA_W-1:0] msh_fupd_addr;

  // maintenance requests
  input wire mnt_req_valid;
  output wire tag_mreq_ready;
  input wire [MOP_W-1:0] mnt_req_op;
  input wire [LA_W-1:0] mnt_req_addr;
  input wire [SET_W-1:0] mnt_req_set;
  input wire [WAY_W-1:0] mnt_req_way;
  input wire [PART_W-1:0] mnt_req_part;
  input wire mnt_req_part_only;
  output wire tag_mans_valid;
  output wire tag_mans_retry;

  // prefetch probes
  input wire pfe_prb_valid;
  output wire tag_prb_ready;
  input wire [LA_W-1:0] pfe_prb_addr;
  input wire [PART_W-1:0] pfe_prb_part;
  output wire tag_prb_done;
  output wire tag_prb_alloc;
  output wire tag_prb_retry;
  output wire [LA_W-1:0] tag_prb_addr;

  // prefetch triggers
  output wire tag_trig_valid;
  output wire [LA_W-1:0] tag_trig_addr;
  output wire [PART_W-1:0] tag_trig_part;

  // mshr lookup, answered one cycle later
  output wire tag_mlk_valid;
  output wire [LA_W-1:0] tag_mlk_addr;
  output wire [SET_W-1:0] tag_mlk_set;
  input wire msh_mlk_hit;
  input wire [MSHR_W-1:0] msh_mlk_idx;
  input wire msh_mlk_filling;
  // the tag's prefetched bit and the pool naks carry this information
  /* verilator lint_off UNUSEDSIGNAL */
  input wire msh_mlk_prefetch;
  /* verilator lint_on UNUSEDSIGNAL */
  input wire msh_mlk_has_read;
  input wire msh_mlk_tgt_full;
  /* verilator lint_off UNUSEDSIGNAL */
  input wire msh_mlk_noalloc;
  /* verilator lint_on UNUSEDSIGNAL */
  input wire [WAYS-1:0] msh_mlk_busy;
  /* verilator lint_off UNUSEDSIGNAL */
  input wire [MSHR_CNT_W-1:0] msh_free_cnt;
  /* verilator lint_on UNUSEDSIGNAL */
  input wire msh_free_evt;

  // mshr command at commit
  output wire tag_mcmd_valid;
  output wire [MCMD_W-1:0] tag_mcmd_op;
  output wire [MSHR_W-1:0] tag_mcmd_idx;
  output wire [LA_W-1:0] tag_mcmd_addr;
  output wire [SET_W-1:0] tag_mcmd_set;
  output wire [WAY_W-1:0] tag_mcmd_way;
  output wire tag_mcmd_noalloc;
  output wire tag_mcmd_prefetch;
  output wire [PART_W-1:0] tag_mcmd_part;
  output wire [TGT_KIND_W-1:0] tag_mcmd_tgt;
  output wire [ROB_W-1:0] tag_mcmd_rob;
  output wire [WDB_W-1:0] tag_mcmd_wdb;
  output wire [DATA_W-1:0] tag_mcmd_data;
  output wire [STRB_W-1:0] tag_mcmd_strb;
  output wire tag_mcmd_from_wbb;
  output wire tag_mcmd_fire;
  output wire tag_mcmd_promote;
  input wire [NAK_W-1:0] msh_mcmd_nak;
  input wire [MSHR_W-1:0] msh_mcmd_alloc_idx;

  // write-back buffer lookup, answered one cycle later
  output wire tag_blk_valid;
  output wire [LA_W-1:0] tag_blk_addr;
  output wire tag_blk_mnt;
  input wire wbb_blk_hit;
  input wire [WBB_W-1:0] wbb_blk_idx;
  input wire wbb_blk_full;
  input wire wbb_free_evt;

  // write-back buffer command at commit
  output wire tag_bcmd_valid;
  output wire [BCMD_W-1:0] tag_bcmd_op;
  output wire [WBB_W-1:0] tag_bcmd_idx;
  output wire [LA_W-1:0] tag_bcmd_addr;
  output wire [PART_W-1:0] tag_bcmd_part;
  output wire [MSHR_W-1:0] tag_bcmd_mshr;
  output wire [DATA_W-1:0] tag_bcmd_data;
  output wire [STRB_W-1:0] tag_bcmd_strb;
  output wire tag_bcmd_mnt;
  output wire tag_bcmd_fire;
  input wire [NAK_W-1:0] wbb_bcmd_nak;
  input wire [WBB_W-1:0] wbb_bcmd_alloc_idx;

  // data bank read of a hit, from stage 4
  output wire tag_drd_valid;
  input wire dat_drd_ready;
  output wire tag_drd_bank;
  output wire [DROW_W-1:0] tag_drd_row;
  output wire [ROB_W-1:0] tag_drd_rob;
  output wire [LA_W-1:0] tag_drd_addr;

  // data bank operation at commit
  output wire tag_dop_valid;
  input wire dat_dop_ready;
  output wire tag_dop_bank;
  output wire [DROW_W-1:0] tag_dop_row;
  output wire tag_dop_rd;
  output wire [WBB_W-1:0] tag_dop_wbb;
  output wire tag_dop_wr;
  output wire [DATA_W-1:0] tag_dop_data;
  output wire [STRB_W-1:0] tag_dop_strb;
  output wire [LA_W-1:0] tag_dop_addr;
  output wire tag_dop_fire;

  // partition controls
  input wire [PARTS*WAYS-1:0] qos_way_mask;
  input wire [PARTS*2-1:0] qos_ret_quota;
  input wire [PARTS*2-1:0] qos_ret_mode;
  input wire [PARTS-1:0] qos_pf_near;
  input wire [PARTS*2-1:0] qos_mshr_room;
  // adoption reads the feedback taps and bit 0 only
  /* verilator lint_off UNUSEDSIGNAL */
  input wire [15:0] qos_lfsr;
  /* verilator lint_on UNUSEDSIGNAL */
  output wire tag_lfsr_step;

  // commit events
  output wire tag_ev_valid;
  output wire [PART_W-1:0] tag_ev_part;
  output wire tag_ev_hit;
  output wire tag_ev_miss;
  output wire tag_ev_pf_issue;
  output wire tag_ev_pf_used;
  output wire tag_ev_alloc;
  output wire tag_ev_evict;
  output wire [PART_W-1:0] tag_ev_vpart;
  output wire tag_ev_vtouched;
  output wire tag_ev_vunused;
  output wire tag_ev_inval;
  output wire tag_ev_retain;
  output wire tag_ev_release;

  // errors
  output wire tag_err_valid;
  output wire [ERR_W-1:0] tag_err_code;
  output wire [LA_W-1:0] tag_err_info;
  output wire [WAY_W:0] tag_err_ce_cnt;
  output wire [WAY_W:0] tag_err_ue_cnt;

  // commit monitor
  output wire tag_mon_valid;
  output wire [MSRC_W-1:0] tag_mon_src;
  output wire [MOUT_W-1:0] tag_mon_out;
  output wire [LA_W-1:0] tag_mon_addr;
  output wire [SET_W-1:0] tag_mon_set;
  output wire [PART_W-1:0] tag_mon_part;
  output wire [WAY_W-1:0] tag_mon_way;
  output wire tag_mon_vvalid;
  output wire [LA_W-1:0] tag_mon_vaddr;
  output wire [PART_W-1:0] tag_mon_vpart;
  output wire tag_mon_vdirty;
  output wire [WAYS-1:0] tag_mon_busy;
  output wire tag_mon_retained;
  output wire [ROB_W-1:0] tag_mon_rob;
  output wire [WDB_W-1:0] tag_mon_wdb;



  // request record carried down the pipe
  localparam integer R_SRC = 0;
  localparam integer R_ADDR = R_SRC + MSRC_W;
  localparam integer R_SET = R_ADDR + LA_W;
  localparam integer R_PART = R_SET + SET_W;
  localparam integer R_ROB = R_PART + PART_W;
  localparam integer R_WDB = R_ROB + ROB_W;
  localparam integer R_WFULL = R_WDB + WDB_W;
  localparam integer R_MOP = R_WFULL + 1;
  localparam integer R_MWAY = R_MOP + MOP_W;
  localparam integer R_MPART = R_MWAY + WAY_W;
  localparam integer R_MONLY = R_MPART + PART_W;
  localparam integer REQ_W = R_MONLY + 1;

  // arbitration sources
  localparam integer SRCS = 5;
  localparam integer SRC_RD = 0;
  localparam integer SRC_WR = 1;
  localparam integer SRC_FUPD = 2;
  localparam integer SRC_MNT = 3;
  localparam integer SRC_PRB = 4;

  // arrays
  localparam integer TROW_BITS = WAYS * TCODE_W;
  localparam integer TAG_DEPTH = (TBANK_ROWS < 2) ? 2 : TBANK_ROWS;
  localparam integer TADDR_W = $clog2(TAG_DEPTH);
  localparam integer RS_BITS = WAYS * RWAY_W;
  localparam integer TP_RETAINED = TAG_W + PART_W + 1;
  localparam [RWAY_W-1:0] RS_WAY_RESET = {2'd3, 1'b0, 1'b0};
  localparam [TCHK_W-1:0] TCHK_LOST = {{(TCHK_W - 2) {1'b0}}, 2'b11};

  // stage-3 inputs that must survive a stall
  localparam integer CAP_W = TROW_BITS + RROW_W + 1 + MSHR_W + 3 + WAYS + 1 + WBB_W + 1 + DATA_W + STRB_W;

  // lfsr taps of the adoption sequence
  localparam integer LFSR_T0 = 15;
  localparam integer LFSR_T1 = 13;
  localparam integer LFSR_T2 = 12;
  localparam integer LFSR_T3 = 10;

  genvar w;
  genvar k;

  // initialization

  reg tag_init_busy_q;
  reg tag_init_done_q;
  reg [RSROW_W-1:0] tag_init_idx_q;
  wire tag_init_last = (tag_init_idx_q == RSTATE_ROWS[RSROW_W-1:0] - 1'b1);

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      tag_init_busy_q <= 1'b0;
      tag_init_done_q <= 1'b0;
      tag_init_idx_q  <= {RSROW_W{1'b0}};
    end else if (mnt_init_start) begin
      tag_init_busy_q <= 1'b1;
      tag_init_done_q <= 1'b0;
      tag_init_idx_q  <= {RSROW_W{1'b0}};
    end else if (tag_init_busy_q) begin
      tag_init_idx_q <= tag_init_idx_q + 1'b1;
      if (tag_init_last) begin
        tag_init_busy_q <= 1'b0;
        tag_init_done_q <= 1'b1;
      end
    end
  end

  assign tag_init_done = tag_init_done_q;

  // stage 1: set of every source, blocking, arbitration

  wire [SET_W-1:0] tag_rd_set_s1;
  wire [SET_W-1:0] tag_wr_set_s1;
  wire [SET_W-1:0] tag_prb_set_s1;
  wire [SET_W-1:0] tag_mnt_hash_s1;
  wire [SET_W-1:0] tag_mnt_set_s1;
  wire tag_mnt_by_addr_s1;

  fl_set_hash #(
      .BUILD(BUILD)
  ) u_rd_hash (
      .line_addr(axs_rd_addr),
      .set(tag_rd_set_s1)
  );

  fl_set_hash #(
      .BUILD(BUILD)
  ) u_wr_hash (
      .line_addr(axs_wr_addr),
      .set(tag_wr_set_s1)
  );

  fl_set_hash #(
      .BUILD(BUILD)
  ) u_prb_hash (
      .line_addr(pfe_prb_addr),
      .set(tag_prb_set_s1)
  );

  fl_set_hash #(
      .BUILD(BUILD)
  ) u_mnt_hash (
      .line_addr(mnt_req_addr),
      .set(tag_mnt_hash_s1)
  );

  assign tag_mnt_by_addr_s1 = (mnt_req_op == MOP_CLEAN_ADDR) | (mnt_req_op == MOP_INV_ADDR) |
      (mnt_req_op == MOP_CINV_ADDR);
  assign tag_mnt_set_s1 = tag_mnt_by_addr_s1 ? tag_mnt_hash_s1 : mnt_req_set;

  // data scrub way, one per scrub step, moved on after the last set of this pipe
  reg [WAY_W-1:0] tag_scrub_way_q;
  wire tag_mnt_scrub_s1 = (mnt_req_op == MOP_SCRUB_SET);

  // pipeline state referenced by the blocking test
  reg tag_skid_valid_q;
  reg [REQ_W-1:0] tag_skid_req_q;
  reg tag_valid_s2;
  reg tag_fresh_s2;
  reg tag_held_s3;
  reg tag_valid_s3;
  reg tag_valid_s4;
  reg tag_valid_s5;
  reg [REQ_W-1:0] tag_req_s2;
  reg [REQ_W-1:0] tag_req_s3;
  reg [REQ_W-1:0] tag_req_s4;
  // stage 5 reads only the op of the maintenance fields
  /* verilator lint_off UNUSEDSIGNAL */
  reg [REQ_W-1:0] tag_req_s5;
  /* verilator lint_on UNUSEDSIGNAL */
  wire [1:0] tag_twb_entry_valid;
  wire [2*SET_W-1:0] tag_twb_entry_set;
  wire tag_twb_force;
  wire tag_twb_room;

  wire [SRCS-1:0] tag_src_valid_s1 = {
    pfe_prb_valid, mnt_req_valid, msh_fupd_valid, axs_wr_valid, axs_rd_valid
  };
  wire [SRCS*SET_W-1:0] tag_src_set_s1 = {
    tag_prb_set_s1, tag_mnt_set_s1, msh_fupd_set, tag_wr_set_s1, tag_rd_set_s1
  };
  wire [SRCS-1:0] tag_src_pipe_s1;
  wire [SRCS-1:0] tag_src_twb_s1;

  generate
    for (k = 0; k < SRCS; k = k + 1) begin : g_block
      wire [SET_W-1:0] tag_set = tag_src_set_s1[k*SET_W+:SET_W];
      assign tag_src_pipe_s1[k] =
          (tag_skid_valid_q & (tag_skid_req_q[R_SET+:SET_W] == tag_set)) |
          (tag_valid_s2 & (tag_req_s2[R_SET+:SET_W] == tag_set)) |
          (tag_valid_s3 & (tag_req_s3[R_SET+:SET_W] == tag_set)) |
          (tag_valid_s4 & (tag_req_s4[R_SET+:SET_W] == tag_set)) |
          (tag_valid_s5 & (tag_req_s5[R_SET+:SET_W] == tag_set));
      assign tag_src_twb_s1[k] =
          (tag_twb_entry_valid[0] & (tag_twb_entry_set[0+:SET_W] == tag_set)) |
          (tag_twb_entry_valid[1] & (tag_twb_entry_set[SET_W+:SET_W] == tag_set));
    end
  endgenerate

  // a buffered tag write that holds up a request, or has waited too long, gets an idle stage 2
  wire tag_bubble_s1 = tag_twb_force | (|(tag_src_valid_s1 & tag_src_twb_s1));
  wire tag_arb_enable_s1 = tag_init_done_q & ~tag_init_busy_q & ~tag_skid_valid_q & ~tag_bubble_s1;
  wire [SRCS-1:0] tag_grant_s1;

  fl_tag_arb #(
      .BUILD(BUILD)
  ) u_arb (
      .clk(clk),
      .rst_n(rst_n),
      .arb_valid(tag_src_valid_s1),
      .arb_blocked(tag_src_pipe_s1 | tag_src_twb_s1),
      .arb_enable(tag_arb_enable_s1),
      .arb_grant(tag_grant_s1)
  );

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      tag_scrub_way_q <= {WAY_W{1'b0}};
    end else if (tag_grant_s1[SRC_MNT] && tag_mnt_scrub_s1 && (&mnt_req_set[SET_W-1:1])) begin
      tag_scrub_way_q <= tag_scrub_way_q + 1'b1;
    end
  end

  assign tag_rd_ready   = tag_grant_s1[SRC_RD];
  assign tag_wr_ready   = tag_grant_s1[SRC_WR];
  assign tag_fupd_ready = tag_grant_s1[SRC_FUPD];
  assign tag_mreq_ready = tag_grant_s1[SRC_MNT];
  assign tag_prb_ready  = tag_grant_s1[SRC_PRB];

  // granted request
  reg [REQ_W-1:0] tag_req_s1;
  always @(*) begin
    tag_req_s1 = {REQ_W{1'b0}};
    if (tag_grant_s1[SRC_RD]) begin
      tag_req_s1[R_SRC+:MSRC_W]  = MSRC_READ;
      tag_req_s1[R_ADDR+:LA_W]   = axs_rd_addr;
      tag_req_s1[R_SET+:SET_W]   = tag_rd_set_s1;
      tag_req_s1[R_PART+:PART_W] = axs_rd_part;
      tag_req_s1[R_ROB+:ROB_W]   = axs_rd_rob;
    end else if (tag_grant_s1[SRC_WR]) begin
      tag_req_s1[R_SRC+:MSRC_W] = MSRC_WRITE;
      tag_req_s1[R_ADDR+:LA_W] = axs_wr_addr;
      tag_req_s1[R_SET+:SET_W] = tag_wr_set_s1;
      tag_req_s1[R_PART+:PART_W] = axs_wr_part;
      tag_req_s1[R_WDB+:WDB_W] = axs_wr_wdb;
      tag_req_s1[R_WFULL] = axs_wr_full;
    end else if (tag_grant_s1[SRC_FUPD]) begin
      tag_req_s1[R_SRC+:MSRC_W] = MSRC_FILLUPD;
      tag_req_s1[R_ADDR+:LA_W]  = msh_fupd_addr;
      tag_req_s1[R_SET+:SET_W]  = msh_fupd_set;
      tag_req_s1[R_MWAY+:WAY_W] = msh_fupd_way;
    end else if (tag_grant_s1[SRC_MNT]) begin
      tag_req_s1[R_SRC+:MSRC_W] = MSRC_MAINT;
      tag_req_s1[R_ADDR+:LA_W] = mnt_req_addr;
      tag_req_s1[R_SET+:SET_W] = tag_mnt_set_s1;
      tag_req_s1[R_PART+:PART_W] = mnt_req_part;
      tag_req_s1[R_MOP+:MOP_W] = mnt_req_op;
      tag_req_s1[R_MWAY+:WAY_W] = tag_mnt_scrub_s1 ? tag_scrub_way_q : mnt_req_way;
      tag_req_s1[R_MPART+:PART_W] = mnt_req_part;
      tag_req_s1[R_MONLY] = mnt_req_part_only;
    end else if (tag_grant_s1[SRC_PRB]) begin
      tag_req_s1[R_SRC+:MSRC_W]  = MSRC_PREFETCH;
      tag_req_s1[R_ADDR+:LA_W]   = pfe_prb_addr;
      tag_req_s1[R_SET+:SET_W]   = tag_prb_set_s1;
      tag_req_s1[R_PART+:PART_W] = pfe_prb_part;
    end
  end

  // pipeline control

  wire tag_leave_s5;
  wire tag_hold_s5 = tag_valid_s5 & ~tag_leave_s5;
  wire tag_drd_stall_s4;
  wire tag_adv = ~tag_hold_s5 & ~tag_drd_stall_s4;
  wire [WAKE_W-1:0] tag_evt = {wbb_free_evt, msh_free_evt};
  reg [WAKE_W-1:0] tag_saw_s2;
  reg [WAKE_W-1:0] tag_saw_s3;
  reg [WAKE_W-1:0] tag_saw_s4;
  reg [WAKE_W-1:0] tag_saw_s5;
  wire tag_grant_any_s1 = |tag_grant_s1;

  // a grant made while stage 2 is held waits in the skid register, so ready never sees owner naks
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      tag_skid_valid_q <= 1'b0;
      tag_skid_req_q <= {REQ_W{1'b0}};
      tag_valid_s2 <= 1'b0;
      tag_fresh_s2 <= 1'b0;
      tag_held_s3 <= 1'b0;
      tag_req_s2 <= {REQ_W{1'b0}};
      tag_saw_s2 <= {WAKE_W{1'b0}};
      tag_valid_s3 <= 1'b0;
      tag_req_s3 <= {REQ_W{1'b0}};
      tag_saw_s3 <= {WAKE_W{1'b0}};
    end else begin
      if (tag_adv) begin
        tag_fresh_s2 <= 1'b1;
        tag_held_s3 <= ~tag_fresh_s2;
        tag_valid_s2 <= tag_skid_valid_q | tag_grant_any_s1;
        tag_req_s2 <= tag_skid_valid_q ? tag_skid_req_q : tag_req_s1;
        tag_saw_s2 <= {WAKE_W{1'b0}};
        tag_skid_valid_q <= 1'b0;
        tag_valid_s3 <= tag_valid_s2;
        tag_req_s3 <= tag_req_s2;
        tag_saw_s3 <= tag_saw_s2 | tag_evt;
      end else begin
        tag_fresh_s2 <= 1'b0;
        if (tag_grant_any_s1) begin
          tag_skid_valid_q <= 1'b1;
          tag_skid_req_q   <= tag_req_s1;
        end
        tag_saw_s2 <= tag_saw_s2 | tag_evt;
        tag_saw_s3 <= tag_saw_s3 | tag_evt;
      end
    end
  end

  // stage 2: array reads and lookups

  wire [MSRC_W-1:0] tag_src_s2 = tag_req_s2[R_SRC+:MSRC_W];
  wire [SET_W-1:0] tag_set_s2 = tag_req_s2[R_SET+:SET_W];
  wire tag_bank_s2 = tag_set_s2[1];
  wire [TADDR_W-1:0] tag_trow_s2;
  wire [RSROW_W-1:0] tag_rsrow_s2 = tag_set_s2[SET_W-1:1];
  wire tag_lookup_s2 = (tag_src_s2 != MSRC_FILLUPD);

  generate
    if (SET_W > 2) begin : g_trow
      assign tag_trow_s2 = {{(TADDR_W - (SET_W - 2)) {1'b0}}, tag_set_s2[SET_W-1:2]};
    end else begin : g_trow_one
      assign tag_trow_s2 = {TADDR_W{1'b0}};
    end
  endgenerate

  assign tag_mlk_valid = tag_valid_s2 & tag_lookup_s2;
  assign tag_mlk_addr = tag_req_s2[R_ADDR+:LA_W];
  assign tag_mlk_set = tag_set_s2;
  assign tag_blk_valid = tag_valid_s2 & tag_lookup_s2;
  assign tag_blk_addr = tag_req_s2[R_ADDR+:LA_W];
  assign tag_blk_mnt = (tag_src_s2 == MSRC_MAINT) & ((tag_req_s2[R_MOP+:MOP_W] == MOP_CLEAN_ADDR) |
      (tag_req_s2[R_MOP+:MOP_W] == MOP_INV_ADDR) | (tag_req_s2[R_MOP+:MOP_W] == MOP_CINV_ADDR));
  assign tag_wdb_rd_en = tag_valid_s2 & (tag_src_s2 == MSRC_WRITE);
  assign tag_wdb_rd_idx = tag_req_s2[R_WDB+:WDB_W];

  // tag banks
  wire [1:0] tag_twb_wr_en;
  wire [2*TROW_W-1:0] tag_twb_wr_row;
  wire [2*TROW_BITS-1:0] tag_twb_wr_data;
  wire [2*TROW_BITS-1:0] tag_bank_rdata;
  wire [RSROW_W-1:0] tag_init_row = tag_init_idx_q;
  wire [TADDR_W-1:0] tag_init_trow;

  generate
    if (RSROW_W > 1) begin : g_init_row
      assign tag_init_trow = {{(TADDR_W - (RSROW_W - 1)) {1'b0}}, tag_init_row[RSROW_W-1:1]};
    end else begin : g_init_one
      assign tag_init_trow = {TADDR_W{1'b0}};
    end

    for (k = 0; k < 2; k = k + 1) begin : g_bank
      wire tag_rd = tag_valid_s2 & tag_fresh_s2 & (tag_bank_s2 == k);
      wire tag_init_wr = tag_init_busy_q & (tag_init_row[0] == k);
      wire [TADDR_W-1:0] tag_drain_row = {
        {(TADDR_W - TROW_W) {1'b0}}, tag_twb_wr_row[k*TROW_W+:TROW_W]
      };
      wire tag_en = tag_rd | tag_init_wr | tag_twb_wr_en[k];
      wire tag_we = tag_init_wr | (tag_twb_wr_en[k] & ~tag_rd);
      wire [TADDR_W-1:0] tag_addr = tag_init_wr ? tag_init_trow : tag_rd ? tag_trow_s2 : tag_drain_row;
      wire [TROW_BITS-1:0] tag_wdata = tag_init_wr ? {TROW_BITS{1'b0}} :
          tag_twb_wr_data[k*TROW_BITS+:TROW_BITS];

      fl_ram_1rw #(
          .DEPTH(TAG_DEPTH),
          .WIDTH(TROW_BITS)
      ) u_ram (
          .clk(clk),
          .en(tag_en),
          .we(tag_we),
          .addr(tag_addr),
          .wdata(tag_wdata),
          .rdata(tag_bank_rdata[k*TROW_BITS+:TROW_BITS])
      );
    end
  endgenerate

  // replacement state
  wire tag_rs_we_s5;
  wire [RROW_W-1:0] tag_rs_wdata_s5;
  wire [RROW_W-1:0] tag_rs_rdata;
  wire tag_rs_wen = tag_init_busy_q | tag_rs_we_s5;
  wire [RSROW_W-1:0] tag_rs_waddr = tag_init_busy_q ? tag_init_row : tag_req_s5[R_SET+1+:RSROW_W];
  wire [RROW_W-1:0] tag_rs_init_row = {1'b0, {WAYS{RS_WAY_RESET}}};

  fl_ram_1r1w #(
      .DEPTH(RSTATE_ROWS),
      .WIDTH(RROW_W)
  ) u_rstate (
      .clk  (clk),
      .wen  (tag_rs_wen),
      .waddr(tag_rs_waddr),
      .wdata(tag_init_busy_q ? tag_rs_init_row : tag_rs_wdata_s5),
      .ren  (tag_valid_s2),
      .raddr(tag_rsrow_s2),
      .rdata(tag_rs_rdata)
  );

  // tag row of a held stage 2
  // stage 2 reads its bank row only on its first cycle and keeps it here, so a held stage 2
  // leaves the bank free for the tag write buffer, which the commit that holds it may wait on
  reg tag_hold_valid_q;
  reg [TROW_BITS-1:0] tag_hold_row_q;
  wire tag_hold_take_s2 = tag_valid_s2 & ~tag_fresh_s2 & ~tag_hold_valid_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      tag_hold_valid_q <= 1'b0;
    end else if (tag_adv) begin
      tag_hold_valid_q <= 1'b0;
    end else if (tag_hold_take_s2) begin
      tag_hold_valid_q <= 1'b1;
    end
  end

  always @(posedge clk) begin
    if (tag_hold_take_s2) begin
      tag_hold_row_q <= tag_bank_s2 ? tag_bank_rdata[TROW_BITS+:TROW_BITS] : tag_bank_rdata[0+:TROW_BITS];
    end
  end

  // stage 3: capture on stall, secded, compare, parity

  reg tag_cap_valid_q;
  reg [CAP_W-1:0] tag_cap_q;
  wire [CAP_W-1:0] tag_live_s3 = {
    tag_held_s3 ? tag_hold_row_q :
        tag_req_s3[R_SET+1] ? tag_bank_rdata[TROW_BITS+:TROW_BITS] : tag_bank_rdata[0+:TROW_BITS],
    tag_rs_rdata,
    msh_mlk_hit,
    msh_mlk_idx,
    msh_mlk_filling,
    msh_mlk_has_read,
    msh_mlk_tgt_full,
    msh_mlk_busy,
    wbb_blk_hit,
    wbb_blk_idx,
    wbb_blk_full,
    axs_wdb_rd_data,
    axs_wdb_rd_strb
  };
  wire [CAP_W-1:0] tag_in_s3 = tag_cap_valid_q ? tag_cap_q : tag_live_s3;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      tag_cap_valid_q <= 1'b0;
    end else begin
      tag_cap_valid_q <= tag_valid_s3 & ~tag_adv;
    end
  end

  always @(posedge clk) begin
    if (tag_valid_s3 && !tag_adv && !tag_cap_valid_q) begin
      tag_cap_q <= tag_live_s3;
    end
  end

  wire [TROW_BITS-1:0] tag_row_s3;
  wire [RROW_W-1:0] tag_rs_raw_s3;
  wire tag_mhit_s3;
  wire [MSHR_W-1:0] tag_midx_s3;
  wire tag_mfill_s3;
  wire tag_mhas_read_s3;
  wire tag_mfull_s3;
  wire [WAYS-1:0] tag_busy_s3;
  wire tag_whit_s3;
  wire [WBB_W-1:0] tag_widx_s3;
  wire tag_wentry_full_s3;
  wire [DATA_W-1:0] tag_wdata_s3;
  wire [STRB_W-1:0] tag_wstrb_s3;

  assign {tag_row_s3, tag_rs_raw_s3, tag_mhit_s3, tag_midx_s3, tag_mfill_s3, tag_mhas_read_s3,
          tag_mfull_s3, tag_busy_s3, tag_whit_s3, tag_widx_s3, tag_wentry_full_s3,
          tag_wdata_s3, tag_wstrb_s3} = tag_in_s3;

  wire [WAYS*TENT_W-1:0] tag_payload_s3;
  wire [WAYS-1:0] tag_ce_s3;
  wire [WAYS-1:0] tag_ue_s3;
  wire [WAYS-1:0] tag_hit_s3;
  wire [TAG_W-1:0] tag_tag_s3 = tag_req_s3[R_ADDR+SET_W+:TAG_W];

  generate
    for (w = 0; w < WAYS; w = w + 1) begin : g_dec
      wire [TCODE_W-1:0] tag_code = tag_row_s3[w*TCODE_W+:TCODE_W];
      wire [ TENT_W-1:0] tag_fixed;

      fl_ecc_dec #(
          .DW(TENT_W),
          .CW(TCHK_W)
      ) u_ecc (
          .data(tag_code[TENT_W-1:0]),
          .check(tag_code[TCODE_W-1:TENT_W]),
          .data_out(tag_fixed),
          .err_ce(tag_ce_s3[w]),
          .err_ue(tag_ue_s3[w])
      );

      assign tag_payload_s3[w*TENT_W+:TENT_W] = tag_fixed;
      assign tag_hit_s3[w] = tag_fixed[TENT_W-1] & ~tag_ue_s3[w] & (tag_fixed[TAG_W-1:0] == tag_tag_s3);
    end
  endgenerate

  // replacement-state parity, reset to distant on error
  wire tag_perr_s3 = ^tag_rs_raw_s3;
  wire [RS_BITS-1:0] tag_rs_s3 = tag_perr_s3 ? {WAYS{RS_WAY_RESET}} : tag_rs_raw_s3[RS_BITS-1:0];

  // stage-3 mshr answers that already rule out a merge
  wire tag_mblock_s3 = tag_mhit_s3 & (tag_mfill_s3 | tag_mfull_s3 |
      ((tag_req_s3[R_SRC+:MSRC_W] == MSRC_WRITE) & tag_mhas_read_s3));

  // stage 4 registers

  reg [WAYS*TENT_W-1:0] tag_payload_s4;
  reg [WAYS-1:0] tag_ce_s4;
  reg [WAYS-1:0] tag_ue_s4;
  reg [WAYS-1:0] tag_hit_s4;
  reg [RS_BITS-1:0] tag_rs_s4;
  reg tag_perr_s4;
  reg tag_mhit_s4;
  reg [MSHR_W-1:0] tag_midx_s4;
  reg tag_mblock_s4;
  reg [WAYS-1:0] tag_busy_s4;
  reg tag_whit_s4;
  reg [WBB_W-1:0] tag_widx_s4;
  reg tag_wentry_full_s4;
  reg [DATA_W-1:0] tag_wdata_s4;
  reg [STRB_W-1:0] tag_wstrb_s4;
  reg tag_drd_done_s4;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      tag_valid_s4 <= 1'b0;
      tag_req_s4 <= {REQ_W{1'b0}};
      tag_saw_s4 <= {WAKE_W{1'b0}};
      tag_drd_done_s4 <= 1'b0;
    end else if (tag_adv) begin
      tag_valid_s4 <= tag_valid_s3;
      tag_req_s4 <= tag_req_s3;
      tag_saw_s4 <= tag_saw_s3 | tag_evt;
      tag_drd_done_s4 <= 1'b0;
    end else begin
      tag_saw_s4 <= tag_saw_s4 | tag_evt;
      if (tag_drd_valid && dat_drd_ready) begin
        tag_drd_done_s4 <= 1'b1;
      end
    end
  end

  always @(posedge clk) begin
    if (tag_adv) begin
      tag_payload_s4 <= tag_payload_s3;
      tag_ce_s4 <= tag_ce_s3;
      tag_ue_s4 <= tag_ue_s3;
      tag_hit_s4 <= tag_hit_s3;
      tag_rs_s4 <= tag_rs_s3;
      tag_perr_s4 <= tag_perr_s3;
      tag_mhit_s4 <= tag_mhit_s3;
      tag_midx_s4 <= tag_midx_s3;
      tag_mblock_s4 <= tag_mblock_s3;
      tag_busy_s4 <= tag_busy_s3;
      tag_whit_s4 <= tag_whit_s3;
      tag_widx_s4 <= tag_widx_s3;
      tag_wentry_full_s4 <= tag_wentry_full_s3;
      tag_wdata_s4 <= tag_wdata_s3;
      tag_wstrb_s4 <= tag_wstrb_s3;
    end
  end

  // stage 4: decision and victim

  wire [MOUT_W-1:0] tag_out_s4;
  wire tag_refuse_s4;
  wire [WAKE_W-1:0] tag_wake_s4;
  wire tag_slverr_s4;
  wire tag_mcmd_v_s4;
  wire [MCMD_W-1:0] tag_mcmd_op_s4;
  wire tag_noalloc_s4;
  wire tag_prefetch_s4;
  wire tag_from_wbb_s4;
  wire tag_bcmd_v_s4;
  wire [BCMD_W-1:0] tag_bcmd_op_s4;
  wire [LA_W-1:0] tag_bcmd_addr_s4;
  wire [PART_W-1:0] tag_bcmd_part_s4;
  wire tag_dop_v_s4;
  wire tag_dop_rd_s4;
  wire tag_dop_wr_s4;
  wire [WAY_W-1:0] tag_way_s4;
  wire tag_tag_we_s4;
  wire [WAYS*TENT_W-1:0] tag_payload_new_s4;
  wire [WAYS-1:0] tag_lost_keep_s4;
  wire tag_rs_we_s4;
  wire [RS_BITS-1:0] tag_rs_new_s4;
  wire tag_adopt_cand_s4;
  wire tag_drd_s4;
  wire [9:0] tag_ev_s4;
  wire [PART_W-1:0] tag_ev_vpart_s4;
  wire tag_mon_vvalid_s4;
  wire [LA_W-1:0] tag_mon_vaddr_s4;
  wire tag_mon_vdirty_s4;
  wire tag_err_valid_s4;
  wire [ERR_W-1:0] tag_err_code_s4;
  wire [WAY_W-1:0] tag_err_way_s4;
  wire [WAY_W:0] tag_err_ce_cnt_s4;
  wire [WAY_W:0] tag_err_ue_cnt_s4;
  wire tag_promote_s4;
  wire tag_trig_s4;
  wire tag_prb_alloc_s4;
  wire tag_mans_retry_s4;

  fl_tag_dec #(
      .BUILD(BUILD)
  ) u_dec (
      .dec_src(tag_req_s4[R_SRC+:MSRC_W]),
      .dec_addr(tag_req_s4[R_ADDR+:LA_W]),
      .dec_set(tag_req_s4[R_SET+:SET_W]),
      .dec_part(tag_req_s4[R_PART+:PART_W]),
      .dec_wfull(tag_req_s4[R_WFULL]),
      .dec_mop(tag_req_s4[R_MOP+:MOP_W]),
      .dec_mway(tag_req_s4[R_MWAY+:WAY_W]),
      .dec_mpart(tag_req_s4[R_MPART+:PART_W]),
      .dec_mpart_only(tag_req_s4[R_MONLY]),
      .dec_payload(tag_payload_s4),
      .dec_ue(tag_ue_s4),
      .dec_ce(tag_ce_s4),
      .dec_hit(tag_hit_s4),
      .dec_rstate(tag_rs_s4),
      .dec_perr(tag_perr_s4),
      .dec_mhit(tag_mhit_s4),
      .dec_busy(tag_busy_s4),
      .dec_whit(tag_whit_s4),
      .dec_wfull_entry(tag_wentry_full_s4),
      .qos_way_mask(qos_way_mask),
      .qos_ret_quota(qos_ret_quota),
      .qos_pf_near(qos_pf_near),
      .dec_out(tag_out_s4),
      .dec_refuse(tag_refuse_s4),
      .dec_wake(tag_wake_s4),
      .dec_slverr(tag_slverr_s4),
      .dec_mcmd_valid(tag_mcmd_v_s4),
      .dec_mcmd_op(tag_mcmd_op_s4),
      .dec_mcmd_noalloc(tag_noalloc_s4),
      .dec_mcmd_prefetch(tag_prefetch_s4),
      .dec_mcmd_from_wbb(tag_from_wbb_s4),
      .dec_bcmd_valid(tag_bcmd_v_s4),
      .dec_bcmd_op(tag_bcmd_op_s4),
      .dec_bcmd_addr(tag_bcmd_addr_s4),
      .dec_bcmd_part(tag_bcmd_part_s4),
      .dec_dop_valid(tag_dop_v_s4),
      .dec_dop_rd(tag_dop_rd_s4),
      .dec_dop_wr(tag_dop_wr_s4),
      .dec_way(tag_way_s4),
      .dec_tag_we(tag_tag_we_s4),
      .dec_payload_new(tag_payload_new_s4),
      .dec_lost_keep(tag_lost_keep_s4),
      .dec_rs_we(tag_rs_we_s4),
      .dec_rstate_new(tag_rs_new_s4),
      .dec_adopt_cand(tag_adopt_cand_s4),
      .dec_drd(tag_drd_s4),
      .dec_ev_hit(tag_ev_s4[0]),
      .dec_ev_miss(tag_ev_s4[1]),
      .dec_ev_pf_issue(tag_ev_s4[2]),
      .dec_ev_pf_used(tag_ev_s4[3]),
      .dec_ev_alloc(tag_ev_s4[4]),
      .dec_ev_evict(tag_ev_s4[5]),
      .dec_ev_vpart(tag_ev_vpart_s4),
      .dec_ev_vtouched(tag_ev_s4[6]),
      .dec_ev_vunused(tag_ev_s4[7]),
      .dec_ev_inval(tag_ev_s4[8]),
      .dec_ev_release(tag_ev_s4[9]),
      .dec_mon_vvalid(tag_mon_vvalid_s4),
      .dec_mon_vaddr(tag_mon_vaddr_s4),
      .dec_mon_vdirty(tag_mon_vdirty_s4),
      .dec_err_valid(tag_err_valid_s4),
      .dec_err_code(tag_err_code_s4),
      .dec_err_way(tag_err_way_s4),
      .dec_err_ce_cnt(tag_err_ce_cnt_s4),
      .dec_err_ue_cnt(tag_err_ue_cnt_s4),
      .dec_trig(tag_trig_s4),
      .dec_prb_alloc(tag_prb_alloc_s4),
      .dec_mans_retry(tag_mans_retry_s4),
      .dec_promote(tag_promote_s4)
  );

  // a merge the mshr lookup already rules out is refused here
  wire tag_merge_block_s4 = tag_mblock_s4 & tag_mcmd_v_s4 & (tag_mcmd_op_s4 == MCMD_MERGE);
  wire tag_refused_s4 = tag_refuse_s4 | tag_merge_block_s4;
  wire tag_keep_s4 = ~tag_refused_s4 & ~tag_mans_retry_s4;

  // read hit goes to the data bank from here
  assign tag_drd_valid = tag_valid_s4 & tag_drd_s4 & ~tag_drd_done_s4;
  assign tag_drd_stall_s4 = tag_drd_valid & ~dat_drd_ready;
  assign tag_drd_bank = tag_req_s4[R_SET+1];
  assign tag_drd_rob = tag_req_s4[R_ROB+:ROB_W];
  assign tag_drd_addr = tag_req_s4[R_ADDR+:LA_W];

  generate
    if (SET_W > 2) begin : g_drd_row
      assign tag_drd_row = {tag_req_s4[R_SET+2+:SET_W-2], tag_way_s4};
    end else begin : g_drd_way
      assign tag_drd_row = tag_way_s4;
    end
  endgenerate

  // stage 5 registers

  reg [MOUT_W-1:0] tag_out_s5;
  reg tag_refuse_s5;
  reg [WAKE_W-1:0] tag_wake_s5;
  reg tag_slverr_s5;
  reg tag_mcmd_v_s5;
  reg [MCMD_W-1:0] tag_mcmd_op_s5;
  reg [MSHR_W-1:0] tag_midx_s5;
  reg tag_noalloc_s5;
  reg tag_prefetch_s5;
  reg tag_from_wbb_s5;
  reg tag_bcmd_v_s5;
  reg [BCMD_W-1:0] tag_bcmd_op_s5;
  reg [WBB_W-1:0] tag_widx_s5;
  reg [LA_W-1:0] tag_bcmd_addr_s5;
  reg [PART_W-1:0] tag_bcmd_part_s5;
  reg tag_dop_v_s5;
  reg tag_dop_rd_s5;
  reg tag_dop_wr_s5;
  reg [WAY_W-1:0] tag_way_s5;
  reg tag_tag_we_s5;
  reg [WAYS*TENT_W-1:0] tag_payload_s5;
  reg [WAYS-1:0] tag_lost_keep_s5;
  reg tag_rs_we_q5;
  reg [RS_BITS-1:0] tag_rs_new_s5;
  reg tag_adopt_cand_s5;
  reg [9:0] tag_ev_s5;
  reg [PART_W-1:0] tag_ev_vpart_s5;
  reg tag_mon_vvalid_s5;
  reg [LA_W-1:0] tag_mon_vaddr_s5;
  reg tag_mon_vdirty_s5;
  reg [WAYS-1:0] tag_mon_busy_s5;
  reg tag_err_valid_s5;
  reg [ERR_W-1:0] tag_err_code_s5;
  reg [WAY_W-1:0] tag_err_way_s5;
  reg [WAY_W:0] tag_err_ce_cnt_s5;
  reg [WAY_W:0] tag_err_ue_cnt_s5;
  reg tag_promote_s5;
  reg tag_trig_s5;
  reg tag_prb_alloc_s5;
  reg tag_mans_retry_s5;
  reg [DATA_W-1:0] tag_wdata_s5;
  reg [STRB_W-1:0] tag_wstrb_s5;
  reg [WAYS-1:0] tag_mask_s5;

  wire tag_load_s5 = ~tag_hold_s5;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      tag_valid_s5 <= 1'b0;
      tag_req_s5   <= {REQ_W{1'b0}};
      tag_saw_s5   <= {WAKE_W{1'b0}};
    end else if (tag_load_s5) begin
      tag_valid_s5 <= tag_valid_s4 & tag_adv;
      tag_req_s5   <= tag_req_s4;
      tag_saw_s5   <= tag_saw_s4 | tag_evt;
    end else begin
      tag_saw_s5 <= tag_saw_s5 | tag_evt;
    end
  end

  always @(posedge clk) begin
    if (tag_load_s5) begin
      tag_out_s5 <= tag_merge_block_s4 ? MOUT_REFUSE : tag_out_s4;
      tag_refuse_s5 <= tag_refused_s4;
      tag_wake_s5 <= tag_merge_block_s4 ? {{(WAKE_W - 1) {1'b0}}, 1'b1} : tag_wake_s4;
      tag_slverr_s5 <= tag_slverr_s4;
      tag_mcmd_v_s5 <= tag_mcmd_v_s4 & ~tag_merge_block_s4;
      tag_mcmd_op_s5 <= tag_mcmd_op_s4;
      tag_midx_s5 <= tag_midx_s4;
      tag_noalloc_s5 <= tag_noalloc_s4;
      tag_prefetch_s5 <= tag_prefetch_s4;
      tag_from_wbb_s5 <= tag_from_wbb_s4;
      tag_bcmd_v_s5 <= tag_bcmd_v_s4 & tag_keep_s4;
      tag_bcmd_op_s5 <= tag_bcmd_op_s4;
      tag_widx_s5 <= tag_widx_s4;
      tag_bcmd_addr_s5 <= tag_bcmd_addr_s4;
      tag_bcmd_part_s5 <= tag_bcmd_part_s4;
      tag_dop_v_s5 <= tag_dop_v_s4 & tag_keep_s4;
      tag_dop_rd_s5 <= tag_dop_rd_s4;
      tag_dop_wr_s5 <= tag_dop_wr_s4;
      tag_way_s5 <= tag_way_s4;
      tag_tag_we_s5 <= tag_tag_we_s4 & tag_keep_s4;
      tag_payload_s5 <= tag_payload_new_s4;
      tag_lost_keep_s5 <= tag_lost_keep_s4;
      tag_rs_we_q5 <= tag_rs_we_s4 & tag_keep_s4;
      tag_rs_new_s5 <= tag_rs_new_s4;
      tag_adopt_cand_s5 <= tag_adopt_cand_s4;
      tag_ev_s5 <= tag_ev_s4;
      tag_ev_vpart_s5 <= tag_ev_vpart_s4;
      tag_mon_vvalid_s5 <= tag_mon_vvalid_s4;
      tag_mon_vaddr_s5 <= tag_mon_vaddr_s4;
      tag_mon_vdirty_s5 <= tag_mon_vdirty_s4;
      tag_mon_busy_s5 <= tag_busy_s4;
      tag_err_valid_s5 <= tag_err_valid_s4 & tag_keep_s4;
      tag_err_code_s5 <= tag_err_code_s4;
      tag_err_way_s5 <= tag_err_way_s4;
      tag_err_ce_cnt_s5 <= tag_err_ce_cnt_s4;
      tag_err_ue_cnt_s5 <= tag_err_ue_cnt_s4;
      tag_promote_s5 <= tag_promote_s4;
      tag_trig_s5 <= tag_trig_s4;
      tag_prb_alloc_s5 <= tag_prb_alloc_s4;
      tag_mans_retry_s5 <= tag_mans_retry_s4;
      tag_wdata_s5 <= tag_wdata_s4;
      tag_wstrb_s5 <= tag_wstrb_s4;
      tag_mask_s5 <= qos_way_mask[tag_req_s4[R_PART+:PART_W]*WAYS+:WAYS];
    end
  end

  // stage 5: commit

  wire [MSRC_W-1:0] tag_src_s5 = tag_req_s5[R_SRC+:MSRC_W];
  wire tag_demand_s5 = (tag_src_s5 == MSRC_READ) | (tag_src_s5 == MSRC_WRITE);
  wire tag_is_prb_s5 = (tag_src_s5 == MSRC_PREFETCH);
  wire tag_is_mnt_s5 = (tag_src_s5 == MSRC_MAINT);
  wire tag_scrub_s5 = tag_is_mnt_s5 & (tag_req_s5[R_MOP+:MOP_W] == MOP_SCRUB_SET);
  wire [PART_W-1:0] tag_part_s5 = tag_req_s5[R_PART+:PART_W];
  wire [SET_W-1:0] tag_set_s5 = tag_req_s5[R_SET+:SET_W];

  wire tag_mv_s5 = tag_valid_s5 & tag_mcmd_v_s5;
  wire tag_bv_s5 = tag_valid_s5 & tag_bcmd_v_s5;
  wire tag_dv_s5 = tag_valid_s5 & tag_dop_v_s5;
  wire tag_m_ok = ~tag_mv_s5 | (msh_mcmd_nak == NAK_NONE);
  wire tag_b_ok = ~tag_bv_s5 | (wbb_bcmd_nak == NAK_NONE);
  wire tag_d_ok = ~tag_dv_s5 | dat_dop_ready;
  wire tag_t_ok = ~tag_tag_we_s5 | tag_twb_room;
  wire tag_m_soft = tag_mv_s5 & ((msh_mcmd_nak == NAK_PART) | (msh_mcmd_nak == NAK_LINE));
  wire tag_b_soft = tag_bv_s5 & ((wbb_bcmd_nak == NAK_PART) | (wbb_bcmd_nak == NAK_LINE));
  wire tag_m_pool = tag_mv_s5 & (msh_mcmd_nak == NAK_POOL);
  wire tag_b_pool = tag_bv_s5 & (wbb_bcmd_nak == NAK_POOL);

  // a miss decided under a way mask that has changed since stage 4 is sent round again, so
  // a request waiting here cannot commit a victim chosen with an old mask
  wire tag_mask_out_s5 = (tag_out_s5 == MOUT_ALLOC) | (tag_out_s5 == MOUT_FULLWRITE) |
      (tag_demand_s5 & (tag_out_s5 == MOUT_NOALLOC)) | (tag_is_prb_s5 & (tag_out_s5 == MOUT_DROP));
  wire tag_stale_s5 = tag_valid_s5 & (tag_demand_s5 | tag_is_prb_s5) & ~tag_refuse_s5 & tag_mask_out_s5 &
      (tag_mask_s5 != qos_way_mask[tag_part_s5*WAYS+:WAYS]);

  wire tag_all_ok = tag_m_ok & tag_b_ok & tag_d_ok & tag_t_ok & ~tag_stale_s5;
  wire tag_fail = tag_m_soft | tag_b_soft | tag_m_pool | tag_b_pool | tag_stale_s5;

  // a probe refused for a token or for the reservation goes back to the prefetcher; one
  // refused for the partition's MSHR_MAX is dropped
  wire tag_m_token = tag_m_soft & (msh_mcmd_nak == NAK_PART) & (qos_mshr_room[tag_part_s5*2+:2] != 2'd0);
  wire tag_prb_back = tag_is_prb_s5 & ~tag_all_ok & (tag_m_pool | tag_m_token | tag_stale_s5);

  // a demand or maintenance request waiting for a pool gives way to a fill-side update, and
  // retries at once; a probe never waits
  wire tag_soft = tag_m_soft | tag_b_soft | tag_stale_s5;
  wire tag_pool_refuse = (tag_m_pool | tag_b_pool) & msh_fupd_valid;
  wire tag_refuse_now = tag_demand_s5 & ~tag_all_ok & (tag_soft | tag_pool_refuse);
  wire tag_drop_now = ~tag_all_ok & ((tag_is_prb_s5 & tag_fail) | (tag_is_mnt_s5 & (tag_soft | tag_pool_refuse)));
  wire tag_commit_s5 = tag_valid_s5 & tag_all_ok;
  wire tag_effect_s5 = tag_commit_s5 & ~tag_refuse_s5 & ~tag_mans_retry_s5;
  wire [WAKE_W-1:0] tag_wake_now = tag_refuse_s5 ? tag_wake_s5 :
      {tag_b_soft | (tag_pool_refuse & tag_b_pool), tag_m_soft | (tag_pool_refuse & tag_m_pool)};
  wire tag_refused_out = tag_refuse_s5 | tag_refuse_now;

  assign tag_leave_s5 = tag_all_ok | tag_refuse_now | tag_drop_now;

  // adoption with the lfsr as it stands at commit
  wire [1:0] tag_lfsr_next = {
    qos_lfsr[0], qos_lfsr[LFSR_T0] ^ qos_lfsr[LFSR_T1] ^ qos_lfsr[LFSR_T2] ^ qos_lfsr[LFSR_T3]
  };
  wire [1:0] tag_mode_s5 = qos_ret_mode[tag_part_s5*2+:2];
  wire tag_adopt_pass = (tag_mode_s5 == 2'd0) | ((tag_mode_s5 == 2'd1) & tag_lfsr_next[0]) |
      (tag_mode_s5[1] & (tag_lfsr_next[1:0] == 2'b11));
  wire tag_adopt_step = tag_effect_s5 & tag_adopt_cand_s5;
  wire tag_adopt = tag_adopt_step & tag_adopt_pass;

  assign tag_lfsr_step = tag_adopt_step;

  // row encode for the write buffer
  wire [TROW_BITS-1:0] tag_row_new_s5;
  generate
    for (w = 0; w < WAYS; w = w + 1) begin : g_enc
      wire [TENT_W-1:0] tag_entry;
      wire [TCHK_W-1:0] tag_check;
      assign tag_entry[TENT_W-1:TP_RETAINED+1] = tag_payload_s5[w*TENT_W+TP_RETAINED+1+:TENT_W-TP_RETAINED-1];
      assign tag_entry[TP_RETAINED] = tag_payload_s5[w*TENT_W+TP_RETAINED] |
          (tag_adopt & (tag_way_s5 == w));
      assign tag_entry[TP_RETAINED-1:0] = tag_payload_s5[w*TENT_W+:TP_RETAINED];

      fl_ecc_enc #(
          .DW(TENT_W),
          .CW(TCHK_W)
      ) u_ecc (
          .data  (tag_entry),
          .poison(1'b0),
          .check (tag_check)
      );

      // a lost way stays lost, written with two check bits flipped
      assign tag_row_new_s5[w*TCODE_W+:TCODE_W] = {
        tag_check ^ (tag_lost_keep_s5[w] ? TCHK_LOST : {TCHK_W{1'b0}}), tag_entry
      };
    end
  endgenerate

  fl_tag_twb #(
      .BUILD(BUILD)
  ) u_twb (
      .clk(clk),
      .rst_n(rst_n),
      .twb_push(tag_effect_s5 & tag_tag_we_s5),
      .twb_push_set(tag_set_s5),
      .twb_push_data(tag_row_new_s5),
      .twb_read_valid(tag_valid_s2 & tag_fresh_s2),
      .twb_read_bank(tag_bank_s2),
      .twb_room(tag_twb_room),
      .twb_force(tag_twb_force),
      .twb_entry_valid(tag_twb_entry_valid),
      .twb_entry_set(tag_twb_entry_set),
      .twb_wr_en(tag_twb_wr_en),
      .twb_wr_row(tag_twb_wr_row),
      .twb_wr_data(tag_twb_wr_data)
  );

  assign tag_rs_we_s5 = tag_effect_s5 & tag_rs_we_q5;
  assign tag_rs_wdata_s5 = {^tag_rs_new_s5, tag_rs_new_s5};

  // commands to the owners
  assign tag_mcmd_valid = tag_mv_s5;
  assign tag_mcmd_op = tag_mcmd_op_s5;
  assign tag_mcmd_idx = tag_midx_s5;
  assign tag_mcmd_addr = tag_req_s5[R_ADDR+:LA_W];
  assign tag_mcmd_set = tag_set_s5;
  assign tag_mcmd_way = tag_way_s5;
  assign tag_mcmd_noalloc = tag_noalloc_s5;
  assign tag_mcmd_prefetch = tag_prefetch_s5;
  assign tag_mcmd_part = tag_part_s5;
  assign tag_mcmd_tgt = tag_is_prb_s5 ? TGT_NONE : (tag_src_s5 == MSRC_WRITE) ? TGT_WRITE : TGT_READ;
  assign tag_mcmd_rob = tag_req_s5[R_ROB+:ROB_W];
  assign tag_mcmd_wdb = tag_req_s5[R_WDB+:WDB_W];
  assign tag_mcmd_data = tag_wdata_s5;
  assign tag_mcmd_strb = tag_wstrb_s5;
  assign tag_mcmd_from_wbb = tag_from_wbb_s5;
  assign tag_mcmd_fire = tag_mv_s5 & tag_commit_s5;

  assign tag_bcmd_valid = tag_bv_s5;
  assign tag_bcmd_op = tag_bcmd_op_s5;
  assign tag_bcmd_idx = tag_widx_s5;
  assign tag_bcmd_addr = tag_bcmd_addr_s5;
  assign tag_bcmd_part = tag_bcmd_part_s5;
  assign tag_bcmd_mshr = msh_mcmd_alloc_idx;
  assign tag_bcmd_data = tag_wdata_s5;
  assign tag_bcmd_strb = tag_wstrb_s5;
  assign tag_bcmd_mnt = tag_is_mnt_s5;
  assign tag_bcmd_fire = tag_bv_s5 & tag_commit_s5;

  assign tag_dop_valid = tag_dv_s5;
  assign tag_dop_bank = tag_set_s5[1];
  assign tag_dop_rd = tag_dop_rd_s5;
  assign tag_dop_wbb = wbb_bcmd_alloc_idx;
  assign tag_dop_wr = tag_dop_wr_s5;
  assign tag_dop_data = tag_wdata_s5;
  assign tag_dop_strb = tag_scrub_s5 ? {STRB_W{1'b0}} : tag_wstrb_s5;
  assign tag_dop_addr = (tag_dop_rd_s5 | tag_scrub_s5) ? tag_bcmd_addr_s5 : tag_req_s5[R_ADDR+:LA_W];
  assign tag_dop_fire = tag_dv_s5 & tag_commit_s5;

  generate
    if (SET_W > 2) begin : g_dop_row
      assign tag_dop_row = {tag_set_s5[SET_W-1:2], tag_way_s5};
    end else begin : g_dop_way
      assign tag_dop_row = tag_way_s5;
    end
  endgenerate

  // answers, events and the monitor, registered after commit

  wire tag_done_s5 = tag_valid_s5 & tag_leave_s5;
  wire tag_now_s5 = (|(tag_wake_now & (tag_saw_s5 | tag_evt))) | (tag_pool_refuse & ~tag_soft) | tag_stale_s5;
  wire tag_dropped = tag_is_prb_s5 & (tag_drop_now | (tag_out_s5 == MOUT_DROP));
  wire tag_retry = tag_is_mnt_s5 & (tag_drop_now | tag_mans_retry_s5);

  // a refused maintenance step promotes the prefetch read of its way
  assign tag_mcmd_promote = tag_done_s5 & tag_is_mnt_s5 & tag_promote_s5;

  reg tag_rans_valid_q;
  reg [1:0] tag_rans_kind_q;
  reg [1:0] tag_rans_resp_q;
  reg tag_wans_valid_q;
  reg [1:0] tag_wans_kind_q;
  reg [1:0] tag_wans_resp_q;
  reg [WAKE_W-1:0] tag_wake_q;
  reg tag_now_q;
  reg [ROB_W-1:0] tag_rob_q;
  reg [WDB_W-1:0] tag_wdb_q;
  reg tag_mans_valid_q;
  reg tag_mans_retry_q;
  reg tag_prb_done_q;
  reg tag_prb_alloc_q;
  reg tag_prb_back_q;
  reg [LA_W-1:0] tag_addr_q;
  reg [PART_W-1:0] tag_part_q;
  reg tag_trig_q;
  reg tag_ev_valid_q;
  reg [9:0] tag_ev_q;
  reg [PART_W-1:0] tag_ev_vpart_q;
  reg tag_ev_retain_q;
  reg tag_err_valid_q;
  reg [ERR_W-1:0] tag_err_code_q;
  reg [LA_W-1:0] tag_err_info_q;
  reg [WAY_W:0] tag_err_ce_cnt_q;
  reg [WAY_W:0] tag_err_ue_cnt_q;
  reg tag_mon_valid_q;
  reg [MSRC_W-1:0] tag_mon_src_q;
  reg [MOUT_W-1:0] tag_mon_out_q;
  reg [WAY_W-1:0] tag_mon_way_q;
  reg tag_mon_vvalid_q;
  reg [LA_W-1:0] tag_mon_vaddr_q;
  reg [PART_W-1:0] tag_mon_vpart_q;
  reg tag_mon_vdirty_q;
  reg [WAYS-1:0] tag_mon_busy_q;
  reg [SET_W-1:0] tag_mon_set_q;
  reg [LA_W-1:0] tag_mon_addr_q;

  // a set/way maintenance step reports the line in its way
  wire [MOP_W-1:0] tag_mop_s5 = tag_req_s5[R_MOP+:MOP_W];
  wire tag_mnt_way_s5 = tag_is_mnt_s5 & (tag_mop_s5 != MOP_CLEAN_ADDR) &
      (tag_mop_s5 != MOP_INV_ADDR) & (tag_mop_s5 != MOP_CINV_ADDR);

  wire tag_mon_effect = tag_effect_s5 & ~tag_dropped;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      tag_rans_valid_q <= 1'b0;
      tag_wans_valid_q <= 1'b0;
      tag_mans_valid_q <= 1'b0;
      tag_prb_done_q <= 1'b0;
      tag_trig_q <= 1'b0;
      tag_ev_valid_q <= 1'b0;
      tag_err_valid_q <= 1'b0;
      tag_mon_valid_q <= 1'b0;
    end else begin
      tag_rans_valid_q <= tag_done_s5 & (tag_src_s5 == MSRC_READ);
      tag_wans_valid_q <= tag_done_s5 & (tag_src_s5 == MSRC_WRITE);
      tag_mans_valid_q <= tag_done_s5 & tag_is_mnt_s5;
      tag_prb_done_q <= tag_done_s5 & tag_is_prb_s5;
      tag_trig_q <= tag_effect_s5 & tag_trig_s5;
      tag_ev_valid_q <= tag_mon_effect;
      tag_err_valid_q <= tag_commit_s5 & tag_err_valid_s5;
      tag_mon_valid_q <= tag_done_s5;
    end
  end

  always @(posedge clk) begin
    if (tag_done_s5) begin
      tag_rans_kind_q <= tag_refused_out ? RANS_REFUSE : tag_slverr_s5 ? RANS_ERROR : RANS_ACCEPT;
      tag_rans_resp_q <= tag_slverr_s5 ? RESP_SLVERR : RESP_OKAY;
      tag_wans_kind_q <= tag_refused_out ? WANS_REFUSE :
          (tag_out_s5 == MOUT_MERGE || (tag_out_s5 == MOUT_ALLOC)) ? WANS_PENDING : WANS_DONE;
      tag_wans_resp_q <= tag_slverr_s5 ? RESP_SLVERR : RESP_OKAY;
      tag_wake_q <= tag_refused_out ? tag_wake_now : {WAKE_W{1'b0}};
      tag_now_q <= tag_refused_out & tag_now_s5;
      tag_rob_q <= tag_req_s5[R_ROB+:ROB_W];
      tag_wdb_q <= tag_req_s5[R_WDB+:WDB_W];
      tag_mans_retry_q <= tag_retry;
      tag_prb_alloc_q <= tag_prb_alloc_s5 & ~tag_dropped;
      tag_prb_back_q <= tag_prb_back;
      tag_addr_q <= tag_req_s5[R_ADDR+:LA_W];
      tag_part_q <= tag_part_s5;
      tag_ev_q <= tag_ev_s5;
      tag_ev_vpart_q <= tag_ev_vpart_s5;
      tag_ev_retain_q <= tag_adopt;
      tag_err_code_q <= tag_err_code_s5;
      tag_err_info_q <= {{(LA_W - SET_W - WAY_W) {1'b0}}, tag_set_s5, tag_err_way_s5};
      tag_err_ce_cnt_q <= tag_err_ce_cnt_s5;
      tag_err_ue_cnt_q <= tag_err_ue_cnt_s5;
      tag_mon_src_q <= tag_src_s5;
      tag_mon_out_q <= (tag_refused_out | tag_prb_back) ? MOUT_REFUSE : tag_dropped ? MOUT_DROP :
          tag_retry ? MOUT_REFUSE : tag_out_s5;
      tag_mon_way_q <= tag_way_s5;
      tag_mon_vvalid_q <= tag_mon_vvalid_s5 & tag_mon_effect;
      tag_mon_vaddr_q <= tag_mon_vaddr_s5;
      tag_mon_vpart_q <= tag_ev_vpart_s5;
      tag_mon_vdirty_q <= tag_mon_vdirty_s5;
      tag_mon_busy_q <= tag_mon_busy_s5;
      tag_mon_set_q <= tag_set_s5;
      tag_mon_addr_q <= tag_mnt_way_s5 ? tag_mon_vaddr_s5 : tag_req_s5[R_ADDR+:LA_W];
    end
  end

  assign tag_rans_valid = tag_rans_valid_q;
  assign tag_rans_rob = tag_rob_q;
  assign tag_rans_kind = tag_rans_kind_q;
  assign tag_rans_resp = tag_rans_resp_q;
  assign tag_rans_wake = tag_wake_q;
  assign tag_rans_now = tag_now_q;
  assign tag_wans_valid = tag_wans_valid_q;
  assign tag_wans_wdb = tag_wdb_q;
  assign tag_wans_kind = tag_wans_kind_q;
  assign tag_wans_resp = tag_wans_resp_q;
  assign tag_wans_wake = tag_wake_q;
  assign tag_wans_now = tag_now_q;
  assign tag_mans_valid = tag_mans_valid_q;
  assign tag_mans_retry = tag_mans_valid_q & tag_mans_retry_q;
  assign tag_prb_done = tag_prb_done_q;
  assign tag_prb_alloc = tag_prb_done_q & tag_prb_alloc_q;
  assign tag_prb_retry = tag_prb_done_q & tag_prb_back_q;
  assign tag_prb_addr = tag_addr_q;
  assign tag_trig_valid = tag_trig_q;
  assign tag_trig_addr = tag_addr_q;
  assign tag_trig_part = tag_part_q;

  assign tag_ev_valid = tag_ev_valid_q;
  assign tag_ev_part = tag_part_q;
  assign tag_ev_hit = tag_ev_valid_q & tag_ev_q[0];
  assign tag_ev_miss = tag_ev_valid_q & tag_ev_q[1];
  assign tag_ev_pf_issue = tag_ev_valid_q & tag_ev_q[2];
  assign tag_ev_pf_used = tag_ev_valid_q & tag_ev_q[3];
  assign tag_ev_alloc = tag_ev_valid_q & tag_ev_q[4];
  assign tag_ev_evict = tag_ev_valid_q & tag_ev_q[5];
  assign tag_ev_vpart = tag_ev_vpart_q;
  assign tag_ev_vtouched = tag_ev_valid_q & tag_ev_q[6];
  assign tag_ev_vunused = tag_ev_valid_q & tag_ev_q[7];
  assign tag_ev_inval = tag_ev_valid_q & tag_ev_q[8];
  assign tag_ev_release = tag_ev_valid_q & tag_ev_q[9];
  assign tag_ev_retain = tag_ev_valid_q & tag_ev_retain_q;

  assign tag_err_valid = tag_err_valid_q;
  assign tag_err_code = tag_err_code_q;
  assign tag_err_info = tag_err_info_q;
  assign tag_err_ce_cnt = tag_err_valid_q ? tag_err_ce_cnt_q : {(WAY_W + 1) {1'b0}};
  assign tag_err_ue_cnt = tag_err_valid_q ? tag_err_ue_cnt_q : {(WAY_W + 1) {1'b0}};

  assign tag_mon_valid = tag_mon_valid_q;
  assign tag_mon_src = tag_mon_src_q;
  assign tag_mon_out = tag_mon_out_q;
  assign tag_mon_addr = tag_mon_addr_q;
  assign tag_mon_part = tag_part_q;
  assign tag_mon_way = tag_mon_way_q;
  assign tag_mon_vvalid = tag_mon_vvalid_q;
  assign tag_mon_vaddr = tag_mon_vaddr_q;
  assign tag_mon_vpart = tag_mon_vpart_q;
  assign tag_mon_vdirty = tag_mon_vdirty_q;
  assign tag_mon_busy = tag_mon_busy_q;
  assign tag_mon_set = tag_mon_set_q;
  assign tag_mon_retained = tag_ev_retain_q;
  assign tag_mon_rob = tag_rob_q;
  assign tag_mon_wdb = tag_wdb_q;

endmodule
