module fl_ram_1r1w #(
    parameter integer DEPTH = 128,
    parameter integer WIDTH = 64
) (
    input wire clk,
    input wire wen,
    input wire [$clog2(DEPTH)-1:0] waddr,
    input wire [WIDTH-1:0] wdata,
    input wire ren,
    input wire [$clog2(DEPTH)-1:0] raddr,
    output wire [WIDTH-1:0] rdata
);

endmodule
