module fl_dat (
    clk,
    rst_n,
    tag_drd_valid,
    dat_drd_ready,
    tag_drd_bank,
    tag_drd_row,
    tag_drd_rob,
    tag_drd_addr,
    tag_dop_valid,
    dat_dop_ready,
    tag_dop_bank,
    tag_dop_row,
    tag_dop_rd,
    tag_dop_wbb,
    tag_dop_wr,
    tag_dop_data,
    tag_dop_strb,
    tag_dop_addr,
    tag_dop_fire,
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

  // read hits per pipe, from stage 4
  input wire [PIPES-1:0] tag_drd_valid;
  output wire [PIPES-1:0] dat_drd_ready;
  input wire [PIPES-1:0] tag_drd_bank;
  input wire [PIPES*DROW_W-1:0] tag_drd_row;
  input wire [PIPES*ROB_W-1:0] tag_drd_rob;
  input wire [PIPES*LA_W-1:0] tag_drd_addr;

  // operations per pipe, at commit
  input wire [PIPES-1:0] tag_dop_valid;
  output wire [PIPES-1:0] dat_dop_ready;
  input wire [PIPES-1:0] tag_dop_bank;
  input wire [PIPES*DROW_W-1:0] tag_dop_row;
  input wire [PIPES-1:0] tag_dop_rd;
  input wire [PIPES*WBB_W-1:0] tag_dop_wbb;
  input wire [PIPES-1:0] tag_dop_wr;
  input wire [PIPES*DATA_W-1:0] tag_dop_data;
  input wire [PIPES*STRB_W-1:0] tag_dop_strb;
  input wire [PIPES*LA_W-1:0] tag_dop_addr;
  input wire [PIPES-1:0] tag_dop_fire;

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
  localparam [RET_CNT_W-1:0] RET_FULL = RET_DEPTH[RET_CNT_W-1:0];
  localparam [VIC_CNT_W-1:0] VIC_FULL = VIC_DEPTH[VIC_CNT_W-1:0];

  genvar b;
  genvar p;
  integer i;

  // per-bank wiring, bank = {select, pipe}
  wire [BANKS-1:0] bank_fill_ready;
  wire [BANKS-1:0] bank_dop_ready;
  wire [BANKS-1:0] bank_drd_ready;
  wire [BANKS-1:0] bank_fill_valid;
  wire [BANKS-1:0] bank_fill_go;
  wire [BANKS-1:0] bank_dop_valid;
  wire [BANKS-1:0] bank_dop_go;
  wire [BANKS-1:0] bank_drd_go;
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

  // credits for the return and victim queues count reads in flight as well as entries held
  reg [RET_CNT_W-1:0] ret_credit_q[0:PIPES-1];
  reg [VIC_CNT_W-1:0] vic_credit_q[0:PIPES-1];
  wire [PIPES-1:0] ret_pop;
  wire [PIPES-1:0] vic_pop;
  wire [PIPES-1:0] drd_go;
  wire [PIPES-1:0] dop_go;

  assign dat_fill_ready = bank_fill_ready[msh_fill_bank];

  generate
    for (p = 0; p < PIPES; p = p + 1) begin : g_pipe
      wire drd_bank_ready = tag_drd_bank[p] ? bank_drd_ready[p+2] : bank_drd_ready[p];
      wire dop_bank_ready = tag_dop_bank[p] ? bank_dop_ready[p+2] : bank_dop_ready[p];

      assign dat_drd_ready[p] = drd_bank_ready & (ret_credit_q[p] != RET_FULL);
      assign dat_dop_ready[p] = dop_bank_ready & (vic_credit_q[p] != VIC_FULL);
      assign drd_go[p] = tag_drd_valid[p] & dat_drd_ready[p];
      assign dop_go[p] = tag_dop_valid[p] & tag_dop_fire[p] & dat_dop_ready[p];

      always @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          ret_credit_q[p] <= {RET_CNT_W{1'b0}};
          vic_credit_q[p] <= {VIC_CNT_W{1'b0}};
        end else begin
          if (drd_go[p] & ~ret_pop[p]) ret_credit_q[p] <= ret_credit_q[p] + 1'b1;
          else if (~drd_go[p] & ret_pop[p]) ret_credit_q[p] <= ret_credit_q[p] - 1'b1;

          if (dop_go[p] & tag_dop_rd[p] & ~vic_pop[p]) vic_credit_q[p] <= vic_credit_q[p] + 1'b1;
          else if (~(dop_go[p] & tag_dop_rd[p]) & vic_pop[p])
            vic_credit_q[p] <= vic_credit_q[p] - 1'b1;
        end
      end
    end
  endgenerate

  // banks
  generate
    for (b = 0; b < BANKS; b = b + 1) begin : g_bank
      localparam integer PIPE = b % PIPES;
      localparam integer SELECT = b / PIPES;

      assign bank_fill_valid[b] = msh_fill_valid & (msh_fill_bank == b);
      assign bank_fill_go[b] = bank_fill_valid[b] & dat_fill_ready;
      assign bank_dop_valid[b] = tag_dop_valid[PIPE] & (tag_dop_bank[PIPE] == (SELECT != 0));
      assign bank_dop_go[b] = dop_go[PIPE] & (tag_dop_bank[PIPE] == (SELECT != 0));
      assign bank_drd_go[b] = drd_go[PIPE] & (tag_drd_bank[PIPE] == (SELECT != 0));

      fl_dat_bank #(
          .BUILD(BUILD)
      ) u_bank (
          .clk(clk),
          .rst_n(rst_n),
          .fill_valid(bank_fill_valid[b]),
          .fill_go(bank_fill_go[b]),
          .fill_ready(bank_fill_ready[b]),
          .fill_row(msh_fill_row),
          .fill_data(msh_fill_data),
          .fill_poison(msh_fill_poison),
          .dop_valid(bank_dop_valid[b]),
          .dop_go(bank_dop_go[b]),
          .dop_ready(bank_dop_ready[b]),
          .dop_row(tag_dop_row[PIPE*DROW_W+:DROW_W]),
          .dop_rd(tag_dop_rd[PIPE]),
          .dop_wbb(tag_dop_wbb[PIPE*WBB_W+:WBB_W]),
          .dop_wr(tag_dop_wr[PIPE]),
          .dop_data(tag_dop_data[PIPE*DATA_W+:DATA_W]),
          .dop_strb(tag_dop_strb[PIPE*STRB_W+:STRB_W]),
          .dop_addr(tag_dop_addr[PIPE*LA_W+:LA_W]),
          .drd_go(bank_drd_go[b]),
          .drd_ready(bank_drd_ready[b]),
          .drd_row(tag_drd_row[PIPE*DROW_W+:DROW_W]),
          .drd_rob(tag_drd_rob[PIPE*ROB_W+:ROB_W]),
          .drd_addr(tag_drd_addr[PIPE*LA_W+:LA_W]),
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

  // return and victim queues, one of each per pipe
  wire [PIPES*RET_W-1:0] ret_head;
  wire [PIPES*RET_CNT_W-1:0] ret_count;
  wire [PIPES*VIC_W-1:0] vic_head;
  wire [PIPES*VIC_CNT_W-1:0] vic_count;
  wire [PIPES-1:0] ret_ready_next;
  wire [PIPES-1:0] vic_ready_next;

  generate
    for (p = 0; p < PIPES; p = p + 1) begin : g_queue
      // at most one bank of a pipe returns per cycle, because a pipe issues one read per cycle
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

      fl_dat_fifo #(
          .WIDTH(RET_W),
          .DEPTH(RET_DEPTH),
          .CNT_W(RET_CNT_W)
      ) u_ret (
          .clk(clk),
          .rst_n(rst_n),
          .push(ret_push),
          .push_data(ret_entry),
          .pop(ret_pop[p]),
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
          .push(vic_push),
          .push_data(vic_entry),
          .pop(vic_pop[p]),
          .head(vic_head[p*VIC_W+:VIC_W]),
          .count(vic_count[p*VIC_CNT_W+:VIC_CNT_W])
      );

      // a queue holds an entry next cycle if it gains one or keeps one after the pop
      assign ret_ready_next[p] = ret_push |
          (ret_count[p*RET_CNT_W+:RET_CNT_W] > {{(RET_CNT_W - 1) {1'b0}}, ret_pop[p]});
      assign vic_ready_next[p] = vic_push |
          (vic_count[p*VIC_CNT_W+:VIC_CNT_W] > {{(VIC_CNT_W - 1) {1'b0}}, vic_pop[p]});
    end
  endgenerate

  // The queue choice of the read return and of the victim data is registered from the queues'
  // next state, one select flop per group of bits, so that each output bit is one mux behind
  // its queue head with no buffer tree on the select.
  localparam integer GROUP_W = 16;
  localparam integer RET_GROUPS = (RET_W + GROUP_W - 1) / GROUP_W;
  localparam integer VIC_GROUPS = (VIC_W + GROUP_W - 1) / GROUP_W;

  // read return: round robin, held while the slave stalls
  reg ret_turn_q;
  reg ret_valid_q;
  (* dont_touch = "true" *) reg [RET_GROUPS-1:0] ret_sel_q;
  wire ret_sel = ret_sel_q[0];
  wire ret_go = ret_valid_q & axs_dret_ready;
  wire ret_hold_next = ret_valid_q & ~axs_dret_ready;
  wire ret_turn_next = ret_go ? ~ret_sel : ret_turn_q;
  wire ret_sel_next = ret_hold_next ? ret_sel :
      (ret_ready_next[0] & ret_ready_next[1]) ? ret_turn_next : ret_ready_next[1];
  wire [RET_W-1:0] ret_out;

  assign dat_rret_valid = ret_valid_q;
  assign dat_rret_data = ret_out[DATA_W-1:0];
  assign dat_rret_resp = ret_out[DATA_W+:2];
  assign dat_rret_rob = ret_out[DATA_W+2+:ROB_W];
  assign ret_pop[0] = ret_go & ~ret_sel;
  assign ret_pop[1] = ret_go & ret_sel;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ret_turn_q <= 1'b0;
      ret_valid_q <= 1'b0;
      ret_sel_q <= {RET_GROUPS{1'b0}};
    end else begin
      ret_turn_q <= ret_turn_next;
      ret_valid_q <= |ret_ready_next;
      ret_sel_q <= {RET_GROUPS{ret_sel_next}};
    end
  end

  // victim data: no backpressure, one per cycle
  reg vic_turn_q;
  reg vic_valid_q;
  (* dont_touch = "true" *) reg [VIC_GROUPS-1:0] vic_sel_q;
  wire vic_sel = vic_sel_q[0];
  wire vic_turn_next = vic_valid_q ? ~vic_sel : vic_turn_q;
  wire vic_sel_next = (vic_ready_next[0] & vic_ready_next[1]) ? vic_turn_next : vic_ready_next[1];
  wire [VIC_W-1:0] vic_out;

  assign dat_vic_valid = vic_valid_q;
  assign dat_vic_data = vic_out[DATA_W-1:0];
  assign dat_vic_poison = vic_out[DATA_W+:ECC_WORDS];
  assign dat_vic_wbb = vic_out[DATA_W+ECC_WORDS+:WBB_W];
  assign vic_pop[0] = vic_valid_q & ~vic_sel;
  assign vic_pop[1] = vic_valid_q & vic_sel;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      vic_turn_q <= 1'b0;
      vic_valid_q <= 1'b0;
      vic_sel_q <= {VIC_GROUPS{1'b0}};
    end else begin
      vic_turn_q <= vic_turn_next;
      vic_valid_q <= |vic_ready_next;
      vic_sel_q <= {VIC_GROUPS{vic_sel_next}};
    end
  end

  genvar g;
  generate
    for (g = 0; g < RET_GROUPS; g = g + 1) begin : g_ret
      localparam integer LO = g * GROUP_W;
      localparam integer N = (RET_W - LO < GROUP_W) ? RET_W - LO : GROUP_W;
      assign ret_out[LO+:N] = ret_sel_q[g] ? ret_head[RET_W+LO+:N] : ret_head[LO+:N];
    end
    for (g = 0; g < VIC_GROUPS; g = g + 1) begin : g_vic
      localparam integer LO = g * GROUP_W;
      localparam integer N = (VIC_W - LO < GROUP_W) ? VIC_W - LO : GROUP_W;
      assign vic_out[LO+:N] = vic_sel_q[g] ? vic_head[VIC_W+LO+:N] : vic_head[LO+:N];
    end
  endgenerate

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
      err_pend_q  <= {BANKS{1'b0}};
      err_turn_q  <= 2'd0;
      err_valid_q <= 1'b0;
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
      err_ce_q   <= err_pend_ce_q[err_pick];
      err_ue_q   <= err_pend_ue_q[err_pick];
    end
  end

  assign dat_err_valid  = err_valid_q;
  assign dat_err_code   = err_code_q;
  assign dat_err_info   = err_info_q;
  assign dat_err_way    = err_way_q;
  assign dat_err_ce_cnt = err_valid_q ? err_ce_q : {ERRN_W{1'b0}};
  assign dat_err_ue_cnt = err_valid_q ? err_ue_q : {ERRN_W{1'b0}};

endmodule
