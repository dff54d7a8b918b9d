module fl_tag_arb (
    clk,
    rst_n,
    arb_valid,
    arb_blocked,
    arb_enable,
    arb_grant
);
  parameter integer BUILD = 0;

  `include "fl_params.vh"

  // source order: read, write, fill-side update, maintenance, prefetch probe
  localparam integer SRCS = 5;
  localparam integer SRC_RD = 0;
  localparam integer SRC_WR = 1;
  localparam integer SRC_FUPD = 2;
  localparam integer SRC_MNT = 3;
  localparam integer SRC_PRB = 4;
  localparam integer WAIT_W = 6;
  localparam [WAIT_W-1:0] WAIT_LIMIT = 6'd32;

  input wire clk;
  input wire rst_n;
  input wire [SRCS-1:0] arb_valid;
  input wire [SRCS-1:0] arb_blocked;
  input wire arb_enable;
  output reg [SRCS-1:0] arb_grant;

  reg [WAIT_W-1:0] arb_wait_q[0:SRCS-1];
  reg arb_last_wr_q;
  wire [SRCS-1:0] arb_ready;
  wire [SRCS-1:0] arb_urgent;
  integer src;

  genvar s;
  generate
    for (s = 0; s < SRCS; s = s + 1) begin : g_src
      assign arb_ready[s]  = arb_valid[s] & ~arb_blocked[s] & arb_enable;
      assign arb_urgent[s] = arb_ready[s] & (arb_wait_q[s] >= WAIT_LIMIT);
    end
  endgenerate

  // an urgent source first, then demand round-robin, then by rank
  always @(*) begin
    arb_grant = {SRCS{1'b0}};
    if (|arb_urgent) begin
      for (src = SRCS - 1; src >= 0; src = src - 1) begin
        if (arb_urgent[src]) begin
          arb_grant = {SRCS{1'b0}};
          arb_grant[src] = 1'b1;
        end
      end
    end else if (arb_ready[SRC_RD] && (!arb_ready[SRC_WR] || arb_last_wr_q)) begin
      arb_grant[SRC_RD] = 1'b1;
    end else if (arb_ready[SRC_WR]) begin
      arb_grant[SRC_WR] = 1'b1;
    end else if (arb_ready[SRC_FUPD]) begin
      arb_grant[SRC_FUPD] = 1'b1;
    end else if (arb_ready[SRC_MNT]) begin
      arb_grant[SRC_MNT] = 1'b1;
    end else if (arb_ready[SRC_PRB]) begin
      arb_grant[SRC_PRB] = 1'b1;
    end
  end

  // waiting time per source
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      arb_last_wr_q <= 1'b0;
      for (src = 0; src < SRCS; src = src + 1) begin
        arb_wait_q[src] <= {WAIT_W{1'b0}};
      end
    end else begin
      if (arb_grant[SRC_RD]) begin
        arb_last_wr_q <= 1'b0;
      end else if (arb_grant[SRC_WR]) begin
        arb_last_wr_q <= 1'b1;
      end
      for (src = 0; src < SRCS; src = src + 1) begin
        if (arb_grant[src] || !arb_valid[src]) begin
          arb_wait_q[src] <= {WAIT_W{1'b0}};
        end else if (arb_wait_q[src] != WAIT_LIMIT) begin
          arb_wait_q[src] <= arb_wait_q[src] + 1'b1;
        end
      end
    end
  end

endmodule
