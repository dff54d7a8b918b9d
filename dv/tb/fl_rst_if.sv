interface fl_rst_if (
    input logic clk
);
  logic rst_n = 1'b0;
endinterface
