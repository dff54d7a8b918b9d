interface fl_rst_if (
    input logic clk
);
  logic rst_n;

  // an edge at time 0 so that asynchronous resets act before the first clock
  initial #1 rst_n = 1'b0;
endinterface
