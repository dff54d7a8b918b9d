module fl_qos (
    clk,
    rst_n,
    csr_part_ways,
    csr_part_mshr_max,
    csr_part_pf_tokens,
    csr_part_retain,
    csr_part_pf,
    csr_part_wb_max,
    csr_lfsr_seed,
    csr_lfsr_load,
    qos_way_mask,
    qos_ret_quota,
    qos_ret_mode,
    qos_pf_near,
    qos_lfsr,
    tag_lfsr_step,
    qos_mshr_room,
    qos_pf_room,
    qos_wb_room,
    qos_pf_token,
    msh_alloc_evt,
    msh_alloc_part,
    msh_alloc_pf,
    msh_rel_evt,
    msh_rel_part,
    msh_rel_pf,
    wbb_wb_inc,
    wbb_wb_inc_part,
    wbb_wb_dec,
    wbb_wb_dec_part,
    mem_wb_done,
    mem_wb_done_part,
    tag_ev_valid,
    tag_ev_part,
    tag_ev_alloc,
    tag_ev_evict,
    tag_ev_vpart,
    tag_ev_inval,
    qos_occupancy
);
  parameter integer BUILD = 0;

  `include "fl_params.vh"
  `include "fl_defs.vh"

  input wire clk;
  input wire rst_n;

  // partition registers
  input wire [PARTS*REG_W-1:0] csr_part_ways;
  input wire [PARTS*REG_W-1:0] csr_part_mshr_max;
  input wire [PARTS*REG_W-1:0] csr_part_pf_tokens;
  input wire [PARTS*REG_W-1:0] csr_part_retain;
  input wire [PARTS*REG_W-1:0] csr_part_pf;
  input wire [PARTS*REG_W-1:0] csr_part_wb_max;
  input wire [REG_W-1:0] csr_lfsr_seed;
  input wire csr_lfsr_load;

  // controls to the tag pipes
  output wire [PARTS*WAYS-1:0] qos_way_mask;
  output wire [PARTS*2-1:0] qos_ret_quota;
  output wire [PARTS*2-1:0] qos_ret_mode;
  output wire [PARTS-1:0] qos_pf_near;
  output wire [PIPES*16-1:0] qos_lfsr;
  input wire [PIPES-1:0] tag_lfsr_step;

  // quota rooms, min(room, 2) per partition
  output wire [PARTS*2-1:0] qos_mshr_room;
  output wire [PARTS*2-1:0] qos_pf_room;
  output wire [PARTS*2-1:0] qos_wb_room;
  output wire [PARTS-1:0] qos_pf_token;

  // mshr events
  input wire [PIPES-1:0] msh_alloc_evt;
  input wire [PIPES*PART_W-1:0] msh_alloc_part;
  input wire [PIPES-1:0] msh_alloc_pf;
  input wire msh_rel_evt;
  input wire [PART_W-1:0] msh_rel_part;
  input wire msh_rel_pf;

  // write-back events
  input wire [PIPES-1:0] wbb_wb_inc;
  input wire [PIPES*PART_W-1:0] wbb_wb_inc_part;
  input wire [PIPES-1:0] wbb_wb_dec;
  input wire [PIPES*PART_W-1:0] wbb_wb_dec_part;
  input wire mem_wb_done;
  input wire [PART_W-1:0] mem_wb_done_part;

  // occupancy from commit events
  input wire [PIPES-1:0] tag_ev_valid;
  input wire [PIPES*PART_W-1:0] tag_ev_part;
  input wire [PIPES-1:0] tag_ev_alloc;
  input wire [PIPES-1:0] tag_ev_evict;
  input wire [PIPES*PART_W-1:0] tag_ev_vpart;
  input wire [PIPES-1:0] tag_ev_inval;
  output wire [PARTS*REG_W-1:0] qos_occupancy;


endmodule
