module fl_reset_sync (
    input  wire clk,
    input  wire rst_n_in,
    output wire rst_n_out
);

`ifdef FL_SYNTH_MACROS
  // The stages are library flip-flops in synthesis and in the equivalence reference, because
  // every asap7 flip-flop stores the complement of its data and a register that drives clears
  // must have a partner of the same polarity in the reference, which an inferred register lacks.
  // The first stage is cleared and the second set, so that the first stage's inverted output
  // feeds the second and the second's inverted output is the reset, with no gate on either wire.
  wire rst_meta_inv;

  DFFASRHQNx1_ASAP7_75t_R u_meta (
      .CLK   (clk),
      .D     (1'b1),
      .RESETN(rst_n_in),
      .SETN  (1'b1),
      .QN    (rst_meta_inv)
  );

  DFFASRHQNx1_ASAP7_75t_R u_sync (
      .CLK   (clk),
      .D     (rst_meta_inv),
      .RESETN(1'b1),
      .SETN  (rst_n_in),
      .QN    (rst_n_out)
  );
`else
  reg rst_meta_q;
  reg rst_sync_q;

  // asserted at once, released after two clock edges
  always @(posedge clk or negedge rst_n_in) begin
    if (!rst_n_in) begin
      rst_meta_q <= 1'b0;
      rst_sync_q <= 1'b0;
    end else begin
      rst_meta_q <= 1'b1;
      rst_sync_q <= rst_meta_q;
    end
  end

  assign rst_n_out = rst_sync_q;
`endif

endmodule
