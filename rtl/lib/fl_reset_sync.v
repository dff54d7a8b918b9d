module fl_reset_sync (
    input wire clk,
    input wire rst_n_in,
    output wire rst_n_out
);

endmodule
