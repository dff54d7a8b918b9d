module fl_pfe (
    clk,
    rst_n,
    tag_trig_valid,
    tag_trig_addr,
    tag_trig_part,
    thr_level,
    qos_pf_token,
    msh_free_cnt,
    mnt_rng_active,
    mnt_rng_base,
    mnt_rng_limit,
    pfe_prb_valid,
    tag_prb_ready,
    pfe_prb_addr,
    pfe_prb_part,
    tag_prb_done,
    tag_prb_alloc,
    tag_prb_addr
);
  parameter integer BUILD = 0;

  `include "fl_params.vh"
  `include "fl_defs.vh"

  input wire clk;
  input wire rst_n;

  // triggers per pipe
  input wire [PIPES-1:0] tag_trig_valid;
  input wire [PIPES*LA_W-1:0] tag_trig_addr;
  input wire [PIPES*PART_W-1:0] tag_trig_part;

  // limits
  input wire [PARTS*LEVEL_W-1:0] thr_level;
  input wire [PARTS-1:0] qos_pf_token;
  input wire [MSHR_CNT_W-1:0] msh_free_cnt;

  // active maintenance range
  input wire mnt_rng_active;
  input wire [LA_W-1:0] mnt_rng_base;
  input wire [LA_W-1:0] mnt_rng_limit;

  // probes, valid one-hot by pipe
  output wire [PIPES-1:0] pfe_prb_valid;
  input wire [PIPES-1:0] tag_prb_ready;
  output wire [LA_W-1:0] pfe_prb_addr;
  output wire [PART_W-1:0] pfe_prb_part;
  input wire [PIPES-1:0] tag_prb_done;
  input wire [PIPES-1:0] tag_prb_alloc;
  input wire [PIPES*LA_W-1:0] tag_prb_addr;


endmodule
