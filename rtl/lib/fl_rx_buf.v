module fl_rx_buf #(
    parameter integer WIDTH = 8
) (
    clk,
    rst_n,
    in_valid,
    in_ready,
    in_data,
    out_valid,
    out_ready,
    out_data
);
  input wire clk;
  input wire rst_n;
  input wire in_valid;
  output wire in_ready;
  input wire [WIDTH-1:0] in_data;
  output wire out_valid;
  input wire out_ready;
  output wire [WIDTH-1:0] out_data;

  reg [WIDTH-1:0] slot_q[0:1];
  reg head_q;
  reg tail_q;
  reg [1:0] count_q;

  wire empty = (count_q == 2'd0);

  // An empty buffer passes its input straight through, so it adds no cycle, and its ready
  // comes from the count alone.
  assign in_ready = (count_q != 2'd2);
  assign out_valid = ~empty | in_valid;
  assign out_data = empty ? in_data : slot_q[head_q];

  wire take = in_valid & in_ready;
  wire push = take & ~(empty & out_ready);
  wire pop = out_ready & ~empty;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      head_q  <= 1'b0;
      tail_q  <= 1'b0;
      count_q <= 2'd0;
    end else begin
      if (push) tail_q <= ~tail_q;
      if (pop) head_q <= ~head_q;
      if (push & ~pop) count_q <= count_q + 2'd1;
      else if (~push & pop) count_q <= count_q - 2'd1;
    end
  end

  always @(posedge clk) begin
    if (push) slot_q[tail_q] <= in_data;
  end

endmodule
