module fl_set_hash (
    line_addr,
    set
);
  parameter integer BUILD = 0;

  `include "fl_params.vh"

  input wire [LA_W-1:0] line_addr;
  output wire [SET_W-1:0] set;


endmodule
