module fl_axs_turn_arb (
    clk,
    rst_n,
    req_turn,
    req_all,
    advance,
    turn_any,
    grant,
    grant_idx,
    any
);
  parameter integer N = 8;
  localparam integer IDX_W = (N > 1) ? $clog2(N) : 1;

  input wire clk;
  input wire rst_n;
  input wire [N-1:0] req_turn;
  input wire [N-1:0] req_all;
  input wire advance;
  output wire turn_any;
  output wire [N-1:0] grant;
  output reg [IDX_W-1:0] grant_idx;
  output wire any;

  // round-robin among req_turn when any of it is set, else among req_all, with one pointer;
  // both sets are arbitrated at once and the choice between them comes last
  reg [N-1:0] above_q;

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

  // requests above the last grant go first
  wire [N-1:0] turn_above = req_turn & above_q;
  wire [N-1:0] all_above = req_all & above_q;
  wire [N-1:0] below_turn_above = lower_any(turn_above);
  wire [N-1:0] below_turn = lower_any(req_turn);
  wire [N-1:0] below_all_above = lower_any(all_above);
  wire [N-1:0] below_all = lower_any(req_all);
  wire turn_any_above = |turn_above;
  wire all_any_above = |all_above;

  wire [N-1:0] grant_turn = turn_any_above ? (turn_above & ~below_turn_above) : (req_turn & ~below_turn);
  wire [N-1:0] grant_all = all_any_above ? (all_above & ~below_all_above) : (req_all & ~below_all);
  wire [N-1:0] next_turn = turn_any_above ? below_turn_above : below_turn;
  wire [N-1:0] next_all = all_any_above ? below_all_above : below_all;

  assign turn_any = |req_turn;
  assign grant = turn_any ? grant_turn : grant_all;
  assign any = turn_any | (|req_all);

  // both grants are encoded before the choice, for the same reason
  reg [IDX_W-1:0] turn_idx;
  reg [IDX_W-1:0] all_idx;
  integer i;
  always @(*) begin
    turn_idx = {IDX_W{1'b0}};
    all_idx  = {IDX_W{1'b0}};
    for (i = 0; i < N; i = i + 1) begin
      if (grant_turn[i]) turn_idx = turn_idx | i[IDX_W-1:0];
      if (grant_all[i]) all_idx = all_idx | i[IDX_W-1:0];
    end
    grant_idx = turn_any ? turn_idx : all_idx;
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      above_q <= {N{1'b0}};
    end else if (advance && any) begin
      above_q <= turn_any ? next_turn : next_all;
    end
  end

endmodule
