module fl_slice_hash (
    addr,
    slice
);
  parameter integer BUILD = 0;

  `include "fl_params.vh"

  input wire [PA_W-1:0] addr;
  output wire [SLICE_W-1:0] slice;


endmodule
