module fl_ecc_enc #(
    parameter integer DW = 64,
    parameter integer CW = 8
) (
    input  wire [DW-1:0] data,
    input  wire          poison,
    output wire [CW-1:0] check
);

  // hsiao secded: data column j is the j-th odd-weight (3 and up) code of CW bits,
  // taken by weight and then by value; check bit i has the unit column i
  function [DW*CW-1:0] enc_columns;
    input integer columns;
    integer weight;
    integer value;
    integer bit_index;
    integer ones;
    integer count;
    begin
      enc_columns = {DW * CW{1'b0}};
      count = 0;
      for (weight = 3; weight <= CW; weight = weight + 2) begin
        for (value = 0; value < (1 << CW); value = value + 1) begin
          ones = 0;
          for (bit_index = 0; bit_index < CW; bit_index = bit_index + 1) begin
            if (value[bit_index]) begin
              ones = ones + 1;
            end
          end
          if (ones == weight && count < columns) begin
            enc_columns[count*CW+:CW] = value[CW-1:0];
            count = count + 1;
          end
        end
      end
    end
  endfunction

  localparam [DW*CW-1:0] MATRIX = enc_columns(DW);

  // even weight of at least four, so it never reads as a single-bit error
  localparam [CW-1:0] POISON = (CW % 2 == 0) ? {CW{1'b1}} : {{(CW - 1) {1'b1}}, 1'b0};

  reg     [CW-1:0] ecc_check;
  integer          column;

  always @(*) begin
    ecc_check = {CW{1'b0}};
    for (column = 0; column < DW; column = column + 1) begin
      if (data[column]) begin
        ecc_check = ecc_check ^ MATRIX[column*CW+:CW];
      end
    end
  end

  assign check = poison ? (ecc_check ^ POISON) : ecc_check;

endmodule
