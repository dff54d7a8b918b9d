module fl_dat_fifo #(
    parameter integer WIDTH = 8,
    parameter integer DEPTH = 4,
    parameter integer CNT_W = 3
) (
    clk,
    rst_n,
    push,
    push_data,
    pop,
    head,
    count
);
  localparam integer PTR_W = (DEPTH > 1) ? $clog2(DEPTH) : 1;
  localparam integer LAST_INDEX = DEPTH - 1;
  localparam [PTR_W-1:0] LAST = LAST_INDEX[PTR_W-1:0];

  input wire clk;
  input wire rst_n;
  input wire push;
  input wire [WIDTH-1:0] push_data;
  input wire pop;
  output wire [WIDTH-1:0] head;
  output wire [CNT_W-1:0] count;

  reg [WIDTH-1:0] slot_q[0:DEPTH-1];
  reg [WIDTH-1:0] head_q;
  reg [PTR_W-1:0] rd_ptr_q;
  reg [PTR_W-1:0] wr_ptr_q;
  reg [CNT_W-1:0] count_q;

  wire [PTR_W-1:0] rd_ptr_next = (rd_ptr_q == LAST) ? {PTR_W{1'b0}} : rd_ptr_q + 1'b1;
  wire one_left = (count_q == {{(CNT_W - 1) {1'b0}}, 1'b1});

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rd_ptr_q <= {PTR_W{1'b0}};
      wr_ptr_q <= {PTR_W{1'b0}};
      count_q  <= {CNT_W{1'b0}};
    end else begin
      if (push) wr_ptr_q <= (wr_ptr_q == LAST) ? {PTR_W{1'b0}} : wr_ptr_q + 1'b1;
      if (pop) rd_ptr_q <= rd_ptr_next;
      if (push & ~pop) count_q <= count_q + 1'b1;
      else if (~push & pop) count_q <= count_q - 1'b1;
    end
  end

  // the head is kept in a register of its own, loaded with the entry that becomes the head
  always @(posedge clk) begin
    if (push) slot_q[wr_ptr_q] <= push_data;
    if (pop) head_q <= one_left ? push_data : slot_q[rd_ptr_next];
    else if (push && (count_q == {CNT_W{1'b0}})) head_q <= push_data;
  end

  assign head  = head_q;
  assign count = count_q;

endmodule
