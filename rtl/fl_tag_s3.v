module fl_tag_s3 (
    clk,
    rst_n,
    tag_adv,
    tag_valid_s3,
    tag_req_s3,
    tag_fresh_s2,
    tag_bank_s2,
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

  // stage-3 results that must survive a stall
  localparam integer CAP_W = WAYS * TENT_W + 3 * WAYS + RS_BITS + 1 + 1 + MSHR_W + 1 + WAYS + 1 +
      WBB_W + 1 + DATA_W + STRB_W;

  // the tag difference padded to a power of two for the one-bit test
  localparam integer DIFF_W = 1 << $clog2(TAG_W);

  input wire clk;
  input wire rst_n;
  input wire tag_adv;
  input wire tag_valid_s3;
  // stage 3 reads the source, set bank and tag of its record
  /* verilator lint_off UNUSEDSIGNAL */
  input wire [REQ_W-1:0] tag_req_s3;
  input wire tag_fresh_s2;
  input wire tag_bank_s2;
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
  genvar n;

  // Bank row of this request. Every 16 bits of the row take the held, bank 1 and bank 0
  // selects from a register copy of their own, loaded as the held flag and the set are, because
  // one select fanned out to the whole row sits in front of the decode and compare.
  localparam integer PICK_BITS = 16;
  localparam integer PICKS = (TROW_BITS + PICK_BITS - 1) / PICK_BITS;
  wire [TROW_BITS-1:0] tag_row_s3;

  generate
    for (n = 0; n < PICKS; n = n + 1) begin : g_pick
      localparam integer PICK_LOW = n * PICK_BITS;
      localparam integer PICK_W = (TROW_BITS - PICK_LOW < PICK_BITS) ? TROW_BITS - PICK_LOW : PICK_BITS;

      (* keep = "true" *) reg [2:0] tag_pick_q;

      always @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          tag_pick_q <= 3'b001;
        end else if (tag_adv) begin
          tag_pick_q <= {~tag_fresh_s2, tag_fresh_s2 & tag_bank_s2, tag_fresh_s2 & ~tag_bank_s2};
        end
      end

      assign tag_row_s3[PICK_LOW+:PICK_W] = ({PICK_W{tag_pick_q[2]}} & tag_hold_row_q[PICK_LOW+:PICK_W]) |
          ({PICK_W{tag_pick_q[1]}} & tag_bank_rdata[TROW_BITS+PICK_LOW+:PICK_W]) |
          ({PICK_W{tag_pick_q[0]}} & tag_bank_rdata[PICK_LOW+:PICK_W]);
    end
  endgenerate

  // secded and compare

  wire [WAYS*TENT_W-1:0] tag_payload_live_s3;
  wire [WAYS-1:0] tag_ce_live_s3;
  wire [WAYS-1:0] tag_ue_live_s3;
  wire [WAYS-1:0] tag_hit_live_s3;
  wire [TAG_W-1:0] tag_tag_s3 = tag_req_s3[R_ADDR+SET_W+:TAG_W];
  wire [TAG_W*TCHK_W-1:0] tag_columns;

  generate
    // check bits of each tag bit alone, which fold to constants
    for (n = 0; n < TAG_W; n = n + 1) begin : g_column
      fl_ecc_enc #(
          .DW(TENT_W),
          .CW(TCHK_W)
      ) u_column (
          .data  ({{(TENT_W - 1) {1'b0}}, 1'b1} << n),
          .poison(1'b0),
          .check (tag_columns[n*TCHK_W+:TCHK_W])
      );
    end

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
          .err_ce(tag_ce_live_s3[w]),
          .err_ue(tag_ue_live_s3[w])
      );

      assign tag_payload_live_s3[w*TENT_W+:TENT_W] = tag_fixed;

      // The compare does not wait for the correction. The corrected tag matches when the stored tag
      // matches and the syndrome names no tag bit, or when the stored tag differs in exactly one bit
      // and the syndrome names that bit, which is when it equals the check bits of the difference.
      wire [ TAG_W-1:0] tag_diff = tag_code[TAG_W-1:0] ^ tag_tag_s3;
      wire [TCHK_W-1:0] tag_recheck;
      wire [TCHK_W-1:0] tag_diff_check;

      fl_ecc_enc #(
          .DW(TENT_W),
          .CW(TCHK_W)
      ) u_recheck (
          .data  (tag_code[TENT_W-1:0]),
          .poison(1'b0),
          .check (tag_recheck)
      );

      fl_ecc_enc #(
          .DW(TENT_W),
          .CW(TCHK_W)
      ) u_diff_check (
          .data  ({{(TENT_W - TAG_W) {1'b0}}, tag_diff}),
          .poison(1'b0),
          .check (tag_diff_check)
      );

      wire [TCHK_W-1:0] tag_syndrome = tag_recheck ^ tag_code[TCODE_W-1:TENT_W];
      wire tag_fixed_valid = tag_fixed[TENT_W-1];

      // syndrome of a single tag bit
      wire [TAG_W-1:0] tag_names;
      for (n = 0; n < TAG_W; n = n + 1) begin : g_name
        assign tag_names[n] = (tag_syndrome == tag_columns[n*TCHK_W+:TCHK_W]);
      end
      wire tag_names_tag = |tag_names;

      // at most one difference bit, by a tree of pairs
      wire [2*DIFF_W-2:0] tag_any;
      wire [2*DIFF_W-2:0] tag_two;
      for (n = 0; n < DIFF_W; n = n + 1) begin : g_leaf
        if (n < TAG_W) begin : g_bit
          assign tag_any[DIFF_W-1+n] = tag_diff[n];
        end else begin : g_pad
          assign tag_any[DIFF_W-1+n] = 1'b0;
        end
        assign tag_two[DIFF_W-1+n] = 1'b0;
      end
      for (n = 0; n < DIFF_W - 1; n = n + 1) begin : g_node
        assign tag_any[n] = tag_any[2*n+1] | tag_any[2*n+2];
        assign tag_two[n] = tag_two[2*n+1] | tag_two[2*n+2] | (tag_any[2*n+1] & tag_any[2*n+2]);
      end

      wire tag_same = ~tag_any[0];
      wire tag_one_off = tag_any[0] & ~tag_two[0] & (tag_syndrome == tag_diff_check);
      assign tag_hit_live_s3[w] = tag_fixed_valid & ~tag_ue_live_s3[w] &
          ((tag_same & ~tag_names_tag) | tag_one_off);
    end
  endgenerate

  // replacement-state parity, reset to distant on error
  wire tag_perr_live_s3 = ^tag_rs_rdata;
  wire [RS_BITS-1:0] tag_rs_live_s3 = tag_perr_live_s3 ? {WAYS{RS_WAY_RESET}} :
      tag_rs_rdata[RS_BITS-1:0];

  // stage-3 mshr answers that already rule out a merge
  wire tag_mblock_live_s3 = msh_mlk_hit & (msh_mlk_filling | msh_mlk_tgt_full |
      ((tag_req_s3[R_SRC+:MSRC_W] == MSRC_WRITE) & msh_mlk_has_read));

  // capture on stall

  reg tag_cap_valid_q;
  reg [CAP_W-1:0] tag_cap_q;
  wire [CAP_W-1:0] tag_live_s3 = {
    tag_payload_live_s3,
    tag_ce_live_s3,
    tag_ue_live_s3,
    tag_hit_live_s3,
    tag_rs_live_s3,
    tag_perr_live_s3,
    msh_mlk_hit,
    msh_mlk_idx,
    tag_mblock_live_s3,
    msh_mlk_busy,
    wbb_blk_hit,
    wbb_blk_idx,
    wbb_blk_full,
    axs_wdb_rd_data,
    axs_wdb_rd_strb
  };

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

  assign {tag_payload_s3, tag_ce_s3, tag_ue_s3, tag_hit_s3, tag_rs_s3, tag_perr_s3, tag_mhit_s3,
          tag_midx_s3, tag_mblock_s3, tag_busy_s3, tag_whit_s3, tag_widx_s3, tag_wentry_full_s3,
          tag_wdata_s3, tag_wstrb_s3} = tag_cap_valid_q ? tag_cap_q : tag_live_s3;

endmodule
