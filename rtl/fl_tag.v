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
    msh_mcmd_nak,
    msh_mcmd_alloc_idx,
    tag_blk_valid,
    tag_blk_addr,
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
    tag_mon_valid,
    tag_mon_src,
    tag_mon_out,
    tag_mon_addr,
    tag_mon_part,
    tag_mon_way,
    tag_mon_vvalid,
    tag_mon_vaddr,
    tag_mon_vpart,
    tag_mon_vdirty,
    tag_mon_retained,
    tag_mon_rob,
    tag_mon_wdb
);
  parameter integer BUILD = 0;
  parameter integer PIPE = 0;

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
  input wire msh_mlk_prefetch;
  input wire msh_mlk_has_read;
  input wire msh_mlk_tgt_full;
  input wire msh_mlk_noalloc;
  input wire [WAYS-1:0] msh_mlk_busy;
  input wire [MSHR_CNT_W-1:0] msh_free_cnt;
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
  input wire [NAK_W-1:0] msh_mcmd_nak;
  input wire [MSHR_W-1:0] msh_mcmd_alloc_idx;

  // write-back buffer lookup, answered one cycle later
  output wire tag_blk_valid;
  output wire [LA_W-1:0] tag_blk_addr;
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
  input wire [15:0] qos_lfsr;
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

  // commit monitor
  output wire tag_mon_valid;
  output wire [MSRC_W-1:0] tag_mon_src;
  output wire [MOUT_W-1:0] tag_mon_out;
  output wire [LA_W-1:0] tag_mon_addr;
  output wire [PART_W-1:0] tag_mon_part;
  output wire [WAY_W-1:0] tag_mon_way;
  output wire tag_mon_vvalid;
  output wire [LA_W-1:0] tag_mon_vaddr;
  output wire [PART_W-1:0] tag_mon_vpart;
  output wire tag_mon_vdirty;
  output wire tag_mon_retained;
  output wire [ROB_W-1:0] tag_mon_rob;
  output wire [WDB_W-1:0] tag_mon_wdb;


endmodule
