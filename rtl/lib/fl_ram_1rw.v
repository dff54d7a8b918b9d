module fl_ram_1rw #(
    parameter integer DEPTH = 256,
    parameter integer WIDTH = 64
) (
    input wire clk,
    input wire en,
    input wire we,
    input wire [$clog2(DEPTH)-1:0] addr,
    input wire [WIDTH-1:0] wdata,
    output wire [WIDTH-1:0] rdata
);

endmodule
