module fl_ecc_enc #(
    parameter integer DW = 64,
    parameter integer CW = 8
) (
    input wire [DW-1:0] data,
    input wire poison,
    output wire [CW-1:0] check
);

endmodule
