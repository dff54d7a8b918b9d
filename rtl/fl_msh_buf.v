module fl_msh_buf (
    clk,
    rst_n,
    buf_push_valid,
    buf_push_fill,
    buf_push_idx,
    buf_push_data,
    buf_push_strb,
    buf_count,
    buf_alloc_valid,
    buf_alloc_idx,
    buf_done_valid,
    buf_done_idx,
    buf_done_line,
    buf_retire,
    buf_rd_busy,
    buf_ans_ren,
    buf_ans_raddr,
    buf_ans_rdata
);
  parameter integer BUILD = 0;

  `include "fl_params.vh"
  `include "fl_defs.vh"

  localparam integer PUSHES = 4;
  localparam integer MQ_DEPTH = 4;
  localparam integer MQ_W = 2;
  localparam integer MQ_CNT_W = 3;
  localparam integer ROW_W = DATA_W + STRB_W;

  input wire clk;
  input wire rst_n;

  // merge queue pushes, placed in port order: pipe 0, pipe 1, memory fill, forwarded fill
  input wire [PUSHES-1:0] buf_push_valid;
  input wire [PUSHES-1:0] buf_push_fill;
  input wire [PUSHES*MSHR_W-1:0] buf_push_idx;
  input wire [PUSHES*DATA_W-1:0] buf_push_data;
  input wire [PUSHES*STRB_W-1:0] buf_push_strb;
  output wire [MQ_CNT_W-1:0] buf_count;

  // a new allocation starts with an empty byte mask
  input wire [PIPES-1:0] buf_alloc_valid;
  input wire [PIPES*MSHR_W-1:0] buf_alloc_idx;

  // fill merged and stored
  output wire buf_done_valid;
  output wire [MSHR_W-1:0] buf_done_idx;
  output wire [DATA_W-1:0] buf_done_line;
  output wire buf_retire;

  // answer reads share the read port and lose to merges
  output wire buf_rd_busy;
  input wire buf_ans_ren;
  input wire [MSHR_W-1:0] buf_ans_raddr;
  output wire [DATA_W-1:0] buf_ans_rdata;

  integer i;
  integer k;

  // queue storage
  reg [MQ_DEPTH-1:0] mq_fill_q;
  reg [MSHR_W-1:0] mq_idx_q[0:MQ_DEPTH-1];
  reg [DATA_W-1:0] mq_data_q[0:MQ_DEPTH-1];
  reg [STRB_W-1:0] mq_strb_q[0:MQ_DEPTH-1];
  reg [MQ_CNT_W-1:0] mq_wr_ptr_q;
  reg [MQ_CNT_W-1:0] mq_issue_ptr_q;
  reg [MQ_CNT_W-1:0] mq_retire_ptr_q;

  // per entry: some write has been merged into the row
  reg [MSHRS-1:0] mb_valid_q;

  // padded to the index range so that a lookup cannot pass the end
  localparam integer SLOTS = 1 << MSHR_W;

  wire [SLOTS-1:0] mb_valid_view;

  genvar g;
  generate
    for (g = 0; g < SLOTS; g = g + 1) begin : g_view
      if (g < MSHRS) begin : g_ent
        assign mb_valid_view[g] = mb_valid_q[g];
      end else begin : g_pad
        assign mb_valid_view[g] = 1'b0;
      end
    end
  endgenerate

  // write stage
  reg w_valid_q;
  reg w_old_q;
  reg w_bypass_q;
  // the slot's index and kind are copied at issue, so the done index leaves a flop
  reg w_fill_q;
  reg [MSHR_W-1:0] w_idx_q;
  reg [ROW_W-1:0] w_last_row_q;

  wire [MQ_W-1:0] issue_slot = mq_issue_ptr_q[MQ_W-1:0];
  wire [MQ_W-1:0] retire_slot = mq_retire_ptr_q[MQ_W-1:0];
  wire issue_go = mq_issue_ptr_q != mq_wr_ptr_q;
  wire [MSHR_W-1:0] issue_idx = mq_idx_q[issue_slot];
  wire issue_bypass = w_valid_q & (mq_idx_q[retire_slot] == issue_idx);
  wire issue_old = mb_valid_view[issue_idx] | issue_bypass;

  assign buf_count = mq_wr_ptr_q - mq_retire_ptr_q;

  // push placement
  reg [MQ_CNT_W-1:0] push_pos[0:PUSHES-1];
  reg [MQ_CNT_W-1:0] push_total;

  always @(*) begin
    push_total = {MQ_CNT_W{1'b0}};
    for (i = 0; i < PUSHES; i = i + 1) begin
      push_pos[i] = mq_wr_ptr_q + push_total;
      push_total  = push_total + {{(MQ_CNT_W - 1) {1'b0}}, buf_push_valid[i]};
    end
  end

  // the bypass select is loaded at every edge and read only through outputs qualified by
  // w_valid_q, so it needs no reset
  always @(posedge clk) begin
    w_bypass_q <= issue_bypass;
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      mq_wr_ptr_q <= {MQ_CNT_W{1'b0}};
      mq_issue_ptr_q <= {MQ_CNT_W{1'b0}};
      mq_retire_ptr_q <= {MQ_CNT_W{1'b0}};
      w_valid_q <= 1'b0;
      w_old_q <= 1'b0;
      w_fill_q <= 1'b0;
      w_idx_q <= {MSHR_W{1'b0}};
    end else begin
      mq_wr_ptr_q <= mq_wr_ptr_q + push_total;
      if (issue_go) mq_issue_ptr_q <= mq_issue_ptr_q + 1'b1;
      if (w_valid_q) mq_retire_ptr_q <= mq_retire_ptr_q + 1'b1;
      w_valid_q <= issue_go;
      w_old_q <= issue_old;
      if (issue_go) begin
        w_fill_q <= mq_fill_q[issue_slot];
        w_idx_q  <= issue_idx;
      end
    end
  end

  // a slot is written the cycle its previous op retires, which is safe because retire reads it combinationally
  always @(posedge clk) begin
    for (i = 0; i < PUSHES; i = i + 1) begin
      if (buf_push_valid[i]) begin
        for (k = 0; k < MQ_DEPTH; k = k + 1) begin
          if (push_pos[i][MQ_W-1:0] == k[MQ_W-1:0]) begin
            mq_fill_q[k] <= buf_push_fill[i];
            mq_idx_q[k]  <= buf_push_idx[i*MSHR_W+:MSHR_W];
            mq_data_q[k] <= buf_push_data[i*DATA_W+:DATA_W];
            mq_strb_q[k] <= buf_push_strb[i*STRB_W+:STRB_W];
          end
        end
      end
    end
  end

  // merge rows
  wire [ROW_W-1:0] ram_rdata;
  wire w_fill = w_fill_q;
  wire [MSHR_W-1:0] w_idx = w_idx_q;
  wire [DATA_W-1:0] w_data = mq_data_q[retire_slot];
  wire [STRB_W-1:0] w_strb = mq_strb_q[retire_slot];
  wire [ROW_W-1:0] w_old_row = w_bypass_q ? w_last_row_q : ram_rdata;
  wire [DATA_W-1:0] w_old_data = w_old_row[DATA_W-1:0];
  wire [STRB_W-1:0] w_old_mask = w_old_q ? w_old_row[DATA_W+:STRB_W] : {STRB_W{1'b0}};
  reg [DATA_W-1:0] w_new_data;
  reg [STRB_W-1:0] w_new_mask;

  // writes override older bytes, a fill only fills bytes no write has set
  always @(*) begin
    for (i = 0; i < STRB_W; i = i + 1) begin
      if (w_fill) begin
        w_new_data[i*8+:8] = w_old_mask[i] ? w_old_data[i*8+:8] : w_data[i*8+:8];
        w_new_mask[i] = 1'b1;
      end else begin
        w_new_data[i*8+:8] = w_strb[i] ? w_data[i*8+:8] : w_old_data[i*8+:8];
        w_new_mask[i] = w_strb[i] | w_old_mask[i];
      end
    end
  end

  wire [ROW_W-1:0] w_new_row = {w_new_mask, w_new_data};

  always @(posedge clk) begin
    if (w_valid_q) begin
      w_last_row_q <= w_new_row;
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      mb_valid_q <= {MSHRS{1'b0}};
    end else begin
      for (i = 0; i < PIPES; i = i + 1) begin
        if (buf_alloc_valid[i]) mb_valid_q[buf_alloc_idx[i*MSHR_W+:MSHR_W]] <= 1'b0;
      end
      if (w_valid_q & ~w_fill) mb_valid_q[w_idx] <= 1'b1;
    end
  end

  assign buf_done_valid = w_valid_q & w_fill;
  assign buf_done_idx   = w_idx;
  assign buf_done_line  = w_new_data;
  assign buf_retire     = w_valid_q;

  // read port: merges first
  wire ram_ren = (issue_go & issue_old & ~issue_bypass) | buf_ans_ren;
  wire [MSHR_W-1:0] ram_raddr = (issue_go & issue_old & ~issue_bypass) ? issue_idx : buf_ans_raddr;

  assign buf_rd_busy = issue_go & issue_old & ~issue_bypass;

  fl_ram_1r1w #(
      .DEPTH(MSHRS),
      .WIDTH(ROW_W)
  ) u_mbuf (
      .clk  (clk),
      .wen  (w_valid_q),
      .waddr(w_idx),
      .wdata(w_new_row),
      .ren  (ram_ren),
      .raddr(ram_raddr),
      .rdata(ram_rdata)
  );

  assign buf_ans_rdata = ram_rdata[DATA_W-1:0];

endmodule
