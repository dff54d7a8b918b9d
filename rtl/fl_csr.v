module fl_csr (
    clk,
    rst_n,
    top_reg_wr,
    top_reg_rd,
    top_reg_addr,
    top_reg_wdata,
    top_reg_strb,
    csr_reg_rdata,
    csr_reg_err,
    csr_part_ways,
    csr_part_mshr_max,
    csr_part_pf_tokens,
    csr_part_retain,
    csr_part_pf,
    csr_part_pf_reuse,
    csr_part_pf_acc,
    csr_part_wb_max,
    csr_part_entries,
    csr_scrub_cfg,
    csr_drain_cfg,
    csr_lfsr_seed,
    csr_lfsr_load,
    csr_mnt_start,
    csr_mnt_cmd,
    csr_mnt_arg0,
    csr_mnt_arg1,
    csr_mnt_arg2,
    mnt_busy,
    mnt_done,
    tag_ev_valid,
    tag_ev_part,
    tag_ev_hit,
    tag_ev_miss,
    tag_ev_pf_issue,
    tag_ev_pf_used,
    tag_ev_evict,
    tag_ev_inval,
    tag_ev_vpart,
    tag_ev_vunused,
    qos_occupancy,
    thr_level,
    thr_stat_level,
    thr_stat_avg,
    thr_stat_raw,
    thr_stat_cnt0,
    thr_stat_cnt1,
    thr_stat_cnt2,
    qos_lfsr,
    mnt_ready,
    mnt_wb_err,
    axs_misroute_evt,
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
    csr_irq_error,
    csr_irq_maint
);
  parameter integer BUILD = 0;
  parameter integer SLICE = 0;

  `include "fl_params.vh"
  `include "fl_defs.vh"

  input wire clk;
  input wire rst_n;

  // register access from the top-level decode
  input wire top_reg_wr;
  input wire top_reg_rd;
  input wire [APB_ADDR_W-1:0] top_reg_addr;
  input wire [REG_W-1:0] top_reg_wdata;
  input wire [3:0] top_reg_strb;
  output wire [REG_W-1:0] csr_reg_rdata;
  output wire csr_reg_err;

  // partition registers
  output wire [PARTS*REG_W-1:0] csr_part_ways;
  output wire [PARTS*REG_W-1:0] csr_part_mshr_max;
  output wire [PARTS*REG_W-1:0] csr_part_pf_tokens;
  output wire [PARTS*REG_W-1:0] csr_part_retain;
  output wire [PARTS*REG_W-1:0] csr_part_pf;
  output wire [PARTS*REG_W-1:0] csr_part_pf_reuse;
  output wire [PARTS*REG_W-1:0] csr_part_pf_acc;
  output wire [PARTS*REG_W-1:0] csr_part_wb_max;
  output wire [PARTS*REG_W-1:0] csr_part_entries;

  // global registers
  output wire [REG_W-1:0] csr_scrub_cfg;
  output wire [REG_W-1:0] csr_drain_cfg;
  output wire [REG_W-1:0] csr_lfsr_seed;
  output wire csr_lfsr_load;

  // maintenance
  output wire csr_mnt_start;
  output wire [REG_W-1:0] csr_mnt_cmd;
  output wire [REG_W-1:0] csr_mnt_arg0;
  output wire [REG_W-1:0] csr_mnt_arg1;
  output wire [REG_W-1:0] csr_mnt_arg2;
  input wire mnt_busy;
  input wire mnt_done;

  // commit events per pipe
  input wire [PIPES-1:0] tag_ev_valid;
  input wire [PIPES*PART_W-1:0] tag_ev_part;
  input wire [PIPES-1:0] tag_ev_hit;
  input wire [PIPES-1:0] tag_ev_miss;
  input wire [PIPES-1:0] tag_ev_pf_issue;
  input wire [PIPES-1:0] tag_ev_pf_used;
  input wire [PIPES-1:0] tag_ev_evict;
  input wire [PIPES-1:0] tag_ev_inval;
  input wire [PIPES*PART_W-1:0] tag_ev_vpart;
  input wire [PIPES-1:0] tag_ev_vunused;

  // state shown in the slice window
  input wire [PARTS*REG_W-1:0] qos_occupancy;
  input wire [PARTS*LEVEL_W-1:0] thr_level;
  input wire [PARTS*REG_W-1:0] thr_stat_level;
  input wire [PARTS*REG_W-1:0] thr_stat_avg;
  input wire [PARTS*REG_W-1:0] thr_stat_raw;
  input wire [PARTS*REG_W-1:0] thr_stat_cnt0;
  input wire [PARTS*REG_W-1:0] thr_stat_cnt1;
  input wire [PARTS*REG_W-1:0] thr_stat_cnt2;
  input wire [PIPES*16-1:0] qos_lfsr;
  input wire mnt_ready;
  input wire mnt_wb_err;
  input wire axs_misroute_evt;

  // errors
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

  // interrupts
  output wire csr_irq_error;
  output wire csr_irq_maint;

  `include "fl_regs.vh"

  localparam integer ERR_CNT_W = 16;
  localparam integer LA_FULL_W = 42;
  localparam integer PQ_CNT_W = 4;

  // reset values and writable bits that depend on the build
  localparam integer WAYS_ALL_INT = (1 << WAYS) - 1;
  localparam [REG_W-1:0] PART_WAYS_MASK = WAYS_ALL_INT[REG_W-1:0];
  localparam [REG_W-1:0] PART_MSHR_MAX_RESET = MSHRS[REG_W-1:0];
  localparam integer WB_MAX_INT = WBBS + MWRS;
  localparam [REG_W-1:0] PART_WB_MAX_RESET = WB_MAX_INT[REG_W-1:0];
  localparam [REG_W-1:0] PART_ENTRIES_MASK = FL_PART_ENTRIES_READS_MASK | FL_PART_ENTRIES_WRITES_MASK;
  localparam [REG_W-1:0] PART_ENTRIES_RESET = (ROBS << FL_PART_ENTRIES_READS_SHIFT) |
      (WDBS << FL_PART_ENTRIES_WRITES_SHIFT);
  localparam [REG_W-1:0] PART_PF_TOKENS_MASK = FL_PART_PF_TOKENS_N_MASK | FL_PART_PF_TOKENS_P_MASK;
  localparam [REG_W-1:0] PART_RETAIN_MASK = FL_PART_RETAIN_QUOTA_MASK | FL_PART_RETAIN_MODE_MASK;
  localparam [REG_W-1:0] PART_PF_MASK = FL_PART_PF_POLICY_MASK | FL_PART_PF_LEVEL_MASK | FL_PART_PF_NEAR_MASK;
  localparam [REG_W-1:0] PART_PF_REUSE_MASK = FL_PART_PF_REUSE_INTERVAL_MASK | FL_PART_PF_REUSE_DROP_MASK |
      FL_PART_PF_REUSE_PHASE_MASK;
  localparam [REG_W-1:0] MAINT_ADDR_LO_MASK = FL_MAINT_ADDR_LO_ADDR_MASK;
  localparam [REG_W-1:0] DRAIN_MASK = FL_DRAIN_HIGH_MASK | FL_DRAIN_LOW_MASK;
  localparam [7:0] B_SLICES = SLICES[7:0];
  localparam [7:0] B_WAYS = WAYS[7:0];
  localparam [7:0] B_PARTS = PARTS[7:0];
  localparam [7:0] B_SET_W = SET_W[7:0];
  localparam [7:0] B_MSHRS = MSHRS[7:0];
  localparam [7:0] B_MSHR_RSV = MSHR_RSV[7:0];
  localparam [7:0] B_WBBS = WBBS[7:0];
  localparam [7:0] B_PA_W = PA_W[7:0];
  localparam [7:0] B_STREAMS = STREAMS[7:0];
  localparam [7:0] B_MWRS = MWRS[7:0];
  localparam [7:0] B_TARGETS = TARGETS[7:0];
  localparam [7:0] B_ROBS = ROBS[7:0];
  localparam [REG_W-1:0] BUILD0_VALUE = {B_SET_W, B_PARTS, B_WAYS, B_SLICES};
  localparam [REG_W-1:0] BUILD1_VALUE = {B_PA_W, B_WBBS, B_MSHR_RSV, B_MSHRS};
  localparam [REG_W-1:0] BUILD2_VALUE = {B_ROBS, B_TARGETS, B_MWRS, B_STREAMS};
  localparam [2:0] SLICE_ID = SLICE[2:0];

  integer p;

  // address decode
  wire [15:0] csr_addr = top_reg_addr;
  wire [11:0] csr_goff = csr_addr[11:0];
  wire [3:0] csr_pidx = csr_addr[11:8];
  wire [7:0] csr_poff = csr_addr[7:0];
  wire [3:0] csr_cidx = csr_addr[9:6];
  wire [5:0] csr_coff = csr_addr[5:0];
  wire [PART_W-1:0] csr_pidx_sel = csr_pidx[PART_W-1:0];
  wire [PART_W-1:0] csr_cidx_sel = csr_cidx[PART_W-1:0];
  wire csr_in_global = (csr_addr[15:12] == 4'h0);
  wire csr_in_part = (csr_addr[15:12] == 4'h1) & ({28'd0, csr_pidx} < PARTS);
  wire csr_in_slice = csr_addr[15] & (csr_addr[14:12] == SLICE_ID);
  wire csr_in_counters = csr_in_slice & (csr_goff[11:10] == 2'b01) & ({28'd0, csr_cidx} < PARTS);
  wire csr_in_slice_regs = csr_in_slice & (csr_goff[11:10] == 2'b00);

  // register state
  reg [REG_W-1:0] csr_maint_cmd_q;
  reg [REG_W-1:0] csr_addr_lo_q;
  reg [REG_W-1:0] csr_addr_hi_q;
  reg [REG_W-1:0] csr_size_q;
  reg [FL_INT_W-1:0] csr_int_status_q;
  reg [FL_INT_W-1:0] csr_int_enable_q;
  reg [REG_W-1:0] csr_scrub_q;
  reg [REG_W-1:0] csr_drain_q;
  reg [REG_W-1:0] csr_lfsr_seed_q;
  reg [PARTS*REG_W-1:0] csr_ways_q;
  // copies for the partition block, so that the read mux loads none of its port flops
  (* dont_touch = "true" *) reg [PARTS*REG_W-1:0] csr_ways_port_q;
  (* dont_touch = "true" *) reg [PARTS*REG_W-1:0] csr_pf_tokens_port_q;
  reg [PARTS*REG_W-1:0] csr_mshr_max_q;
  reg [PARTS*REG_W-1:0] csr_pf_tokens_q;
  reg [PARTS*REG_W-1:0] csr_retain_q;
  reg [PARTS*REG_W-1:0] csr_pf_q;
  reg [PARTS*REG_W-1:0] csr_pf_reuse_q;
  reg [PARTS*REG_W-1:0] csr_pf_acc_q;
  reg [PARTS*REG_W-1:0] csr_wb_max_q;
  reg [PARTS*REG_W-1:0] csr_entries_q;
  reg csr_mnt_start_q;
  reg csr_lfsr_load_q;
  reg csr_done_prev_q;

  // error log and statistics
  wire [ERR_CNT_W-1:0] csr_ce_count;
  wire [ERR_CNT_W-1:0] csr_ue_count;
  wire csr_err_valid;
  wire csr_err_ovf;
  wire [ERR_W-1:0] csr_err_type;
  wire [WAY_W-1:0] csr_err_way;
  wire [SET_W-1:0] csr_err_set;
  wire [LA_W-1:0] csr_err_addr;
  wire csr_pq_valid;
  wire [LA_W-1:0] csr_pq_head;
  wire [PQ_CNT_W-1:0] csr_pq_count;
  wire csr_pq_ovf;
  wire [PARTS*REG_W-1:0] csr_stat_hit;
  wire [PARTS*REG_W-1:0] csr_stat_miss;
  wire [PARTS*REG_W-1:0] csr_stat_pf_issued;
  wire [PARTS*REG_W-1:0] csr_stat_pf_used;
  wire [PARTS*REG_W-1:0] csr_stat_evict_unused;

  // read mux
  wire [REG_W-1:0] csr_strb_mask = {
    {8{top_reg_strb[3]}}, {8{top_reg_strb[2]}}, {8{top_reg_strb[1]}}, {8{top_reg_strb[0]}}
  };
  wire [LA_FULL_W-1:0] csr_err_addr_full = {{(LA_FULL_W - LA_W) {1'b0}}, csr_err_addr};
  wire [LA_FULL_W-1:0] csr_pq_head_full = {{(LA_FULL_W - LA_W) {1'b0}}, csr_pq_head};
  wire csr_maint_done = mnt_done & ~csr_mnt_start_q;
  wire csr_maint_wb_err = mnt_wb_err & ~csr_mnt_start_q;

  // The lfsrs load at the end of the cycle after a seed write, so a read set up in that cycle
  // returns the seeds as fl_qos loads them, a zero field as 1.
  wire [15:0] csr_seed_next0 = (csr_lfsr_seed_q[15:0] == 16'd0) ? 16'd1 : csr_lfsr_seed_q[15:0];
  wire [15:0] csr_seed_next1 = (csr_lfsr_seed_q[31:16] == 16'd0) ? 16'd1 : csr_lfsr_seed_q[31:16];
  wire [REG_W-1:0] csr_lfsr_state = csr_lfsr_load_q ? {csr_seed_next1, csr_seed_next0} :
      {qos_lfsr[16+:16], qos_lfsr[0+:16]};
  wire [PARTS*LEVEL_W-1:0] csr_level = thr_level;

  reg [REG_W-1:0] csr_rdata;
  reg csr_hit;
  always @(*) begin
    csr_rdata = {REG_W{1'b0}};
    csr_hit   = 1'b1;
    if (csr_in_global) begin
      case (csr_goff)
        FL_ID[11:0]: csr_rdata = FL_ID_VALUE;
        FL_BUILD0[11:0]: csr_rdata = BUILD0_VALUE;
        FL_BUILD1[11:0]: csr_rdata = BUILD1_VALUE;
        FL_BUILD2[11:0]: csr_rdata = BUILD2_VALUE;
        FL_CTRL[11:0]: csr_rdata = {REG_W{1'b0}};
        FL_STATUS[11:0]: csr_rdata = {{(REG_W - 1) {1'b0}}, mnt_ready};
        FL_MAINT_CMD[11:0]: csr_rdata = csr_maint_cmd_q;
        FL_MAINT_ADDR_LO[11:0]: csr_rdata = csr_addr_lo_q;
        FL_MAINT_ADDR_HI[11:0]: csr_rdata = csr_addr_hi_q;
        FL_MAINT_SIZE[11:0]: csr_rdata = csr_size_q;
        FL_MAINT_STATUS[11:0]: csr_rdata = {{(REG_W - 2) {1'b0}}, csr_maint_wb_err, csr_maint_done};
        FL_INT_STATUS[11:0]: csr_rdata = {{(REG_W - FL_INT_W) {1'b0}}, csr_int_status_q};
        FL_INT_ENABLE[11:0]: csr_rdata = {{(REG_W - FL_INT_W) {1'b0}}, csr_int_enable_q};
        FL_SCRUB[11:0]: csr_rdata = csr_scrub_q;
        FL_DRAIN[11:0]: csr_rdata = csr_drain_q;
        FL_LFSR_SEED[11:0]: csr_rdata = csr_lfsr_seed_q;
        default: csr_hit = 1'b0;
      endcase
    end else if (csr_in_part) begin
      case (csr_poff)
        FL_PART_WAYS[7:0]: csr_rdata = csr_ways_q[csr_pidx_sel*REG_W+:REG_W];
        FL_PART_MSHR_MAX[7:0]: csr_rdata = csr_mshr_max_q[csr_pidx_sel*REG_W+:REG_W];
        FL_PART_PF_TOKENS[7:0]: csr_rdata = csr_pf_tokens_q[csr_pidx_sel*REG_W+:REG_W];
        FL_PART_RETAIN[7:0]: csr_rdata = csr_retain_q[csr_pidx_sel*REG_W+:REG_W];
        FL_PART_PF[7:0]: csr_rdata = csr_pf_q[csr_pidx_sel*REG_W+:REG_W];
        FL_PART_PF_REUSE[7:0]: csr_rdata = csr_pf_reuse_q[csr_pidx_sel*REG_W+:REG_W];
        FL_PART_PF_ACC[7:0]: csr_rdata = csr_pf_acc_q[csr_pidx_sel*REG_W+:REG_W];
        FL_PART_WB_MAX[7:0]: csr_rdata = csr_wb_max_q[csr_pidx_sel*REG_W+:REG_W];
        FL_PART_ENTRIES[7:0]: csr_rdata = csr_entries_q[csr_pidx_sel*REG_W+:REG_W];
        default: csr_hit = 1'b0;
      endcase
    end else if (csr_in_slice_regs) begin
      case (csr_goff)
        FL_SLICE_STATUS[11:0]: csr_rdata = {{(REG_W - 2) {1'b0}}, mnt_busy | csr_mnt_start_q, mnt_ready};
        FL_SLICE_ERR_COUNT[11:0]: csr_rdata = {csr_ue_count, csr_ce_count};
        FL_SLICE_ERR_INFO[11:0]: begin
          csr_rdata[FL_SLICE_ERR_INFO_VALID_SHIFT] = csr_err_valid;
          csr_rdata[FL_SLICE_ERR_INFO_OVERFLOW_SHIFT] = csr_err_ovf;
          csr_rdata[FL_SLICE_ERR_INFO_TYPE_SHIFT+:ERR_W] = csr_err_type;
          csr_rdata[FL_SLICE_ERR_INFO_WAY_SHIFT+:WAY_W] = csr_err_way;
          csr_rdata[FL_SLICE_ERR_INFO_SET_SHIFT+:SET_W] = csr_err_set;
        end
        FL_SLICE_ERR_ADDR_LO[11:0]: csr_rdata = {csr_err_addr_full[25:0], 6'd0};
        FL_SLICE_ERR_ADDR_HI[11:0]: csr_rdata = {16'd0, csr_err_addr_full[41:26]};
        FL_SLICE_PQ_HEAD_HI[11:0]: begin
          if (csr_pq_valid) csr_rdata = {1'b1, 15'd0, csr_pq_head_full[41:26]};
        end
        FL_SLICE_PQ_POP[11:0]: begin
          if (csr_pq_valid) csr_rdata = {csr_pq_head_full[25:0], 5'd0, 1'b1};
        end
        FL_SLICE_PQ_STATUS[11:0]: csr_rdata = {23'd0, csr_pq_ovf, 4'd0, csr_pq_count};
        FL_SLICE_LFSR_STATE[11:0]: csr_rdata = csr_lfsr_state;
        default: csr_hit = 1'b0;
      endcase
    end else if (csr_in_counters) begin
      case (csr_coff)
        FL_SP_HIT[5:0]: csr_rdata = csr_stat_hit[csr_cidx_sel*REG_W+:REG_W];
        FL_SP_MISS[5:0]: csr_rdata = csr_stat_miss[csr_cidx_sel*REG_W+:REG_W];
        FL_SP_PF_ISSUED[5:0]: csr_rdata = csr_stat_pf_issued[csr_cidx_sel*REG_W+:REG_W];
        FL_SP_PF_USED[5:0]: csr_rdata = csr_stat_pf_used[csr_cidx_sel*REG_W+:REG_W];
        FL_SP_EVICT_UNUSED[5:0]: csr_rdata = csr_stat_evict_unused[csr_cidx_sel*REG_W+:REG_W];
        FL_SP_OCCUPANCY[5:0]: csr_rdata = qos_occupancy[csr_cidx_sel*REG_W+:REG_W] & FL_SP_OCCUPANCY_LINES_MASK;
        FL_SP_THR_LEVEL[5:0]: begin
          csr_rdata = thr_stat_level[csr_cidx_sel*REG_W+:REG_W] & FL_SP_THR_LEVEL_CLOSES_MASK;
          csr_rdata[FL_SP_THR_LEVEL_LEVEL_SHIFT+:LEVEL_W] = csr_level[csr_cidx_sel*LEVEL_W+:LEVEL_W];
        end
        FL_SP_THR_AVG[5:0]: csr_rdata = thr_stat_avg[csr_cidx_sel*REG_W+:REG_W];
        FL_SP_THR_RAW[5:0]: csr_rdata = thr_stat_raw[csr_cidx_sel*REG_W+:REG_W] & FL_SP_THR_RAW_RAW_MASK;
        FL_SP_THR_CNT0[5:0]: csr_rdata = thr_stat_cnt0[csr_cidx_sel*REG_W+:REG_W];
        FL_SP_THR_CNT1[5:0]: csr_rdata = thr_stat_cnt1[csr_cidx_sel*REG_W+:REG_W] & FL_SP_THR_CNT1_TOUCHED_MASK;
        FL_SP_THR_CNT2[5:0]: csr_rdata = thr_stat_cnt2[csr_cidx_sel*REG_W+:REG_W];
        default: csr_hit = 1'b0;
      endcase
    end else begin
      csr_hit = 1'b0;
    end
  end

  // The read mux is registered in every cycle, so an access returns what the address selected
  // in the cycle before, its setup cycle, in which the address is already stable. The register
  // has no reset: a read held in reset samples the reset state like any other.
  reg [REG_W-1:0] csr_rdata_q;
  reg csr_err_q;

  always @(posedge clk) begin
    csr_rdata_q <= csr_hit ? csr_rdata : {REG_W{1'b0}};
    csr_err_q   <= ~csr_hit;
  end

  assign csr_reg_rdata = csr_rdata_q;
  assign csr_reg_err   = csr_err_q;

  // writes
  wire csr_wr = top_reg_wr & csr_hit;
  wire csr_wr_global = csr_wr & csr_in_global;
  wire csr_wr_slice = csr_wr & csr_in_slice_regs;
  wire [REG_W-1:0] csr_w1c = top_reg_wdata & csr_strb_mask;

  function automatic [REG_W-1:0] merge;
    input [REG_W-1:0] old_value;
    input [REG_W-1:0] new_value;
    input [REG_W-1:0] lanes;
    input [REG_W-1:0] field_mask;
    begin
      merge = (old_value & ~(lanes & field_mask)) | (new_value & lanes & field_mask);
    end
  endfunction

  // maintenance start, one cycle after the command is stored
  wire [3:0] csr_cmd_op = top_reg_wdata[3:0];
  wire csr_cmd_reserved = (csr_cmd_op[1:0] == 2'd0) & (csr_cmd_op[3:2] != 2'd2);
  wire csr_cmd_start = csr_wr_global & (csr_goff == FL_MAINT_CMD[11:0]) & top_reg_strb[0] &
      ~top_reg_wdata[FL_MAINT_CMD_REFUSED_BIT] & ~csr_cmd_reserved & ~mnt_busy & mnt_done & ~csr_mnt_start_q;
  wire csr_stat_clear = csr_wr_global & (csr_goff == FL_CTRL[11:0]) & top_reg_strb[0] &
      top_reg_wdata[FL_CTRL_STAT_CLEAR_SHIFT];
  wire csr_seed_wr = csr_wr_global & (csr_goff == FL_LFSR_SEED[11:0]) & (|top_reg_strb);

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      csr_maint_cmd_q  <= {REG_W{1'b0}};
      csr_addr_lo_q    <= {REG_W{1'b0}};
      csr_addr_hi_q    <= {REG_W{1'b0}};
      csr_size_q       <= {REG_W{1'b0}};
      csr_int_enable_q <= FL_INT_ENABLE_RESET[FL_INT_W-1:0];
      csr_scrub_q      <= {REG_W{1'b0}};
      csr_drain_q      <= FL_DRAIN_RESET;
      csr_lfsr_seed_q  <= FL_LFSR_SEED_RESET;
      csr_mnt_start_q  <= 1'b0;
      csr_lfsr_load_q  <= 1'b0;
    end else begin
      csr_mnt_start_q <= csr_cmd_start;
      csr_lfsr_load_q <= csr_seed_wr;
      if (csr_wr_global) begin
        case (csr_goff)
          FL_MAINT_CMD[11:0]:
          csr_maint_cmd_q <= merge(csr_maint_cmd_q, top_reg_wdata, csr_strb_mask, FL_MAINT_CMD_MASK);
          FL_MAINT_ADDR_LO[11:0]:
          csr_addr_lo_q <= merge(csr_addr_lo_q, top_reg_wdata, csr_strb_mask, MAINT_ADDR_LO_MASK);
          FL_MAINT_ADDR_HI[11:0]:
          csr_addr_hi_q <= merge(csr_addr_hi_q, top_reg_wdata, csr_strb_mask, FL_MAINT_ADDR_HI_ADDR_MASK);
          FL_MAINT_SIZE[11:0]: csr_size_q <= merge(csr_size_q, top_reg_wdata, csr_strb_mask, FL_MAINT_SIZE_SIZE_MASK);
          FL_INT_ENABLE[11:0]:
          csr_int_enable_q <= csr_int_enable_q & ~csr_strb_mask[FL_INT_W-1:0] |
              top_reg_wdata[FL_INT_W-1:0] & csr_strb_mask[FL_INT_W-1:0];
          FL_SCRUB[11:0]: csr_scrub_q <= merge(csr_scrub_q, top_reg_wdata, csr_strb_mask, FL_SCRUB_INTERVAL_MASK);
          FL_DRAIN[11:0]: csr_drain_q <= merge(csr_drain_q, top_reg_wdata, csr_strb_mask, DRAIN_MASK);
          FL_LFSR_SEED[11:0]: csr_lfsr_seed_q <= merge(csr_lfsr_seed_q, top_reg_wdata, csr_strb_mask, {REG_W{1'b1}});
          default: begin
          end
        endcase
      end
    end
  end

  // partition registers, every slice holds its own copy
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (p = 0; p < PARTS; p = p + 1) begin
        csr_ways_q[p*REG_W+:REG_W] <= PART_WAYS_MASK;
        csr_ways_port_q[p*REG_W+:REG_W] <= PART_WAYS_MASK;
        csr_pf_tokens_port_q[p*REG_W+:REG_W] <= FL_PART_PF_TOKENS_RESET;
        csr_mshr_max_q[p*REG_W+:REG_W] <= PART_MSHR_MAX_RESET;
        csr_pf_tokens_q[p*REG_W+:REG_W] <= FL_PART_PF_TOKENS_RESET;
        csr_retain_q[p*REG_W+:REG_W] <= {REG_W{1'b0}};
        csr_pf_q[p*REG_W+:REG_W] <= FL_PART_PF_RESET;
        csr_pf_reuse_q[p*REG_W+:REG_W] <= FL_PART_PF_REUSE_RESET;
        csr_pf_acc_q[p*REG_W+:REG_W] <= FL_PART_PF_ACC_RESET;
        csr_wb_max_q[p*REG_W+:REG_W] <= PART_WB_MAX_RESET;
        csr_entries_q[p*REG_W+:REG_W] <= PART_ENTRIES_RESET;
      end
    end else if (csr_wr && csr_in_part) begin
      for (p = 0; p < PARTS; p = p + 1) begin
        if (csr_pidx_sel == p[PART_W-1:0]) begin
          case (csr_poff)
            FL_PART_WAYS[7:0]: begin
              csr_ways_q[p*REG_W+:REG_W] <= merge(
                  csr_ways_q[p*REG_W+:REG_W], top_reg_wdata, csr_strb_mask, PART_WAYS_MASK
              );
              csr_ways_port_q[p*REG_W+:REG_W] <= merge(
                  csr_ways_q[p*REG_W+:REG_W], top_reg_wdata, csr_strb_mask, PART_WAYS_MASK
              );
            end
            FL_PART_MSHR_MAX[7:0]:
            csr_mshr_max_q[p*REG_W+:REG_W] <= merge(
                csr_mshr_max_q[p*REG_W+:REG_W], top_reg_wdata, csr_strb_mask, FL_PART_MSHR_MAX_MAX_MASK
            );
            FL_PART_PF_TOKENS[7:0]: begin
              csr_pf_tokens_q[p*REG_W+:REG_W] <= merge(
                  csr_pf_tokens_q[p*REG_W+:REG_W], top_reg_wdata, csr_strb_mask, PART_PF_TOKENS_MASK
              );
              csr_pf_tokens_port_q[p*REG_W+:REG_W] <= merge(
                  csr_pf_tokens_q[p*REG_W+:REG_W], top_reg_wdata, csr_strb_mask, PART_PF_TOKENS_MASK
              );
            end
            FL_PART_RETAIN[7:0]:
            csr_retain_q[p*REG_W+:REG_W] <= merge(
                csr_retain_q[p*REG_W+:REG_W], top_reg_wdata, csr_strb_mask, PART_RETAIN_MASK
            );
            FL_PART_PF[7:0]:
            csr_pf_q[p*REG_W+:REG_W] <= merge(csr_pf_q[p*REG_W+:REG_W], top_reg_wdata, csr_strb_mask, PART_PF_MASK);
            FL_PART_PF_REUSE[7:0]:
            csr_pf_reuse_q[p*REG_W+:REG_W] <= merge(
                csr_pf_reuse_q[p*REG_W+:REG_W], top_reg_wdata, csr_strb_mask, PART_PF_REUSE_MASK
            );
            FL_PART_PF_ACC[7:0]:
            csr_pf_acc_q[p*REG_W+:REG_W] <= merge(
                csr_pf_acc_q[p*REG_W+:REG_W], top_reg_wdata, csr_strb_mask, FL_PART_PF_ACC_THRESHOLD_MASK
            );
            FL_PART_WB_MAX[7:0]:
            csr_wb_max_q[p*REG_W+:REG_W] <= merge(
                csr_wb_max_q[p*REG_W+:REG_W], top_reg_wdata, csr_strb_mask, FL_PART_WB_MAX_MAX_MASK
            );
            FL_PART_ENTRIES[7:0]:
            csr_entries_q[p*REG_W+:REG_W] <= merge(
                csr_entries_q[p*REG_W+:REG_W], top_reg_wdata, csr_strb_mask, PART_ENTRIES_MASK
            );
            default: begin
            end
          endcase
        end
      end
    end
  end

  // error log, counts and the poisoned-address queue
  wire csr_info_wr = csr_wr_slice & (csr_goff == FL_SLICE_ERR_INFO[11:0]);
  wire csr_valid_clear = csr_info_wr & csr_w1c[FL_SLICE_ERR_INFO_VALID_SHIFT];
  wire csr_ovf_clear = csr_info_wr & csr_w1c[FL_SLICE_ERR_INFO_OVERFLOW_SHIFT];
  // A pop removes the head only if the setup cycle saw it, because a read of an empty queue
  // returns 0 and removes nothing. Only pops remove entries, so that head is still the one read.
  reg csr_pq_seen_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) csr_pq_seen_q <= 1'b0;
    else csr_pq_seen_q <= csr_pq_valid;
  end

  wire csr_pq_pop = top_reg_rd & csr_in_slice_regs & (csr_goff == FL_SLICE_PQ_POP[11:0]) & csr_pq_seen_q;
  wire csr_pq_ovf_clear = csr_wr_slice & (csr_goff == FL_SLICE_PQ_STATUS[11:0]) &
      csr_w1c[FL_SLICE_PQ_STATUS_OVERFLOW_SHIFT];
  wire [FL_INT_W-1:0] csr_err_int;

  fl_csr_err #(
      .BUILD(BUILD)
  ) u_err (
      .clk(clk),
      .rst_n(rst_n),
      .tag_err_valid(tag_err_valid),
      .tag_err_ce_cnt(tag_err_ce_cnt),
      .tag_err_ue_cnt(tag_err_ue_cnt),
      .tag_err_code(tag_err_code),
      .tag_err_info(tag_err_info),
      .dat_err_valid(dat_err_valid),
      .dat_err_way(dat_err_way),
      .dat_err_ce_cnt(dat_err_ce_cnt),
      .dat_err_ue_cnt(dat_err_ue_cnt),
      .dat_err_code(dat_err_code),
      .dat_err_info(dat_err_info),
      .msh_err_valid(msh_err_valid),
      .msh_err_code(msh_err_code),
      .msh_err_info(msh_err_info),
      .mem_err_valid(mem_err_valid),
      .mem_err_code(mem_err_code),
      .mem_err_info(mem_err_info),
      .wbb_perr_valid(wbb_perr_valid),
      .wbb_perr_addr(wbb_perr_addr),
      .csr_stat_clear(csr_stat_clear),
      .csr_valid_clear(csr_valid_clear),
      .csr_ovf_clear(csr_ovf_clear),
      .csr_pq_pop(csr_pq_pop),
      .csr_pq_ovf_clear(csr_pq_ovf_clear),
      .csr_err_valid(csr_err_valid),
      .csr_err_ovf(csr_err_ovf),
      .csr_err_type(csr_err_type),
      .csr_err_way(csr_err_way),
      .csr_err_set(csr_err_set),
      .csr_err_addr(csr_err_addr),
      .csr_ce_count(csr_ce_count),
      .csr_ue_count(csr_ue_count),
      .csr_pq_valid(csr_pq_valid),
      .csr_pq_head(csr_pq_head),
      .csr_pq_count(csr_pq_count),
      .csr_pq_ovf(csr_pq_ovf),
      .csr_err_int(csr_err_int)
  );

  // interrupt status
  wire csr_int_wr = csr_wr_global & (csr_goff == FL_INT_STATUS[11:0]);
  reg [FL_INT_W-1:0] csr_int_set;
  always @(*) begin
    csr_int_set = csr_err_int;
    csr_int_set[FL_INT_MAINT_DONE_BIT] = mnt_done & ~csr_done_prev_q;
    csr_int_set[FL_INT_MISROUTE_BIT] = axs_misroute_evt;
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      csr_int_status_q <= {FL_INT_W{1'b0}};
      csr_done_prev_q  <= 1'b1;
    end else begin
      csr_done_prev_q  <= mnt_done;
      csr_int_status_q <= (csr_int_status_q & ~({FL_INT_W{csr_int_wr}} & csr_w1c[FL_INT_W-1:0])) | csr_int_set;
    end
  end

  // statistics
  fl_csr_stat #(
      .BUILD(BUILD)
  ) u_stat (
      .clk(clk),
      .rst_n(rst_n),
      .tag_ev_valid(tag_ev_valid),
      .tag_ev_part(tag_ev_part),
      .tag_ev_hit(tag_ev_hit),
      .tag_ev_miss(tag_ev_miss),
      .tag_ev_pf_issue(tag_ev_pf_issue),
      .tag_ev_pf_used(tag_ev_pf_used),
      .tag_ev_evict(tag_ev_evict),
      .tag_ev_vpart(tag_ev_vpart),
      .tag_ev_vunused(tag_ev_vunused),
      .csr_stat_clear(csr_stat_clear),
      .csr_stat_hit(csr_stat_hit),
      .csr_stat_miss(csr_stat_miss),
      .csr_stat_pf_issued(csr_stat_pf_issued),
      .csr_stat_pf_used(csr_stat_pf_used),
      .csr_stat_evict_unused(csr_stat_evict_unused)
  );

  // outputs
  assign csr_part_ways = csr_ways_port_q;
  assign csr_part_mshr_max = csr_mshr_max_q;
  assign csr_part_pf_tokens = csr_pf_tokens_port_q;
  assign csr_part_retain = csr_retain_q;
  assign csr_part_pf = csr_pf_q;
  assign csr_part_pf_reuse = csr_pf_reuse_q;
  assign csr_part_pf_acc = csr_pf_acc_q;
  assign csr_part_wb_max = csr_wb_max_q;
  assign csr_part_entries = csr_entries_q;
  assign csr_scrub_cfg = csr_scrub_q;
  assign csr_drain_cfg = csr_drain_q;
  assign csr_lfsr_seed = csr_lfsr_seed_q;
  assign csr_lfsr_load = csr_lfsr_load_q;
  assign csr_mnt_start = csr_mnt_start_q;
  assign csr_mnt_cmd = csr_maint_cmd_q;
  assign csr_mnt_arg0 = csr_addr_lo_q;
  assign csr_mnt_arg1 = csr_addr_hi_q;
  assign csr_mnt_arg2 = csr_size_q;

  wire [FL_INT_W-1:0] csr_int_active = csr_int_status_q & csr_int_enable_q;
  assign csr_irq_error = |(csr_int_active & ~FL_INT_MAINT_DONE[FL_INT_W-1:0]);
  assign csr_irq_maint = csr_int_active[FL_INT_MAINT_DONE_BIT];

  // invalidations count nowhere here, and unused bits of the status words
  /* verilator lint_off UNUSEDSIGNAL */
  wire csr_unused = &{1'b0, tag_ev_inval, thr_stat_level[15:0]};
  /* verilator lint_on UNUSEDSIGNAL */

endmodule
