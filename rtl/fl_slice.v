module fl_slice (
    clk,
    rst_n,
    s_awvalid,
    s_awready,
    s_awid,
    s_awaddr,
    s_awlen,
    s_awsize,
    s_awburst,
    s_awlock,
    s_awuser,
    s_wvalid,
    s_wready,
    s_wdata,
    s_wstrb,
    s_wlast,
    s_bvalid,
    s_bready,
    s_bid,
    s_bresp,
    s_arvalid,
    s_arready,
    s_arid,
    s_araddr,
    s_arlen,
    s_arsize,
    s_arburst,
    s_arlock,
    s_aruser,
    s_rvalid,
    s_rready,
    s_rid,
    s_rdata,
    s_rresp,
    s_rlast,
    m_awvalid,
    m_awready,
    m_awid,
    m_awaddr,
    m_awlen,
    m_awsize,
    m_awburst,
    m_wvalid,
    m_wready,
    m_wdata,
    m_wstrb,
    m_wlast,
    m_bvalid,
    m_bready,
    m_bid,
    m_bresp,
    m_arvalid,
    m_arready,
    m_arid,
    m_araddr,
    m_arlen,
    m_arsize,
    m_arburst,
    m_rvalid,
    m_rready,
    m_rid,
    m_rdata,
    m_rresp,
    m_rlast,
    top_reg_wr,
    top_reg_rd,
    top_reg_addr,
    top_reg_wdata,
    top_reg_strb,
    csr_reg_rdata,
    csr_reg_err,
    mnt_busy,
    mnt_done,
    top_maint_done,
    csr_irq_error,
    csr_irq_maint
);
  parameter integer BUILD = 0;
  parameter integer SLICE = 0;

  `include "fl_params.vh"
  `include "fl_defs.vh"

  input wire clk;
  input wire rst_n;

  // axi4 slave
  input wire s_awvalid;
  output wire s_awready;
  input wire [AXI_ID_W-1:0] s_awid;
  input wire [PA_W-1:0] s_awaddr;
  input wire [7:0] s_awlen;
  input wire [2:0] s_awsize;
  input wire [1:0] s_awburst;
  input wire s_awlock;
  input wire [AXI_USER_W-1:0] s_awuser;
  input wire s_wvalid;
  output wire s_wready;
  input wire [DATA_W-1:0] s_wdata;
  input wire [STRB_W-1:0] s_wstrb;
  input wire s_wlast;
  output wire s_bvalid;
  input wire s_bready;
  output wire [AXI_ID_W-1:0] s_bid;
  output wire [1:0] s_bresp;
  input wire s_arvalid;
  output wire s_arready;
  input wire [AXI_ID_W-1:0] s_arid;
  input wire [PA_W-1:0] s_araddr;
  input wire [7:0] s_arlen;
  input wire [2:0] s_arsize;
  input wire [1:0] s_arburst;
  input wire s_arlock;
  input wire [AXI_USER_W-1:0] s_aruser;
  output wire s_rvalid;
  input wire s_rready;
  output wire [AXI_ID_W-1:0] s_rid;
  output wire [DATA_W-1:0] s_rdata;
  output wire [1:0] s_rresp;
  output wire s_rlast;

  // axi4 master
  output wire m_awvalid;
  input wire m_awready;
  output wire [MEM_ID_W-1:0] m_awid;
  output wire [PA_W-1:0] m_awaddr;
  output wire [7:0] m_awlen;
  output wire [2:0] m_awsize;
  output wire [1:0] m_awburst;
  output wire m_wvalid;
  input wire m_wready;
  output wire [DATA_W-1:0] m_wdata;
  output wire [STRB_W-1:0] m_wstrb;
  output wire m_wlast;
  input wire m_bvalid;
  output wire m_bready;
  input wire [MEM_ID_W-1:0] m_bid;
  input wire [1:0] m_bresp;
  output wire m_arvalid;
  input wire m_arready;
  output wire [MEM_ID_W-1:0] m_arid;
  output wire [PA_W-1:0] m_araddr;
  output wire [7:0] m_arlen;
  output wire [2:0] m_arsize;
  output wire [1:0] m_arburst;
  input wire m_rvalid;
  output wire m_rready;
  input wire [MEM_ID_W-1:0] m_rid;
  input wire [DATA_W-1:0] m_rdata;
  input wire [1:0] m_rresp;
  input wire m_rlast;

  // register access
  input wire top_reg_wr;
  input wire top_reg_rd;
  input wire [APB_ADDR_W-1:0] top_reg_addr;
  input wire [REG_W-1:0] top_reg_wdata;
  input wire [3:0] top_reg_strb;
  output wire [REG_W-1:0] csr_reg_rdata;
  output wire csr_reg_err;

  // status
  output wire mnt_busy;
  output wire mnt_done;
  input wire top_maint_done;
  output wire csr_irq_error;
  output wire csr_irq_maint;

  // unit interconnect
  wire mnt_ready;
  wire [PIPES-1:0] axs_rd_valid;
  wire [PIPES-1:0] tag_rd_ready;
  wire [PIPES*LA_W-1:0] axs_rd_addr;
  wire [PIPES*PART_W-1:0] axs_rd_part;
  wire [PIPES*ROB_W-1:0] axs_rd_rob;
  wire [PIPES-1:0] axs_wr_valid;
  wire [PIPES-1:0] tag_wr_ready;
  wire [LA_W-1:0] axs_wr_addr;
  wire [PART_W-1:0] axs_wr_part;
  wire [WDB_W-1:0] axs_wr_wdb;
  wire axs_wr_full;
  wire [PIPES-1:0] tag_wdb_rd_en;
  wire [PIPES*WDB_W-1:0] tag_wdb_rd_idx;
  wire [PIPES*DATA_W-1:0] axs_wdb_rd_data;
  wire [PIPES*STRB_W-1:0] axs_wdb_rd_strb;
  wire [PIPES-1:0] tag_rans_valid;
  wire [PIPES*ROB_W-1:0] tag_rans_rob;
  wire [PIPES*2-1:0] tag_rans_kind;
  wire [PIPES*2-1:0] tag_rans_resp;
  wire [PIPES*WAKE_W-1:0] tag_rans_wake;
  wire [PIPES-1:0] tag_rans_now;
  wire [PIPES-1:0] tag_rans_quota;
  wire [PIPES-1:0] tag_wans_valid;
  wire [PIPES*WDB_W-1:0] tag_wans_wdb;
  wire [PIPES*2-1:0] tag_wans_kind;
  wire [PIPES*2-1:0] tag_wans_resp;
  wire [PIPES*WAKE_W-1:0] tag_wans_wake;
  wire [PIPES-1:0] tag_wans_now;
  wire [PIPES-1:0] tag_wans_quota;
  wire [PARTS-1:0] axs_quota_wait;
  wire [PARTS-1:0] axs_mshr_wait;
  wire dat_rret_valid;
  wire axs_dret_ready;
  wire [ROB_W-1:0] dat_rret_rob;
  wire [DATA_W-1:0] dat_rret_data;
  wire [2-1:0] dat_rret_resp;
  wire msh_rret_valid;
  wire axs_mret_ready;
  wire [ROB_W-1:0] msh_rret_rob;
  wire [DATA_W-1:0] msh_rret_data;
  wire [2-1:0] msh_rret_resp;
  wire msh_wdone_valid;
  wire [WDB_W-1:0] msh_wdone_wdb;
  wire [2-1:0] msh_wdone_resp;
  wire msh_free_evt;
  wire msh_wake_evt;
  wire [PARTS-1:0] msh_wake_part;
  wire [PARTS-1:0] qos_free_part;
  wire qos_wb_free;
  wire wbb_free_evt;
  wire wake_wbb_evt;
  wire axs_misroute_evt;
  wire mnt_init_start;
  wire [PIPES-1:0] tag_init_done;
  wire [PIPES-1:0] msh_fupd_valid;
  wire [PIPES-1:0] tag_fupd_ready;
  wire [SET_W-1:0] msh_fupd_set;
  wire [WAY_W-1:0] msh_fupd_way;
  wire [LA_W-1:0] msh_fupd_addr;
  wire [PIPES-1:0] mnt_req_valid;
  wire [PIPES-1:0] tag_mreq_ready;
  wire [MOP_W-1:0] mnt_req_op;
  wire [LA_W-1:0] mnt_req_addr;
  wire [SET_W-1:0] mnt_req_set;
  wire [WAY_W-1:0] mnt_req_way;
  wire [PART_W-1:0] mnt_req_part;
  wire mnt_req_part_only;
  wire [PIPES-1:0] tag_mans_valid;
  wire [PIPES-1:0] tag_mans_retry;
  wire [PIPES-1:0] pfe_prb_valid;
  wire [PIPES-1:0] tag_prb_ready;
  wire [LA_W-1:0] pfe_prb_addr;
  wire [PART_W-1:0] pfe_prb_part;
  wire [PIPES-1:0] tag_prb_done;
  wire [PIPES-1:0] tag_prb_alloc;
  wire [PIPES-1:0] tag_prb_retry;
  wire [PIPES*LA_W-1:0] tag_prb_addr;
  wire [PIPES-1:0] tag_trig_valid;
  wire [PIPES*LA_W-1:0] tag_trig_addr;
  wire [PIPES*PART_W-1:0] tag_trig_part;
  wire [PIPES-1:0] tag_mlk_valid;
  wire [PIPES*LA_W-1:0] tag_mlk_addr;
  wire [PIPES*SET_W-1:0] tag_mlk_set;
  wire [PIPES-1:0] msh_mlk_hit;
  wire [PIPES*MSHR_W-1:0] msh_mlk_idx;
  wire [PIPES-1:0] msh_mlk_filling;
  wire [PIPES-1:0] msh_mlk_prefetch;
  wire [PIPES-1:0] msh_mlk_has_read;
  wire [PIPES-1:0] msh_mlk_tgt_full;
  wire [PIPES-1:0] msh_mlk_noalloc;
  wire [PIPES*WAYS-1:0] msh_mlk_busy;
  wire [MSHR_CNT_W-1:0] msh_free_cnt;
  wire [PIPES-1:0] tag_mcmd_valid;
  wire [PIPES*MCMD_W-1:0] tag_mcmd_op;
  wire [PIPES*MSHR_W-1:0] tag_mcmd_idx;
  wire [PIPES*LA_W-1:0] tag_mcmd_addr;
  wire [PIPES*SET_W-1:0] tag_mcmd_set;
  wire [PIPES*WAY_W-1:0] tag_mcmd_way;
  wire [PIPES-1:0] tag_mcmd_noalloc;
  wire [PIPES-1:0] tag_mcmd_prefetch;
  wire [PIPES*PART_W-1:0] tag_mcmd_part;
  wire [PIPES*TGT_KIND_W-1:0] tag_mcmd_tgt;
  wire [PIPES*ROB_W-1:0] tag_mcmd_rob;
  wire [PIPES*WDB_W-1:0] tag_mcmd_wdb;
  wire [PIPES*DATA_W-1:0] tag_mcmd_data;
  wire [PIPES*STRB_W-1:0] tag_mcmd_strb;
  wire [PIPES-1:0] tag_mcmd_from_wbb;
  wire [PIPES-1:0] tag_mcmd_fire;
  wire [PIPES*NAK_W-1:0] msh_ans_nak;
  wire [PIPES-1:0] msh_ans_room;
  wire [PIPES*MSHR_W-1:0] msh_ans_idx;
  wire [PIPES-1:0] tag_blk_valid;
  wire [PIPES*LA_W-1:0] tag_blk_addr;
  wire [PIPES-1:0] wbb_blk_hit;
  wire [PIPES*WBB_W-1:0] wbb_blk_idx;
  wire [PIPES-1:0] wbb_blk_full;
  wire [PIPES-1:0] tag_bcmd_valid;
  wire [PIPES*BCMD_W-1:0] tag_bcmd_op;
  wire [PIPES*WBB_W-1:0] tag_bcmd_idx;
  wire [PIPES*LA_W-1:0] tag_bcmd_addr;
  wire [PIPES*PART_W-1:0] tag_bcmd_part;
  wire [PIPES*DATA_W-1:0] tag_bcmd_data;
  wire [PIPES*STRB_W-1:0] tag_bcmd_strb;
  wire [PIPES-1:0] tag_bcmd_fire;
  wire [PIPES*NAK_W-1:0] wbb_ans_nak;
  wire [PIPES*NAK_W-1:0] wbb_push_nak;
  wire [PIPES-1:0] wbb_credit_valid;
  wire [PIPES*WBB_W-1:0] wbb_credit_idx;
  wire [PIPES-1:0] tag_drd_valid;
  wire [PIPES*2-1:0] dat_drd_credit;
  wire [PIPES-1:0] tag_drd_bank;
  wire [PIPES*DROW_W-1:0] tag_drd_row;
  wire [PIPES*ROB_W-1:0] tag_drd_rob;
  wire [PIPES*LA_W-1:0] tag_drd_addr;
  wire [PIPES-1:0] tag_dop_valid;
  wire [PIPES*2-1:0] dat_dop_credit;
  wire [PIPES-1:0] tag_dop_bank;
  wire [PIPES*DROW_W-1:0] tag_dop_row;
  wire [PIPES-1:0] tag_dop_rd;
  wire [PIPES-1:0] tag_dop_wr;
  wire [PIPES*DATA_W-1:0] tag_dop_data;
  wire [PIPES*STRB_W-1:0] tag_dop_strb;
  wire [PIPES*LA_W-1:0] tag_dop_addr;
  wire [PIPES-1:0] tag_dop_fire;
  wire [PARTS*WAYS-1:0] qos_way_mask;
  wire [PARTS*2-1:0] qos_ret_quota;
  wire [PARTS*2-1:0] qos_ret_mode;
  wire [PARTS-1:0] qos_pf_near;
  wire [PIPES*16-1:0] qos_lfsr;
  wire qos_lfsr_loaded;
  wire [PIPES-1:0] tag_lfsr_step;
  wire [PIPES-1:0] tag_ev_valid;
  wire [PIPES*PART_W-1:0] tag_ev_part;
  wire [PIPES-1:0] tag_ev_hit;
  wire [PIPES-1:0] tag_ev_miss;
  wire [PIPES-1:0] tag_ev_pf_issue;
  wire [PIPES-1:0] tag_ev_pf_used;
  wire [PIPES-1:0] tag_ev_alloc;
  wire [PIPES-1:0] tag_ev_evict;
  wire [PIPES*PART_W-1:0] tag_ev_vpart;
  wire [PIPES-1:0] tag_ev_vtouched;
  wire [PIPES-1:0] tag_ev_vunused;
  wire [PIPES-1:0] tag_ev_inval;
  wire [PIPES-1:0] tag_ev_retain;
  wire [PIPES-1:0] tag_ev_release;
  wire [PIPES-1:0] tag_err_valid;
  wire [PIPES*(WAY_W+1)-1:0] tag_err_ce_cnt;
  wire [PIPES*(WAY_W+1)-1:0] tag_err_ue_cnt;
  wire [PIPES*ERR_W-1:0] tag_err_code;
  wire [PIPES*LA_W-1:0] tag_err_info;
  wire [PIPES-1:0] tag_mon_valid;
  wire [PIPES*MSRC_W-1:0] tag_mon_src;
  wire [PIPES*MOUT_W-1:0] tag_mon_out;
  wire [PIPES*LA_W-1:0] tag_mon_addr;
  wire [PIPES*SET_W-1:0] tag_mon_set;
  wire [PIPES*PART_W-1:0] tag_mon_part;
  wire [PIPES*WAY_W-1:0] tag_mon_way;
  wire [PIPES-1:0] tag_mon_vvalid;
  wire [PIPES*LA_W-1:0] tag_mon_vaddr;
  wire [PIPES*PART_W-1:0] tag_mon_vpart;
  wire [PIPES-1:0] tag_mon_vdirty;
  wire [PIPES*WAYS-1:0] tag_mon_busy;
  wire [PIPES-1:0] tag_mon_retained;
  wire [PIPES*ROB_W-1:0] tag_mon_rob;
  wire [PIPES*WDB_W-1:0] tag_mon_wdb;
  wire msh_fill_valid;
  wire dat_fill_ready;
  wire [2-1:0] msh_fill_bank;
  wire [DROW_W-1:0] msh_fill_row;
  wire [DATA_W-1:0] msh_fill_data;
  wire [ECC_WORDS-1:0] msh_fill_poison;
  wire dat_vic_valid;
  wire [WBB_W-1:0] dat_vic_wbb;
  wire [DATA_W-1:0] dat_vic_data;
  wire [ECC_WORDS-1:0] dat_vic_poison;
  wire [REG_W-1:0] csr_scrub_cfg;
  wire dat_err_valid;
  wire [WAY_W-1:0] dat_err_way;
  wire [2:0] dat_err_ce_cnt;
  wire [2:0] dat_err_ue_cnt;
  wire [ERR_W-1:0] dat_err_code;
  wire [LA_W-1:0] dat_err_info;
  wire [PARTS*ROOM_W-1:0] qos_mshr_room;
  wire [PARTS*ROOM_W-1:0] qos_pf_room;
  wire [PIPES-1:0] msh_alloc_evt;
  wire [PIPES*PART_W-1:0] msh_alloc_part;
  wire [PIPES-1:0] msh_alloc_pf;
  wire msh_rel_evt;
  wire [PART_W-1:0] msh_rel_part;
  wire msh_rel_pf;
  wire msh_mrd_valid;
  wire mem_mrd_ready;
  wire [MSHR_W-1:0] msh_mrd_idx;
  wire [LA_W-1:0] msh_mrd_addr;
  wire msh_mrd_demand;
  wire mem_mrsp_valid;
  wire msh_mrsp_ready;
  wire [MSHR_W-1:0] mem_mrsp_idx;
  wire [DATA_W-1:0] mem_mrsp_data;
  wire [2-1:0] mem_mrsp_resp;
  wire wbb_fwd_valid;
  wire [MSHR_W-1:0] wbb_fwd_mshr;
  wire [DATA_W-1:0] wbb_fwd_data;
  wire [ECC_WORDS-1:0] wbb_fwd_poison;
  wire msh_err_valid;
  wire [ERR_W-1:0] msh_err_code;
  wire [LA_W-1:0] msh_err_info;
  wire [PARTS*2-1:0] qos_wb_room;
  wire wbb_mwr_valid;
  wire mem_mwr_ready;
  wire [LA_W-1:0] wbb_mwr_addr;
  wire [DATA_W-1:0] wbb_mwr_data;
  wire [STRB_W-1:0] wbb_mwr_strb;
  wire [PART_W-1:0] wbb_mwr_part;
  wire wbb_mwr_urgent;
  wire wbb_mwr_charged;
  wire wbb_mwr_snap;
  wire [WBB_CNT_W-1:0] wbb_count;
  wire mnt_drain;
  wire mnt_snap;
  wire mnt_hold;
  wire wbb_snap_busy;
  wire mem_snap_busy;
  wire [PIPES-1:0] tag_blk_mnt;
  wire [PIPES-1:0] tag_bcmd_mnt;
  wire [PIPES-1:0] tag_mcmd_promote;
  wire [PIPES-1:0] tag_s5_commit;
  wire [PIPES-1:0] tag_s5_leave;
  wire [PIPES-1:0] tag_s5_hold;
  wire [PIPES-1:0] tag_cand_valid;
  wire [PIPES*MSRC_W-1:0] tag_cand_src;
  wire [PIPES*LA_W-1:0] tag_cand_addr;
  wire [PIPES*PART_W-1:0] tag_cand_part;
  wire [PIPES-1:0] tag_cand_miss;
  wire [PIPES-1:0] tag_cand_alloc;
  wire [PIPES-1:0] tag_cand_push;
  wire [PIPES-1:0] tag_cand_mhit;
  wire [PIPES*MSHR_W-1:0] tag_cand_midx;
  wire [PIPES-1:0] tag_cand_bhit;
  wire [PIPES*WBB_W-1:0] tag_cand_bidx;
  wire [PIPES-1:0] tag_cand_bfull;
  wire [PIPES-1:0] wbb_wb_inc;
  wire [PIPES*PART_W-1:0] wbb_wb_inc_part;
  wire [PIPES-1:0] wbb_wb_dec;
  wire [PIPES*PART_W-1:0] wbb_wb_dec_part;
  wire wbb_perr_valid;
  wire [LA_W-1:0] wbb_perr_addr;
  wire [REG_W-1:0] csr_drain_cfg;
  wire mem_wb_done;
  wire [PART_W-1:0] mem_wb_done_part;
  wire mem_err_valid;
  wire [ERR_W-1:0] mem_err_code;
  wire [LA_W-1:0] mem_err_info;
  wire [PARTS*REG_W-1:0] csr_part_ways;
  wire [PARTS*REG_W-1:0] csr_part_mshr_max;
  wire [PARTS*REG_W-1:0] csr_part_pf_tokens;
  wire [PARTS*REG_W-1:0] csr_part_retain;
  wire [PARTS*REG_W-1:0] csr_part_pf;
  wire [PARTS*REG_W-1:0] csr_part_wb_max;
  wire [PARTS*REG_W-1:0] csr_part_entries;
  wire [REG_W-1:0] csr_lfsr_seed;
  wire csr_lfsr_load;
  wire [PARTS-1:0] qos_pf_token;
  wire [PARTS*REG_W-1:0] qos_occupancy;
  wire [PARTS*REG_W-1:0] csr_part_pf_reuse;
  wire [PARTS*REG_W-1:0] csr_part_pf_acc;
  wire [PARTS*LEVEL_W-1:0] thr_level;
  wire [PARTS*REG_W-1:0] thr_stat_level;
  wire [PARTS*REG_W-1:0] thr_stat_avg;
  wire [PARTS*REG_W-1:0] thr_stat_raw;
  wire [PARTS*REG_W-1:0] thr_stat_cnt0;
  wire [PARTS*REG_W-1:0] thr_stat_cnt1;
  wire [PARTS*REG_W-1:0] thr_stat_cnt2;
  wire thr_mon_valid;
  wire [PART_W-1:0] thr_mon_part;
  wire [LEVEL_W-1:0] thr_mon_level;
  wire [CNT16_W-1:0] thr_mon_reuse;
  wire [CNT16_W-1:0] thr_mon_avg;
  wire [CNT16_W-1:0] thr_mon_max;
  wire thr_mon_phase;
  wire mnt_rng_active;
  wire [LA_W-1:0] mnt_rng_base;
  wire [LA_W-1:0] mnt_rng_limit;
  wire csr_mnt_start;
  wire [REG_W-1:0] csr_mnt_cmd;
  wire [REG_W-1:0] csr_mnt_arg0;
  wire [REG_W-1:0] csr_mnt_arg1;
  wire [REG_W-1:0] csr_mnt_arg2;
  wire mnt_wb_err;
  wire mnt_csr_busy;
  wire mnt_csr_done;

  // commit and interval monitors, and the adoption and release events, are read only by the testbench
  wire unused_monitors = ^{
      tag_ev_retain,
      tag_ev_release,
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
      tag_mon_wdb,
      thr_mon_valid,
      thr_mon_part,
      thr_mon_level,
      thr_mon_reuse,
      thr_mon_avg,
      thr_mon_max,
      thr_mon_phase
  };

  // write-back room frees when an entry leaves the buffer, its memory write completes or a WB_MAX
  // value changes
  assign wake_wbb_evt = wbb_free_evt | mem_wb_done | qos_wb_free;

  fl_axs #(
      .BUILD(BUILD),
      .SLICE(SLICE)
  ) u_axs (
      .clk(clk),
      .rst_n(rst_n),
      .s_awvalid(s_awvalid),
      .s_awready(s_awready),
      .s_awid(s_awid),
      .s_awaddr(s_awaddr),
      .s_awlen(s_awlen),
      .s_awsize(s_awsize),
      .s_awburst(s_awburst),
      .s_awlock(s_awlock),
      .s_awuser(s_awuser),
      .s_wvalid(s_wvalid),
      .s_wready(s_wready),
      .s_wdata(s_wdata),
      .s_wstrb(s_wstrb),
      .s_wlast(s_wlast),
      .s_bvalid(s_bvalid),
      .s_bready(s_bready),
      .s_bid(s_bid),
      .s_bresp(s_bresp),
      .s_arvalid(s_arvalid),
      .s_arready(s_arready),
      .s_arid(s_arid),
      .s_araddr(s_araddr),
      .s_arlen(s_arlen),
      .s_arsize(s_arsize),
      .s_arburst(s_arburst),
      .s_arlock(s_arlock),
      .s_aruser(s_aruser),
      .s_rvalid(s_rvalid),
      .s_rready(s_rready),
      .s_rid(s_rid),
      .s_rdata(s_rdata),
      .s_rresp(s_rresp),
      .s_rlast(s_rlast),
      .mnt_ready(mnt_ready),
      .axs_rd_valid(axs_rd_valid),
      .tag_rd_ready(tag_rd_ready),
      .axs_rd_addr(axs_rd_addr),
      .axs_rd_part(axs_rd_part),
      .axs_rd_rob(axs_rd_rob),
      .axs_wr_valid(axs_wr_valid),
      .tag_wr_ready(tag_wr_ready),
      .axs_wr_addr(axs_wr_addr),
      .axs_wr_part(axs_wr_part),
      .axs_wr_wdb(axs_wr_wdb),
      .axs_wr_full(axs_wr_full),
      .tag_wdb_rd_en(tag_wdb_rd_en),
      .tag_wdb_rd_idx(tag_wdb_rd_idx),
      .axs_wdb_rd_data(axs_wdb_rd_data),
      .axs_wdb_rd_strb(axs_wdb_rd_strb),
      .tag_rans_valid(tag_rans_valid),
      .tag_rans_rob(tag_rans_rob),
      .tag_rans_kind(tag_rans_kind),
      .tag_rans_resp(tag_rans_resp),
      .tag_rans_wake(tag_rans_wake),
      .tag_rans_now(tag_rans_now),
      .tag_rans_quota(tag_rans_quota),
      .tag_wans_valid(tag_wans_valid),
      .tag_wans_wdb(tag_wans_wdb),
      .tag_wans_kind(tag_wans_kind),
      .tag_wans_resp(tag_wans_resp),
      .tag_wans_wake(tag_wans_wake),
      .tag_wans_now(tag_wans_now),
      .tag_wans_quota(tag_wans_quota),
      .dat_rret_valid(dat_rret_valid),
      .axs_dret_ready(axs_dret_ready),
      .dat_rret_rob(dat_rret_rob),
      .dat_rret_data(dat_rret_data),
      .dat_rret_resp(dat_rret_resp),
      .msh_rret_valid(msh_rret_valid),
      .axs_mret_ready(axs_mret_ready),
      .msh_rret_rob(msh_rret_rob),
      .msh_rret_data(msh_rret_data),
      .msh_rret_resp(msh_rret_resp),
      .msh_wdone_valid(msh_wdone_valid),
      .msh_wdone_wdb(msh_wdone_wdb),
      .msh_wdone_resp(msh_wdone_resp),
      .msh_free_evt(msh_wake_evt),
      .wbb_free_evt(wake_wbb_evt),
      .msh_wake_part(msh_wake_part),
      .csr_part_entries(csr_part_entries),
      .axs_quota_wait(axs_quota_wait),
      .axs_mshr_wait(axs_mshr_wait),
      .axs_misroute_evt(axs_misroute_evt)
  );

  genvar pipe;

  generate
    for (pipe = 0; pipe < PIPES; pipe = pipe + 1) begin : g_pipe
      fl_tag #(
          .BUILD(BUILD),
          .PIPE (pipe)
      ) u_tag (
          .clk(clk),
          .rst_n(rst_n),
          .mnt_init_start(mnt_init_start),
          .tag_init_done(tag_init_done[pipe]),
          .axs_rd_valid(axs_rd_valid[pipe]),
          .tag_rd_ready(tag_rd_ready[pipe]),
          .axs_rd_addr(axs_rd_addr[pipe*LA_W+:LA_W]),
          .axs_rd_part(axs_rd_part[pipe*PART_W+:PART_W]),
          .axs_rd_rob(axs_rd_rob[pipe*ROB_W+:ROB_W]),
          .axs_wr_valid(axs_wr_valid[pipe]),
          .tag_wr_ready(tag_wr_ready[pipe]),
          .axs_wr_addr(axs_wr_addr),
          .axs_wr_part(axs_wr_part),
          .axs_wr_wdb(axs_wr_wdb),
          .axs_wr_full(axs_wr_full),
          .tag_wdb_rd_en(tag_wdb_rd_en[pipe]),
          .tag_wdb_rd_idx(tag_wdb_rd_idx[pipe*WDB_W+:WDB_W]),
          .axs_wdb_rd_data(axs_wdb_rd_data[pipe*DATA_W+:DATA_W]),
          .axs_wdb_rd_strb(axs_wdb_rd_strb[pipe*STRB_W+:STRB_W]),
          .tag_rans_valid(tag_rans_valid[pipe]),
          .tag_rans_rob(tag_rans_rob[pipe*ROB_W+:ROB_W]),
          .tag_rans_kind(tag_rans_kind[pipe*2+:2]),
          .tag_rans_resp(tag_rans_resp[pipe*2+:2]),
          .tag_rans_wake(tag_rans_wake[pipe*WAKE_W+:WAKE_W]),
          .tag_rans_now(tag_rans_now[pipe]),
          .tag_rans_quota(tag_rans_quota[pipe]),
          .tag_wans_valid(tag_wans_valid[pipe]),
          .tag_wans_wdb(tag_wans_wdb[pipe*WDB_W+:WDB_W]),
          .tag_wans_kind(tag_wans_kind[pipe*2+:2]),
          .tag_wans_resp(tag_wans_resp[pipe*2+:2]),
          .tag_wans_wake(tag_wans_wake[pipe*WAKE_W+:WAKE_W]),
          .tag_wans_now(tag_wans_now[pipe]),
          .tag_wans_quota(tag_wans_quota[pipe]),
          .msh_fupd_valid(msh_fupd_valid[pipe]),
          .tag_fupd_ready(tag_fupd_ready[pipe]),
          .msh_fupd_set(msh_fupd_set),
          .msh_fupd_way(msh_fupd_way),
          .msh_fupd_addr(msh_fupd_addr),
          .mnt_req_valid(mnt_req_valid[pipe]),
          .tag_mreq_ready(tag_mreq_ready[pipe]),
          .mnt_req_op(mnt_req_op),
          .mnt_req_addr(mnt_req_addr),
          .mnt_req_set(mnt_req_set),
          .mnt_req_way(mnt_req_way),
          .mnt_req_part(mnt_req_part),
          .mnt_req_part_only(mnt_req_part_only),
          .mnt_rng_active(mnt_rng_active),
          .mnt_rng_base(mnt_rng_base),
          .mnt_rng_limit(mnt_rng_limit),
          .tag_mans_valid(tag_mans_valid[pipe]),
          .tag_mans_retry(tag_mans_retry[pipe]),
          .pfe_prb_valid(pfe_prb_valid[pipe]),
          .tag_prb_ready(tag_prb_ready[pipe]),
          .pfe_prb_addr(pfe_prb_addr),
          .pfe_prb_part(pfe_prb_part),
          .tag_prb_done(tag_prb_done[pipe]),
          .tag_prb_alloc(tag_prb_alloc[pipe]),
          .tag_prb_retry(tag_prb_retry[pipe]),
          .tag_prb_addr(tag_prb_addr[pipe*LA_W+:LA_W]),
          .tag_trig_valid(tag_trig_valid[pipe]),
          .tag_trig_addr(tag_trig_addr[pipe*LA_W+:LA_W]),
          .tag_trig_part(tag_trig_part[pipe*PART_W+:PART_W]),
          .tag_mlk_valid(tag_mlk_valid[pipe]),
          .tag_mlk_addr(tag_mlk_addr[pipe*LA_W+:LA_W]),
          .tag_mlk_set(tag_mlk_set[pipe*SET_W+:SET_W]),
          .msh_mlk_hit(msh_mlk_hit[pipe]),
          .msh_mlk_idx(msh_mlk_idx[pipe*MSHR_W+:MSHR_W]),
          .msh_mlk_filling(msh_mlk_filling[pipe]),
          .msh_mlk_prefetch(msh_mlk_prefetch[pipe]),
          .msh_mlk_has_read(msh_mlk_has_read[pipe]),
          .msh_mlk_tgt_full(msh_mlk_tgt_full[pipe]),
          .msh_mlk_noalloc(msh_mlk_noalloc[pipe]),
          .msh_mlk_busy(msh_mlk_busy[pipe*WAYS+:WAYS]),
          .msh_free_cnt(msh_free_cnt),
          .msh_free_evt(msh_free_evt),
          .tag_mcmd_valid(tag_mcmd_valid[pipe]),
          .tag_mcmd_op(tag_mcmd_op[pipe*MCMD_W+:MCMD_W]),
          .tag_mcmd_idx(tag_mcmd_idx[pipe*MSHR_W+:MSHR_W]),
          .tag_mcmd_addr(tag_mcmd_addr[pipe*LA_W+:LA_W]),
          .tag_mcmd_set(tag_mcmd_set[pipe*SET_W+:SET_W]),
          .tag_mcmd_way(tag_mcmd_way[pipe*WAY_W+:WAY_W]),
          .tag_mcmd_noalloc(tag_mcmd_noalloc[pipe]),
          .tag_mcmd_prefetch(tag_mcmd_prefetch[pipe]),
          .tag_mcmd_part(tag_mcmd_part[pipe*PART_W+:PART_W]),
          .tag_mcmd_tgt(tag_mcmd_tgt[pipe*TGT_KIND_W+:TGT_KIND_W]),
          .tag_mcmd_rob(tag_mcmd_rob[pipe*ROB_W+:ROB_W]),
          .tag_mcmd_wdb(tag_mcmd_wdb[pipe*WDB_W+:WDB_W]),
          .tag_mcmd_data(tag_mcmd_data[pipe*DATA_W+:DATA_W]),
          .tag_mcmd_strb(tag_mcmd_strb[pipe*STRB_W+:STRB_W]),
          .tag_mcmd_from_wbb(tag_mcmd_from_wbb[pipe]),
          .tag_mcmd_fire(tag_mcmd_fire[pipe]),
          .msh_ans_nak(msh_ans_nak[pipe*NAK_W+:NAK_W]),
          .msh_ans_room(msh_ans_room[pipe]),
          .tag_blk_valid(tag_blk_valid[pipe]),
          .tag_blk_mnt(tag_blk_mnt[pipe]),
          .tag_bcmd_mnt(tag_bcmd_mnt[pipe]),
          .tag_mcmd_promote(tag_mcmd_promote[pipe]),
          .tag_s5_commit(tag_s5_commit[pipe]),
          .tag_s5_leave(tag_s5_leave[pipe]),
          .tag_s5_hold(tag_s5_hold[pipe]),
          .tag_cand_valid(tag_cand_valid[pipe]),
          .tag_cand_src(tag_cand_src[pipe*MSRC_W+:MSRC_W]),
          .tag_cand_addr(tag_cand_addr[pipe*LA_W+:LA_W]),
          .tag_cand_part(tag_cand_part[pipe*PART_W+:PART_W]),
          .tag_cand_miss(tag_cand_miss[pipe]),
          .tag_cand_alloc(tag_cand_alloc[pipe]),
          .tag_cand_push(tag_cand_push[pipe]),
          .tag_cand_mhit(tag_cand_mhit[pipe]),
          .tag_cand_midx(tag_cand_midx[pipe*MSHR_W+:MSHR_W]),
          .tag_cand_bhit(tag_cand_bhit[pipe]),
          .tag_cand_bidx(tag_cand_bidx[pipe*WBB_W+:WBB_W]),
          .tag_cand_bfull(tag_cand_bfull[pipe]),
          .tag_blk_addr(tag_blk_addr[pipe*LA_W+:LA_W]),
          .wbb_blk_hit(wbb_blk_hit[pipe]),
          .wbb_blk_idx(wbb_blk_idx[pipe*WBB_W+:WBB_W]),
          .wbb_blk_full(wbb_blk_full[pipe]),
          .wbb_free_evt(wake_wbb_evt),
          .tag_bcmd_valid(tag_bcmd_valid[pipe]),
          .tag_bcmd_op(tag_bcmd_op[pipe*BCMD_W+:BCMD_W]),
          .tag_bcmd_idx(tag_bcmd_idx[pipe*WBB_W+:WBB_W]),
          .tag_bcmd_addr(tag_bcmd_addr[pipe*LA_W+:LA_W]),
          .tag_bcmd_part(tag_bcmd_part[pipe*PART_W+:PART_W]),
          .tag_bcmd_data(tag_bcmd_data[pipe*DATA_W+:DATA_W]),
          .tag_bcmd_strb(tag_bcmd_strb[pipe*STRB_W+:STRB_W]),
          .tag_bcmd_fire(tag_bcmd_fire[pipe]),
          .wbb_ans_nak(wbb_ans_nak[pipe*NAK_W+:NAK_W]),
          .wbb_push_nak(wbb_push_nak[pipe*NAK_W+:NAK_W]),
          .wbb_credit_valid(wbb_credit_valid[pipe]),
          .tag_drd_valid(tag_drd_valid[pipe]),
          .dat_drd_credit(dat_drd_credit[pipe*2+:2]),
          .tag_drd_bank(tag_drd_bank[pipe]),
          .tag_drd_row(tag_drd_row[pipe*DROW_W+:DROW_W]),
          .tag_drd_rob(tag_drd_rob[pipe*ROB_W+:ROB_W]),
          .tag_drd_addr(tag_drd_addr[pipe*LA_W+:LA_W]),
          .tag_dop_valid(tag_dop_valid[pipe]),
          .dat_dop_credit(dat_dop_credit[pipe*2+:2]),
          .tag_dop_bank(tag_dop_bank[pipe]),
          .tag_dop_row(tag_dop_row[pipe*DROW_W+:DROW_W]),
          .tag_dop_rd(tag_dop_rd[pipe]),
          .tag_dop_wr(tag_dop_wr[pipe]),
          .tag_dop_data(tag_dop_data[pipe*DATA_W+:DATA_W]),
          .tag_dop_strb(tag_dop_strb[pipe*STRB_W+:STRB_W]),
          .tag_dop_addr(tag_dop_addr[pipe*LA_W+:LA_W]),
          .tag_dop_fire(tag_dop_fire[pipe]),
          .qos_way_mask(qos_way_mask),
          .qos_ret_quota(qos_ret_quota),
          .qos_ret_mode(qos_ret_mode),
          .qos_pf_near(qos_pf_near),
          .axs_quota_wait(axs_quota_wait),
          .qos_lfsr(qos_lfsr[pipe*16+:16]),
          .qos_lfsr_loaded(qos_lfsr_loaded),
          .tag_lfsr_step(tag_lfsr_step[pipe]),
          .tag_ev_valid(tag_ev_valid[pipe]),
          .tag_ev_part(tag_ev_part[pipe*PART_W+:PART_W]),
          .tag_ev_hit(tag_ev_hit[pipe]),
          .tag_ev_miss(tag_ev_miss[pipe]),
          .tag_ev_pf_issue(tag_ev_pf_issue[pipe]),
          .tag_ev_pf_used(tag_ev_pf_used[pipe]),
          .tag_ev_alloc(tag_ev_alloc[pipe]),
          .tag_ev_evict(tag_ev_evict[pipe]),
          .tag_ev_vpart(tag_ev_vpart[pipe*PART_W+:PART_W]),
          .tag_ev_vtouched(tag_ev_vtouched[pipe]),
          .tag_ev_vunused(tag_ev_vunused[pipe]),
          .tag_ev_inval(tag_ev_inval[pipe]),
          .tag_ev_retain(tag_ev_retain[pipe]),
          .tag_ev_release(tag_ev_release[pipe]),
          .tag_err_valid(tag_err_valid[pipe]),
          .tag_err_ce_cnt(tag_err_ce_cnt[pipe*(WAY_W+1)+:WAY_W+1]),
          .tag_err_ue_cnt(tag_err_ue_cnt[pipe*(WAY_W+1)+:WAY_W+1]),
          .tag_err_code(tag_err_code[pipe*ERR_W+:ERR_W]),
          .tag_err_info(tag_err_info[pipe*LA_W+:LA_W]),
          .tag_mon_valid(tag_mon_valid[pipe]),
          .tag_mon_src(tag_mon_src[pipe*MSRC_W+:MSRC_W]),
          .tag_mon_out(tag_mon_out[pipe*MOUT_W+:MOUT_W]),
          .tag_mon_addr(tag_mon_addr[pipe*LA_W+:LA_W]),
          .tag_mon_set(tag_mon_set[pipe*SET_W+:SET_W]),
          .tag_mon_part(tag_mon_part[pipe*PART_W+:PART_W]),
          .tag_mon_way(tag_mon_way[pipe*WAY_W+:WAY_W]),
          .tag_mon_vvalid(tag_mon_vvalid[pipe]),
          .tag_mon_vaddr(tag_mon_vaddr[pipe*LA_W+:LA_W]),
          .tag_mon_vpart(tag_mon_vpart[pipe*PART_W+:PART_W]),
          .tag_mon_vdirty(tag_mon_vdirty[pipe]),
          .tag_mon_busy(tag_mon_busy[pipe*WAYS+:WAYS]),
          .tag_mon_retained(tag_mon_retained[pipe]),
          .tag_mon_rob(tag_mon_rob[pipe*ROB_W+:ROB_W]),
          .tag_mon_wdb(tag_mon_wdb[pipe*WDB_W+:WDB_W])
      );
    end
  endgenerate

  fl_dat #(
      .BUILD(BUILD)
  ) u_dat (
      .clk(clk),
      .rst_n(rst_n),
      .tag_drd_valid(tag_drd_valid),
      .dat_drd_credit(dat_drd_credit),
      .tag_drd_bank(tag_drd_bank),
      .tag_drd_row(tag_drd_row),
      .tag_drd_rob(tag_drd_rob),
      .tag_drd_addr(tag_drd_addr),
      .tag_dop_valid(tag_dop_valid),
      .dat_dop_credit(dat_dop_credit),
      .tag_dop_bank(tag_dop_bank),
      .tag_dop_row(tag_dop_row),
      .tag_dop_rd(tag_dop_rd),
      .wbb_credit_idx(wbb_credit_idx),
      .tag_dop_wr(tag_dop_wr),
      .tag_dop_data(tag_dop_data),
      .tag_dop_strb(tag_dop_strb),
      .tag_dop_addr(tag_dop_addr),
      .tag_dop_fire(tag_dop_fire),
      .msh_fill_valid(msh_fill_valid),
      .dat_fill_ready(dat_fill_ready),
      .msh_fill_bank(msh_fill_bank),
      .msh_fill_row(msh_fill_row),
      .msh_fill_data(msh_fill_data),
      .msh_fill_poison(msh_fill_poison),
      .dat_rret_valid(dat_rret_valid),
      .axs_dret_ready(axs_dret_ready),
      .dat_rret_rob(dat_rret_rob),
      .dat_rret_data(dat_rret_data),
      .dat_rret_resp(dat_rret_resp),
      .dat_vic_valid(dat_vic_valid),
      .dat_vic_wbb(dat_vic_wbb),
      .dat_vic_data(dat_vic_data),
      .dat_vic_poison(dat_vic_poison),
      .csr_scrub_cfg(csr_scrub_cfg),
      .dat_err_valid(dat_err_valid),
      .dat_err_way(dat_err_way),
      .dat_err_ce_cnt(dat_err_ce_cnt),
      .dat_err_ue_cnt(dat_err_ue_cnt),
      .dat_err_code(dat_err_code),
      .dat_err_info(dat_err_info)
  );

  fl_msh #(
      .BUILD(BUILD)
  ) u_msh (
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

  fl_wbb #(
      .BUILD(BUILD)
  ) u_wbb (
      .clk(clk),
      .rst_n(rst_n),
      .tag_blk_valid(tag_blk_valid),
      .tag_blk_addr(tag_blk_addr),
      .tag_blk_mnt(tag_blk_mnt),
      .wbb_blk_hit(wbb_blk_hit),
      .wbb_blk_idx(wbb_blk_idx),
      .wbb_blk_full(wbb_blk_full),
      .tag_bcmd_valid(tag_bcmd_valid),
      .tag_bcmd_op(tag_bcmd_op),
      .tag_bcmd_idx(tag_bcmd_idx),
      .tag_bcmd_addr(tag_bcmd_addr),
      .tag_bcmd_part(tag_bcmd_part),
      .msh_ans_nak(msh_ans_nak),
      .msh_ans_idx(msh_ans_idx),
      .tag_bcmd_data(tag_bcmd_data),
      .tag_bcmd_strb(tag_bcmd_strb),
      .tag_bcmd_mnt(tag_bcmd_mnt),
      .tag_bcmd_fire(tag_bcmd_fire),
      .tag_s5_commit(tag_s5_commit),
      .tag_s5_leave(tag_s5_leave),
      .tag_s5_hold(tag_s5_hold),
      .tag_cand_valid(tag_cand_valid),
      .tag_cand_src(tag_cand_src),
      .tag_cand_addr(tag_cand_addr),
      .tag_cand_part(tag_cand_part),
      .tag_cand_miss(tag_cand_miss),
      .tag_cand_push(tag_cand_push),
      .tag_cand_bhit(tag_cand_bhit),
      .tag_cand_bidx(tag_cand_bidx),
      .tag_cand_bfull(tag_cand_bfull),
      .wbb_ans_nak(wbb_ans_nak),
      .wbb_push_nak(wbb_push_nak),
      .wbb_credit_valid(wbb_credit_valid),
      .wbb_credit_idx(wbb_credit_idx),
      .qos_wb_room(qos_wb_room),
      .dat_vic_valid(dat_vic_valid),
      .dat_vic_wbb(dat_vic_wbb),
      .dat_vic_data(dat_vic_data),
      .dat_vic_poison(dat_vic_poison),
      .wbb_fwd_valid(wbb_fwd_valid),
      .wbb_fwd_mshr(wbb_fwd_mshr),
      .wbb_fwd_data(wbb_fwd_data),
      .wbb_fwd_poison(wbb_fwd_poison),
      .wbb_mwr_valid(wbb_mwr_valid),
      .mem_mwr_ready(mem_mwr_ready),
      .wbb_mwr_addr(wbb_mwr_addr),
      .wbb_mwr_data(wbb_mwr_data),
      .wbb_mwr_strb(wbb_mwr_strb),
      .wbb_mwr_part(wbb_mwr_part),
      .wbb_mwr_urgent(wbb_mwr_urgent),
      .wbb_mwr_charged(wbb_mwr_charged),
      .wbb_mwr_snap(wbb_mwr_snap),
      .wbb_count(wbb_count),
      .mnt_drain(mnt_drain),
      .mnt_snap(mnt_snap),
      .mnt_hold(mnt_hold),
      .wbb_snap_busy(wbb_snap_busy),
      .wbb_free_evt(wbb_free_evt),
      .wbb_wb_inc(wbb_wb_inc),
      .wbb_wb_inc_part(wbb_wb_inc_part),
      .wbb_wb_dec(wbb_wb_dec),
      .wbb_wb_dec_part(wbb_wb_dec_part),
      .wbb_perr_valid(wbb_perr_valid),
      .wbb_perr_addr(wbb_perr_addr)
  );

  fl_mem #(
      .BUILD(BUILD)
  ) u_mem (
      .clk(clk),
      .rst_n(rst_n),
      .m_awvalid(m_awvalid),
      .m_awready(m_awready),
      .m_awid(m_awid),
      .m_awaddr(m_awaddr),
      .m_awlen(m_awlen),
      .m_awsize(m_awsize),
      .m_awburst(m_awburst),
      .m_wvalid(m_wvalid),
      .m_wready(m_wready),
      .m_wdata(m_wdata),
      .m_wstrb(m_wstrb),
      .m_wlast(m_wlast),
      .m_bvalid(m_bvalid),
      .m_bready(m_bready),
      .m_bid(m_bid),
      .m_bresp(m_bresp),
      .m_arvalid(m_arvalid),
      .m_arready(m_arready),
      .m_arid(m_arid),
      .m_araddr(m_araddr),
      .m_arlen(m_arlen),
      .m_arsize(m_arsize),
      .m_arburst(m_arburst),
      .m_rvalid(m_rvalid),
      .m_rready(m_rready),
      .m_rid(m_rid),
      .m_rdata(m_rdata),
      .m_rresp(m_rresp),
      .m_rlast(m_rlast),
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
      .wbb_mwr_valid(wbb_mwr_valid),
      .mem_mwr_ready(mem_mwr_ready),
      .wbb_mwr_addr(wbb_mwr_addr),
      .wbb_mwr_data(wbb_mwr_data),
      .wbb_mwr_strb(wbb_mwr_strb),
      .wbb_mwr_part(wbb_mwr_part),
      .wbb_mwr_urgent(wbb_mwr_urgent),
      .wbb_mwr_charged(wbb_mwr_charged),
      .wbb_mwr_snap(wbb_mwr_snap),
      .wbb_count(wbb_count),
      .mnt_drain(mnt_drain),
      .mnt_snap(mnt_snap),
      .csr_drain_cfg(csr_drain_cfg),
      .mem_wb_done(mem_wb_done),
      .mem_wb_done_part(mem_wb_done_part),
      .mem_snap_busy(mem_snap_busy),
      .mem_err_valid(mem_err_valid),
      .mem_err_code(mem_err_code),
      .mem_err_info(mem_err_info)
  );

  fl_qos #(
      .BUILD(BUILD)
  ) u_qos (
      .clk(clk),
      .rst_n(rst_n),
      .csr_part_ways(csr_part_ways),
      .csr_part_mshr_max(csr_part_mshr_max),
      .csr_part_pf_tokens(csr_part_pf_tokens),
      .csr_part_retain(csr_part_retain),
      .csr_part_pf(csr_part_pf),
      .csr_part_wb_max(csr_part_wb_max),
      .csr_part_entries(csr_part_entries),
      .csr_lfsr_seed(csr_lfsr_seed),
      .csr_lfsr_load(csr_lfsr_load),
      .qos_way_mask(qos_way_mask),
      .qos_ret_quota(qos_ret_quota),
      .qos_ret_mode(qos_ret_mode),
      .qos_pf_near(qos_pf_near),
      .qos_lfsr(qos_lfsr),
      .qos_lfsr_loaded(qos_lfsr_loaded),
      .tag_lfsr_step(tag_lfsr_step),
      .qos_mshr_room(qos_mshr_room),
      .qos_pf_room(qos_pf_room),
      .qos_wb_room(qos_wb_room),
      .qos_pf_token(qos_pf_token),
      .qos_free_part(qos_free_part),
      .qos_wb_free(qos_wb_free),
      .msh_alloc_evt(msh_alloc_evt),
      .msh_alloc_part(msh_alloc_part),
      .msh_alloc_pf(msh_alloc_pf),
      .msh_rel_evt(msh_rel_evt),
      .msh_rel_part(msh_rel_part),
      .msh_rel_pf(msh_rel_pf),
      .wbb_wb_inc(wbb_wb_inc),
      .wbb_wb_inc_part(wbb_wb_inc_part),
      .wbb_wb_dec(wbb_wb_dec),
      .wbb_wb_dec_part(wbb_wb_dec_part),
      .mem_wb_done(mem_wb_done),
      .mem_wb_done_part(mem_wb_done_part),
      .tag_ev_valid(tag_ev_valid),
      .tag_ev_part(tag_ev_part),
      .tag_ev_alloc(tag_ev_alloc),
      .tag_ev_evict(tag_ev_evict),
      .tag_ev_vpart(tag_ev_vpart),
      .tag_ev_inval(tag_ev_inval),
      .qos_occupancy(qos_occupancy)
  );

  fl_thr #(
      .BUILD(BUILD)
  ) u_thr (
      .clk(clk),
      .rst_n(rst_n),
      .csr_part_pf(csr_part_pf),
      .csr_part_pf_reuse(csr_part_pf_reuse),
      .csr_part_pf_acc(csr_part_pf_acc),
      .tag_ev_valid(tag_ev_valid),
      .tag_ev_part(tag_ev_part),
      .tag_ev_hit(tag_ev_hit),
      .tag_ev_pf_issue(tag_ev_pf_issue),
      .tag_ev_pf_used(tag_ev_pf_used),
      .tag_ev_alloc(tag_ev_alloc),
      .tag_ev_evict(tag_ev_evict),
      .tag_ev_vpart(tag_ev_vpart),
      .tag_ev_vtouched(tag_ev_vtouched),
      .thr_level(thr_level),
      .thr_stat_level(thr_stat_level),
      .thr_stat_avg(thr_stat_avg),
      .thr_stat_raw(thr_stat_raw),
      .thr_stat_cnt0(thr_stat_cnt0),
      .thr_stat_cnt1(thr_stat_cnt1),
      .thr_stat_cnt2(thr_stat_cnt2),
      .thr_mon_valid(thr_mon_valid),
      .thr_mon_part(thr_mon_part),
      .thr_mon_level(thr_mon_level),
      .thr_mon_reuse(thr_mon_reuse),
      .thr_mon_avg(thr_mon_avg),
      .thr_mon_max(thr_mon_max),
      .thr_mon_phase(thr_mon_phase)
  );

  fl_pfe #(
      .BUILD(BUILD)
  ) u_pfe (
      .clk(clk),
      .rst_n(rst_n),
      .tag_trig_valid(tag_trig_valid),
      .tag_trig_addr(tag_trig_addr),
      .tag_trig_part(tag_trig_part),
      .thr_level(thr_level),
      .qos_pf_token(qos_pf_token),
      .msh_free_cnt(msh_free_cnt),
      .mnt_rng_active(mnt_rng_active),
      .mnt_rng_base(mnt_rng_base),
      .mnt_rng_limit(mnt_rng_limit),
      .pfe_prb_valid(pfe_prb_valid),
      .tag_prb_ready(tag_prb_ready),
      .pfe_prb_addr(pfe_prb_addr),
      .pfe_prb_part(pfe_prb_part),
      .tag_prb_done(tag_prb_done),
      .tag_prb_alloc(tag_prb_alloc),
      .tag_prb_retry(tag_prb_retry),
      .tag_prb_addr(tag_prb_addr)
  );

  fl_mnt #(
      .BUILD(BUILD),
      .SLICE(SLICE)
  ) u_mnt (
      .clk(clk),
      .rst_n(rst_n),
      .mnt_init_start(mnt_init_start),
      .tag_init_done(tag_init_done),
      .mnt_ready(mnt_ready),
      .csr_mnt_start(csr_mnt_start),
      .csr_mnt_cmd(csr_mnt_cmd),
      .csr_mnt_arg0(csr_mnt_arg0),
      .csr_mnt_arg1(csr_mnt_arg1),
      .csr_mnt_arg2(csr_mnt_arg2),
      .csr_scrub_cfg(csr_scrub_cfg),
      .mnt_busy(mnt_busy),
      .mnt_done(mnt_done),
      .mnt_csr_busy(mnt_csr_busy),
      .mnt_csr_done(mnt_csr_done),
      .top_maint_done(top_maint_done),
      .mnt_wb_err(mnt_wb_err),
      .mem_err_valid(mem_err_valid),
      .mnt_req_valid(mnt_req_valid),
      .tag_mreq_ready(tag_mreq_ready),
      .mnt_req_op(mnt_req_op),
      .mnt_req_addr(mnt_req_addr),
      .mnt_req_set(mnt_req_set),
      .mnt_req_way(mnt_req_way),
      .mnt_req_part(mnt_req_part),
      .mnt_req_part_only(mnt_req_part_only),
      .tag_mans_valid(tag_mans_valid),
      .tag_mans_retry(tag_mans_retry),
      .mnt_drain(mnt_drain),
      .mnt_snap(mnt_snap),
      .mnt_hold(mnt_hold),
      .wbb_snap_busy(wbb_snap_busy),
      .mem_snap_busy(mem_snap_busy),
      .mnt_rng_active(mnt_rng_active),
      .mnt_rng_base(mnt_rng_base),
      .mnt_rng_limit(mnt_rng_limit)
  );

  fl_csr #(
      .BUILD(BUILD),
      .SLICE(SLICE)
  ) u_csr (
      .clk(clk),
      .rst_n(rst_n),
      .top_reg_wr(top_reg_wr),
      .top_reg_rd(top_reg_rd),
      .top_reg_addr(top_reg_addr),
      .top_reg_wdata(top_reg_wdata),
      .top_reg_strb(top_reg_strb),
      .csr_reg_rdata(csr_reg_rdata),
      .csr_reg_err(csr_reg_err),
      .csr_part_ways(csr_part_ways),
      .csr_part_mshr_max(csr_part_mshr_max),
      .csr_part_pf_tokens(csr_part_pf_tokens),
      .csr_part_retain(csr_part_retain),
      .csr_part_pf(csr_part_pf),
      .csr_part_pf_reuse(csr_part_pf_reuse),
      .csr_part_pf_acc(csr_part_pf_acc),
      .csr_part_wb_max(csr_part_wb_max),
      .csr_part_entries(csr_part_entries),
      .csr_scrub_cfg(csr_scrub_cfg),
      .csr_drain_cfg(csr_drain_cfg),
      .csr_lfsr_seed(csr_lfsr_seed),
      .csr_lfsr_load(csr_lfsr_load),
      .csr_mnt_start(csr_mnt_start),
      .csr_mnt_cmd(csr_mnt_cmd),
      .csr_mnt_arg0(csr_mnt_arg0),
      .csr_mnt_arg1(csr_mnt_arg1),
      .csr_mnt_arg2(csr_mnt_arg2),
      .mnt_busy(mnt_csr_busy),
      .mnt_done(mnt_csr_done),
      .tag_ev_valid(tag_ev_valid),
      .tag_ev_part(tag_ev_part),
      .tag_ev_hit(tag_ev_hit),
      .tag_ev_miss(tag_ev_miss),
      .tag_ev_pf_issue(tag_ev_pf_issue),
      .tag_ev_pf_used(tag_ev_pf_used),
      .tag_ev_evict(tag_ev_evict),
      .tag_ev_inval(tag_ev_inval),
      .tag_ev_vpart(tag_ev_vpart),
      .tag_ev_vunused(tag_ev_vunused),
      .qos_occupancy(qos_occupancy),
      .thr_level(thr_level),
      .thr_stat_level(thr_stat_level),
      .thr_stat_avg(thr_stat_avg),
      .thr_stat_raw(thr_stat_raw),
      .thr_stat_cnt0(thr_stat_cnt0),
      .thr_stat_cnt1(thr_stat_cnt1),
      .thr_stat_cnt2(thr_stat_cnt2),
      .qos_lfsr(qos_lfsr),
      .mnt_ready(mnt_ready),
      .mnt_wb_err(mnt_wb_err),
      .axs_misroute_evt(axs_misroute_evt),
      .tag_err_valid(tag_err_valid),
      .tag_err_ce_cnt(tag_err_ce_cnt),
      .tag_err_ue_cnt(tag_err_ue_cnt),
      .tag_err_code(tag_err_code),
      .tag_err_info(tag_err_info),
      .dat_err_valid(dat_err_valid),
      .dat_err_way(dat_err_way),
      .dat_err_ce_cnt(dat_err_ce_cnt),
      .dat_err_ue_cnt(dat_err_ue_cnt),
      .dat_err_code(dat_err_code),
      .dat_err_info(dat_err_info),
      .msh_err_valid(msh_err_valid),
      .msh_err_code(msh_err_code),
      .msh_err_info(msh_err_info),
      .mem_err_valid(mem_err_valid),
      .mem_err_code(mem_err_code),
      .mem_err_info(mem_err_info),
      .wbb_perr_valid(wbb_perr_valid),
      .wbb_perr_addr(wbb_perr_addr),
      .csr_irq_error(csr_irq_error),
      .csr_irq_maint(csr_irq_maint)
  );

endmodule
