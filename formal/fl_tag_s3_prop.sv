module fl_tag_s3_prop #(
    parameter integer BUILD = 0
) (
    tag_req_s3,
    tag_row_s3,
    tag_hit_live_s3
);
  `include "fl_params.vh"
  `include "fl_defs.vh"
  `include "fl_tag_req.vh"

  input logic [REQ_W-1:0] tag_req_s3;
  input logic [TROW_BITS-1:0] tag_row_s3;
  input logic [WAYS-1:0] tag_hit_live_s3;

  // reference: compare after the correction
  logic [WAYS-1:0] hit_after_fix;

  for (genvar w = 0; w < WAYS; w++) begin : g_way
    logic [TCODE_W-1:0] code;
    logic [TENT_W-1:0] fixed;
    logic ce;
    logic ue;

    assign code = tag_row_s3[w*TCODE_W+:TCODE_W];

    fl_ecc_dec #(
        .DW(TENT_W),
        .CW(TCHK_W)
    ) u_ref (
        .data(code[TENT_W-1:0]),
        .check(code[TCODE_W-1:TENT_W]),
        .data_out(fixed),
        .err_ce(ce),
        .err_ue(ue)
    );

    assign hit_after_fix[w] = fixed[TENT_W-1] && !ue &&
        (fixed[TAG_W-1:0] == tag_req_s3[R_ADDR+SET_W+:TAG_W]);
  end

  // proved for every row and request
  always_comb begin
    p_hit_as_corrected : assert (tag_hit_live_s3 == hit_after_fix);
  end

endmodule

bind fl_tag_s3 fl_tag_s3_prop #(
    .BUILD(BUILD)
) u_fl_tag_s3_prop (
    .tag_req_s3(tag_req_s3),
    .tag_row_s3(tag_row_s3),
    .tag_hit_live_s3(tag_hit_live_s3)
);
