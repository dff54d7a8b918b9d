module fl_csr_stat (
    clk,
    rst_n,
    tag_ev_valid,
    tag_ev_part,
    tag_ev_hit,
    tag_ev_miss,
    tag_ev_pf_issue,
    tag_ev_pf_used,
    tag_ev_evict,
    tag_ev_vpart,
    tag_ev_vunused,
    csr_stat_clear,
    csr_stat_hit,
    csr_stat_miss,
    csr_stat_pf_issued,
    csr_stat_pf_used,
    csr_stat_evict_unused
);
  parameter integer BUILD = 0;

  `include "fl_params.vh"

  input wire clk;
  input wire rst_n;

  // commit events per pipe
  input wire [PIPES-1:0] tag_ev_valid;
  input wire [PIPES*PART_W-1:0] tag_ev_part;
  input wire [PIPES-1:0] tag_ev_hit;
  input wire [PIPES-1:0] tag_ev_miss;
  input wire [PIPES-1:0] tag_ev_pf_issue;
  input wire [PIPES-1:0] tag_ev_pf_used;
  input wire [PIPES-1:0] tag_ev_evict;
  input wire [PIPES*PART_W-1:0] tag_ev_vpart;
  input wire [PIPES-1:0] tag_ev_vunused;
  input wire csr_stat_clear;

  // counters per partition
  output wire [PARTS*REG_W-1:0] csr_stat_hit;
  output wire [PARTS*REG_W-1:0] csr_stat_miss;
  output wire [PARTS*REG_W-1:0] csr_stat_pf_issued;
  output wire [PARTS*REG_W-1:0] csr_stat_pf_used;
  output wire [PARTS*REG_W-1:0] csr_stat_evict_unused;

  localparam integer STATS = 5;
  localparam integer ST_HIT = 0;
  localparam integer ST_MISS = 1;
  localparam integer ST_PF_ISSUED = 2;
  localparam integer ST_PF_USED = 3;
  localparam integer ST_EVICT_UNUSED = 4;

  integer p;
  integer k;
  integer s;

  reg [PARTS*REG_W-1:0] csr_stat_q[0:STATS-1];

  // both pipes can count for one partition in the same cycle
  wire [PIPES-1:0] csr_ev_hit = tag_ev_valid & tag_ev_hit;
  wire [PIPES-1:0] csr_ev_miss = tag_ev_valid & tag_ev_miss;
  wire [PIPES-1:0] csr_ev_pf_issue = tag_ev_valid & tag_ev_pf_issue;
  wire [PIPES-1:0] csr_ev_pf_used = tag_ev_valid & tag_ev_pf_used;
  wire [PIPES-1:0] csr_ev_unused = tag_ev_valid & tag_ev_evict & tag_ev_vunused;

  reg [PARTS*2-1:0] csr_stat_inc[0:STATS-1];
  always @(*) begin
    for (s = 0; s < STATS; s = s + 1) begin
      csr_stat_inc[s] = {(PARTS * 2) {1'b0}};
    end
    for (p = 0; p < PARTS; p = p + 1) begin
      for (k = 0; k < PIPES; k = k + 1) begin
        if (csr_ev_hit[k] && (tag_ev_part[k*PART_W+:PART_W] == p[PART_W-1:0]))
          csr_stat_inc[ST_HIT][p*2+:2] = csr_stat_inc[ST_HIT][p*2+:2] + 1'b1;
        if (csr_ev_miss[k] && (tag_ev_part[k*PART_W+:PART_W] == p[PART_W-1:0]))
          csr_stat_inc[ST_MISS][p*2+:2] = csr_stat_inc[ST_MISS][p*2+:2] + 1'b1;
        if (csr_ev_pf_issue[k] && (tag_ev_part[k*PART_W+:PART_W] == p[PART_W-1:0]))
          csr_stat_inc[ST_PF_ISSUED][p*2+:2] = csr_stat_inc[ST_PF_ISSUED][p*2+:2] + 1'b1;
        if (csr_ev_pf_used[k] && (tag_ev_vpart[k*PART_W+:PART_W] == p[PART_W-1:0]))
          csr_stat_inc[ST_PF_USED][p*2+:2] = csr_stat_inc[ST_PF_USED][p*2+:2] + 1'b1;
        if (csr_ev_unused[k] && (tag_ev_vpart[k*PART_W+:PART_W] == p[PART_W-1:0]))
          csr_stat_inc[ST_EVICT_UNUSED][p*2+:2] = csr_stat_inc[ST_EVICT_UNUSED][p*2+:2] + 1'b1;
      end
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (s = 0; s < STATS; s = s + 1) begin
        csr_stat_q[s] <= {(PARTS * REG_W) {1'b0}};
      end
    end else begin
      for (s = 0; s < STATS; s = s + 1) begin
        for (p = 0; p < PARTS; p = p + 1) begin
          if (csr_stat_clear) begin
            csr_stat_q[s][p*REG_W+:REG_W] <= {REG_W{1'b0}};
          end else begin
            csr_stat_q[s][p*REG_W+:REG_W] <= csr_stat_q[s][p*REG_W+:REG_W] +
                {{(REG_W - 2) {1'b0}}, csr_stat_inc[s][p*2+:2]};
          end
        end
      end
    end
  end

  // outputs
  assign csr_stat_hit = csr_stat_q[ST_HIT];
  assign csr_stat_miss = csr_stat_q[ST_MISS];
  assign csr_stat_pf_issued = csr_stat_q[ST_PF_ISSUED];
  assign csr_stat_pf_used = csr_stat_q[ST_PF_USED];
  assign csr_stat_evict_unused = csr_stat_q[ST_EVICT_UNUSED];

endmodule
