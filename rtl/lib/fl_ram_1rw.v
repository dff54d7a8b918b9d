module fl_ram_1rw #(
    parameter integer DEPTH = 256,
    parameter integer WIDTH = 64,
    // read data bits behind each copy of the row-tile select, 0 for one copy per column tile
    /* verilator lint_off UNUSEDPARAM */
    parameter integer SEL_GROUP = 0
    /* verilator lint_on UNUSEDPARAM */
) (
    input  wire                     clk,
    input  wire                     en,
    input  wire                     we,
    input  wire [$clog2(DEPTH)-1:0] addr,
    input  wire [        WIDTH-1:0] wdata,
    output wire [        WIDTH-1:0] rdata
);

`ifdef FL_SYNTH_MACROS
  localparam integer ADDR_W = $clog2(DEPTH);
  localparam integer FLOP_BITS_MAX = 4096;
  localparam integer USE_MACROS = (DEPTH * WIDTH > FLOP_BITS_MAX) ? 1 : 0;
`else
  localparam integer USE_MACROS = 0;
`endif

  generate
    if (USE_MACROS == 0) begin : g_model
      reg  [WIDTH-1:0] ram_mem      [0:(1<<$clog2(DEPTH))-1];
      reg  [WIDTH-1:0] ram_rdata_q;
      wire             ram_in_range;

      // rows past DEPTH read as x; the array is padded so no index passes its end
      if ((1 << $clog2(DEPTH)) == DEPTH) begin : g_full
        assign ram_in_range = 1'b1;
      end else begin : g_part
        localparam integer LAST_ROW = DEPTH - 1;
        assign ram_in_range = (addr <= LAST_ROW[$clog2(DEPTH)-1:0]);
      end

      // a write returns no read data
      always @(posedge clk) begin
        if (en) begin
          if (we) begin
            ram_mem[addr] <= wdata;
            ram_rdata_q   <= {WIDTH{1'bx}};
          end else if (ram_in_range) begin
            ram_rdata_q <= ram_mem[addr];
          end else begin
            ram_rdata_q <= {WIDTH{1'bx}};
          end
        end
      end

      assign rdata = ram_rdata_q;
    end
  endgenerate

`ifdef FL_SYNTH_MACROS
  generate
    if (USE_MACROS != 0) begin : g_macro
      localparam integer MACRO_DEPTH = (DEPTH <= 64) ? 64 : (DEPTH <= 128) ? 128 : 256;
      localparam integer MACRO_WIDTH = (MACRO_DEPTH == 128) ? 64 : 256;
      localparam integer MACRO_AW = $clog2(MACRO_DEPTH);
      localparam integer ROW_TILES = (DEPTH + MACRO_DEPTH - 1) / MACRO_DEPTH;
      localparam integer COL_TILES = (WIDTH + MACRO_WIDTH - 1) / MACRO_WIDTH;
      localparam integer ROW_W = COL_TILES * MACRO_WIDTH;
      localparam integer SEL_W = (ROW_TILES > 1) ? $clog2(ROW_TILES) : 1;
      localparam integer GROUP_BITS = (SEL_GROUP > 0 && SEL_GROUP < MACRO_WIDTH) ? SEL_GROUP : MACRO_WIDTH;
      localparam integer GROUPS = (WIDTH + GROUP_BITS - 1) / GROUP_BITS;

      wire [       MACRO_AW-1:0] tile_addr;
      wire [          SEL_W-1:0] tile_sel;
      wire [          ROW_W-1:0] tile_wdata;
      wire [ROW_TILES*ROW_W-1:0] tile_rdata;

      // address split
      if (ADDR_W > MACRO_AW) begin : g_split
        assign tile_addr = addr[MACRO_AW-1:0];
        assign tile_sel  = addr[ADDR_W-1:MACRO_AW];
      end else if (ADDR_W == MACRO_AW) begin : g_fit
        assign tile_addr = addr;
        assign tile_sel  = {SEL_W{1'b0}};
      end else begin : g_short
        assign tile_addr = {{(MACRO_AW - ADDR_W) {1'b0}}, addr};
        assign tile_sel  = {SEL_W{1'b0}};
      end

      if (ROW_W > WIDTH) begin : g_pad
        assign tile_wdata = {{(ROW_W - WIDTH) {1'b0}}, wdata};
      end else begin : g_full
        assign tile_wdata = wdata;
      end

      // tiles
      genvar row;
      genvar col;
      for (row = 0; row < ROW_TILES; row = row + 1) begin : g_row
        wire tile_ce = en & (tile_sel == row);
        for (col = 0; col < COL_TILES; col = col + 1) begin : g_col
          if (MACRO_DEPTH == 64) begin : g_64x256
            fakeram7_64x256 u_ram (
                .clk    (clk),
                .ce_in  (tile_ce),
                .we_in  (we),
                .addr_in(tile_addr),
                .wd_in  (tile_wdata[col*MACRO_WIDTH+:MACRO_WIDTH]),
                .rd_out (tile_rdata[row*ROW_W+col*MACRO_WIDTH+:MACRO_WIDTH])
            );
          end else if (MACRO_DEPTH == 128) begin : g_128x64
            fakeram7_128x64 u_ram (
                .clk    (clk),
                .ce_in  (tile_ce),
                .we_in  (we),
                .addr_in(tile_addr),
                .wd_in  (tile_wdata[col*MACRO_WIDTH+:MACRO_WIDTH]),
                .rd_out (tile_rdata[row*ROW_W+col*MACRO_WIDTH+:MACRO_WIDTH])
            );
          end else begin : g_256x256
            fakeram7_256x256 u_ram (
                .clk    (clk),
                .ce_in  (tile_ce),
                .we_in  (we),
                .addr_in(tile_addr),
                .wd_in  (tile_wdata[col*MACRO_WIDTH+:MACRO_WIDTH]),
                .rd_out (tile_rdata[row*ROW_W+col*MACRO_WIDTH+:MACRO_WIDTH])
            );
          end
        end
      end

      // read select per column tile
      if (ROW_TILES == 1) begin : g_one_row
        assign rdata = tile_rdata[WIDTH-1:0];
      end else begin : g_rows
        // each column tile, or each SEL_GROUP bits of it, keeps its own copy of the select, kept
        // apart in synthesis, because one register fanned out to the whole row took about 420 ps of
        // buffering in the large tag bank; the copies follow every access, so that read data after
        // a write come from the written tile and stay unknown, as in the flop model
        genvar group;
        for (group = 0; group < GROUPS; group = group + 1) begin : g_sel
          localparam integer COL_LOW = group * GROUP_BITS;
          localparam integer COL_BITS = (WIDTH - COL_LOW < GROUP_BITS) ? WIDTH - COL_LOW : GROUP_BITS;

          (* keep = "true" *) reg [SEL_W-1:0] tile_sel_q;
          reg     [COL_BITS-1:0] tile_rdata_mux;
          integer                tile;

          always @(posedge clk) begin
            if (en) begin
              tile_sel_q <= tile_sel;
            end
          end

          always @(*) begin
            tile_rdata_mux = tile_rdata[COL_LOW+:COL_BITS];
            for (tile = 1; tile < ROW_TILES; tile = tile + 1) begin
              if (tile_sel_q == tile) begin
                tile_rdata_mux = tile_rdata[tile*ROW_W+COL_LOW+:COL_BITS];
              end
            end
          end

          assign rdata[COL_LOW+:COL_BITS] = tile_rdata_mux;
        end
      end
    end
  endgenerate
`endif

endmodule
