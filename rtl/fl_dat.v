module fl_dat (
    clk,
    rst_n,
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
    msh_fill_valid,
    dat_fill_ready,
    msh_fill_bank,
    msh_fill_row,
    msh_fill_data,
    msh_fill_poison,
    dat_rret_valid,
    axs_dret_ready,
    dat_rret_rob,
    dat_rret_data,
    dat_rret_resp,
    dat_vic_valid,
    dat_vic_wbb,
    dat_vic_data,
    dat_vic_poison,
    csr_scrub_cfg,
    dat_err_valid,
    dat_err_code,
    dat_err_info
);
  parameter integer BUILD = 0;

  `include "fl_params.vh"
  `include "fl_defs.vh"

  input wire clk;
  input wire rst_n;

  // read hits per pipe, from stage 4
  input wire [PIPES-1:0] tag_drd_valid;
  output wire [PIPES-1:0] dat_drd_ready;
  input wire [PIPES-1:0] tag_drd_bank;
  input wire [PIPES*DROW_W-1:0] tag_drd_row;
  input wire [PIPES*ROB_W-1:0] tag_drd_rob;
  input wire [PIPES*LA_W-1:0] tag_drd_addr;

  // operations per pipe, at commit
  input wire [PIPES-1:0] tag_dop_valid;
  output wire [PIPES-1:0] dat_dop_ready;
  input wire [PIPES-1:0] tag_dop_bank;
  input wire [PIPES*DROW_W-1:0] tag_dop_row;
  input wire [PIPES-1:0] tag_dop_rd;
  input wire [PIPES*WBB_W-1:0] tag_dop_wbb;
  input wire [PIPES-1:0] tag_dop_wr;
  input wire [PIPES*DATA_W-1:0] tag_dop_data;
  input wire [PIPES*STRB_W-1:0] tag_dop_strb;
  input wire [PIPES*LA_W-1:0] tag_dop_addr;
  input wire [PIPES-1:0] tag_dop_fire;

  // fills
  input wire msh_fill_valid;
  output wire dat_fill_ready;
  input wire [1:0] msh_fill_bank;
  input wire [DROW_W-1:0] msh_fill_row;
  input wire [DATA_W-1:0] msh_fill_data;
  input wire [ECC_WORDS-1:0] msh_fill_poison;

  // read data to the slave
  output wire dat_rret_valid;
  input wire axs_dret_ready;
  output wire [ROB_W-1:0] dat_rret_rob;
  output wire [DATA_W-1:0] dat_rret_data;
  output wire [1:0] dat_rret_resp;

  // victim data to the write-back buffer
  output wire dat_vic_valid;
  output wire [WBB_W-1:0] dat_vic_wbb;
  output wire [DATA_W-1:0] dat_vic_data;
  output wire [ECC_WORDS-1:0] dat_vic_poison;

  // scrub
  input wire [REG_W-1:0] csr_scrub_cfg;

  // errors
  output wire dat_err_valid;
  output wire [ERR_W-1:0] dat_err_code;
  output wire [LA_W-1:0] dat_err_info;


endmodule
