module fl_mnt (
    clk,
    rst_n,
    mnt_init_start,
    tag_init_done,
    mnt_ready,
    csr_mnt_start,
    csr_mnt_cmd,
    csr_mnt_arg0,
    csr_mnt_arg1,
    csr_mnt_arg2,
    csr_scrub_cfg,
    mnt_busy,
    mnt_done,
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
    mnt_drain,
    wbb_count,
    mem_wr_idle,
    mnt_rng_active,
    mnt_rng_base,
    mnt_rng_limit
);
  parameter integer BUILD = 0;

  `include "fl_params.vh"
  `include "fl_defs.vh"

  input wire clk;
  input wire rst_n;

  // initialization
  output wire mnt_init_start;
  input wire [PIPES-1:0] tag_init_done;
  output wire mnt_ready;

  // command from the registers
  input wire csr_mnt_start;
  input wire [REG_W-1:0] csr_mnt_cmd;
  input wire [REG_W-1:0] csr_mnt_arg0;
  input wire [REG_W-1:0] csr_mnt_arg1;
  input wire [REG_W-1:0] csr_mnt_arg2;
  input wire [REG_W-1:0] csr_scrub_cfg;
  output wire mnt_busy;
  output wire mnt_done;

  // requests into the tag pipes, valid one-hot by pipe
  output wire [PIPES-1:0] mnt_req_valid;
  input wire [PIPES-1:0] tag_mreq_ready;
  output wire [MOP_W-1:0] mnt_req_op;
  output wire [LA_W-1:0] mnt_req_addr;
  output wire [SET_W-1:0] mnt_req_set;
  output wire [WAY_W-1:0] mnt_req_way;
  output wire [PART_W-1:0] mnt_req_part;
  output wire mnt_req_part_only;
  input wire [PIPES-1:0] tag_mans_valid;
  input wire [PIPES-1:0] tag_mans_retry;

  // write-back drain
  output wire mnt_drain;
  input wire [WBB_CNT_W-1:0] wbb_count;
  input wire mem_wr_idle;

  // range seen by the prefetcher
  output wire mnt_rng_active;
  output wire [LA_W-1:0] mnt_rng_base;
  output wire [LA_W-1:0] mnt_rng_limit;


endmodule
