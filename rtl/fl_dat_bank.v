module fl_dat_bank (
    clk,
    rst_n,
    fill_valid,
    fill_ready,
    fill_arrive,
    fill_arrive_row,
    fill_row,
    fill_data,
    fill_poison,
    dop_arrive,
    dop_row,
    dop_rd,
    dop_wbb,
    dop_wr,
    dop_data,
    dop_strb,
    dop_addr,
    drd_arrive,
    drd_row,
    drd_rob,
    drd_addr,
    ret_room,
    vic_room,
    turn,
    peer_drd_want,
    peer_vic_want,
    drd_pend,
    vic_pend,
    drd_flight,
    vic_flight,
    dop_credit,
    drd_credit,
    ret_valid,
    ret_rob,
    ret_data,
    ret_resp,
    vic_valid,
    vic_wbb,
    vic_data,
    vic_poison,
    err_valid,
    err_code,
    err_info,
    err_way
);
  parameter integer BUILD = 0;

  `include "fl_params.vh"
  `include "fl_defs.vh"

  localparam integer WORD_W = 64;
  localparam integer CHECK_W = 8;
  localparam integer CODE_W = WORD_W + CHECK_W;
  localparam integer RCW_DEPTH = 3;
  localparam integer RCW_CNT_W = 2;
  localparam [RCW_CNT_W-1:0] RCW_FULL = RCW_DEPTH[RCW_CNT_W-1:0];

  input wire clk;
  input wire rst_n;

  // fill at the head of the fill buffer, and fills taken into the buffer for this bank
  input wire fill_valid;
  output wire fill_ready;
  input wire fill_arrive;
  input wire [DROW_W-1:0] fill_arrive_row;
  input wire [DROW_W-1:0] fill_row;
  input wire [DATA_W-1:0] fill_data;
  input wire [ECC_WORDS-1:0] fill_poison;

  // stage-5 operation fired to this bank
  input wire dop_arrive;
  input wire [DROW_W-1:0] dop_row;
  input wire dop_rd;
  input wire [WBB_W-1:0] dop_wbb;
  input wire dop_wr;
  input wire [DATA_W-1:0] dop_data;
  input wire [STRB_W-1:0] dop_strb;
  input wire [LA_W-1:0] dop_addr;

  // stage-4 read hit fired to this bank
  input wire drd_arrive;
  input wire [DROW_W-1:0] drd_row;
  input wire [ROB_W-1:0] drd_rob;
  input wire [LA_W-1:0] drd_addr;

  // return and victim room of the pipe, shared with the other bank of the pipe
  input wire ret_room;
  input wire vic_room;
  input wire turn;
  input wire peer_drd_want;
  input wire peer_vic_want;
  output wire drd_pend;
  output wire vic_pend;
  output wire drd_flight;
  output wire vic_flight;

  // slot credits to the tag pipe
  output wire dop_credit;
  output wire drd_credit;

  // results, two cycles after the array read
  output wire ret_valid;
  output wire [ROB_W-1:0] ret_rob;
  output wire [DATA_W-1:0] ret_data;
  output wire [1:0] ret_resp;
  output wire vic_valid;
  output wire [WBB_W-1:0] vic_wbb;
  output wire [DATA_W-1:0] vic_data;
  output wire [ECC_WORDS-1:0] vic_poison;
  output wire err_valid;
  output wire [ERR_W-1:0] err_code;
  output wire [LA_W-1:0] err_info;
  output wire [WAY_W-1:0] err_way;

  integer i;

  // bank state
  reg lock_q;
  reg wb_valid_q;
  reg [DROW_W-1:0] wb_row_q;
  reg [DATA_W-1:0] wb_data_q;
  reg [STRB_W-1:0] wb_strb_q;
  reg [ECC_WORDS-1:0] wb_poison_q;
  reg [DROW_W-1:0] rcw_row_q[0:RCW_DEPTH-1];
  reg [RCW_CNT_W-1:0] rcw_cnt_q;

  // read pipeline: s1 is the array cycle, s2 the check cycle
  reg s1_valid_q;
  reg s1_drd_q;
  reg s1_vic_q;
  reg s1_rmw_q;
  reg s1_rcw_q;
  reg s1_over_q;
  reg [DROW_W-1:0] s1_row_q;
  reg [ROB_W-1:0] s1_rob_q;
  reg [WBB_W-1:0] s1_wbb_q;
  reg [LA_W-1:0] s1_addr_q;
  reg s2_valid_q;
  reg s2_drd_q;
  reg s2_vic_q;
  reg s2_rmw_q;
  reg s2_rcw_q;
  reg s2_over_q;
  reg [DROW_W-1:0] s2_row_q;
  reg [ROB_W-1:0] s2_rob_q;
  reg [WBB_W-1:0] s2_wbb_q;
  reg [LA_W-1:0] s2_addr_q;
  reg [DATA_W-1:0] s2_raw_q;
  reg [ECC_WORDS*CHECK_W-1:0] s2_syndrome_q;

  // queues, ordering and issue
  wire bank_open = ~lock_q & ~wb_valid_q & (rcw_cnt_q == {RCW_CNT_W{1'b0}});
  wire dop_valid;
  wire [DROW_W-1:0] op_row;
  wire op_rd;
  wire op_wr;
  wire [WBB_W-1:0] op_wbb;
  wire [DATA_W-1:0] op_data;
  wire [STRB_W-1:0] op_strb;
  wire [LA_W-1:0] op_addr;
  wire [DROW_W-1:0] rd_row;
  wire [ROB_W-1:0] rd_rob;
  wire [LA_W-1:0] rd_addr;
  wire [DOP_SLOTS-1:0] dop_slot_valid_q;
  wire [DRD_SLOTS-1:0] drd_slot_valid_q;
  wire fill_go;
  wire dop_go;
  wire drd_go;

  fl_dat_bank_queue #(
      .BUILD(BUILD)
  ) u_queue (
      .clk(clk),
      .rst_n(rst_n),
      .bank_open(bank_open),
      .ret_room(ret_room),
      .vic_room(vic_room),
      .turn(turn),
      .peer_drd_want(peer_drd_want),
      .peer_vic_want(peer_vic_want),
      .fill_valid(fill_valid),
      .fill_arrive(fill_arrive),
      .fill_arrive_row(fill_arrive_row),
      .fill_row(fill_row),
      .fill_ready(fill_ready),
      .fill_go(fill_go),
      .dop_arrive(dop_arrive),
      .dop_row(dop_row),
      .dop_rd(dop_rd),
      .dop_wbb(dop_wbb),
      .dop_wr(dop_wr),
      .dop_data(dop_data),
      .dop_strb(dop_strb),
      .dop_addr(dop_addr),
      .dop_go(dop_go),
      .drd_arrive(drd_arrive),
      .drd_row(drd_row),
      .drd_rob(drd_rob),
      .drd_addr(drd_addr),
      .drd_go(drd_go),
      .dop_valid(dop_valid),
      .op_row(op_row),
      .op_rd(op_rd),
      .op_wr(op_wr),
      .op_wbb(op_wbb),
      .op_data(op_data),
      .op_strb(op_strb),
      .op_addr(op_addr),
      .rd_row(rd_row),
      .rd_rob(rd_rob),
      .rd_addr(rd_addr),
      .dop_slot_valid_q(dop_slot_valid_q),
      .drd_slot_valid_q(drd_slot_valid_q),
      .drd_pend(drd_pend),
      .vic_pend(vic_pend),
      .dop_credit(dop_credit),
      .drd_credit(drd_credit)
  );

  // arbitration: write-back, locked read-correct-write, fill, then the older pipe operation
  wire rcw_issue = ~lock_q & ~wb_valid_q & (rcw_cnt_q != {RCW_CNT_W{1'b0}});
  wire dop_full = &op_strb;
  wire dop_partial = op_wr & ~dop_full;
  wire dop_read = op_rd | dop_partial;
  wire dop_write = op_wr & dop_full & ~op_rd;

  wire ram_we = wb_valid_q | fill_go | (dop_go & dop_write);
  wire ram_rd = rcw_issue | (dop_go & dop_read) | drd_go;
  wire ram_en = ram_we | ram_rd;

  reg [DROW_W-1:0] ram_addr;
  always @(*) begin
    if (wb_valid_q) ram_addr = wb_row_q;
    else if (rcw_issue) ram_addr = rcw_row_q[0];
    else if (fill_go) ram_addr = fill_row;
    else if (dop_go) ram_addr = op_row;
    else ram_addr = rd_row;
  end

  // encode
  // The fill has an encoder of its own, so the fill decision, which waits for the row compare,
  // selects only the finished code words.
  wire [DATA_W-1:0] enc_data = wb_valid_q ? wb_data_q : op_data;
  wire [ECC_WORDS-1:0] enc_poison = wb_valid_q ? wb_poison_q : {ECC_WORDS{1'b0}};
  wire [ECC_LINE_W-1:0] ram_wdata;
  wire [ECC_LINE_W-1:0] ram_rdata;

  genvar w;
  generate
    for (w = 0; w < ECC_WORDS; w = w + 1) begin : g_enc
      wire [CHECK_W-1:0] check;
      wire [CHECK_W-1:0] fill_check;
      fl_ecc_enc #(
          .DW(WORD_W),
          .CW(CHECK_W)
      ) u_enc (
          .data  (enc_data[w*WORD_W+:WORD_W]),
          .poison(enc_poison[w]),
          .check (check)
      );
      fl_ecc_enc #(
          .DW(WORD_W),
          .CW(CHECK_W)
      ) u_fill_enc (
          .data  (fill_data[w*WORD_W+:WORD_W]),
          .poison(fill_poison[w]),
          .check (fill_check)
      );
      assign ram_wdata[w*CODE_W+:CODE_W] = fill_go ? {fill_check, fill_data[w*WORD_W+:WORD_W]} :
          {check, enc_data[w*WORD_W+:WORD_W]};
    end
  endgenerate

  fl_ram_1rw #(
      .DEPTH(DBANK_ROWS),
      .WIDTH(ECC_LINE_W)
  ) u_ram (
      .clk(clk),
      .en(ram_en),
      .we(ram_we),
      .addr(ram_addr),
      .wdata(ram_wdata),
      .rdata(ram_rdata)
  );

  // syndromes of the array output, registered with the data so that the check cycle starts
  // from them
  wire [DATA_W-1:0] s1_data;
  wire [ECC_WORDS*CHECK_W-1:0] s1_syndrome;

  generate
    for (w = 0; w < ECC_WORDS; w = w + 1) begin : g_syn
      wire [CHECK_W-1:0] recheck;
      fl_ecc_enc #(
          .DW(WORD_W),
          .CW(CHECK_W)
      ) u_recode (
          .data  (ram_rdata[w*CODE_W+:WORD_W]),
          .poison(1'b0),
          .check (recheck)
      );
      assign s1_data[w*WORD_W+:WORD_W] = ram_rdata[w*CODE_W+:WORD_W];
      assign s1_syndrome[w*CHECK_W+:CHECK_W] = recheck ^ ram_rdata[w*CODE_W+WORD_W+:CHECK_W];
    end
  endgenerate

  // check and correct
  wire [DATA_W-1:0] s2_data;
  wire [ECC_WORDS-1:0] s2_ce;
  wire [ECC_WORDS-1:0] s2_ue;

  generate
    for (w = 0; w < ECC_WORDS; w = w + 1) begin : g_dec
      fl_ecc_fix #(
          .DW(WORD_W),
          .CW(CHECK_W)
      ) u_fix (
          .data(s2_raw_q[w*WORD_W+:WORD_W]),
          .syndrome(s2_syndrome_q[w*CHECK_W+:CHECK_W]),
          .data_out(s2_data[w*WORD_W+:WORD_W]),
          .err_ce(s2_ce[w]),
          .err_ue(s2_ue[w])
      );
    end
  endgenerate

  wire s2_any_ce = |s2_ce;
  wire s2_any_ue = |s2_ue;

  // merge strobed bytes over the corrected row
  reg [DATA_W-1:0] s2_merged;
  always @(*) begin
    for (i = 0; i < STRB_W; i = i + 1) begin
      s2_merged[i*8+:8] = wb_strb_q[i] ? wb_data_q[i*8+:8] : s2_data[i*8+:8];
    end
  end

  // a write with no strobes is the data scrub, which rewrites the row only when it found an error
  wire s2_rmw_done = s2_valid_q & s2_rmw_q;
  wire s2_rmw_write = s2_rmw_done & ((|wb_strb_q) | s2_any_ce | s2_any_ue);
  wire s2_rcw_write = s2_valid_q & s2_rcw_q & s2_any_ce;
  wire s2_rcw_done = s2_valid_q & s2_rcw_q;

  // a plain read that saw a correctable error queues a locked read-correct-write of its row;
  // a victim read followed by a full write needs none because the row is overwritten next cycle
  wire rcw_push = s2_valid_q & s2_any_ce & (s2_drd_q | (s2_vic_q & ~s2_rmw_q & ~s2_over_q));

  // results
  assign ret_valid = s2_valid_q & s2_drd_q;
  assign ret_rob = s2_rob_q;
  assign ret_data = s2_data;
  assign ret_resp = s2_any_ue ? RESP_SLVERR : RESP_OKAY;
  assign vic_valid = s2_valid_q & s2_vic_q;
  assign vic_wbb = s2_wbb_q;
  assign vic_data = s2_data;
  assign vic_poison = s2_ue;

  // the read-correct-write logs nothing because its first read already did, and a victim read
  // that finds poison leaves the event to the write-back buffer (POISON_WB)
  wire s2_err = s2_valid_q & ~s2_rcw_q & (s2_vic_q ? (s2_any_ce & ~s2_any_ue) : (s2_any_ce | s2_any_ue));
  reg err_valid_q;
  reg err_ue_q;
  reg [LA_W-1:0] err_info_q;
  reg [WAY_W-1:0] err_way_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) err_valid_q <= 1'b0;
    else err_valid_q <= s2_err;
  end

  always @(posedge clk) begin
    if (s2_valid_q) begin
      err_ue_q   <= s2_any_ue;
      err_info_q <= s2_addr_q;
      err_way_q  <= s2_row_q[WAY_W-1:0];
    end
  end

  assign err_valid = err_valid_q;
  assign err_code  = err_ue_q ? ERR_DATA_UE : ERR_DATA_CE;
  assign err_info  = err_info_q;
  assign err_way   = err_way_q;

  // lock and write-back
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      lock_q <= 1'b0;
      wb_valid_q <= 1'b0;
    end else begin
      if (rcw_issue | (dop_go & dop_partial)) lock_q <= 1'b1;
      else if (s2_rmw_done | s2_rcw_done) lock_q <= 1'b0;

      if (wb_valid_q) wb_valid_q <= 1'b0;
      else if ((dop_go & op_rd & op_wr & dop_full) | s2_rmw_write | s2_rcw_write)
        wb_valid_q <= 1'b1;
    end
  end

  // every read-correct-write loads the write-back registers, and only one that found an error
  // makes them valid, which keeps the error decision off the enables of the 512 data bits
  // A write candidate loads them whenever the bank is open, when they hold nothing, so the issue
  // decision with its row compares stays off those enables as well.
  always @(posedge clk) begin
    if (bank_open & dop_valid & op_wr) begin
      wb_row_q <= op_row;
      wb_data_q <= op_data;
      wb_strb_q <= op_strb;
      wb_poison_q <= {ECC_WORDS{1'b0}};
    end else if (s2_rmw_done) begin
      wb_data_q   <= s2_merged;
      wb_poison_q <= s2_ue;
    end else if (s2_rcw_done) begin
      wb_row_q <= s2_row_q;
      wb_data_q <= s2_data;
      wb_poison_q <= s2_ue;
    end
  end

  // read-correct-write queue
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rcw_cnt_q <= {RCW_CNT_W{1'b0}};
    end else if (rcw_push & ~rcw_issue) begin
      if (rcw_cnt_q != RCW_FULL) rcw_cnt_q <= rcw_cnt_q + 1'b1;
    end else if (~rcw_push & rcw_issue) begin
      rcw_cnt_q <= rcw_cnt_q - 1'b1;
    end
  end

  always @(posedge clk) begin
    for (i = 0; i < RCW_DEPTH; i = i + 1) begin
      if (rcw_issue) begin
        if (rcw_push && (i[RCW_CNT_W-1:0] == rcw_cnt_q - 1'b1)) rcw_row_q[i] <= s2_row_q;
        else if (i < RCW_DEPTH - 1) rcw_row_q[i] <= rcw_row_q[i+1];
      end else if (rcw_push && (i[RCW_CNT_W-1:0] == rcw_cnt_q)) begin
        rcw_row_q[i] <= s2_row_q;
      end
    end
  end

  // pipeline control
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      s1_valid_q <= 1'b0;
      s1_drd_q   <= 1'b0;
      s1_vic_q   <= 1'b0;
      s1_rmw_q   <= 1'b0;
      s1_rcw_q   <= 1'b0;
      s1_over_q  <= 1'b0;
      s2_valid_q <= 1'b0;
      s2_drd_q   <= 1'b0;
      s2_vic_q   <= 1'b0;
      s2_rmw_q   <= 1'b0;
      s2_rcw_q   <= 1'b0;
      s2_over_q  <= 1'b0;
    end else begin
      s1_valid_q <= ram_rd;
      s1_drd_q   <= drd_go;
      s1_vic_q   <= dop_go & op_rd;
      s1_rmw_q   <= dop_go & dop_partial;
      s1_rcw_q   <= rcw_issue;
      s1_over_q  <= dop_go & op_rd & op_wr & dop_full;
      s2_valid_q <= s1_valid_q;
      s2_drd_q   <= s1_drd_q;
      s2_vic_q   <= s1_vic_q;
      s2_rmw_q   <= s1_rmw_q;
      s2_rcw_q   <= s1_rcw_q;
      s2_over_q  <= s1_over_q;
    end
  end

  assign drd_flight = s1_drd_q;
  assign vic_flight = s1_vic_q;

  always @(posedge clk) begin
    if (ram_rd) begin
      s1_row_q  <= ram_addr;
      s1_rob_q  <= rd_rob;
      s1_wbb_q  <= op_wbb;
      s1_addr_q <= dop_go ? op_addr : rd_addr;
    end
    if (s1_valid_q) begin
      s2_row_q <= s1_row_q;
      s2_rob_q <= s1_rob_q;
      s2_wbb_q <= s1_wbb_q;
      s2_addr_q <= s1_addr_q;
      s2_raw_q <= s1_data;
      s2_syndrome_q <= s1_syndrome;
    end
  end

endmodule
