module fl_slice_hash (
    addr,
    slice
);
  parameter integer BUILD = 0;

  `include "fl_params.vh"

  input wire [PA_W-1:0] addr;
  output wire [SLICE_W-1:0] slice;

  localparam integer PAGE_NUM_W = PA_W - PAGE_W;
  localparam integer CHUNKS = (PAGE_NUM_W + SLICE_W - 1) / SLICE_W;
  localparam integer PAD_W = CHUNKS * SLICE_W;

  generate
    if (SLICES == 1) begin : g_one
      assign slice = {SLICE_W{1'b0}};
    end else begin : g_fold
      wire    [  PAD_W-1:0] hash_page;
      reg     [SLICE_W-1:0] hash_fold;
      integer               chunk;

      // page number, zero-padded to whole chunks
      if (PAD_W > PAGE_NUM_W) begin : g_pad
        assign hash_page = {{(PAD_W - PAGE_NUM_W) {1'b0}}, addr[PA_W-1:PAGE_W]};
      end else begin : g_whole
        assign hash_page = addr[PA_W-1:PAGE_W];
      end

      always @(*) begin
        hash_fold = {SLICE_W{1'b0}};
        for (chunk = 0; chunk < CHUNKS; chunk = chunk + 1) begin
          hash_fold = hash_fold ^ hash_page[chunk*SLICE_W+:SLICE_W];
        end
      end

      assign slice = hash_fold;
    end
  endgenerate

endmodule
