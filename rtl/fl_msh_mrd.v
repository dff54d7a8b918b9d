module fl_msh_mrd (
    clk,
    rst_n,
    ent_rd_pend_q,
    ent_demand,
    view_addr,
    view_demand,
    msh_mrd_valid,
    mem_mrd_ready,
    msh_mrd_idx,
    msh_mrd_addr,
    msh_mrd_demand,
    mrd_go
);
  parameter integer BUILD = 0;

  `include "fl_params.vh"
  `include "fl_defs.vh"

  localparam integer SLOTS = 1 << MSHR_W;

  input wire clk;
  input wire rst_n;

  // entries with a read pending
  input wire [MSHRS-1:0] ent_rd_pend_q;
  input wire [MSHRS-1:0] ent_demand;
  input wire [SLOTS*LA_W-1:0] view_addr;
  input wire [SLOTS-1:0] view_demand;

  // memory reads
  output wire msh_mrd_valid;
  input wire mem_mrd_ready;
  output wire [MSHR_W-1:0] msh_mrd_idx;
  output wire [LA_W-1:0] msh_mrd_addr;
  output wire msh_mrd_demand;
  output wire mrd_go;

  integer e;

  // memory reads: one offer register, the offered entry sits out the next pick
  reg mrd_valid_q;
  reg [MSHR_W-1:0] mrd_idx_q;
  reg [LA_W-1:0] mrd_addr_q;
  reg [MSHRS-1:0] mrd_cand;
  reg [MSHRS-1:0] mrd_use;
  reg mrd_any;
  reg mrd_found_hi;
  reg [MSHR_W-1:0] mrd_pick;

  assign mrd_go = mrd_valid_q & mem_mrd_ready;

  always @(*) begin
    mrd_cand = ent_rd_pend_q;
    if (mrd_valid_q) mrd_cand[mrd_idx_q] = 1'b0;
    mrd_use = (|(mrd_cand & ent_demand)) ? (mrd_cand & ent_demand) : mrd_cand;
    mrd_any = |mrd_use;
    mrd_found_hi = 1'b0;
    mrd_pick = {MSHR_W{1'b0}};
    for (e = MSHRS - 1; e >= 0; e = e - 1) begin
      if (mrd_use[e]) mrd_pick = e[MSHR_W-1:0];
    end
    for (e = MSHRS - 1; e >= 0; e = e - 1) begin
      if (mrd_use[e] && (e[MSHR_W-1:0] > mrd_idx_q)) begin
        mrd_pick = e[MSHR_W-1:0];
        mrd_found_hi = 1'b1;
      end
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      mrd_valid_q <= 1'b0;
      mrd_idx_q   <= {MSHR_W{1'b0}};
    end else begin
      mrd_valid_q <= mrd_any;
      if (mrd_any) mrd_idx_q <= mrd_pick;
    end
  end

  always @(posedge clk) begin
    if (mrd_any) mrd_addr_q <= view_addr[mrd_pick*LA_W+:LA_W];
  end

  assign msh_mrd_valid = mrd_valid_q;
  assign msh_mrd_idx = mrd_idx_q;
  assign msh_mrd_addr = mrd_addr_q;
  assign msh_mrd_demand = view_demand[mrd_idx_q];

  wire unused_ok = &{1'b0, mrd_found_hi};

endmodule
