module fl_ecc_fix #(
    parameter integer DW = 64,
    parameter integer CW = 8
) (
    input  wire [DW-1:0] data,
    input  wire [CW-1:0] syndrome,
    output wire [DW-1:0] data_out,
    output wire          err_ce,
    output wire          err_ue
);

  // the correcting half of fl_ecc_dec, for a syndrome formed and registered a cycle earlier;
  // same column order as fl_ecc_enc
  function [DW*CW-1:0] fix_columns;
    input integer columns;
    integer weight;
    integer value;
    integer bit_index;
    integer ones;
    integer count;
    begin
      fix_columns = {DW * CW{1'b0}};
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
            fix_columns[count*CW+:CW] = value[CW-1:0];
            count = count + 1;
          end
        end
      end
    end
  endfunction

  localparam [DW*CW-1:0] MATRIX = fix_columns(DW);

  wire [DW-1:0] ecc_flip;
  wire          ecc_check_bit;

  // single data bit
  genvar column;
  generate
    for (column = 0; column < DW; column = column + 1) begin : g_flip
      assign ecc_flip[column] = (syndrome == MATRIX[column*CW+:CW]);
    end
  endgenerate

  // single check bit
  assign ecc_check_bit = (syndrome != {CW{1'b0}}) && ((syndrome & (syndrome - 1'b1)) == {CW{1'b0}});

  assign data_out = data ^ ecc_flip;
  assign err_ce = (|ecc_flip) | ecc_check_bit;
  assign err_ue = (syndrome != {CW{1'b0}}) & ~err_ce;

endmodule
