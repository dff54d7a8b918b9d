module fl_tag_s3 (
    clk,
    rst_n,
    tag_adv,
    tag_valid_s3,
    tag_held_s3,
    tag_req_s3,
    tag_bank_rdata,
    tag_hold_row_q,
    tag_rs_rdata,
    msh_mlk_hit,
    msh_mlk_idx,
    msh_mlk_filling,
    msh_mlk_has_read,
    msh_mlk_tgt_full,
    msh_mlk_busy,
    wbb_blk_hit,
    wbb_blk_idx,
    wbb_blk_full,
    axs_wdb_rd_data,
    axs_wdb_rd_strb,
    tag_payload_s3,
    tag_ce_s3,
    tag_ue_s3,
    tag_hit_s3,
    tag_rs_s3,
    tag_perr_s3,
    tag_mhit_s3,
    tag_midx_s3,
    tag_mblock_s3,
    tag_busy_s3,
    tag_whit_s3,
    tag_widx_s3,
    tag_wentry_full_s3,
    tag_wdata_s3,
    tag_wstrb_s3
);
  parameter integer BUILD = 0;

  `include "fl_params.vh"
  `include "fl_defs.vh"
  `include "fl_tag_req.vh"

  // inputs that must survive a stall
  localparam integer CAP_W = TROW_BITS + RROW_W + 1 + MSHR_W + 3 + WAYS + 1 + WBB_W + 1 + DATA_W +
      STRB_W;

  input wire clk;
  input wire rst_n;
  input wire tag_adv;
  input wire tag_valid_s3;
  input wire tag_held_s3;
  // stage 3 reads the source, set bank and tag of its record
  /* verilator lint_off UNUSEDSIGNAL */
  input wire [REQ_W-1:0] tag_req_s3;
  /* verilator lint_on UNUSEDSIGNAL */
  input wire [2*TROW_BITS-1:0] tag_bank_rdata;
  input wire [TROW_BITS-1:0] tag_hold_row_q;
  input wire [RROW_W-1:0] tag_rs_rdata;

  // lookup answers
  input wire msh_mlk_hit;
  input wire [MSHR_W-1:0] msh_mlk_idx;
  input wire msh_mlk_filling;
  input wire msh_mlk_has_read;
  input wire msh_mlk_tgt_full;
  input wire [WAYS-1:0] msh_mlk_busy;
  input wire wbb_blk_hit;
  input wire [WBB_W-1:0] wbb_blk_idx;
  input wire wbb_blk_full;
  input wire [DATA_W-1:0] axs_wdb_rd_data;
  input wire [STRB_W-1:0] axs_wdb_rd_strb;

  // to stage 4
  output wire [WAYS*TENT_W-1:0] tag_payload_s3;
  output wire [WAYS-1:0] tag_ce_s3;
  output wire [WAYS-1:0] tag_ue_s3;
  output wire [WAYS-1:0] tag_hit_s3;
  output wire [RS_BITS-1:0] tag_rs_s3;
  output wire tag_perr_s3;
  output wire tag_mhit_s3;
  output wire [MSHR_W-1:0] tag_midx_s3;
  output wire tag_mblock_s3;
  output wire [WAYS-1:0] tag_busy_s3;
  output wire tag_whit_s3;
  output wire [WBB_W-1:0] tag_widx_s3;
  output wire tag_wentry_full_s3;
  output wire [DATA_W-1:0] tag_wdata_s3;
  output wire [STRB_W-1:0] tag_wstrb_s3;

  genvar w;

  // capture on stall

  reg tag_cap_valid_q;
  reg [CAP_W-1:0] tag_cap_q;
  wire [CAP_W-1:0] tag_live_s3 = {
    tag_held_s3 ? tag_hold_row_q :
        tag_req_s3[R_SET+1] ? tag_bank_rdata[TROW_BITS+:TROW_BITS] : tag_bank_rdata[0+:TROW_BITS],
    tag_rs_rdata,
    msh_mlk_hit,
    msh_mlk_idx,
    msh_mlk_filling,
    msh_mlk_has_read,
    msh_mlk_tgt_full,
    msh_mlk_busy,
    wbb_blk_hit,
    wbb_blk_idx,
    wbb_blk_full,
    axs_wdb_rd_data,
    axs_wdb_rd_strb
  };
  wire [CAP_W-1:0] tag_in_s3 = tag_cap_valid_q ? tag_cap_q : tag_live_s3;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      tag_cap_valid_q <= 1'b0;
    end else begin
      tag_cap_valid_q <= tag_valid_s3 & ~tag_adv;
    end
  end

  always @(posedge clk) begin
    if (tag_valid_s3 && !tag_adv && !tag_cap_valid_q) begin
      tag_cap_q <= tag_live_s3;
    end
  end

  wire [TROW_BITS-1:0] tag_row_s3;
  wire [RROW_W-1:0] tag_rs_raw_s3;
  wire tag_mfill_s3;
  wire tag_mhas_read_s3;
  wire tag_mfull_s3;

  assign {tag_row_s3, tag_rs_raw_s3, tag_mhit_s3, tag_midx_s3, tag_mfill_s3, tag_mhas_read_s3,
          tag_mfull_s3, tag_busy_s3, tag_whit_s3, tag_widx_s3, tag_wentry_full_s3,
          tag_wdata_s3, tag_wstrb_s3} = tag_in_s3;

  // secded and compare

  wire [TAG_W-1:0] tag_tag_s3 = tag_req_s3[R_ADDR+SET_W+:TAG_W];

  generate
    for (w = 0; w < WAYS; w = w + 1) begin : g_dec
      wire [TCODE_W-1:0] tag_code = tag_row_s3[w*TCODE_W+:TCODE_W];
      wire [ TENT_W-1:0] tag_fixed;

      fl_ecc_dec #(
          .DW(TENT_W),
          .CW(TCHK_W)
      ) u_ecc (
          .data(tag_code[TENT_W-1:0]),
          .check(tag_code[TCODE_W-1:TENT_W]),
          .data_out(tag_fixed),
          .err_ce(tag_ce_s3[w]),
          .err_ue(tag_ue_s3[w])
      );

      assign tag_payload_s3[w*TENT_W+:TENT_W] = tag_fixed;
      assign tag_hit_s3[w] = tag_fixed[TENT_W-1] & ~tag_ue_s3[w] & (tag_fixed[TAG_W-1:0] == tag_tag_s3);
    end
  endgenerate

  // replacement-state parity, reset to distant on error
  assign tag_perr_s3 = ^tag_rs_raw_s3;
  assign tag_rs_s3 = tag_perr_s3 ? {WAYS{RS_WAY_RESET}} : tag_rs_raw_s3[RS_BITS-1:0];

  // stage-3 mshr answers that already rule out a merge
  assign tag_mblock_s3 = tag_mhit_s3 & (tag_mfill_s3 | tag_mfull_s3 |
      ((tag_req_s3[R_SRC+:MSRC_W] == MSRC_WRITE) & tag_mhas_read_s3));

endmodule
