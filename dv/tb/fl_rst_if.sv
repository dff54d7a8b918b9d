interface fl_rst_if (
    input logic clk
);
  logic rst_n;

  // A falling edge at time 1 lets the asynchronous resets act before the first
  // clock, also when the design starts from random two-state values.
  initial begin
    rst_n = 1'b1;
    #1 rst_n = 1'b0;
  end
endinterface
