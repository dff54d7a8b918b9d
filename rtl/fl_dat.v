module fl_dat (
    clk,
    rst_n,
    tag_drd_valid,
    tag_drd_bank,
    tag_drd_row,
    tag_drd_rob,
    tag_drd_addr,
    dat_drd_credit,
    tag_dop_valid,
    tag_dop_bank,
    tag_dop_row,
    tag_dop_rd,
    tag_dop_wr,
    tag_dop_data,
    tag_dop_strb,
    tag_dop_addr,
    tag_dop_fire,
    dat_dop_credit,
    wbb_credit_idx,
    msh_fill_valid,
    dat_fill_ready,
    msh_fill_bank,
    msh_fill_row,
    msh_fill_data,
    msh_fill_poison,
    dat_rret_valid,
    axs_dret_ready,
    dat_rret_rob,
    dat_rret_data,
    dat_rret_resp,
    dat_vic_valid,
    dat_vic_wbb,
    dat_vic_data,
    dat_vic_poison,
    csr_scrub_cfg,
    dat_err_valid,
    dat_err_code,
    dat_err_info,
    dat_err_way,
    dat_err_ce_cnt,
    dat_err_ue_cnt
);
  parameter integer BUILD = 0;

  `include "fl_params.vh"
  `include "fl_defs.vh"

  localparam integer ERRN_W = 3;

  input wire clk;
  input wire rst_n;

  // read hits per pipe, fired from stage 4 with a slot credit
  input wire [PIPES-1:0] tag_drd_valid;
  input wire [PIPES-1:0] tag_drd_bank;
  input wire [PIPES*DROW_W-1:0] tag_drd_row;
  input wire [PIPES*ROB_W-1:0] tag_drd_rob;
  input wire [PIPES*LA_W-1:0] tag_drd_addr;
  output wire [PIPES*2-1:0] dat_drd_credit;

  // operations per pipe, at commit
  input wire [PIPES-1:0] tag_dop_valid;
  input wire [PIPES-1:0] tag_dop_bank;
  input wire [PIPES*DROW_W-1:0] tag_dop_row;
  input wire [PIPES-1:0] tag_dop_rd;
  input wire [PIPES-1:0] tag_dop_wr;
  input wire [PIPES*DATA_W-1:0] tag_dop_data;
  input wire [PIPES*STRB_W-1:0] tag_dop_strb;
  input wire [PIPES*LA_W-1:0] tag_dop_addr;
  input wire [PIPES-1:0] tag_dop_fire;
  output wire [PIPES*2-1:0] dat_dop_credit;

  // victim read destination, the write-back entry credited to each pipe
  input wire [PIPES*WBB_W-1:0] wbb_credit_idx;

  // fills
  input wire msh_fill_valid;
  output wire dat_fill_ready;
  input wire [1:0] msh_fill_bank;
  input wire [DROW_W-1:0] msh_fill_row;
  input wire [DATA_W-1:0] msh_fill_data;
  input wire [ECC_WORDS-1:0] msh_fill_poison;

  // read data to the slave
  output wire dat_rret_valid;
  input wire axs_dret_ready;
  output wire [ROB_W-1:0] dat_rret_rob;
  output wire [DATA_W-1:0] dat_rret_data;
  output wire [1:0] dat_rret_resp;

  // victim data to the write-back buffer
  output wire dat_vic_valid;
  output wire [WBB_W-1:0] dat_vic_wbb;
  output wire [DATA_W-1:0] dat_vic_data;
  output wire [ECC_WORDS-1:0] dat_vic_poison;

  // the data scrub runs as a scrub step of the tag pipe, so the interval is not used here
  /* verilator lint_off UNUSEDSIGNAL */
  input wire [REG_W-1:0] csr_scrub_cfg;
  /* verilator lint_on UNUSEDSIGNAL */

  // errors
  output wire dat_err_valid;
  output wire [ERR_W-1:0] dat_err_code;
  output wire [LA_W-1:0] dat_err_info;
  output wire [WAY_W-1:0] dat_err_way;
  output wire [ERRN_W-1:0] dat_err_ce_cnt;
  output wire [ERRN_W-1:0] dat_err_ue_cnt;

  localparam integer RET_DEPTH = 4;
  localparam integer RET_CNT_W = 3;
  localparam integer VIC_DEPTH = 2;
  localparam integer VIC_CNT_W = 2;
  localparam integer RET_W = ROB_W + DATA_W + 2;
  localparam integer VIC_W = WBB_W + DATA_W + ECC_WORDS;
  localparam integer FILL_W = 2 + DROW_W + ECC_WORDS + DATA_W;
  localparam [RET_CNT_W-1:0] RET_FULL = RET_DEPTH[RET_CNT_W-1:0];
  localparam [VIC_CNT_W-1:0] VIC_FULL = VIC_DEPTH[VIC_CNT_W-1:0];

  genvar b;
  genvar p;
  integer i;

  // per-bank wiring, bank = {select, pipe}
  wire [BANKS-1:0] bank_fill_valid;
  wire [BANKS-1:0] bank_fill_ready;
  wire [BANKS-1:0] bank_fill_arrive;
  wire [BANKS-1:0] bank_dop_arrive;
  wire [BANKS-1:0] bank_drd_arrive;
  wire [BANKS-1:0] bank_drd_pend;
  wire [BANKS-1:0] bank_vic_pend;
  wire [BANKS-1:0] bank_drd_flight;
  wire [BANKS-1:0] bank_vic_flight;
  wire [BANKS-1:0] bank_dop_credit;
  wire [BANKS-1:0] bank_drd_credit;
  wire [BANKS-1:0] bank_ret_valid;
  wire [BANKS*ROB_W-1:0] bank_ret_rob;
  wire [BANKS*DATA_W-1:0] bank_ret_data;
  wire [BANKS*2-1:0] bank_ret_resp;
  wire [BANKS-1:0] bank_vic_valid;
  wire [BANKS*WBB_W-1:0] bank_vic_wbb;
  wire [BANKS*DATA_W-1:0] bank_vic_data;
  wire [BANKS*ECC_WORDS-1:0] bank_vic_poison;
  wire [BANKS-1:0] bank_err_valid;
  wire [BANKS*ERR_W-1:0] bank_err_code;
  wire [BANKS*LA_W-1:0] bank_err_info;
  wire [BANKS*WAY_W-1:0] bank_err_way;

  // fill buffer
  wire fill_head_valid;
  wire [FILL_W-1:0] fill_head;
  wire [1:0] fill_head_bank = fill_head[FILL_W-1-:2];
  wire [DROW_W-1:0] fill_head_row = fill_head[ECC_WORDS+DATA_W+:DROW_W];
  wire [ECC_WORDS-1:0] fill_head_poison = fill_head[DATA_W+:ECC_WORDS];
  wire [DATA_W-1:0] fill_head_data = fill_head[DATA_W-1:0];
  wire fill_take = msh_fill_valid & dat_fill_ready;

  fl_rx_buf #(
      .WIDTH(FILL_W)
  ) u_fill (
      .clk(clk),
      .rst_n(rst_n),
      .in_valid(msh_fill_valid),
      .in_ready(dat_fill_ready),
      .in_data({msh_fill_bank, msh_fill_row, msh_fill_poison, msh_fill_data}),
      .out_valid(fill_head_valid),
      .out_ready(|(bank_fill_valid & bank_fill_ready)),
      .out_data(fill_head)
  );

  // Room in the return and victim queues counts entries held and reads past the array cycle.
  // A read in its array cycle is counted through the banks' flight flags, so the room seen by a
  // bank covers every earlier read of the pipe.
  reg [RET_CNT_W-1:0] ret_credit_q[0:PIPES-1];
  reg [VIC_CNT_W-1:0] vic_credit_q[0:PIPES-1];
  reg turn_q;
  wire [PIPES-1:0] ret_room;
  wire [PIPES-1:0] vic_room;
  wire [PIPES-1:0] ret_leave;
  wire [PIPES-1:0] vic_leave;

  generate
    for (p = 0; p < PIPES; p = p + 1) begin : g_pipe
      wire ret_enter = bank_drd_flight[p] | bank_drd_flight[p+2];
      wire vic_enter = bank_vic_flight[p] | bank_vic_flight[p+2];

      assign ret_room[p] = (ret_credit_q[p] + {{(RET_CNT_W - 1) {1'b0}}, ret_enter}) != RET_FULL;
      assign vic_room[p] = (vic_credit_q[p] + {{(VIC_CNT_W - 1) {1'b0}}, vic_enter}) != VIC_FULL;

      always @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          ret_credit_q[p] <= {RET_CNT_W{1'b0}};
          vic_credit_q[p] <= {VIC_CNT_W{1'b0}};
        end else begin
          if (ret_enter & ~ret_leave[p]) ret_credit_q[p] <= ret_credit_q[p] + 1'b1;
          else if (~ret_enter & ret_leave[p]) ret_credit_q[p] <= ret_credit_q[p] - 1'b1;

          if (vic_enter & ~vic_leave[p]) vic_credit_q[p] <= vic_credit_q[p] + 1'b1;
          else if (~vic_enter & vic_leave[p]) vic_credit_q[p] <= vic_credit_q[p] - 1'b1;
        end
      end
    end
  endgenerate

  // the two banks of a pipe alternate in the cycles in which both want the same queue
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) turn_q <= 1'b0;
    else turn_q <= ~turn_q;
  end

  // banks
  generate
    for (b = 0; b < BANKS; b = b + 1) begin : g_bank
      localparam integer PIPE = b % PIPES;
      localparam integer SELECT = b / PIPES;
      localparam integer PEER = (b + PIPES) % BANKS;

      wire dop_here = tag_dop_bank[PIPE] == (SELECT != 0);
      wire drd_here = tag_drd_bank[PIPE] == (SELECT != 0);
      wire peer_drd_want = bank_drd_pend[PEER] | (tag_drd_valid[PIPE] & ~drd_here);
      wire peer_vic_want = bank_vic_pend[PEER] |
          (tag_dop_valid[PIPE] & tag_dop_fire[PIPE] & tag_dop_rd[PIPE] & ~dop_here);

      assign bank_fill_valid[b] = fill_head_valid & (fill_head_bank == b);
      assign bank_fill_arrive[b] = fill_take & (msh_fill_bank == b);
      assign bank_dop_arrive[b] = tag_dop_valid[PIPE] & tag_dop_fire[PIPE] & dop_here;
      assign bank_drd_arrive[b] = tag_drd_valid[PIPE] & drd_here;
      assign dat_dop_credit[PIPE*2+SELECT] = bank_dop_credit[b];
      assign dat_drd_credit[PIPE*2+SELECT] = bank_drd_credit[b];

      fl_dat_bank #(
          .BUILD(BUILD)
      ) u_bank (
          .clk(clk),
          .rst_n(rst_n),
          .fill_valid(bank_fill_valid[b]),
          .fill_ready(bank_fill_ready[b]),
          .fill_arrive(bank_fill_arrive[b]),
          .fill_arrive_row(msh_fill_row),
          .fill_row(fill_head_row),
          .fill_data(fill_head_data),
          .fill_poison(fill_head_poison),
          .dop_arrive(bank_dop_arrive[b]),
          .dop_row(tag_dop_row[PIPE*DROW_W+:DROW_W]),
          .dop_rd(tag_dop_rd[PIPE]),
          .dop_wbb(wbb_credit_idx[PIPE*WBB_W+:WBB_W]),
          .dop_wr(tag_dop_wr[PIPE]),
          .dop_data(tag_dop_data[PIPE*DATA_W+:DATA_W]),
          .dop_strb(tag_dop_strb[PIPE*STRB_W+:STRB_W]),
          .dop_addr(tag_dop_addr[PIPE*LA_W+:LA_W]),
          .drd_arrive(bank_drd_arrive[b]),
          .drd_row(tag_drd_row[PIPE*DROW_W+:DROW_W]),
          .drd_rob(tag_drd_rob[PIPE*ROB_W+:ROB_W]),
          .drd_addr(tag_drd_addr[PIPE*LA_W+:LA_W]),
          .ret_room(ret_room[PIPE]),
          .vic_room(vic_room[PIPE]),
          .turn(turn_q == (SELECT != 0)),
          .peer_drd_want(peer_drd_want),
          .peer_vic_want(peer_vic_want),
          .drd_pend(bank_drd_pend[b]),
          .vic_pend(bank_vic_pend[b]),
          .drd_flight(bank_drd_flight[b]),
          .vic_flight(bank_vic_flight[b]),
          .dop_credit(bank_dop_credit[b]),
          .drd_credit(bank_drd_credit[b]),
          .ret_valid(bank_ret_valid[b]),
          .ret_rob(bank_ret_rob[b*ROB_W+:ROB_W]),
          .ret_data(bank_ret_data[b*DATA_W+:DATA_W]),
          .ret_resp(bank_ret_resp[b*2+:2]),
          .vic_valid(bank_vic_valid[b]),
          .vic_wbb(bank_vic_wbb[b*WBB_W+:WBB_W]),
          .vic_data(bank_vic_data[b*DATA_W+:DATA_W]),
          .vic_poison(bank_vic_poison[b*ECC_WORDS+:ECC_WORDS]),
          .err_valid(bank_err_valid[b]),
          .err_code(bank_err_code[b*ERR_W+:ERR_W]),
          .err_info(bank_err_info[b*LA_W+:LA_W]),
          .err_way(bank_err_way[b*WAY_W+:WAY_W])
      );
    end
  endgenerate

  // return and victim queues, one of each per pipe, and the output registers
  // A result goes straight into the output register when its queue is empty and the register is
  // free, so the queue adds no cycle to a hit.
  wire [PIPES*RET_W-1:0] ret_head;
  wire [PIPES*RET_CNT_W-1:0] ret_count;
  wire [PIPES*VIC_W-1:0] vic_head;
  wire [PIPES*VIC_CNT_W-1:0] vic_count;
  wire [PIPES*RET_W-1:0] ret_next;
  wire [PIPES*VIC_W-1:0] vic_next;
  wire [PIPES-1:0] ret_avail;
  wire [PIPES-1:0] vic_avail;
  wire [PIPES-1:0] ret_held;
  wire [PIPES-1:0] vic_held;

  reg ret_turn_q;
  reg ret_valid_q;
  reg [RET_W-1:0] ret_q;
  reg vic_turn_q;
  reg vic_valid_q;
  reg [VIC_W-1:0] vic_q;

  wire ret_free = ~ret_valid_q | axs_dret_ready;
  wire ret_pick = (ret_avail[0] & ret_avail[1]) ? ret_turn_q : ret_avail[1];
  wire ret_load = ret_free & (|ret_avail);
  wire vic_pick = (vic_avail[0] & vic_avail[1]) ? vic_turn_q : vic_avail[1];
  wire vic_load = |vic_avail;

  assign ret_leave[0] = ret_load & ~ret_pick;
  assign ret_leave[1] = ret_load & ret_pick;
  assign vic_leave[0] = vic_load & ~vic_pick;
  assign vic_leave[1] = vic_load & vic_pick;

  generate
    for (p = 0; p < PIPES; p = p + 1) begin : g_queue
      // at most one bank of a pipe returns per cycle, because the banks of a pipe take turns
      wire from_high = bank_ret_valid[p+2];
      wire ret_push = bank_ret_valid[p] | bank_ret_valid[p+2];
      wire [RET_W-1:0] ret_entry = from_high ?
          {bank_ret_rob[(p+2)*ROB_W+:ROB_W], bank_ret_resp[(p+2)*2+:2], bank_ret_data[(p+2)*DATA_W+:DATA_W]} :
          {bank_ret_rob[p*ROB_W+:ROB_W], bank_ret_resp[p*2+:2], bank_ret_data[p*DATA_W+:DATA_W]};
      wire vic_high = bank_vic_valid[p+2];
      wire vic_push = bank_vic_valid[p] | bank_vic_valid[p+2];
      wire [VIC_W-1:0] vic_entry = vic_high ?
          {bank_vic_wbb[(p+2)*WBB_W+:WBB_W], bank_vic_poison[(p+2)*ECC_WORDS+:ECC_WORDS], bank_vic_data[(p+2)*DATA_W+:DATA_W]} :
          {bank_vic_wbb[p*WBB_W+:WBB_W], bank_vic_poison[p*ECC_WORDS+:ECC_WORDS], bank_vic_data[p*DATA_W+:DATA_W]};

      assign ret_held[p] = ret_count[p*RET_CNT_W+:RET_CNT_W] != {RET_CNT_W{1'b0}};
      assign vic_held[p] = vic_count[p*VIC_CNT_W+:VIC_CNT_W] != {VIC_CNT_W{1'b0}};
      assign ret_avail[p] = ret_held[p] | ret_push;
      assign vic_avail[p] = vic_held[p] | vic_push;
      assign ret_next[p*RET_W+:RET_W] = ret_held[p] ? ret_head[p*RET_W+:RET_W] : ret_entry;
      assign vic_next[p*VIC_W+:VIC_W] = vic_held[p] ? vic_head[p*VIC_W+:VIC_W] : vic_entry;

      fl_dat_fifo #(
          .WIDTH(RET_W),
          .DEPTH(RET_DEPTH),
          .CNT_W(RET_CNT_W)
      ) u_ret (
          .clk(clk),
          .rst_n(rst_n),
          .push(ret_push & (ret_held[p] | ~ret_leave[p])),
          .push_data(ret_entry),
          .pop(ret_leave[p] & ret_held[p]),
          .head(ret_head[p*RET_W+:RET_W]),
          .count(ret_count[p*RET_CNT_W+:RET_CNT_W])
      );

      fl_dat_fifo #(
          .WIDTH(VIC_W),
          .DEPTH(VIC_DEPTH),
          .CNT_W(VIC_CNT_W)
      ) u_vic (
          .clk(clk),
          .rst_n(rst_n),
          .push(vic_push & (vic_held[p] | ~vic_leave[p])),
          .push_data(vic_entry),
          .pop(vic_leave[p] & vic_held[p]),
          .head(vic_head[p*VIC_W+:VIC_W]),
          .count(vic_count[p*VIC_CNT_W+:VIC_CNT_W])
      );
    end
  endgenerate

  // read return: round robin, held while the slave stalls
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ret_turn_q  <= 1'b0;
      ret_valid_q <= 1'b0;
      vic_turn_q  <= 1'b0;
      vic_valid_q <= 1'b0;
    end else begin
      if (ret_free) ret_valid_q <= ret_load;
      if (ret_load) ret_turn_q <= ~ret_pick;
      vic_valid_q <= vic_load;
      if (vic_load) vic_turn_q <= ~vic_pick;
    end
  end

  always @(posedge clk) begin
    if (ret_load) ret_q <= ret_pick ? ret_next[RET_W+:RET_W] : ret_next[RET_W-1:0];
    if (vic_load) vic_q <= vic_pick ? vic_next[VIC_W+:VIC_W] : vic_next[VIC_W-1:0];
  end

  assign dat_rret_valid = ret_valid_q;
  assign dat_rret_data = ret_q[DATA_W-1:0];
  assign dat_rret_resp = ret_q[DATA_W+:2];
  assign dat_rret_rob = ret_q[DATA_W+2+:ROB_W];
  assign dat_vic_valid = vic_valid_q;
  assign dat_vic_data = vic_q[DATA_W-1:0];
  assign dat_vic_poison = vic_q[DATA_W+:ECC_WORDS];
  assign dat_vic_wbb = vic_q[DATA_W+ECC_WORDS+:WBB_W];

  // error log: one pending event per bank, taken round robin. A bank that reports again while its
  // event waits adds to that event's counts, so every event is counted and the first one is kept.
  // An event waits at most BANKS cycles, so a count never passes BANKS.
  reg [BANKS-1:0] err_pend_q;
  reg [ERR_W-1:0] err_pend_code_q[0:BANKS-1];
  reg [LA_W-1:0] err_pend_info_q[0:BANKS-1];
  reg [WAY_W-1:0] err_pend_way_q[0:BANKS-1];
  reg [ERRN_W-1:0] err_pend_ce_q[0:BANKS-1];
  reg [ERRN_W-1:0] err_pend_ue_q[0:BANKS-1];
  reg [1:0] err_turn_q;
  reg err_valid_q;
  reg [ERR_W-1:0] err_code_q;
  reg [LA_W-1:0] err_info_q;
  reg [WAY_W-1:0] err_way_q;
  reg [ERRN_W-1:0] err_ce_q;
  reg [ERRN_W-1:0] err_ue_q;
  reg err_take;
  reg [1:0] err_pick;
  reg [1:0] err_probe;
  reg [BANKS-1:0] err_taken;
  reg [BANKS-1:0] err_load;
  reg [BANKS-1:0] err_add;
  reg [BANKS-1:0] err_new_ce;
  reg [BANKS-1:0] err_new_ue;

  always @(*) begin
    err_take = 1'b0;
    err_pick = err_turn_q;
    for (i = BANKS - 1; i >= 0; i = i - 1) begin
      err_probe = err_turn_q + i[1:0];
      if (err_pend_q[err_probe]) begin
        err_take = 1'b1;
        err_pick = err_probe;
      end
    end
    for (i = 0; i < BANKS; i = i + 1) begin
      err_taken[i] = err_take & (err_pick == i[1:0]);
      err_load[i] = bank_err_valid[i] & (~err_pend_q[i] | err_taken[i]);
      err_add[i] = bank_err_valid[i] & err_pend_q[i] & ~err_taken[i];
      err_new_ce[i] = bank_err_code[i*ERR_W+:ERR_W] == ERR_DATA_CE;
      err_new_ue[i] = bank_err_code[i*ERR_W+:ERR_W] == ERR_DATA_UE;
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      err_pend_q <= {BANKS{1'b0}};
      err_turn_q <= 2'd0;
      err_valid_q <= 1'b0;
      err_ce_q <= {ERRN_W{1'b0}};
      err_ue_q <= {ERRN_W{1'b0}};
      for (i = 0; i < BANKS; i = i + 1) begin
        err_pend_ce_q[i] <= {ERRN_W{1'b0}};
        err_pend_ue_q[i] <= {ERRN_W{1'b0}};
      end
    end else begin
      for (i = 0; i < BANKS; i = i + 1) begin
        if (err_load[i]) begin
          err_pend_q[i] <= 1'b1;
          err_pend_ce_q[i] <= {{(ERRN_W - 1) {1'b0}}, err_new_ce[i]};
          err_pend_ue_q[i] <= {{(ERRN_W - 1) {1'b0}}, err_new_ue[i]};
        end else if (err_add[i]) begin
          err_pend_ce_q[i] <= err_pend_ce_q[i] + {{(ERRN_W - 1) {1'b0}}, err_new_ce[i]};
          err_pend_ue_q[i] <= err_pend_ue_q[i] + {{(ERRN_W - 1) {1'b0}}, err_new_ue[i]};
        end else if (err_taken[i]) begin
          err_pend_q[i] <= 1'b0;
        end
      end
      err_valid_q <= err_take;
      err_ce_q <= err_take ? err_pend_ce_q[err_pick] : {ERRN_W{1'b0}};
      err_ue_q <= err_take ? err_pend_ue_q[err_pick] : {ERRN_W{1'b0}};
      if (err_take) err_turn_q <= err_pick + 1'b1;
    end
  end

  always @(posedge clk) begin
    for (i = 0; i < BANKS; i = i + 1) begin
      if (err_load[i]) begin
        err_pend_code_q[i] <= bank_err_code[i*ERR_W+:ERR_W];
        err_pend_info_q[i] <= bank_err_info[i*LA_W+:LA_W];
        err_pend_way_q[i]  <= bank_err_way[i*WAY_W+:WAY_W];
      end
    end
    if (err_take) begin
      err_code_q <= err_pend_code_q[err_pick];
      err_info_q <= err_pend_info_q[err_pick];
      err_way_q  <= err_pend_way_q[err_pick];
    end
  end

  assign dat_err_valid  = err_valid_q;
  assign dat_err_code   = err_code_q;
  assign dat_err_info   = err_info_q;
  assign dat_err_way    = err_way_q;
  assign dat_err_ce_cnt = err_ce_q;
  assign dat_err_ue_cnt = err_ue_q;

endmodule
