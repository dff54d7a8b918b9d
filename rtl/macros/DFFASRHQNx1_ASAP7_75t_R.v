module DFFASRHQNx1_ASAP7_75t_R (
    input  wire CLK,
    input  wire D,
    input  wire RESETN,
    input  wire SETN,
    output wire QN
);

  reg cell_qn_q;

  // the set pin wins where both are low, as in the library
  always @(posedge CLK or negedge RESETN or negedge SETN) begin
    if (!SETN) begin
      cell_qn_q <= 1'b0;
    end else if (!RESETN) begin
      cell_qn_q <= 1'b1;
    end else begin
      cell_qn_q <= ~D;
    end
  end

  assign QN = cell_qn_q;

endmodule
