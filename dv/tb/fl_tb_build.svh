// register map
localparam bit [15:0] REG_ID = 16'h0000;
localparam bit [15:0] REG_BUILD0 = 16'h0004;
localparam bit [15:0] REG_BUILD1 = 16'h0008;
localparam bit [15:0] REG_BUILD2 = 16'h000C;
localparam bit [15:0] REG_CTRL = 16'h0010;
localparam bit [15:0] REG_STATUS = 16'h0014;
localparam bit [15:0] REG_MAINT_CMD = 16'h0020;
localparam bit [15:0] REG_MAINT_ADDR_LO = 16'h0024;
localparam bit [15:0] REG_MAINT_ADDR_HI = 16'h0028;
localparam bit [15:0] REG_MAINT_SIZE = 16'h002C;
localparam bit [15:0] REG_MAINT_STATUS = 16'h0030;
localparam bit [15:0] REG_INT_STATUS = 16'h0040;
localparam bit [15:0] REG_INT_ENABLE = 16'h0044;
localparam bit [15:0] REG_SCRUB = 16'h0050;
localparam bit [15:0] REG_DRAIN = 16'h0054;
localparam bit [15:0] REG_LFSR_SEED = 16'h0058;

localparam bit [15:0] PART_BASE = 16'h1000;
localparam bit [15:0] PART_STRIDE = 16'h0100;
localparam bit [15:0] PREG_WAYS = 16'h00;
localparam bit [15:0] PREG_MSHR_MAX = 16'h04;
localparam bit [15:0] PREG_PF_TOKENS = 16'h08;
localparam bit [15:0] PREG_RETAIN = 16'h0C;
localparam bit [15:0] PREG_PF = 16'h10;
localparam bit [15:0] PREG_PF_REUSE = 16'h14;
localparam bit [15:0] PREG_PF_ACC = 16'h18;
localparam bit [15:0] PREG_WB_MAX = 16'h1C;
localparam bit [15:0] PREG_ENTRIES = 16'h20;

localparam bit [15:0] SLICE_BASE = 16'h8000;
localparam bit [15:0] SLICE_STRIDE = 16'h1000;
localparam bit [15:0] SREG_STATUS = 16'h000;
localparam bit [15:0] SREG_ERR_COUNT = 16'h010;
localparam bit [15:0] SREG_ERR_INFO = 16'h014;
localparam bit [15:0] SREG_ERR_ADDR_LO = 16'h018;
localparam bit [15:0] SREG_ERR_ADDR_HI = 16'h01C;
localparam bit [15:0] SREG_PQ_HEAD_HI = 16'h020;
localparam bit [15:0] SREG_PQ_POP = 16'h024;
localparam bit [15:0] SREG_PQ_STATUS = 16'h028;
localparam bit [15:0] SREG_LFSR_STATE = 16'h030;
localparam bit [15:0] CNT_BASE = 16'h400;
localparam bit [15:0] CNT_STRIDE = 16'h040;
localparam bit [15:0] CNT_HIT = 16'h00;
localparam bit [15:0] CNT_MISS = 16'h04;
localparam bit [15:0] CNT_PF_ISSUED = 16'h08;
localparam bit [15:0] CNT_PF_USED = 16'h0C;
localparam bit [15:0] CNT_EVICT_UNUSED = 16'h10;
localparam bit [15:0] CNT_OCCUPANCY = 16'h14;
localparam bit [15:0] CNT_THR_LEVEL = 16'h18;
localparam bit [15:0] CNT_THR_AVG = 16'h1C;
localparam bit [15:0] CNT_THR_RAW = 16'h20;
localparam bit [15:0] CNT_THR_CNT0 = 16'h24;
localparam bit [15:0] CNT_THR_CNT1 = 16'h28;
localparam bit [15:0] CNT_THR_CNT2 = 16'h2C;

localparam bit [3:0] MOP_CLEAN_RANGE = 4'h1;
localparam bit [3:0] MOP_INV_RANGE = 4'h2;
localparam bit [3:0] MOP_CINV_RANGE = 4'h3;
localparam bit [3:0] MOP_CLEAN_WAY = 4'h5;
localparam bit [3:0] MOP_INV_WAY = 4'h6;
localparam bit [3:0] MOP_CINV_WAY = 4'h7;
localparam bit [3:0] MOP_RELEASE_PART = 4'h8;
localparam bit [3:0] MOP_CLEAN_PART = 4'h9;
localparam bit [3:0] MOP_INV_PART = 4'hA;
localparam bit [3:0] MOP_CINV_PART = 4'hB;
localparam bit [3:0] MOP_CLEAN_ALL = 4'hD;
localparam bit [3:0] MOP_INV_ALL = 4'hE;
localparam bit [3:0] MOP_FLUSH_ALL = 4'hF;

function automatic bit [15:0] part_reg(int p, bit [15:0] offset);
  return PART_BASE + 16'(p) * PART_STRIDE + offset;
endfunction

function automatic bit [15:0] slice_reg(int s, bit [15:0] offset);
  return SLICE_BASE + 16'(s) * SLICE_STRIDE + offset;
endfunction

function automatic bit [15:0] cnt_reg(int s, int p, bit [15:0] offset);
  return SLICE_BASE + 16'(s) * SLICE_STRIDE + CNT_BASE + 16'(p) * CNT_STRIDE + offset;
endfunction

class fl_build;
  int build;
  int slices;
  int slice_bits;
  int sets;
  int set_w;
  int ways;
  int parts;
  int pa_w;
  int mshrs;
  int mshr_rsv;
  int targets;
  int wbbs;
  int mwrs;
  int robs;
  int wdbs;
  int streams;
  int init_bound;
  bit [31:0] id_value;
  bit [31:0] build_regs[3];

  function new(int build);
    this.build = build;
    case (build)
      0: begin
        slices = 8; sets = 2048; ways = 16; parts = 16; pa_w = 48; mshrs = 96; mshr_rsv = 16;
        targets = 8; wbbs = 16; mwrs = 32; robs = 128; wdbs = 32; streams = 32;
        build_regs = '{32'h0B101008, 32'h30101060, 32'h80082020};
      end
      1: begin
        slices = 2; sets = 1024; ways = 8; parts = 4; pa_w = 48; mshrs = 24; mshr_rsv = 4;
        targets = 8; wbbs = 16; mwrs = 32; robs = 128; wdbs = 32; streams = 32;
        build_regs = '{32'h0A040802, 32'h30100418, 32'h80082020};
      end
      default: begin
        slices = 1; sets = 4; ways = 2; parts = 2; pa_w = 16; mshrs = 4; mshr_rsv = 1;
        targets = 2; wbbs = 2; mwrs = 2; robs = 4; wdbs = 4; streams = 2;
        build_regs = '{32'h02020201, 32'h10020104, 32'h04020202};
      end
    endcase
    slice_bits = $clog2(slices);
    set_w = $clog2(sets);
    init_bound = sets / 2 + 16;
    id_value = 32'h464C_0100;
  endfunction

  function int slice_of(addr_t pa);
    bit [47:0] page;
    int s = 0;
    if (slices == 1) return 0;
    page = (pa & pa_mask()) >> 12;
    for (int k = 0; k * slice_bits < pa_w - 12; k++) s ^= int'((page >> (k * slice_bits)) & ((48'd1 << slice_bits) - 1));
    return s;
  endfunction

  function int set_of(addr_t pa);
    bit [47:0] a = pa & pa_mask();
    int s;
    s = int'((a >> 6) & ((48'd1 << set_w) - 1));
    for (int k = 0; 6 + set_w + k * set_w < pa_w; k++)
      s ^= int'((a >> (6 + set_w + k * set_w)) & ((48'd1 << set_w) - 1));
    return s;
  endfunction

  function addr_t pa_mask();
    return (pa_w == 48) ? 48'hFFFF_FFFF_FFFF : ((48'd1 << pa_w) - 1);
  endfunction

  function int part_of(int user);
    return user % parts;
  endfunction

  // random line address (PA, bits 5:0 zero) in slice s, region r picks bits above 32
  function addr_t rand_line(int s, int region = 0);
    addr_t pa;
    pa = {16'($urandom), $urandom} & pa_mask() & ~48'h3F;
    if (pa_w == 48) pa[47:36] = 12'(region);
    return fix_slice(pa, s);
  endfunction

  // flips page bits in the first chunk so the page hashes to s
  function addr_t fix_slice(addr_t pa, int s);
    int h = slice_of(pa);
    if (slices == 1) return pa;
    pa ^= addr_t'(h ^ s) << 12;
    return pa;
  endfunction

  // random line in slice s and set st, region as in rand_line
  function addr_t line_in_set(int s, int st, int region = 0);
    addr_t pa;
    for (int tries = 0; tries < 100000; tries++) begin
      bit [47:0] tag_part;
      int fold = 0;
      pa = {16'($urandom), $urandom} & pa_mask();
      if (pa_w == 48) pa[47:36] = 12'(region);
      pa = pa & ~((48'd1 << (6 + set_w)) - 1);
      tag_part = pa;
      for (int k = 0; 6 + set_w + k * set_w < pa_w; k++)
        fold ^= int'((tag_part >> (6 + set_w + k * set_w)) & ((48'd1 << set_w) - 1));
      pa |= addr_t'((st ^ fold) & (sets - 1)) << 6;
      if (slice_of(pa) == s && set_of(pa) == st) return pa;
    end
    $fatal(1, "line_in_set: no address for slice %0d set %0d", s, st);
    return 0;
  endfunction
endclass
