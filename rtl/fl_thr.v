module fl_thr (
    clk,
    rst_n,
    csr_part_pf,
    csr_part_pf_reuse,
    csr_part_pf_acc,
    tag_ev_valid,
    tag_ev_part,
    tag_ev_hit,
    tag_ev_pf_issue,
    tag_ev_pf_used,
    tag_ev_alloc,
    tag_ev_evict,
    tag_ev_vpart,
    tag_ev_vtouched,
    thr_level,
    thr_mon_valid,
    thr_mon_part,
    thr_mon_level,
    thr_mon_reuse,
    thr_mon_avg,
    thr_mon_max,
    thr_mon_phase
);
  parameter integer BUILD = 0;

  `include "fl_params.vh"
  `include "fl_defs.vh"

  input wire clk;
  input wire rst_n;

  // partition registers
  input wire [PARTS*REG_W-1:0] csr_part_pf;
  input wire [PARTS*REG_W-1:0] csr_part_pf_reuse;
  input wire [PARTS*REG_W-1:0] csr_part_pf_acc;

  // commit events
  input wire [PIPES-1:0] tag_ev_valid;
  input wire [PIPES*PART_W-1:0] tag_ev_part;
  input wire [PIPES-1:0] tag_ev_hit;
  input wire [PIPES-1:0] tag_ev_pf_issue;
  input wire [PIPES-1:0] tag_ev_pf_used;
  input wire [PIPES-1:0] tag_ev_alloc;
  input wire [PIPES-1:0] tag_ev_evict;
  input wire [PIPES*PART_W-1:0] tag_ev_vpart;
  input wire [PIPES-1:0] tag_ev_vtouched;

  // levels
  output wire [PARTS*LEVEL_W-1:0] thr_level;

  // interval monitor
  output wire thr_mon_valid;
  output wire [PART_W-1:0] thr_mon_part;
  output wire [LEVEL_W-1:0] thr_mon_level;
  output wire [CNT16_W-1:0] thr_mon_reuse;
  output wire [CNT16_W-1:0] thr_mon_avg;
  output wire [CNT16_W-1:0] thr_mon_max;
  output wire thr_mon_phase;


endmodule
