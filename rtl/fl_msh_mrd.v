module fl_msh_mrd (
    clk,
    rst_n,
    ent_rd_pend_q,
    ent_demand,
    view_addr,
    ent_demand_next,
    msh_mrd_valid,
    mem_mrd_ready,
    msh_mrd_idx,
    msh_mrd_addr,
    msh_mrd_demand,
    mrd_go,
    mrd_go_idx
);
  parameter integer BUILD = 0;

  `include "fl_params.vh"
  `include "fl_defs.vh"

  input wire clk;
  input wire rst_n;

  // entries with a read pending
  input wire [MSHRS-1:0] ent_rd_pend_q;
  input wire [MSHRS-1:0] ent_demand;
  input wire [MSHRS*LA_W-1:0] view_addr;
  input wire [MSHRS-1:0] ent_demand_next;

  // memory reads
  output wire msh_mrd_valid;
  input wire mem_mrd_ready;
  output wire [MSHR_W-1:0] msh_mrd_idx;
  output wire [LA_W-1:0] msh_mrd_addr;
  output wire msh_mrd_demand;
  output wire mrd_go;
  output wire [MSHR_W-1:0] mrd_go_idx;

  integer e;

  // memory reads: one offer register, the offered entry sits out the next pick
  reg mrd_valid_q;
  reg mrd_valid_out_q;
  reg [MSHR_W-1:0] mrd_idx_q;
  reg [MSHR_W-1:0] mrd_idx_out_q;
  reg [LA_W-1:0] mrd_addr_q;
  reg [MSHRS-1:0] mrd_hot_q;
  reg mrd_demand_q;
  reg [MSHRS-1:0] mrd_above;

  assign mrd_go = mrd_valid_q & mem_mrd_ready;
  assign mrd_go_idx = mrd_idx_q;

  // the offered entry sits out by its one-hot copy, the rotation starts above its index
  wire [MSHRS-1:0] mrd_cand = ent_rd_pend_q & ~({MSHRS{mrd_valid_q}} & mrd_hot_q);
  wire [MSHRS-1:0] mrd_dem = mrd_cand & ent_demand;

  always @(*) begin
    for (e = 0; e < MSHRS; e = e + 1) begin
      mrd_above[e] = e[MSHR_W-1:0] > mrd_idx_q;
    end
  end

  // round robin among demand reads when there are any, else among all: the lowest candidate
  // above the last offer, else the lowest one; both sets are picked at once and chosen late
  wire [4*MSHRS-1:0] mrd_req = {mrd_cand & mrd_above, mrd_cand, mrd_dem & mrd_above, mrd_dem};
  wire [4*MSHRS-1:0] mrd_hots;
  wire [4*MSHR_W-1:0] mrd_idxs;
  wire [3:0] mrd_anys;

  genvar g;
  generate
    for (g = 0; g < 4; g = g + 1) begin : g_pick
      fl_msh_pick #(
          .WIDTH  (MSHRS),
          .IDX_W  (MSHR_W),
          .HIGHEST(0)
      ) u_pick (
          .pick_req(mrd_req[g*MSHRS+:MSHRS]),
          .pick_hot(mrd_hots[g*MSHRS+:MSHRS]),
          .pick_idx(mrd_idxs[g*MSHR_W+:MSHR_W]),
          .pick_any(mrd_anys[g])
      );
    end
  endgenerate

  wire [MSHRS-1:0] mrd_dem_hot = mrd_anys[1] ? mrd_hots[MSHRS+:MSHRS] : mrd_hots[0+:MSHRS];
  wire [MSHRS-1:0] mrd_all_hot = mrd_anys[3] ? mrd_hots[3*MSHRS+:MSHRS] : mrd_hots[2*MSHRS+:MSHRS];
  wire [MSHR_W-1:0] mrd_dem_idx = mrd_anys[1] ? mrd_idxs[MSHR_W+:MSHR_W] : mrd_idxs[0+:MSHR_W];
  wire [MSHR_W-1:0] mrd_all_idx = mrd_anys[3] ? mrd_idxs[3*MSHR_W+:MSHR_W] : mrd_idxs[2*MSHR_W+:MSHR_W];
  wire [MSHRS-1:0] mrd_hot = mrd_anys[0] ? mrd_dem_hot : mrd_all_hot;
  wire [MSHR_W-1:0] mrd_pick = mrd_anys[0] ? mrd_dem_idx : mrd_all_idx;
  wire mrd_any = mrd_anys[2];

  // the address is selected by the one-hot pick, so it need not wait for the index
  reg [LA_W-1:0] mrd_pick_addr;

  always @(*) begin
    mrd_pick_addr = {LA_W{1'b0}};
    for (e = 0; e < MSHRS; e = e + 1) begin
      mrd_pick_addr = mrd_pick_addr | ({LA_W{mrd_hot[e]}} & view_addr[e*LA_W+:LA_W]);
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      mrd_valid_q <= 1'b0;
      mrd_valid_out_q <= 1'b0;
      mrd_idx_q   <= {MSHR_W{1'b0}};
      mrd_idx_out_q <= {MSHR_W{1'b0}};
      mrd_hot_q   <= {MSHRS{1'b0}};
      mrd_demand_q <= 1'b0;
    end else begin
      mrd_valid_q <= mrd_any;
      mrd_valid_out_q <= mrd_any;
      if (mrd_any) begin
        mrd_idx_q <= mrd_pick;
        mrd_idx_out_q <= mrd_pick;
        mrd_hot_q <= mrd_hot;
        mrd_demand_q <= |(mrd_hot & ent_demand_next);
      end
    end
  end

  always @(posedge clk) begin
    if (mrd_any) mrd_addr_q <= mrd_pick_addr;
  end

  assign msh_mrd_valid = mrd_valid_out_q;
  // the pick, the rotation and the entry table read mrd_valid_q and mrd_idx_q, so the outputs have
  // copies of their own
  assign msh_mrd_idx = mrd_idx_out_q;
  assign msh_mrd_addr = mrd_addr_q;
  // the demand flag of the offered entry as it stands in the cycle of the offer
  assign msh_mrd_demand = mrd_demand_q;

endmodule
