module fl_msh_pick (
    pick_req,
    pick_hot,
    pick_idx,
    pick_any
);
  parameter integer WIDTH = 96;
  parameter integer IDX_W = 7;
  parameter integer HIGHEST = 0;

  localparam integer LEVELS = (WIDTH > 1) ? $clog2(WIDTH) : 1;

  input wire [WIDTH-1:0] pick_req;
  output wire [WIDTH-1:0] pick_hot;
  output reg [IDX_W-1:0] pick_idx;
  output wire pick_any;

  // the highest request is the lowest one of the reversed vector
  wire [WIDTH-1:0] order_req;
  wire [WIDTH-1:0] order_hot;

  genvar level;
  genvar bit_idx;
  generate
    for (bit_idx = 0; bit_idx < WIDTH; bit_idx = bit_idx + 1) begin : g_order
      if (HIGHEST != 0) begin : g_reverse
        assign order_req[bit_idx] = pick_req[WIDTH-1-bit_idx];
        assign pick_hot[bit_idx]  = order_hot[WIDTH-1-bit_idx];
      end else begin : g_keep
        assign order_req[bit_idx] = pick_req[bit_idx];
        assign pick_hot[bit_idx]  = order_hot[bit_idx];
      end
    end
  endgenerate

  // lowest request: a request wins when no lower one is set; the lower ones are gathered in a
  // prefix tree of LEVELS steps instead of a chain
  wire [(LEVELS+1)*WIDTH-1:0] lower;

  assign lower[WIDTH-1:0] = {order_req[WIDTH-2:0], 1'b0};

  generate
    for (level = 0; level < LEVELS; level = level + 1) begin : g_level
      for (bit_idx = 0; bit_idx < WIDTH; bit_idx = bit_idx + 1) begin : g_bit
        if (bit_idx >= (1 << level)) begin : g_join
          assign lower[(level+1)*WIDTH+bit_idx] = lower[level*WIDTH+bit_idx] |
              lower[level*WIDTH+bit_idx-(1<<level)];
        end else begin : g_keep
          assign lower[(level+1)*WIDTH+bit_idx] = lower[level*WIDTH+bit_idx];
        end
      end
    end
  endgenerate

  assign order_hot = order_req & ~lower[LEVELS*WIDTH+:WIDTH];
  assign pick_any = |pick_req;

  // index of the winner
  integer entry;

  always @(*) begin
    pick_idx = {IDX_W{1'b0}};
    for (entry = 0; entry < WIDTH; entry = entry + 1) begin
      pick_idx = pick_idx | ({IDX_W{pick_hot[entry]}} & entry[IDX_W-1:0]);
    end
  end

endmodule
