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
    msh_mcmd_nak,
    msh_mcmd_alloc_idx,
    qos_mshr_room,
    qos_pf_room,
    msh_free_cnt,
    msh_free_evt,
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
  output wire [PIPES*NAK_W-1:0] msh_mcmd_nak;
  output wire [PIPES*MSHR_W-1:0] msh_mcmd_alloc_idx;

  // partition quotas
  input wire [PARTS*2-1:0] qos_mshr_room;
  input wire [PARTS*2-1:0] qos_pf_room;

  // pool state and events
  output wire [MSHR_CNT_W-1:0] msh_free_cnt;
  output wire msh_free_evt;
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


endmodule
