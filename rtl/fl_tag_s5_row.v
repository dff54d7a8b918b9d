module fl_tag_s5_row (
    clk,
    rst_n,
    tag_req_s5,
    tag_pay_s5,
    tag_effect_s5,
    tag_qos_mode_q,
    qos_lfsr,
    qos_lfsr_loaded,
    tag_lfsr_step,
    tag_adopt,
    tag_twb_push,
    tag_row_new_s5,
    tag_rs_we_s5,
    tag_rs_wdata_s5
);
  parameter integer BUILD = 0;

  `include "fl_params.vh"
  `include "fl_defs.vh"
  `include "fl_tag_req.vh"
  `include "fl_tag_s5.vh"

  localparam integer TP_RETAINED = TAG_W + PART_W + 1;
  localparam [TCHK_W-1:0] TCHK_LOST = {{(TCHK_W - 2) {1'b0}}, 2'b11};

  // lfsr taps of the adoption sequence
  localparam integer LFSR_T0 = 15;
  localparam integer LFSR_T1 = 13;
  localparam integer LFSR_T2 = 12;
  localparam integer LFSR_T3 = 10;

  input wire clk;
  input wire rst_n;
  // the row takes the partition of the record and the payload's row and edit fields
  /* verilator lint_off UNUSEDSIGNAL */
  input wire [REQ_W-1:0] tag_req_s5;
  input wire [PAY_W-1:0] tag_pay_s5;
  /* verilator lint_on UNUSEDSIGNAL */
  input wire tag_effect_s5;
  input wire [PARTS*2-1:0] tag_qos_mode_q;
  // adoption reads the feedback taps and the low bits only
  /* verilator lint_off UNUSEDSIGNAL */
  input wire [15:0] qos_lfsr;
  /* verilator lint_on UNUSEDSIGNAL */
  input wire qos_lfsr_loaded;
  output wire tag_lfsr_step;
  output wire tag_adopt;

  // tag write buffer and replacement-state write
  output wire tag_twb_push;
  output wire [TROW_BITS-1:0] tag_row_new_s5;
  output wire tag_rs_we_s5;
  output wire [RROW_W-1:0] tag_rs_wdata_s5;

  genvar w;

  wire [PART_W-1:0] tag_part_s5 = tag_req_s5[R_PART+:PART_W];
  wire [WAY_W-1:0] tag_way_s5 = tag_pay_s5[P_WAY+:WAY_W];
  wire [RS_BITS-1:0] tag_rs_new_s5 = tag_pay_s5[P_RSNEW+:RS_BITS];

  // Adoption uses the lfsr as it stands at commit. The step leaves a flop, so fl_qos moves one
  // cycle late, and a step still on its way is applied here unless a seed load has replaced it.
  reg tag_lfsr_step_q;
  wire [15:0] tag_lfsr_now = (tag_lfsr_step_q & ~qos_lfsr_loaded) ?
      {qos_lfsr[14:0], qos_lfsr[LFSR_T0] ^ qos_lfsr[LFSR_T1] ^ qos_lfsr[LFSR_T2] ^ qos_lfsr[LFSR_T3]} :
      qos_lfsr;
  wire [1:0] tag_lfsr_next = {
    tag_lfsr_now[0],
    tag_lfsr_now[LFSR_T0] ^ tag_lfsr_now[LFSR_T1] ^ tag_lfsr_now[LFSR_T2] ^ tag_lfsr_now[LFSR_T3]
  };
  wire [1:0] tag_mode_s5 = tag_qos_mode_q[tag_part_s5*2+:2];
  wire tag_adopt_pass = (tag_mode_s5 == 2'd0) | ((tag_mode_s5 == 2'd1) & tag_lfsr_next[0]) |
      (tag_mode_s5[1] & (tag_lfsr_next[1:0] == 2'b11));
  wire tag_adopt_step = tag_effect_s5 & tag_pay_s5[P_ADOPT];

  assign tag_adopt = tag_adopt_step & tag_adopt_pass;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      tag_lfsr_step_q <= 1'b0;
    end else begin
      tag_lfsr_step_q <= tag_adopt_step;
    end
  end

  assign tag_lfsr_step = tag_lfsr_step_q;

  // The row is edited here rather than in stage 4, which keeps the wide merge off the decision
  // path.
  generate
    for (w = 0; w < WAYS; w = w + 1) begin : g_enc
      wire [TENT_W-1:0] tag_old = tag_pay_s5[P_ROW+w*TENT_W+:TENT_W];
      wire tag_edited = tag_pay_s5[P_EDIT] & (tag_way_s5 == w);
      wire [TENT_W-1:0] tag_new = tag_edited ?
          ((tag_old & tag_pay_s5[P_EKEEP+:TENT_W]) | tag_pay_s5[P_ESET+:TENT_W]) : tag_old;
      wire [TENT_W-1:0] tag_entry;
      wire [TCHK_W-1:0] tag_check;
      assign tag_entry[TENT_W-1:TP_RETAINED+1] = tag_new[TENT_W-1:TP_RETAINED+1];
      assign tag_entry[TP_RETAINED] = tag_new[TP_RETAINED] | (tag_adopt & (tag_way_s5 == w));
      assign tag_entry[TP_RETAINED-1:0] = tag_new[TP_RETAINED-1:0];

      fl_ecc_enc #(
          .DW(TENT_W),
          .CW(TCHK_W)
      ) u_ecc (
          .data  (tag_entry),
          .poison(1'b0),
          .check (tag_check)
      );

      // a lost way stays lost, written with two check bits flipped
      assign tag_row_new_s5[w*TCODE_W+:TCODE_W] = {
        tag_check ^ (tag_pay_s5[P_LOST+w] ? TCHK_LOST : {TCHK_W{1'b0}}), tag_entry
      };
    end
  endgenerate

  assign tag_twb_push = tag_effect_s5 & tag_pay_s5[P_TWE];

  assign tag_rs_we_s5 = tag_effect_s5 & tag_pay_s5[P_RSWE];
  assign tag_rs_wdata_s5 = {^tag_rs_new_s5, tag_rs_new_s5};

endmodule
