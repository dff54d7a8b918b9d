module fl_csr (
    clk,
    rst_n,
    top_reg_wr,
    top_reg_rd,
    top_reg_addr,
    top_reg_wdata,
    top_reg_strb,
    csr_reg_rdata,
    csr_reg_err,
    csr_part_ways,
    csr_part_mshr_max,
    csr_part_pf_tokens,
    csr_part_retain,
    csr_part_pf,
    csr_part_pf_reuse,
    csr_part_pf_acc,
    csr_part_wb_max,
    csr_scrub_cfg,
    csr_drain_cfg,
    csr_lfsr_seed,
    csr_lfsr_load,
    csr_mnt_start,
    csr_mnt_cmd,
    csr_mnt_arg0,
    csr_mnt_arg1,
    csr_mnt_arg2,
    mnt_busy,
    mnt_done,
    tag_ev_valid,
    tag_ev_part,
    tag_ev_hit,
    tag_ev_miss,
    tag_ev_pf_issue,
    tag_ev_pf_used,
    tag_ev_evict,
    tag_ev_inval,
    tag_ev_vpart,
    tag_ev_vunused,
    qos_occupancy,
    thr_level,
    tag_err_valid,
    tag_err_code,
    tag_err_info,
    dat_err_valid,
    dat_err_code,
    dat_err_info,
    msh_err_valid,
    msh_err_code,
    msh_err_info,
    mem_err_valid,
    mem_err_code,
    mem_err_info,
    wbb_perr_valid,
    wbb_perr_addr,
    csr_irq_error,
    csr_irq_maint
);
  parameter integer BUILD = 0;
  parameter integer SLICE = 0;

  `include "fl_params.vh"
  `include "fl_defs.vh"

  input wire clk;
  input wire rst_n;

  // register access from the top-level decode
  input wire top_reg_wr;
  input wire top_reg_rd;
  input wire [APB_ADDR_W-1:0] top_reg_addr;
  input wire [REG_W-1:0] top_reg_wdata;
  input wire [3:0] top_reg_strb;
  output wire [REG_W-1:0] csr_reg_rdata;
  output wire csr_reg_err;

  // partition registers
  output wire [PARTS*REG_W-1:0] csr_part_ways;
  output wire [PARTS*REG_W-1:0] csr_part_mshr_max;
  output wire [PARTS*REG_W-1:0] csr_part_pf_tokens;
  output wire [PARTS*REG_W-1:0] csr_part_retain;
  output wire [PARTS*REG_W-1:0] csr_part_pf;
  output wire [PARTS*REG_W-1:0] csr_part_pf_reuse;
  output wire [PARTS*REG_W-1:0] csr_part_pf_acc;
  output wire [PARTS*REG_W-1:0] csr_part_wb_max;

  // global registers
  output wire [REG_W-1:0] csr_scrub_cfg;
  output wire [REG_W-1:0] csr_drain_cfg;
  output wire [REG_W-1:0] csr_lfsr_seed;
  output wire csr_lfsr_load;

  // maintenance
  output wire csr_mnt_start;
  output wire [REG_W-1:0] csr_mnt_cmd;
  output wire [REG_W-1:0] csr_mnt_arg0;
  output wire [REG_W-1:0] csr_mnt_arg1;
  output wire [REG_W-1:0] csr_mnt_arg2;
  input wire mnt_busy;
  input wire mnt_done;

  // commit events per pipe
  input wire [PIPES-1:0] tag_ev_valid;
  input wire [PIPES*PART_W-1:0] tag_ev_part;
  input wire [PIPES-1:0] tag_ev_hit;
  input wire [PIPES-1:0] tag_ev_miss;
  input wire [PIPES-1:0] tag_ev_pf_issue;
  input wire [PIPES-1:0] tag_ev_pf_used;
  input wire [PIPES-1:0] tag_ev_evict;
  input wire [PIPES-1:0] tag_ev_inval;
  input wire [PIPES*PART_W-1:0] tag_ev_vpart;
  input wire [PIPES-1:0] tag_ev_vunused;

  // state shown in the slice window
  input wire [PARTS*REG_W-1:0] qos_occupancy;
  input wire [PARTS*LEVEL_W-1:0] thr_level;

  // errors
  input wire [PIPES-1:0] tag_err_valid;
  input wire [PIPES*ERR_W-1:0] tag_err_code;
  input wire [PIPES*LA_W-1:0] tag_err_info;
  input wire dat_err_valid;
  input wire [ERR_W-1:0] dat_err_code;
  input wire [LA_W-1:0] dat_err_info;
  input wire msh_err_valid;
  input wire [ERR_W-1:0] msh_err_code;
  input wire [LA_W-1:0] msh_err_info;
  input wire mem_err_valid;
  input wire [ERR_W-1:0] mem_err_code;
  input wire [LA_W-1:0] mem_err_info;
  input wire wbb_perr_valid;
  input wire [LA_W-1:0] wbb_perr_addr;

  // interrupts
  output wire csr_irq_error;
  output wire csr_irq_maint;


endmodule
