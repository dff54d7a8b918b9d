// register map, the same names and values as sw/fl_regs.h
// every unit takes only a few of these
/* verilator lint_off UNUSEDPARAM */

// windows
localparam [15:0] FL_GLOBAL_BASE = 16'h0000;
localparam [15:0] FL_PART_BASE = 16'h1000;
localparam [15:0] FL_PART_STRIDE = 16'h0100;
localparam [15:0] FL_SLICE_BASE = 16'h8000;
localparam [15:0] FL_SLICE_STRIDE = 16'h1000;
localparam [15:0] FL_SLICE_PART_BASE = 16'h0400;
localparam [15:0] FL_SLICE_PART_STRIDE = 16'h0040;

// global registers
localparam [15:0] FL_ID = 16'h000;
localparam [31:0] FL_ID_VALUE = 32'h464C_0100;

localparam [15:0] FL_BUILD0 = 16'h004;
localparam integer FL_BUILD0_SLICES_SHIFT = 0;
localparam [31:0] FL_BUILD0_SLICES_MASK = 32'h0000_00FF;
localparam integer FL_BUILD0_WAYS_SHIFT = 8;
localparam [31:0] FL_BUILD0_WAYS_MASK = 32'h0000_FF00;
localparam integer FL_BUILD0_PARTS_SHIFT = 16;
localparam [31:0] FL_BUILD0_PARTS_MASK = 32'h00FF_0000;
localparam integer FL_BUILD0_SET_W_SHIFT = 24;
localparam [31:0] FL_BUILD0_SET_W_MASK = 32'hFF00_0000;

localparam [15:0] FL_BUILD1 = 16'h008;
localparam integer FL_BUILD1_MSHRS_SHIFT = 0;
localparam [31:0] FL_BUILD1_MSHRS_MASK = 32'h0000_00FF;
localparam integer FL_BUILD1_MSHR_RSV_SHIFT = 8;
localparam [31:0] FL_BUILD1_MSHR_RSV_MASK = 32'h0000_FF00;
localparam integer FL_BUILD1_WBBS_SHIFT = 16;
localparam [31:0] FL_BUILD1_WBBS_MASK = 32'h00FF_0000;
localparam integer FL_BUILD1_PA_W_SHIFT = 24;
localparam [31:0] FL_BUILD1_PA_W_MASK = 32'hFF00_0000;

localparam [15:0] FL_BUILD2 = 16'h00C;
localparam integer FL_BUILD2_STREAMS_SHIFT = 0;
localparam [31:0] FL_BUILD2_STREAMS_MASK = 32'h0000_00FF;
localparam integer FL_BUILD2_MWRS_SHIFT = 8;
localparam [31:0] FL_BUILD2_MWRS_MASK = 32'h0000_FF00;
localparam integer FL_BUILD2_TARGETS_SHIFT = 16;
localparam [31:0] FL_BUILD2_TARGETS_MASK = 32'h00FF_0000;
localparam integer FL_BUILD2_ROBS_SHIFT = 24;
localparam [31:0] FL_BUILD2_ROBS_MASK = 32'hFF00_0000;

localparam [15:0] FL_CTRL = 16'h010;
localparam integer FL_CTRL_STAT_CLEAR_SHIFT = 0;
localparam [31:0] FL_CTRL_STAT_CLEAR_MASK = 32'h0000_0001;

localparam [15:0] FL_STATUS = 16'h014;
localparam integer FL_STATUS_INIT_DONE_SHIFT = 0;
localparam [31:0] FL_STATUS_INIT_DONE_MASK = 32'h0000_0001;

// maintenance
localparam [15:0] FL_MAINT_CMD = 16'h020;
localparam integer FL_MAINT_CMD_OP_SHIFT = 0;
localparam [31:0] FL_MAINT_CMD_OP_MASK = 32'h0000_000F;
localparam integer FL_MAINT_CMD_PART_SHIFT = 4;
localparam [31:0] FL_MAINT_CMD_PART_MASK = 32'h0000_00F0;
localparam integer FL_MAINT_CMD_WAY_SHIFT = 8;
localparam [31:0] FL_MAINT_CMD_WAY_MASK = 32'h0000_0F00;
localparam integer FL_MAINT_CMD_SET_SHIFT = 16;
localparam [31:0] FL_MAINT_CMD_SET_MASK = 32'h0FFF_0000;
localparam [31:0] FL_MAINT_CMD_MASK = 32'h0FFF_0FFF;

// reserved bit 31 of a maintenance command on its way to the slices: set by the apb decode
// when the write is refused, so every slice stores the value but none starts
localparam integer FL_MAINT_CMD_REFUSED_BIT = 31;

localparam [15:0] FL_MAINT_ADDR_LO = 16'h024;
localparam integer FL_MAINT_ADDR_LO_ADDR_SHIFT = 6;
localparam [31:0] FL_MAINT_ADDR_LO_ADDR_MASK = 32'hFFFF_FFC0;

localparam [15:0] FL_MAINT_ADDR_HI = 16'h028;
localparam integer FL_MAINT_ADDR_HI_ADDR_SHIFT = 0;
localparam [31:0] FL_MAINT_ADDR_HI_ADDR_MASK = 32'h0000_FFFF;

localparam [15:0] FL_MAINT_SIZE = 16'h02C;
localparam integer FL_MAINT_SIZE_SIZE_SHIFT = 0;
localparam [31:0] FL_MAINT_SIZE_SIZE_MASK = 32'hFFFF_FFFF;

localparam [15:0] FL_MAINT_STATUS = 16'h030;
localparam integer FL_MAINT_STATUS_DONE_SHIFT = 0;
localparam [31:0] FL_MAINT_STATUS_DONE_MASK = 32'h0000_0001;
localparam integer FL_MAINT_STATUS_WB_ERR_SHIFT = 1;
localparam [31:0] FL_MAINT_STATUS_WB_ERR_MASK = 32'h0000_0002;

// maintenance operations: scope in bits 3:2, action in bits 1:0
localparam [1:0] FL_MAINT_SCOPE_RANGE = 2'd0;
localparam [1:0] FL_MAINT_SCOPE_SETWAY = 2'd1;
localparam [1:0] FL_MAINT_SCOPE_PART = 2'd2;
localparam [1:0] FL_MAINT_SCOPE_ALL = 2'd3;
localparam [1:0] FL_MAINT_ACT_RELEASE = 2'd0;
localparam [1:0] FL_MAINT_ACT_CLEAN = 2'd1;
localparam [1:0] FL_MAINT_ACT_INV = 2'd2;
localparam [1:0] FL_MAINT_ACT_CINV = 2'd3;

localparam [3:0] FL_MAINT_OP_CLEAN_RANGE = 4'h1;
localparam [3:0] FL_MAINT_OP_INV_RANGE = 4'h2;
localparam [3:0] FL_MAINT_OP_CINV_RANGE = 4'h3;
localparam [3:0] FL_MAINT_OP_CLEAN_SETWAY = 4'h5;
localparam [3:0] FL_MAINT_OP_INV_SETWAY = 4'h6;
localparam [3:0] FL_MAINT_OP_CINV_SETWAY = 4'h7;
localparam [3:0] FL_MAINT_OP_RELEASE_PART = 4'h8;
localparam [3:0] FL_MAINT_OP_CLEAN_PART = 4'h9;
localparam [3:0] FL_MAINT_OP_INV_PART = 4'hA;
localparam [3:0] FL_MAINT_OP_CINV_PART = 4'hB;
localparam [3:0] FL_MAINT_OP_CLEAN_ALL = 4'hD;
localparam [3:0] FL_MAINT_OP_INV_ALL = 4'hE;
localparam [3:0] FL_MAINT_OP_FLUSH_ALL = 4'hF;

// interrupts
localparam [15:0] FL_INT_STATUS = 16'h040;
localparam [15:0] FL_INT_ENABLE = 16'h044;
localparam integer FL_INT_CE_BIT = 0;
localparam integer FL_INT_UE_BIT = 1;
localparam integer FL_INT_FILL_ERR_BIT = 2;
localparam integer FL_INT_WRITE_ERR_BIT = 3;
localparam integer FL_INT_POISON_BIT = 4;
localparam integer FL_INT_MAINT_DONE_BIT = 5;
localparam integer FL_INT_MISROUTE_BIT = 6;
localparam integer FL_INT_W = 7;
localparam [31:0] FL_INT_CE = 32'h0000_0001;
localparam [31:0] FL_INT_UE = 32'h0000_0002;
localparam [31:0] FL_INT_FILL_ERR = 32'h0000_0004;
localparam [31:0] FL_INT_WRITE_ERR = 32'h0000_0008;
localparam [31:0] FL_INT_POISON = 32'h0000_0010;
localparam [31:0] FL_INT_MAINT_DONE = 32'h0000_0020;
localparam [31:0] FL_INT_MISROUTE = 32'h0000_0040;
localparam [31:0] FL_INT_ALL = 32'h0000_007F;
localparam [31:0] FL_INT_ENABLE_RESET = 32'h0000_000A;

localparam [15:0] FL_SCRUB = 16'h050;
localparam integer FL_SCRUB_INTERVAL_SHIFT = 0;
localparam [31:0] FL_SCRUB_INTERVAL_MASK = 32'h00FF_FFFF;

localparam [15:0] FL_DRAIN = 16'h054;
localparam integer FL_DRAIN_HIGH_SHIFT = 0;
localparam [31:0] FL_DRAIN_HIGH_MASK = 32'h0000_001F;
localparam integer FL_DRAIN_LOW_SHIFT = 8;
localparam [31:0] FL_DRAIN_LOW_MASK = 32'h0000_1F00;
localparam [31:0] FL_DRAIN_RESET = 32'h0000_040C;

localparam [15:0] FL_LFSR_SEED = 16'h058;
localparam integer FL_LFSR_SEED_SEED0_SHIFT = 0;
localparam [31:0] FL_LFSR_SEED_SEED0_MASK = 32'h0000_FFFF;
localparam integer FL_LFSR_SEED_SEED1_SHIFT = 16;
localparam [31:0] FL_LFSR_SEED_SEED1_MASK = 32'hFFFF_0000;
localparam [31:0] FL_LFSR_SEED_RESET = 32'h1D2B_ACE1;

// partition registers, offsets in a partition window
localparam [15:0] FL_PART_WAYS = 16'h00;
localparam integer FL_PART_WAYS_MASK_SHIFT = 0;
localparam [31:0] FL_PART_WAYS_MASK_MASK = 32'h0000_FFFF;

localparam [15:0] FL_PART_MSHR_MAX = 16'h04;
localparam integer FL_PART_MSHR_MAX_MAX_SHIFT = 0;
localparam [31:0] FL_PART_MSHR_MAX_MAX_MASK = 32'h0000_007F;

localparam [15:0] FL_PART_PF_TOKENS = 16'h08;
localparam integer FL_PART_PF_TOKENS_N_SHIFT = 0;
localparam [31:0] FL_PART_PF_TOKENS_N_MASK = 32'h0000_00FF;
localparam integer FL_PART_PF_TOKENS_P_SHIFT = 16;
localparam [31:0] FL_PART_PF_TOKENS_P_MASK = 32'hFFFF_0000;
localparam [31:0] FL_PART_PF_TOKENS_RESET = 32'h0040_0040;

localparam [15:0] FL_PART_RETAIN = 16'h0C;
localparam integer FL_PART_RETAIN_QUOTA_SHIFT = 0;
localparam [31:0] FL_PART_RETAIN_QUOTA_MASK = 32'h0000_0003;
localparam integer FL_PART_RETAIN_MODE_SHIFT = 4;
localparam [31:0] FL_PART_RETAIN_MODE_MASK = 32'h0000_0030;
localparam [1:0] FL_RETAIN_MODE_FIRST = 2'd0;
localparam [1:0] FL_RETAIN_MODE_HALF = 2'd1;
localparam [1:0] FL_RETAIN_MODE_QUARTER = 2'd2;

localparam [15:0] FL_PART_PF = 16'h10;
localparam integer FL_PART_PF_POLICY_SHIFT = 0;
localparam [31:0] FL_PART_PF_POLICY_MASK = 32'h0000_0003;
localparam integer FL_PART_PF_LEVEL_SHIFT = 4;
localparam [31:0] FL_PART_PF_LEVEL_MASK = 32'h0000_0070;
localparam integer FL_PART_PF_NEAR_SHIFT = 8;
localparam [31:0] FL_PART_PF_NEAR_MASK = 32'h0000_0100;
localparam [31:0] FL_PART_PF_RESET = 32'h0000_0030;
localparam [1:0] FL_PF_POLICY_REUSE = 2'd0;
localparam [1:0] FL_PF_POLICY_FIXED = 2'd1;
localparam [1:0] FL_PF_POLICY_ACCURACY = 2'd2;
localparam [2:0] FL_PF_LEVEL_MAX = 3'd5;

localparam [15:0] FL_PART_PF_REUSE = 16'h14;
localparam integer FL_PART_PF_REUSE_INTERVAL_SHIFT = 0;
localparam [31:0] FL_PART_PF_REUSE_INTERVAL_MASK = 32'h0000_FFFF;
localparam integer FL_PART_PF_REUSE_DROP_SHIFT = 16;
localparam [31:0] FL_PART_PF_REUSE_DROP_MASK = 32'h007F_0000;
localparam integer FL_PART_PF_REUSE_PHASE_SHIFT = 24;
localparam [31:0] FL_PART_PF_REUSE_PHASE_MASK = 32'h7F00_0000;
localparam [31:0] FL_PART_PF_REUSE_RESET = 32'h0519_0800;

localparam [15:0] FL_PART_PF_ACC = 16'h18;
localparam integer FL_PART_PF_ACC_THRESHOLD_SHIFT = 0;
localparam [31:0] FL_PART_PF_ACC_THRESHOLD_MASK = 32'h0000_007F;
localparam [31:0] FL_PART_PF_ACC_RESET = 32'h0000_0050;

localparam [15:0] FL_PART_WB_MAX = 16'h1C;
localparam integer FL_PART_WB_MAX_MAX_SHIFT = 0;
localparam [31:0] FL_PART_WB_MAX_MAX_MASK = 32'h0000_003F;

localparam [15:0] FL_PART_ENTRIES = 16'h20;
localparam integer FL_PART_ENTRIES_READS_SHIFT = 0;
localparam [31:0] FL_PART_ENTRIES_READS_MASK = 32'h0000_00FF;
localparam integer FL_PART_ENTRIES_WRITES_SHIFT = 16;
localparam [31:0] FL_PART_ENTRIES_WRITES_MASK = 32'h003F_0000;

// slice registers, offsets in a slice window
localparam [15:0] FL_SLICE_STATUS = 16'h000;
localparam integer FL_SLICE_STATUS_INIT_DONE_SHIFT = 0;
localparam [31:0] FL_SLICE_STATUS_INIT_DONE_MASK = 32'h0000_0001;
localparam integer FL_SLICE_STATUS_MAINT_BUSY_SHIFT = 1;
localparam [31:0] FL_SLICE_STATUS_MAINT_BUSY_MASK = 32'h0000_0002;

localparam [15:0] FL_SLICE_ERR_COUNT = 16'h010;
localparam integer FL_SLICE_ERR_COUNT_CE_SHIFT = 0;
localparam [31:0] FL_SLICE_ERR_COUNT_CE_MASK = 32'h0000_FFFF;
localparam integer FL_SLICE_ERR_COUNT_UE_SHIFT = 16;
localparam [31:0] FL_SLICE_ERR_COUNT_UE_MASK = 32'hFFFF_0000;

localparam [15:0] FL_SLICE_ERR_INFO = 16'h014;
localparam integer FL_SLICE_ERR_INFO_VALID_SHIFT = 0;
localparam [31:0] FL_SLICE_ERR_INFO_VALID_MASK = 32'h0000_0001;
localparam integer FL_SLICE_ERR_INFO_OVERFLOW_SHIFT = 1;
localparam [31:0] FL_SLICE_ERR_INFO_OVERFLOW_MASK = 32'h0000_0002;
localparam integer FL_SLICE_ERR_INFO_TYPE_SHIFT = 4;
localparam [31:0] FL_SLICE_ERR_INFO_TYPE_MASK = 32'h0000_0070;
localparam integer FL_SLICE_ERR_INFO_WAY_SHIFT = 8;
localparam [31:0] FL_SLICE_ERR_INFO_WAY_MASK = 32'h0000_0F00;
localparam integer FL_SLICE_ERR_INFO_SET_SHIFT = 16;
localparam [31:0] FL_SLICE_ERR_INFO_SET_MASK = 32'h0FFF_0000;

localparam [15:0] FL_SLICE_ERR_ADDR_LO = 16'h018;
localparam integer FL_SLICE_ERR_ADDR_LO_ADDR_SHIFT = 6;
localparam [31:0] FL_SLICE_ERR_ADDR_LO_ADDR_MASK = 32'hFFFF_FFC0;
localparam [15:0] FL_SLICE_ERR_ADDR_HI = 16'h01C;
localparam integer FL_SLICE_ERR_ADDR_HI_ADDR_SHIFT = 0;
localparam [31:0] FL_SLICE_ERR_ADDR_HI_ADDR_MASK = 32'h0000_FFFF;

localparam [15:0] FL_SLICE_PQ_HEAD_HI = 16'h020;
localparam integer FL_SLICE_PQ_HEAD_HI_ADDR_SHIFT = 0;
localparam [31:0] FL_SLICE_PQ_HEAD_HI_ADDR_MASK = 32'h0000_FFFF;
localparam integer FL_SLICE_PQ_HEAD_HI_VALID_SHIFT = 31;
localparam [31:0] FL_SLICE_PQ_HEAD_HI_VALID_MASK = 32'h8000_0000;

localparam [15:0] FL_SLICE_PQ_POP = 16'h024;
localparam integer FL_SLICE_PQ_POP_VALID_SHIFT = 0;
localparam [31:0] FL_SLICE_PQ_POP_VALID_MASK = 32'h0000_0001;
localparam integer FL_SLICE_PQ_POP_ADDR_SHIFT = 6;
localparam [31:0] FL_SLICE_PQ_POP_ADDR_MASK = 32'hFFFF_FFC0;

localparam [15:0] FL_SLICE_PQ_STATUS = 16'h028;
localparam integer FL_SLICE_PQ_STATUS_COUNT_SHIFT = 0;
localparam [31:0] FL_SLICE_PQ_STATUS_COUNT_MASK = 32'h0000_000F;
localparam integer FL_SLICE_PQ_STATUS_OVERFLOW_SHIFT = 8;
localparam [31:0] FL_SLICE_PQ_STATUS_OVERFLOW_MASK = 32'h0000_0100;
localparam integer FL_PQ_DEPTH = 8;

localparam [15:0] FL_SLICE_LFSR_STATE = 16'h030;
localparam integer FL_SLICE_LFSR_STATE_PIPE0_SHIFT = 0;
localparam [31:0] FL_SLICE_LFSR_STATE_PIPE0_MASK = 32'h0000_FFFF;
localparam integer FL_SLICE_LFSR_STATE_PIPE1_SHIFT = 16;
localparam [31:0] FL_SLICE_LFSR_STATE_PIPE1_MASK = 32'hFFFF_0000;

// per-partition counters, offsets in a block of the slice window
localparam [15:0] FL_SP_HIT = 16'h00;
localparam [15:0] FL_SP_MISS = 16'h04;
localparam [15:0] FL_SP_PF_ISSUED = 16'h08;
localparam [15:0] FL_SP_PF_USED = 16'h0C;
localparam [15:0] FL_SP_EVICT_UNUSED = 16'h10;

localparam [15:0] FL_SP_OCCUPANCY = 16'h14;
localparam integer FL_SP_OCCUPANCY_LINES_SHIFT = 0;
localparam [31:0] FL_SP_OCCUPANCY_LINES_MASK = 32'h0000_FFFF;

localparam [15:0] FL_SP_THR_LEVEL = 16'h18;
localparam integer FL_SP_THR_LEVEL_LEVEL_SHIFT = 0;
localparam [31:0] FL_SP_THR_LEVEL_LEVEL_MASK = 32'h0000_0007;
localparam integer FL_SP_THR_LEVEL_CLOSES_SHIFT = 16;
localparam [31:0] FL_SP_THR_LEVEL_CLOSES_MASK = 32'hFFFF_0000;

localparam [15:0] FL_SP_THR_AVG = 16'h1C;
localparam integer FL_SP_THR_AVG_PREV_SHIFT = 0;
localparam [31:0] FL_SP_THR_AVG_PREV_MASK = 32'h0000_FFFF;
localparam integer FL_SP_THR_AVG_MAX_SHIFT = 16;
localparam [31:0] FL_SP_THR_AVG_MAX_MASK = 32'hFFFF_0000;

localparam [15:0] FL_SP_THR_RAW = 16'h20;
localparam integer FL_SP_THR_RAW_RAW_SHIFT = 0;
localparam [31:0] FL_SP_THR_RAW_RAW_MASK = 32'h0000_FFFF;

localparam [15:0] FL_SP_THR_CNT0 = 16'h24;
localparam integer FL_SP_THR_CNT0_REPL_SHIFT = 0;
localparam [31:0] FL_SP_THR_CNT0_REPL_MASK = 32'h0000_FFFF;
localparam integer FL_SP_THR_CNT0_HITS_SHIFT = 16;
localparam [31:0] FL_SP_THR_CNT0_HITS_MASK = 32'hFFFF_0000;

localparam [15:0] FL_SP_THR_CNT1 = 16'h28;
localparam integer FL_SP_THR_CNT1_TOUCHED_SHIFT = 0;
localparam [31:0] FL_SP_THR_CNT1_TOUCHED_MASK = 32'h0000_FFFF;

localparam [15:0] FL_SP_THR_CNT2 = 16'h2C;
localparam integer FL_SP_THR_CNT2_ISSUED_SHIFT = 0;
localparam [31:0] FL_SP_THR_CNT2_ISSUED_MASK = 32'h0000_FFFF;
localparam integer FL_SP_THR_CNT2_USED_SHIFT = 16;
localparam [31:0] FL_SP_THR_CNT2_USED_MASK = 32'hFFFF_0000;
/* verilator lint_on UNUSEDPARAM */
