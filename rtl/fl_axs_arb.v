module fl_axs_arb (
    clk,
    rst_n,
    req,
    advance,
    grant,
    grant_idx,
    any
);
  parameter integer N = 8;
  localparam integer IDX_W = (N > 1) ? $clog2(N) : 1;

  input wire clk;
  input wire rst_n;
  input wire [N-1:0] req;
  input wire advance;
  output wire [N-1:0] grant;
  output reg [IDX_W-1:0] grant_idx;
  output wire any;

  // requests above the last grant go first
  reg  [N-1:0] above_q;
  wire [N-1:0] req_above = req & above_q;
  wire [N-1:0] pick_from = (|req_above) ? req_above : req;

  assign grant = pick_from & (~pick_from + {{(N - 1) {1'b0}}, 1'b1});
  assign any   = |req;

  integer i;
  always @(*) begin
    grant_idx = {IDX_W{1'b0}};
    for (i = 0; i < N; i = i + 1) begin
      if (grant[i]) begin
        grant_idx = grant_idx | i[IDX_W-1:0];
      end
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      above_q <= {N{1'b0}};
    end else if (advance && any) begin
      above_q <= ~(grant | (grant -{{(N - 1) {1'b0}}, 1'b1}));
    end
  end

endmodule
