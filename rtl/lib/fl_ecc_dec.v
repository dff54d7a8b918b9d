module fl_ecc_dec #(
    parameter integer DW = 64,
    parameter integer CW = 8
) (
    input wire [DW-1:0] data,
    input wire [CW-1:0] check,
    output wire [DW-1:0] data_out,
    output wire err_ce,
    output wire err_ue
);

endmodule
