module fl_tag_arb_prop #(
    parameter integer BUILD = 0
) (
    clk,
    rst_n,
    arb_valid,
    arb_blocked,
    arb_enable,
    arb_grant,
    read_age
);
  localparam integer SRCS = 5;
  localparam integer SRC_RD = 0;
  localparam integer SRC_PRB = 4;

  // ready cycles a read may wait, and the bound against prefetch probes alone
  localparam integer READ_BOUND = 32;
  localparam integer PROBE_BOUND = 1;

  input logic clk;
  input logic rst_n;
  input logic [SRCS-1:0] arb_valid;
  input logic [SRCS-1:0] arb_blocked;
  input logic arb_enable;
  input logic [SRCS-1:0] arb_grant;
  input logic [5:0] read_age;

`ifdef FORMAL
  // reset in the first cycle only
  logic init_q = 1'b1;
  always_ff @(posedge clk) init_q <= 1'b0;
  m_reset :
  assume property (@(posedge clk) disable iff (1'b0) rst_n == !init_q);
`ifdef FL_PROBE_ONLY
  // only prefetch probes compete with the read
  m_probe_only :
  assume property (@(posedge clk) arb_valid[SRCS-2:1] == '0);
`endif
`endif

  wire read_ready = arb_valid[SRC_RD] && !arb_blocked[SRC_RD] && arb_enable;

  // ready cycles of the waiting read without a grant
  logic [6:0] read_wait_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) read_wait_q <= '0;
    else if (!arb_valid[SRC_RD] || arb_grant[SRC_RD]) read_wait_q <= '0;
    else if (read_ready) read_wait_q <= read_wait_q + 7'd1;
  end

  // one-expression forms, proved
  p_grant_onehot :
  assert property (@(posedge clk) disable iff (!rst_n) (arb_grant & (arb_grant - 1'b1)) == '0);
  p_grant_ready :
  assert property (@(posedge clk) disable iff (!rst_n) (arb_grant & ~(arb_valid & ~arb_blocked)) == '0);
  p_read_bound :
  assert property (@(posedge clk) disable iff (!rst_n) read_wait_q <= READ_BOUND);
  p_read_granted :
  assert property (@(posedge clk) disable iff (!rst_n) !(read_ready && read_wait_q == READ_BOUND) || arb_grant[SRC_RD]);
  // the arbiter's own age of the read bounds the count above, so the proof is inductive
  p_read_age :
  assert property (@(posedge clk) disable iff (!rst_n) read_age <= READ_BOUND && read_wait_q <= read_age);
`ifdef FL_PROBE_ONLY
  p_read_probe_bound :
  assert property (@(posedge clk) disable iff (!rst_n) read_wait_q <= PROBE_BOUND);
`endif

`ifndef FORMAL
  // concurrent forms for simulation
  s_read_bound :
  assert property (@(posedge clk) disable iff (!rst_n)
      read_ready && read_wait_q == READ_BOUND |-> arb_grant[SRC_RD]);
  s_read_probe :
  assert property (@(posedge clk) disable iff (!rst_n)
      read_ready && arb_valid[SRCS-2:1] == '0 && !arb_grant[SRC_RD] |-> arb_grant[SRC_PRB]
      ##1 (!read_ready || arb_valid[SRCS-2:1] != '0 || arb_grant[SRC_RD]));
`endif

endmodule

bind fl_tag_arb fl_tag_arb_prop #(
    .BUILD(BUILD)
) u_fl_tag_arb_prop (
    .clk(clk),
    .rst_n(rst_n),
    .arb_valid(arb_valid),
    .arb_blocked(arb_blocked),
    .arb_enable(arb_enable),
    .arb_grant(arb_grant),
    .read_age(arb_wait_q[0])
);
