module fl_axs_burst (
    clk,
    rst_n,
    aw_fire,
    s_awid,
    aw_resp,
    bt_pre_valid,
    bt_pre_idx,
    mk_fire,
    w_last_fire,
    head_bt,
    done_valid,
    done_bt,
    done_resp,
    s_bvalid,
    s_bready,
    s_bid,
    s_bresp
);
  parameter integer BUILD = 0;

  `include "fl_params.vh"
  `include "fl_defs.vh"

  localparam integer BTS = WDBS;
  localparam integer BT_W = WDB_W;
  localparam integer CNT_W = $clog2(2 * WDBS + 1);
  localparam [CNT_W-1:0] CNT_ONE = {{(CNT_W - 1) {1'b0}}, 1'b1};

  input wire clk;
  input wire rst_n;

  // a new burst takes the preallocated entry
  input wire aw_fire;
  input wire [AXI_ID_W-1:0] s_awid;
  input wire [1:0] aw_resp;
  output wire bt_pre_valid;
  output wire [BT_W-1:0] bt_pre_idx;

  // line runs made, the last beat of a burst and line completions
  input wire mk_fire;
  input wire w_last_fire;
  input wire [BT_W-1:0] head_bt;
  input wire [PIPES:0] done_valid;
  input wire [(PIPES+1)*BT_W-1:0] done_bt;
  input wire [(PIPES+1)*2-1:0] done_resp;

  output wire s_bvalid;
  input wire s_bready;
  output wire [AXI_ID_W-1:0] s_bid;
  output wire [1:0] s_bresp;

  integer i;

  // burst table, one entry per aw until its b is sent
  reg [BTS-1:0] bt_valid;
  reg [BTS-1:0] bt_split;
  reg [BTS-1:0] bt_predv;
  reg [BTS-1:0] bt_tail;
  reg [AXI_ID_W-1:0] bt_id[0:BTS-1];
  reg [1:0] bt_resp[0:BTS-1];
  reg [CNT_W-1:0] bt_cnt[0:BTS-1];
  reg [BT_W-1:0] bt_pred[0:BTS-1];

  // b output
  reg b_valid_q;
  reg [AXI_ID_W-1:0] b_id_q;
  reg [1:0] b_resp_q;
  wire b_can_load = !b_valid_q || s_bready;

  // preallocated burst entry
  reg bt_pre_valid_q;
  reg [BT_W-1:0] bt_pre_idx_q;
  reg [BTS-1:0] bt_pick;
  reg [BT_W-1:0] bt_pick_idx;
  always @(*) begin
    bt_pick = {BTS{1'b0}};
    bt_pick_idx = {BT_W{1'b0}};
    for (i = BTS - 1; i >= 0; i = i - 1) begin
      if (!bt_valid[i] && !(bt_pre_valid_q && (bt_pre_idx_q == i[BT_W-1:0]))) begin
        bt_pick = {BTS{1'b0}};
        bt_pick[i] = 1'b1;
        bt_pick_idx = i[BT_W-1:0];
      end
    end
  end

  // same-id order of b
  reg [BTS-1:0] bt_tail_hit;
  reg [BT_W-1:0] bt_tail_idx;
  wire [BTS-1:0] b_grant;
  wire b_load;
  always @(*) begin
    bt_tail_hit = {BTS{1'b0}};
    bt_tail_idx = {BT_W{1'b0}};
    for (i = 0; i < BTS; i = i + 1) begin
      bt_tail_hit[i] = bt_valid[i] && bt_tail[i] && (bt_id[i] == s_awid) && !(b_load && b_grant[i]);
      if (bt_tail_hit[i]) begin
        bt_tail_idx = bt_tail_idx | i[BT_W-1:0];
      end
    end
  end

  // b among complete bursts at the head of their id
  reg [BTS-1:0] b_req;
  always @(*) begin
    for (i = 0; i < BTS; i = i + 1) begin
      b_req[i] = bt_valid[i] && bt_split[i] && (bt_cnt[i] == {CNT_W{1'b0}}) && !bt_predv[i];
    end
  end

  wire [BT_W-1:0] b_grant_idx;
  wire b_any;

  fl_axs_arb #(
      .N(BTS)
  ) u_b_arb (
      .clk(clk),
      .rst_n(rst_n),
      .req(b_req),
      .advance(b_can_load),
      .grant(b_grant),
      .grant_idx(b_grant_idx),
      .any(b_any)
  );

  assign b_load = b_can_load && b_any;

  assign s_bvalid = b_valid_q;
  assign s_bid = b_id_q;
  assign s_bresp = b_resp_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      b_valid_q <= 1'b0;
      b_id_q <= {AXI_ID_W{1'b0}};
      b_resp_q <= RESP_OKAY;
    end else if (b_can_load) begin
      b_valid_q <= b_any;
      if (b_any) begin
        b_id_q   <= bt_id[b_grant_idx];
        b_resp_q <= bt_resp[b_grant_idx];
      end
    end
  end

  reg [CNT_W-1:0] bt_dec;
  reg [1:0] bt_worst[0:BTS-1];
  reg [CNT_W-1:0] bt_cnt_next[0:BTS-1];
  integer d;
  always @(*) begin
    for (i = 0; i < BTS; i = i + 1) begin
      bt_dec = {CNT_W{1'b0}};
      bt_worst[i] = bt_resp[i];
      for (d = 0; d <= PIPES; d = d + 1) begin
        if (done_valid[d] && (done_bt[d*BT_W+:BT_W] == i[BT_W-1:0])) begin
          bt_dec = bt_dec + CNT_ONE;
          if (done_resp[d*2+:2] > bt_worst[i]) begin
            bt_worst[i] = done_resp[d*2+:2];
          end
        end
      end
      bt_cnt_next[i] = bt_cnt[i] - bt_dec;
      if (mk_fire && (head_bt == i[BT_W-1:0])) begin
        bt_cnt_next[i] = bt_cnt_next[i] + CNT_ONE;
      end
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      bt_valid <= {BTS{1'b0}};
      bt_split <= {BTS{1'b0}};
      bt_predv <= {BTS{1'b0}};
      bt_tail <= {BTS{1'b0}};
      bt_pre_valid_q <= 1'b0;
      bt_pre_idx_q <= {BT_W{1'b0}};
      for (i = 0; i < BTS; i = i + 1) begin
        bt_id[i]   <= {AXI_ID_W{1'b0}};
        bt_resp[i] <= RESP_OKAY;
        bt_cnt[i]  <= {CNT_W{1'b0}};
        bt_pred[i] <= {BT_W{1'b0}};
      end
    end else begin
      if (!bt_pre_valid_q || aw_fire) begin
        bt_pre_valid_q <= |bt_pick;
        bt_pre_idx_q   <= bt_pick_idx;
      end

      for (i = 0; i < BTS; i = i + 1) begin
        bt_resp[i] <= bt_worst[i];
        bt_cnt[i]  <= bt_cnt_next[i];
        if (w_last_fire && (head_bt == i[BT_W-1:0])) begin
          bt_split[i] <= 1'b1;
        end
        if (b_load && b_grant[i]) begin
          bt_valid[i] <= 1'b0;
          bt_tail[i]  <= 1'b0;
        end
        if (b_load && (bt_pred[i] == b_grant_idx)) begin
          bt_predv[i] <= 1'b0;
        end
      end

      if (aw_fire) begin
        bt_valid[bt_pre_idx_q] <= 1'b1;
        bt_split[bt_pre_idx_q] <= 1'b0;
        bt_tail[bt_pre_idx_q] <= 1'b1;
        bt_id[bt_pre_idx_q] <= s_awid;
        bt_resp[bt_pre_idx_q] <= aw_resp;
        bt_cnt[bt_pre_idx_q] <= {CNT_W{1'b0}};
        bt_pred[bt_pre_idx_q] <= bt_tail_idx;
        bt_predv[bt_pre_idx_q] <= |bt_tail_hit;
        if (|bt_tail_hit) begin
          bt_tail[bt_tail_idx] <= 1'b0;
        end
      end
    end
  end

  assign bt_pre_valid = bt_pre_valid_q;
  assign bt_pre_idx = bt_pre_idx_q;

endmodule
