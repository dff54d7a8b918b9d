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

  // a log-depth or of the bits below each position stands in for a carry chain; both
  // candidates are found at once and the choice between them comes last
  function automatic [N-1:0] lower_any;
    input [N-1:0] bits;
    integer span;
    begin
      lower_any = bits << 1;
      for (span = 1; span < N; span = span * 2) begin
        lower_any = lower_any | (lower_any << span);
      end
    end
  endfunction

  wire [N-1:0] below_above = lower_any(req_above);
  wire [N-1:0] below_all = lower_any(req);
  wire any_above = |req_above;
  wire [N-1:0] grant_above = req_above & ~below_above;
  wire [N-1:0] grant_all = req & ~below_all;

  assign grant = any_above ? grant_above : grant_all;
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
      above_q <= any_above ? below_above : below_all;
    end
  end

endmodule
