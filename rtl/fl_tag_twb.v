module fl_tag_twb (
    clk,
    rst_n,
    twb_push,
    twb_push_set,
    twb_push_data,
    twb_read_valid,
    twb_read_bank,
    twb_room,
    twb_force,
    twb_entry_valid,
    twb_entry_set,
    twb_wr_en,
    twb_wr_row,
    twb_wr_data
);
  parameter integer BUILD = 0;

  `include "fl_params.vh"

  localparam integer ENTRIES = 2;
  localparam integer ROW_W = WAYS * TCODE_W;
  localparam integer AGE_W = 2;
  localparam [AGE_W-1:0] AGE_LIMIT = 2'd2;
  localparam [AGE_W-1:0] AGE_MAX = 2'd3;

  input wire clk;
  input wire rst_n;
  input wire twb_push;
  input wire [SET_W-1:0] twb_push_set;
  input wire [ROW_W-1:0] twb_push_data;
  input wire twb_read_valid;
  input wire twb_read_bank;
  output wire twb_room;
  output wire [ENTRIES-1:0] twb_force;
  output wire [ENTRIES-1:0] twb_entry_valid;
  output wire [ENTRIES*SET_W-1:0] twb_entry_set;
  output wire [1:0] twb_wr_en;
  output wire [2*TROW_W-1:0] twb_wr_row;
  output wire [2*ROW_W-1:0] twb_wr_data;

  reg [ENTRIES-1:0] twb_valid_q;
  reg [SET_W-1:0] twb_set_q[0:ENTRIES-1];
  reg [ROW_W-1:0] twb_data_q[0:ENTRIES-1];
  reg [AGE_W-1:0] twb_age_q[0:ENTRIES-1];
  reg twb_older_q;

  wire [ENTRIES-1:0] twb_bank;
  wire [ENTRIES-1:0] twb_can;
  reg [ENTRIES-1:0] twb_drain;
  wire twb_slot;

  genvar e;
  generate
    for (e = 0; e < ENTRIES; e = e + 1) begin : g_entry
      assign twb_bank[e] = twb_set_q[e][1];
      assign twb_can[e] = twb_valid_q[e] & ~(twb_read_valid & (twb_read_bank == twb_bank[e]));
      assign twb_entry_set[e*SET_W+:SET_W] = twb_set_q[e];
    end
  endgenerate

  // one drain per bank, the older entry first
  always @(*) begin
    twb_drain = twb_can;
    if (twb_can[0] && twb_can[1] && (twb_bank[0] == twb_bank[1])) begin
      twb_drain = twb_older_q ? 2'b10 : 2'b01;
    end
  end

  generate
    genvar b;
    for (b = 0; b < 2; b = b + 1) begin : g_bank
      wire twb_pick1 = twb_drain[1] & (twb_bank[1] == b);
      wire twb_pick0 = twb_drain[0] & (twb_bank[0] == b);
      assign twb_wr_en[b] = twb_pick0 | twb_pick1;
      assign twb_wr_data[b*ROW_W+:ROW_W] = twb_pick1 ? twb_data_q[1] : twb_data_q[0];
      if (SET_W > 2) begin : g_row
        assign twb_wr_row[b*TROW_W+:TROW_W] = twb_pick1 ? twb_set_q[1][SET_W-1:2] : twb_set_q[0][SET_W-1:2];
      end else begin : g_one_row
        assign twb_wr_row[b*TROW_W+:TROW_W] = {TROW_W{1'b0}};
      end
    end
  endgenerate

  assign twb_slot = twb_valid_q[0] ? 1'b1 : 1'b0;
  assign twb_room = ~(&twb_valid_q);
  assign twb_force = {twb_valid_q[1] & (twb_age_q[1] >= AGE_LIMIT), twb_valid_q[0] & (twb_age_q[0] >= AGE_LIMIT)};
  assign twb_entry_valid = twb_valid_q;

  // entries
  integer i;
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      twb_valid_q <= {ENTRIES{1'b0}};
      twb_older_q <= 1'b0;
      for (i = 0; i < ENTRIES; i = i + 1) begin
        twb_age_q[i] <= {AGE_W{1'b0}};
        twb_set_q[i] <= {SET_W{1'b0}};
      end
    end else begin
      for (i = 0; i < ENTRIES; i = i + 1) begin
        if (twb_drain[i]) begin
          twb_valid_q[i] <= 1'b0;
        end else if (twb_valid_q[i] && twb_age_q[i] != AGE_MAX) begin
          twb_age_q[i] <= twb_age_q[i] + 1'b1;
        end
      end
      if (twb_push) begin
        twb_valid_q[twb_slot] <= 1'b1;
        twb_age_q[twb_slot] <= {AGE_W{1'b0}};
        twb_set_q[twb_slot] <= twb_push_set;
        twb_older_q <= ~twb_slot;
      end
    end
  end

  always @(posedge clk) begin
    if (twb_push) begin
      twb_data_q[twb_slot] <= twb_push_data;
    end
  end

endmodule
