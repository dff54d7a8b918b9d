module fl_ram_1r1w #(
    parameter integer DEPTH = 128,
    parameter integer WIDTH = 64,
    parameter integer MASK_W = 0
) (
    input  wire                     clk,
    input  wire                     wen,
    input  wire [$clog2(DEPTH)-1:0] waddr,
    input  wire [ WIDTH+MASK_W-1:0] wdata,
    input  wire                     ren,
    input  wire [$clog2(DEPTH)-1:0] raddr,
    output wire [        WIDTH-1:0] rdata
);

`ifdef FL_SYNTH_MACROS
  localparam integer ADDR_W = $clog2(DEPTH);
  localparam integer FLOP_BITS_MAX = 4096;
  localparam integer USE_MACROS = (DEPTH * WIDTH > FLOP_BITS_MAX) ? 1 : 0;
`else
  localparam integer USE_MACROS = 0;
`endif

  // with MASK_W groups the write mask rides above the row in wdata, one enable per group of
  // WIDTH / MASK_W bits, so that instances without a mask keep their port list
  localparam integer GROUPS = (MASK_W > 0) ? MASK_W : 1;
  localparam integer GROUP_W = WIDTH / GROUPS;

  wire [GROUPS-1:0] wgroup;

  generate
    if (MASK_W > 0) begin : g_mask
      assign wgroup = wdata[WIDTH+:GROUPS];
    end else begin : g_whole
      assign wgroup = {GROUPS{1'b1}};
    end
  endgenerate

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
        assign ram_in_range = (raddr <= LAST_ROW[$clog2(DEPTH)-1:0]);
      end

      integer group;

      always @(posedge clk) begin
        if (wen) begin
          for (group = 0; group < GROUPS; group = group + 1) begin
            if (wgroup[group]) begin
              ram_mem[waddr][group*GROUP_W+:GROUP_W] <= wdata[group*GROUP_W+:GROUP_W];
            end
          end
        end
      end

      // a read of the row being written returns no data
      always @(posedge clk) begin
        if (ren) begin
          if ((wen && (waddr == raddr)) || !ram_in_range) begin
            ram_rdata_q <= {WIDTH{1'bx}};
          end else begin
            ram_rdata_q <= ram_mem[raddr];
          end
        end
      end

      assign rdata = ram_rdata_q;
    end
  endgenerate

`ifdef FL_SYNTH_MACROS
  generate
    if (USE_MACROS != 0) begin : g_macro
      localparam integer MACRO_DEPTH = (DEPTH <= 32) ? 32 : (DEPTH <= 64) ? 64 : 128;
      localparam integer MACRO_WIDTH = (MACRO_DEPTH == 32) ? 46 : 64;
      localparam integer MACRO_AW = $clog2(MACRO_DEPTH);
      localparam integer ROW_TILES = (DEPTH + MACRO_DEPTH - 1) / MACRO_DEPTH;
      localparam integer COL_TILES = (WIDTH + MACRO_WIDTH - 1) / MACRO_WIDTH;
      localparam integer ROW_W = COL_TILES * MACRO_WIDTH;
      localparam integer SEL_W = (ROW_TILES > 1) ? $clog2(ROW_TILES) : 1;

      wire [       MACRO_AW-1:0] tile_waddr;
      wire [       MACRO_AW-1:0] tile_raddr;
      wire [          SEL_W-1:0] tile_wsel;
      wire [          SEL_W-1:0] tile_rsel;
      wire [          ROW_W-1:0] tile_wdata;
      wire [          ROW_W-1:0] tile_wmask;
      wire [ROW_TILES*ROW_W-1:0] tile_rdata;
      reg  [          SEL_W-1:0] tile_rsel_q;

      // address split
      if (ADDR_W > MACRO_AW) begin : g_split
        assign tile_waddr = waddr[MACRO_AW-1:0];
        assign tile_raddr = raddr[MACRO_AW-1:0];
        assign tile_wsel  = waddr[ADDR_W-1:MACRO_AW];
        assign tile_rsel  = raddr[ADDR_W-1:MACRO_AW];
      end else if (ADDR_W == MACRO_AW) begin : g_fit
        assign tile_waddr = waddr;
        assign tile_raddr = raddr;
        assign tile_wsel  = {SEL_W{1'b0}};
        assign tile_rsel  = {SEL_W{1'b0}};
      end else begin : g_short
        assign tile_waddr = {{(MACRO_AW - ADDR_W) {1'b0}}, waddr};
        assign tile_raddr = {{(MACRO_AW - ADDR_W) {1'b0}}, raddr};
        assign tile_wsel  = {SEL_W{1'b0}};
        assign tile_rsel  = {SEL_W{1'b0}};
      end

      if (ROW_W > WIDTH) begin : g_pad
        assign tile_wdata = {{(ROW_W - WIDTH) {1'b0}}, wdata[WIDTH-1:0]};
      end else begin : g_full
        assign tile_wdata = wdata[WIDTH-1:0];
      end

      // bit mask of the macros, padding columns written with the row
      genvar bit_idx;
      for (bit_idx = 0; bit_idx < ROW_W; bit_idx = bit_idx + 1) begin : g_wmask
        if (bit_idx < GROUPS * GROUP_W) begin : g_used
          assign tile_wmask[bit_idx] = wgroup[bit_idx/GROUP_W];
        end else begin : g_spare
          assign tile_wmask[bit_idx] = 1'b1;
        end
      end

      // tiles
      genvar row;
      genvar col;
      for (row = 0; row < ROW_TILES; row = row + 1) begin : g_row
        wire tile_wen = wen & (tile_wsel == row);
        wire tile_ren = ren & (tile_rsel == row);
        for (col = 0; col < COL_TILES; col = col + 1) begin : g_col
          if (MACRO_DEPTH == 32) begin : g_32x46
            fakeregfile_32x46 u_ram (
                .wclk     (clk),
                .wen_in   (tile_wen),
                .waddr_in (tile_waddr),
                .wdata_in (tile_wdata[col*MACRO_WIDTH+:MACRO_WIDTH]),
                .wmask_in (tile_wmask[col*MACRO_WIDTH+:MACRO_WIDTH]),
                .rclk     (clk),
                .ren_in   (tile_ren),
                .raddr_in (tile_raddr),
                .rdata_out(tile_rdata[row*ROW_W+col*MACRO_WIDTH+:MACRO_WIDTH])
            );
          end else if (MACRO_DEPTH == 64) begin : g_64x64
            fakeregfile_64x64 u_ram (
                .wclk     (clk),
                .wen_in   (tile_wen),
                .waddr_in (tile_waddr),
                .wdata_in (tile_wdata[col*MACRO_WIDTH+:MACRO_WIDTH]),
                .wmask_in (tile_wmask[col*MACRO_WIDTH+:MACRO_WIDTH]),
                .rclk     (clk),
                .ren_in   (tile_ren),
                .raddr_in (tile_raddr),
                .rdata_out(tile_rdata[row*ROW_W+col*MACRO_WIDTH+:MACRO_WIDTH])
            );
          end else begin : g_128x64
            fakeregfile_128x64 u_ram (
                .wclk     (clk),
                .wen_in   (tile_wen),
                .waddr_in (tile_waddr),
                .wdata_in (tile_wdata[col*MACRO_WIDTH+:MACRO_WIDTH]),
                .wmask_in (tile_wmask[col*MACRO_WIDTH+:MACRO_WIDTH]),
                .rclk     (clk),
                .ren_in   (tile_ren),
                .raddr_in (tile_raddr),
                .rdata_out(tile_rdata[row*ROW_W+col*MACRO_WIDTH+:MACRO_WIDTH])
            );
          end
        end
      end

      // output select follows the last read
      always @(posedge clk) begin
        if (ren) begin
          tile_rsel_q <= tile_rsel;
        end
      end

      reg     [WIDTH-1:0] tile_rdata_mux;
      integer             tile;

      always @(*) begin
        tile_rdata_mux = tile_rdata[WIDTH-1:0];
        for (tile = 1; tile < ROW_TILES; tile = tile + 1) begin
          if (tile_rsel_q == tile) begin
            tile_rdata_mux = tile_rdata[tile*ROW_W+:WIDTH];
          end
        end
      end

      assign rdata = tile_rdata_mux;
    end
  endgenerate
`endif

endmodule
