module fl_rx_buf_chk #(
    parameter integer WIDTH = 8
) (
    input logic clk,
    input logic rst_n,
    input logic in_valid,
    input logic in_ready,
    input logic [WIDTH-1:0] in_data,
    input logic out_valid,
    input logic out_ready,
    input logic [WIDTH-1:0] out_data,
    input logic [1:0] count_q
);

  // count
  a_count_range :
  assert property (@(posedge clk) disable iff (!rst_n) count_q <= 2'd2);

  // ready from the count only
  a_ready_full :
  assert property (@(posedge clk) disable iff (!rst_n) in_ready == (count_q != 2'd2));

  // a stored entry is offered until taken and does not change
  a_out_stable :
  assert property (@(posedge clk) disable iff (!rst_n)
      (count_q != 2'd0) && !out_ready |=> out_valid && $stable(out_data));

  // nothing is offered from an empty buffer without an input
  a_empty_idle :
  assert property (@(posedge clk) disable iff (!rst_n)
      (count_q == 2'd0) && !in_valid |-> !out_valid);

endmodule

bind fl_rx_buf fl_rx_buf_chk #(
    .WIDTH(WIDTH)
) u_fl_rx_buf_chk (
    .clk(clk),
    .rst_n(rst_n),
    .in_valid(in_valid),
    .in_ready(in_ready),
    .in_data(in_data),
    .out_valid(out_valid),
    .out_ready(out_ready),
    .out_data(out_data),
    .count_q(count_q)
);
