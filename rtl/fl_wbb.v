module fl_wbb (
    clk,
    rst_n,
    tag_blk_valid,
    tag_blk_addr,
    wbb_blk_hit,
    wbb_blk_idx,
    wbb_blk_full,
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
    qos_wb_room,
    dat_vic_valid,
    dat_vic_wbb,
    dat_vic_data,
    dat_vic_poison,
    wbb_fwd_valid,
    wbb_fwd_mshr,
    wbb_fwd_data,
    wbb_fwd_poison,
    wbb_mwr_valid,
    mem_mwr_ready,
    wbb_mwr_addr,
    wbb_mwr_data,
    wbb_mwr_strb,
    wbb_mwr_part,
    wbb_mwr_urgent,
    wbb_count,
    mnt_drain,
    wbb_free_evt,
    wbb_wb_inc,
    wbb_wb_inc_part,
    wbb_wb_dec,
    wbb_wb_dec_part,
    wbb_perr_valid,
    wbb_perr_addr
);
  parameter integer BUILD = 0;

  `include "fl_params.vh"
  `include "fl_defs.vh"

  input wire clk;
  input wire rst_n;

  // lookups per pipe, answered one cycle later
  input wire [PIPES-1:0] tag_blk_valid;
  input wire [PIPES*LA_W-1:0] tag_blk_addr;
  output wire [PIPES-1:0] wbb_blk_hit;
  output wire [PIPES*WBB_W-1:0] wbb_blk_idx;
  output wire [PIPES-1:0] wbb_blk_full;

  // commands per pipe, at commit
  input wire [PIPES-1:0] tag_bcmd_valid;
  input wire [PIPES*BCMD_W-1:0] tag_bcmd_op;
  input wire [PIPES*WBB_W-1:0] tag_bcmd_idx;
  input wire [PIPES*LA_W-1:0] tag_bcmd_addr;
  input wire [PIPES*PART_W-1:0] tag_bcmd_part;
  input wire [PIPES*MSHR_W-1:0] tag_bcmd_mshr;
  input wire [PIPES*DATA_W-1:0] tag_bcmd_data;
  input wire [PIPES*STRB_W-1:0] tag_bcmd_strb;
  input wire [PIPES-1:0] tag_bcmd_fire;
  output wire [PIPES*NAK_W-1:0] wbb_bcmd_nak;
  output wire [PIPES*WBB_W-1:0] wbb_bcmd_alloc_idx;

  // partition quota
  input wire [PARTS*2-1:0] qos_wb_room;

  // victim data from the banks
  input wire dat_vic_valid;
  input wire [WBB_W-1:0] dat_vic_wbb;
  input wire [DATA_W-1:0] dat_vic_data;
  input wire [ECC_WORDS-1:0] dat_vic_poison;

  // forwarding to the mshrs
  output wire wbb_fwd_valid;
  output wire [MSHR_W-1:0] wbb_fwd_mshr;
  output wire [DATA_W-1:0] wbb_fwd_data;
  output wire [ECC_WORDS-1:0] wbb_fwd_poison;

  // memory writes
  output wire wbb_mwr_valid;
  input wire mem_mwr_ready;
  output wire [LA_W-1:0] wbb_mwr_addr;
  output wire [DATA_W-1:0] wbb_mwr_data;
  output wire [STRB_W-1:0] wbb_mwr_strb;
  output wire [PART_W-1:0] wbb_mwr_part;
  output wire wbb_mwr_urgent;
  output wire [WBB_CNT_W-1:0] wbb_count;
  input wire mnt_drain;

  // events
  output wire wbb_free_evt;
  output wire [PIPES-1:0] wbb_wb_inc;
  output wire [PIPES*PART_W-1:0] wbb_wb_inc_part;
  output wire [PIPES-1:0] wbb_wb_dec;
  output wire [PIPES*PART_W-1:0] wbb_wb_dec_part;
  output wire wbb_perr_valid;
  output wire [LA_W-1:0] wbb_perr_addr;


endmodule
