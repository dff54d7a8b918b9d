module fl_tag_victim (
    vic_cand,
    vic_valid,
    vic_rrpv,
    vic_any,
    vic_way,
    vic_hot,
    vic_rrpv_aged
);
  parameter integer BUILD = 0;

  `include "fl_params.vh"

  input wire [WAYS-1:0] vic_cand;
  input wire [WAYS-1:0] vic_valid;
  input wire [WAYS*RRPV_W-1:0] vic_rrpv;
  output wire vic_any;
  output reg [WAY_W-1:0] vic_way;
  output wire [WAYS-1:0] vic_hot;
  output reg [WAYS*RRPV_W-1:0] vic_rrpv_aged;

  wire [WAYS-1:0] vic_invalid;
  wire [WAYS-1:0] vic_at3;
  wire [WAYS-1:0] vic_at2;
  wire [WAYS-1:0] vic_at1;
  wire vic_has_invalid;
  wire vic_has3;
  wire vic_has2;
  wire vic_has1;
  reg [RRPV_W-1:0] vic_raise;
  reg [WAYS-1:0] vic_pool;
  integer way;

  // rrpv classes of the candidates
  genvar w;
  generate
    for (w = 0; w < WAYS; w = w + 1) begin : g_class
      assign vic_invalid[w] = vic_cand[w] & ~vic_valid[w];
      assign vic_at3[w] = vic_cand[w] & (vic_rrpv[w*RRPV_W+:RRPV_W] == 2'd3);
      assign vic_at2[w] = vic_cand[w] & (vic_rrpv[w*RRPV_W+:RRPV_W] == 2'd2);
      assign vic_at1[w] = vic_cand[w] & (vic_rrpv[w*RRPV_W+:RRPV_W] == 2'd1);
    end
  endgenerate

  assign vic_any = |vic_cand;
  assign vic_has_invalid = |vic_invalid;
  assign vic_has3 = |vic_at3;
  assign vic_has2 = |vic_at2;
  assign vic_has1 = |vic_at1;

  // ways that share the highest rrpv
  always @(*) begin
    if (vic_has_invalid) begin
      vic_pool  = vic_invalid;
      vic_raise = 2'd0;
    end else if (vic_has3) begin
      vic_pool  = vic_at3;
      vic_raise = 2'd0;
    end else if (vic_has2) begin
      vic_pool  = vic_at2;
      vic_raise = 2'd1;
    end else if (vic_has1) begin
      vic_pool  = vic_at1;
      vic_raise = 2'd2;
    end else begin
      vic_pool  = vic_cand;
      vic_raise = 2'd3;
    end
  end

  // lowest way of the pool
  always @(*) begin
    vic_way = {WAY_W{1'b0}};
    for (way = WAYS - 1; way >= 0; way = way - 1) begin
      if (vic_pool[way]) begin
        vic_way = way[WAY_W-1:0];
      end
    end
  end

  // the same way as a one-hot vector, way 0 when there is no candidate
  generate
    for (w = 0; w < WAYS; w = w + 1) begin : g_hot
      if (w == 0) begin : g_first
        assign vic_hot[w] = vic_pool[w] | ~vic_any;
      end else begin : g_other
        assign vic_hot[w] = vic_pool[w] & ~(|vic_pool[w-1:0]);
      end
    end
  endgenerate

  // only candidates age
  always @(*) begin
    vic_rrpv_aged = vic_rrpv;
    for (way = 0; way < WAYS; way = way + 1) begin
      if (vic_cand[way]) begin
        vic_rrpv_aged[way*RRPV_W+:RRPV_W] = vic_rrpv[way*RRPV_W+:RRPV_W] + vic_raise;
      end
    end
  end

endmodule
