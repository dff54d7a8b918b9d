module fl_csr_err (
    clk,
    rst_n,
    tag_err_valid,
    tag_err_ce_cnt,
    tag_err_ue_cnt,
    tag_err_code,
    tag_err_info,
    dat_err_valid,
    dat_err_way,
    dat_err_ce_cnt,
    dat_err_ue_cnt,
    dat_err_code,
    dat_err_info,
    msh_err_valid,
    msh_err_code,
    msh_err_info,
    mem_err_valid,
    mem_err_code,
    mem_err_info,
    wbb_perr_valid,
    wbb_perr_addr,
    csr_stat_clear,
    csr_valid_clear,
    csr_ovf_clear,
    csr_pq_pop,
    csr_pq_ovf_clear,
    csr_err_valid,
    csr_err_ovf,
    csr_err_type,
    csr_err_way,
    csr_err_set,
    csr_err_addr,
    csr_ce_count,
    csr_ue_count,
    csr_pq_valid,
    csr_pq_head,
    csr_pq_count,
    csr_pq_ovf,
    csr_err_int
);
  parameter integer BUILD = 0;

  `include "fl_params.vh"
  `include "fl_defs.vh"
  `include "fl_regs.vh"

  localparam integer ERR_CNT_W = 16;
  localparam integer PQ_CNT_W = 4;

  input wire clk;
  input wire rst_n;

  // error events
  input wire [PIPES-1:0] tag_err_valid;
  input wire [PIPES*(WAY_W+1)-1:0] tag_err_ce_cnt;
  input wire [PIPES*(WAY_W+1)-1:0] tag_err_ue_cnt;
  input wire [PIPES*ERR_W-1:0] tag_err_code;
  input wire [PIPES*LA_W-1:0] tag_err_info;
  input wire dat_err_valid;
  input wire [WAY_W-1:0] dat_err_way;
  input wire [2:0] dat_err_ce_cnt;
  input wire [2:0] dat_err_ue_cnt;
  input wire [ERR_W-1:0] dat_err_code;
  input wire [LA_W-1:0] dat_err_info;
  input wire msh_err_valid;
  input wire [ERR_W-1:0] msh_err_code;
  input wire [LA_W-1:0] msh_err_info;
  input wire mem_err_valid;
  input wire [ERR_W-1:0] mem_err_code;
  input wire [LA_W-1:0] mem_err_info;
  input wire wbb_perr_valid;
  input wire [LA_W-1:0] wbb_perr_addr;

  // register writes and reads
  input wire csr_stat_clear;
  input wire csr_valid_clear;
  input wire csr_ovf_clear;
  input wire csr_pq_pop;
  input wire csr_pq_ovf_clear;

  // error log, counts and poisoned-address queue
  output wire csr_err_valid;
  output wire csr_err_ovf;
  output wire [ERR_W-1:0] csr_err_type;
  output wire [WAY_W-1:0] csr_err_way;
  output wire [SET_W-1:0] csr_err_set;
  output wire [LA_W-1:0] csr_err_addr;
  output wire [ERR_CNT_W-1:0] csr_ce_count;
  output wire [ERR_CNT_W-1:0] csr_ue_count;
  output wire csr_pq_valid;
  output wire [LA_W-1:0] csr_pq_head;
  output wire [PQ_CNT_W-1:0] csr_pq_count;
  output wire csr_pq_ovf;

  // interrupt causes raised by errors
  output wire [FL_INT_W-1:0] csr_err_int;

  localparam integer PQ_PTR_W = 3;
  localparam [PQ_CNT_W-1:0] PQ_FULL = FL_PQ_DEPTH[PQ_CNT_W-1:0];

  // error sources: both tag pipes, data banks, mshr fills, memory writes, poisoned write-backs
  localparam integer SRCS = 6;
  localparam integer SRC_DAT = 2;
  localparam integer SRC_MSH = 3;
  localparam integer SRC_MEM = 4;
  localparam integer SRC_WBB = 5;

  integer k;

  reg [ERR_CNT_W-1:0] csr_ce_count_q;
  reg [ERR_CNT_W-1:0] csr_ue_count_q;
  reg csr_err_valid_q;
  reg csr_err_ovf_q;
  reg [ERR_W-1:0] csr_err_type_q;
  reg [WAY_W-1:0] csr_err_way_q;
  reg [SET_W-1:0] csr_err_set_q;
  reg [LA_W-1:0] csr_err_addr_q;
  reg [LA_W-1:0] csr_pq_q[0:FL_PQ_DEPTH-1];
  reg [PQ_PTR_W-1:0] csr_pq_rd_q;
  reg [PQ_PTR_W-1:0] csr_pq_wr_q;
  reg [PQ_CNT_W-1:0] csr_pq_count_q;
  reg csr_pq_ovf_q;

  // error events of this cycle
  wire [SET_W-1:0] csr_dat_set;

  fl_set_hash #(
      .BUILD(BUILD)
  ) u_dat_set (
      .line_addr(dat_err_info),
      .set(csr_dat_set)
  );

  wire [SRCS-1:0] csr_ev_valid = {
    wbb_perr_valid, mem_err_valid, msh_err_valid, dat_err_valid, tag_err_valid[1], tag_err_valid[0]
  };
  wire [SRCS*ERR_W-1:0] csr_ev_code = {
    ERR_POISON_WB, mem_err_code, msh_err_code, dat_err_code, tag_err_code[ERR_W+:ERR_W], tag_err_code[0+:ERR_W]
  };

  // tag events carry set and way, data events the line address and way
  reg [SRCS*SET_W-1:0] csr_ev_set;
  reg [SRCS*WAY_W-1:0] csr_ev_way;
  reg [SRCS*LA_W-1:0] csr_ev_addr;
  always @(*) begin
    csr_ev_set  = {(SRCS * SET_W) {1'b0}};
    csr_ev_way  = {(SRCS * WAY_W) {1'b0}};
    csr_ev_addr = {(SRCS * LA_W) {1'b0}};
    for (k = 0; k < PIPES; k = k + 1) begin
      csr_ev_set[k*SET_W+:SET_W] = tag_err_info[k*LA_W+WAY_W+:SET_W];
      csr_ev_way[k*WAY_W+:WAY_W] = tag_err_info[k*LA_W+:WAY_W];
    end
    csr_ev_set[SRC_DAT*SET_W+:SET_W] = csr_dat_set;
    csr_ev_way[SRC_DAT*WAY_W+:WAY_W] = dat_err_way;
    csr_ev_addr[SRC_DAT*LA_W+:LA_W]  = dat_err_info;
    csr_ev_addr[SRC_MSH*LA_W+:LA_W]  = msh_err_info;
    csr_ev_addr[SRC_MEM*LA_W+:LA_W]  = mem_err_info;
    csr_ev_addr[SRC_WBB*LA_W+:LA_W]  = wbb_perr_addr;
  end

  // classes, the captured event (highest code) and the interrupt causes
  reg [5:0] csr_ce_new;
  reg [5:0] csr_ue_new;
  reg [2:0] csr_ev_count;
  reg csr_pick_valid;
  reg [ERR_W-1:0] csr_pick_code;
  reg [SET_W-1:0] csr_pick_set;
  reg [WAY_W-1:0] csr_pick_way;
  reg [LA_W-1:0] csr_pick_addr;
  reg [FL_INT_W-1:0] csr_int_set;
  always @(*) begin
    csr_ce_new = 6'd0;
    csr_ue_new = 6'd0;
    csr_ev_count = 3'd0;
    csr_pick_valid = 1'b0;
    csr_pick_code = {ERR_W{1'b0}};
    csr_pick_set = {SET_W{1'b0}};
    csr_pick_way = {WAY_W{1'b0}};
    csr_pick_addr = {LA_W{1'b0}};
    csr_int_set = {FL_INT_W{1'b0}};
    for (k = 0; k < SRCS; k = k + 1) begin
      if (csr_ev_valid[k]) begin
        csr_ev_count = csr_ev_count + 1'b1;
        if (k < PIPES) begin
          // a tag record stands for every error way of its commit
          csr_ce_new = csr_ce_new + {{(5 - WAY_W) {1'b0}}, tag_err_ce_cnt[k*(WAY_W+1)+:WAY_W+1]};
          csr_ue_new = csr_ue_new + {{(5 - WAY_W) {1'b0}}, tag_err_ue_cnt[k*(WAY_W+1)+:WAY_W+1]};
          csr_int_set[FL_INT_CE_BIT] = csr_int_set[FL_INT_CE_BIT] | (|tag_err_ce_cnt[k*(WAY_W+1)+:WAY_W+1]);
          csr_int_set[FL_INT_UE_BIT] = csr_int_set[FL_INT_UE_BIT] | (|tag_err_ue_cnt[k*(WAY_W+1)+:WAY_W+1]);
        end else if (k == SRC_DAT) begin
          // a data record stands for the events its bank gathered
          csr_ce_new = csr_ce_new + {3'd0, dat_err_ce_cnt};
          csr_ue_new = csr_ue_new + {3'd0, dat_err_ue_cnt};
          csr_int_set[FL_INT_CE_BIT] = csr_int_set[FL_INT_CE_BIT] | (|dat_err_ce_cnt);
          csr_int_set[FL_INT_UE_BIT] = csr_int_set[FL_INT_UE_BIT] | (|dat_err_ue_cnt);
        end else begin
        case (csr_ev_code[k*ERR_W+:ERR_W])
          ERR_TAG_CE, ERR_DATA_CE, ERR_RSTATE: begin
            csr_ce_new = csr_ce_new + 1'b1;
            csr_int_set[FL_INT_CE_BIT] = 1'b1;
          end
          ERR_FILL: begin
            csr_ue_new = csr_ue_new + 1'b1;
            csr_int_set[FL_INT_FILL_ERR_BIT] = 1'b1;
          end
          ERR_MEM_WRITE: begin
            csr_ue_new = csr_ue_new + 1'b1;
            csr_int_set[FL_INT_WRITE_ERR_BIT] = 1'b1;
          end
          default: begin
            csr_ue_new = csr_ue_new + 1'b1;
            csr_int_set[FL_INT_UE_BIT] = 1'b1;
          end
        endcase
        end
        if (!csr_pick_valid || (csr_ev_code[k*ERR_W+:ERR_W] > csr_pick_code)) begin
          csr_pick_valid = 1'b1;
          csr_pick_code  = csr_ev_code[k*ERR_W+:ERR_W];
          csr_pick_set   = csr_ev_set[k*SET_W+:SET_W];
          csr_pick_way   = csr_ev_way[k*WAY_W+:WAY_W];
          csr_pick_addr  = csr_ev_addr[k*LA_W+:LA_W];
        end
      end
    end
    csr_int_set[FL_INT_POISON_BIT] = wbb_perr_valid;
  end

  // saturating event counts
  wire [ERR_CNT_W:0] csr_ce_sum = {1'b0, csr_ce_count_q} + {{(ERR_CNT_W - 5) {1'b0}}, csr_ce_new};
  wire [ERR_CNT_W:0] csr_ue_sum = {1'b0, csr_ue_count_q} + {{(ERR_CNT_W - 5) {1'b0}}, csr_ue_new};

  // error log and the poisoned-address queue
  wire csr_valid_now = csr_err_valid_q & ~csr_valid_clear;
  wire csr_pq_full = (csr_pq_count_q == PQ_FULL) & ~csr_pq_pop;
  wire csr_pq_push = wbb_perr_valid & ~csr_pq_full;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      csr_ce_count_q <= {ERR_CNT_W{1'b0}};
      csr_ue_count_q <= {ERR_CNT_W{1'b0}};
      csr_err_valid_q <= 1'b0;
      csr_err_ovf_q <= 1'b0;
      csr_err_type_q <= {ERR_W{1'b0}};
      csr_err_way_q <= {WAY_W{1'b0}};
      csr_err_set_q <= {SET_W{1'b0}};
      csr_err_addr_q <= {LA_W{1'b0}};
      csr_pq_rd_q <= {PQ_PTR_W{1'b0}};
      csr_pq_wr_q <= {PQ_PTR_W{1'b0}};
      csr_pq_count_q <= {PQ_CNT_W{1'b0}};
      csr_pq_ovf_q <= 1'b0;
    end else begin
      if (csr_stat_clear) begin
        csr_ce_count_q <= {ERR_CNT_W{1'b0}};
        csr_ue_count_q <= {ERR_CNT_W{1'b0}};
      end else begin
        csr_ce_count_q <= csr_ce_sum[ERR_CNT_W] ? {ERR_CNT_W{1'b1}} : csr_ce_sum[ERR_CNT_W-1:0];
        csr_ue_count_q <= csr_ue_sum[ERR_CNT_W] ? {ERR_CNT_W{1'b1}} : csr_ue_sum[ERR_CNT_W-1:0];
      end

      // a clear in the cycle of an event lets that event be captured
      if (csr_pick_valid && !csr_valid_now) begin
        csr_err_valid_q <= 1'b1;
        csr_err_ovf_q   <= (csr_err_ovf_q & ~csr_ovf_clear) | (csr_ev_count > 3'd1);
        csr_err_type_q  <= csr_pick_code;
        csr_err_way_q   <= csr_pick_way;
        csr_err_set_q   <= csr_pick_set;
        csr_err_addr_q  <= csr_pick_addr;
      end else begin
        csr_err_valid_q <= csr_valid_now;
        csr_err_ovf_q   <= (csr_err_ovf_q & ~csr_ovf_clear) | csr_pick_valid;
      end

      if (csr_pq_pop) csr_pq_rd_q <= csr_pq_rd_q + 1'b1;
      if (csr_pq_push) csr_pq_wr_q <= csr_pq_wr_q + 1'b1;
      csr_pq_count_q <= csr_pq_count_q + {{(PQ_CNT_W - 1) {1'b0}}, csr_pq_push} - {{(PQ_CNT_W - 1) {1'b0}}, csr_pq_pop};
      csr_pq_ovf_q <= (csr_pq_ovf_q & ~csr_pq_ovf_clear) | (wbb_perr_valid & csr_pq_full);
    end
  end

  always @(posedge clk) begin
    if (csr_pq_push) csr_pq_q[csr_pq_wr_q] <= wbb_perr_addr;
  end

  // outputs
  assign csr_err_valid = csr_err_valid_q;
  assign csr_err_ovf = csr_err_ovf_q;
  assign csr_err_type = csr_err_type_q;
  assign csr_err_way = csr_err_way_q;
  assign csr_err_set = csr_err_set_q;
  assign csr_err_addr = csr_err_addr_q;
  assign csr_ce_count = csr_ce_count_q;
  assign csr_ue_count = csr_ue_count_q;
  assign csr_pq_valid = (csr_pq_count_q != {PQ_CNT_W{1'b0}});
  assign csr_pq_head = csr_pq_q[csr_pq_rd_q];
  assign csr_pq_count = csr_pq_count_q;
  assign csr_pq_ovf = csr_pq_ovf_q;
  assign csr_err_int = csr_int_set;

endmodule
