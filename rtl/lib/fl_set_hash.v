module fl_set_hash (
    line_addr,
    set
);
  parameter integer BUILD = 0;

  `include "fl_params.vh"

  input wire [LA_W-1:0] line_addr;
  output wire [SET_W-1:0] set;

  localparam integer HIGH_W = LA_W - SET_W;
  localparam integer CHUNKS = (HIGH_W + SET_W - 1) / SET_W;
  localparam integer PAD_W = CHUNKS * SET_W;

  wire    [PAD_W-1:0] hash_high;
  reg     [SET_W-1:0] hash_fold;
  integer             chunk;

  // tag bits, zero-padded to whole chunks
  generate
    if (PAD_W > HIGH_W) begin : g_pad
      assign hash_high = {{(PAD_W - HIGH_W) {1'b0}}, line_addr[LA_W-1:SET_W]};
    end else begin : g_whole
      assign hash_high = line_addr[LA_W-1:SET_W];
    end
  endgenerate

  always @(*) begin
    hash_fold = {SET_W{1'b0}};
    for (chunk = 0; chunk < CHUNKS; chunk = chunk + 1) begin
      hash_fold = hash_fold ^ hash_high[chunk*SET_W+:SET_W];
    end
  end

  assign set = line_addr[SET_W-1:0] ^ hash_fold;

endmodule
