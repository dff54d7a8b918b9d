`timescale 1ns / 1ps
`ifndef FL_BUILD
`define FL_BUILD 1
`endif

module tb_csr;
  parameter integer BUILD = `FL_BUILD;

  `include "fl_params.vh"
  `include "fl_defs.vh"

  localparam integer SLICE = SLICES - 1;
  localparam logic [15:0] SBASE = 16'h8000 + 16'(SLICE) * 16'h1000;
  localparam int WATCHDOG = 200000;
  localparam int FL_PQ_DEPTH_TB = 8;

  // values the specification gives per build
  localparam logic [31:0] BUILD0_SPEC = (BUILD == 0) ? 32'h0B101008 : (BUILD == 1) ? 32'h0A040802 : 32'h02020201;
  localparam logic [31:0] BUILD1_SPEC = (BUILD == 0) ? 32'h30101060 : (BUILD == 1) ? 32'h30100418 : 32'h10020104;
  localparam logic [31:0] BUILD2_SPEC = (BUILD == 0) ? 32'h80082020 : (BUILD == 1) ? 32'h80082020 : 32'h04020202;
  localparam logic [31:0] WAYS_SPEC = (BUILD == 0) ? 32'hFFFF : (BUILD == 1) ? 32'h00FF : 32'h0003;
  localparam logic [31:0] MSHR_MAX_SPEC = (BUILD == 0) ? 96 : (BUILD == 1) ? 24 : 4;
  localparam logic [31:0] WB_MAX_SPEC = (BUILD == 0) ? 48 : (BUILD == 1) ? 48 : 4;
  localparam logic [31:0] ENTRIES_SPEC = (BUILD == 2) ? 32'h00040004 : 32'h00200080;

  logic clk = 1'b0;
  logic rst_n = 1'b0;
  always #1 clk = ~clk;

  logic top_reg_wr;
  logic top_reg_rd;
  logic [APB_ADDR_W-1:0] top_reg_addr;
  logic [REG_W-1:0] top_reg_wdata;
  logic [3:0] top_reg_strb;
  logic [REG_W-1:0] csr_reg_rdata;
  logic csr_reg_err;
  logic [PARTS*REG_W-1:0] csr_part_ways;
  logic [PARTS*REG_W-1:0] csr_part_mshr_max;
  logic [PARTS*REG_W-1:0] csr_part_pf_tokens;
  logic [PARTS*REG_W-1:0] csr_part_retain;
  logic [PARTS*REG_W-1:0] csr_part_pf;
  logic [PARTS*REG_W-1:0] csr_part_pf_reuse;
  logic [PARTS*REG_W-1:0] csr_part_pf_acc;
  logic [PARTS*REG_W-1:0] csr_part_wb_max;
  logic [PARTS*REG_W-1:0] csr_part_entries;
  logic [REG_W-1:0] csr_scrub_cfg;
  logic [REG_W-1:0] csr_drain_cfg;
  logic [REG_W-1:0] csr_lfsr_seed;
  logic csr_lfsr_load;
  logic csr_mnt_start;
  logic [REG_W-1:0] csr_mnt_cmd;
  logic [REG_W-1:0] csr_mnt_arg0;
  logic [REG_W-1:0] csr_mnt_arg1;
  logic [REG_W-1:0] csr_mnt_arg2;
  logic mnt_busy;
  logic mnt_done;
  logic [PIPES-1:0] tag_ev_valid;
  logic [PIPES*PART_W-1:0] tag_ev_part;
  logic [PIPES-1:0] tag_ev_hit;
  logic [PIPES-1:0] tag_ev_miss;
  logic [PIPES-1:0] tag_ev_pf_issue;
  logic [PIPES-1:0] tag_ev_pf_used;
  logic [PIPES-1:0] tag_ev_evict;
  logic [PIPES-1:0] tag_ev_inval;
  logic [PIPES*PART_W-1:0] tag_ev_vpart;
  logic [PIPES-1:0] tag_ev_vunused;
  logic [PARTS*REG_W-1:0] qos_occupancy;
  logic [PARTS*LEVEL_W-1:0] thr_level;
  logic [PARTS*REG_W-1:0] thr_stat_level;
  logic [PARTS*REG_W-1:0] thr_stat_avg;
  logic [PARTS*REG_W-1:0] thr_stat_raw;
  logic [PARTS*REG_W-1:0] thr_stat_cnt0;
  logic [PARTS*REG_W-1:0] thr_stat_cnt1;
  logic [PARTS*REG_W-1:0] thr_stat_cnt2;
  logic [PIPES*16-1:0] qos_lfsr;
  logic mnt_ready;
  logic mnt_wb_err;
  logic axs_misroute_evt;
  logic [PIPES-1:0] tag_err_valid;
  logic [PIPES*(WAY_W+1)-1:0] tag_err_ce_cnt;
  logic [PIPES*(WAY_W+1)-1:0] tag_err_ue_cnt;
  logic [WAY_W-1:0] dat_err_way = '0;
  logic [2:0] dat_err_ce_cnt;
  logic [2:0] dat_err_ue_cnt;
  int tag_extra = 0;
  logic [PIPES*ERR_W-1:0] tag_err_code;
  logic [PIPES*LA_W-1:0] tag_err_info;
  logic dat_err_valid;
  logic [ERR_W-1:0] dat_err_code;
  logic [LA_W-1:0] dat_err_info;
  logic msh_err_valid;
  logic [ERR_W-1:0] msh_err_code;
  logic [LA_W-1:0] msh_err_info;
  logic mem_err_valid;
  logic [ERR_W-1:0] mem_err_code;
  logic [LA_W-1:0] mem_err_info;
  logic wbb_perr_valid;
  logic [LA_W-1:0] wbb_perr_addr;
  logic csr_irq_error;
  logic csr_irq_maint;

  fl_csr #(
      .BUILD(BUILD),
      .SLICE(SLICE)
  ) dut (
      .clk(clk),
      .rst_n(rst_n),
      .top_reg_wr(top_reg_wr),
      .top_reg_rd(top_reg_rd),
      .top_reg_addr(top_reg_addr),
      .top_reg_wdata(top_reg_wdata),
      .top_reg_strb(top_reg_strb),
      .csr_reg_rdata(csr_reg_rdata),
      .csr_reg_err(csr_reg_err),
      .csr_part_ways(csr_part_ways),
      .csr_part_mshr_max(csr_part_mshr_max),
      .csr_part_pf_tokens(csr_part_pf_tokens),
      .csr_part_retain(csr_part_retain),
      .csr_part_pf(csr_part_pf),
      .csr_part_pf_reuse(csr_part_pf_reuse),
      .csr_part_pf_acc(csr_part_pf_acc),
      .csr_part_wb_max(csr_part_wb_max),
      .csr_part_entries(csr_part_entries),
      .csr_scrub_cfg(csr_scrub_cfg),
      .csr_drain_cfg(csr_drain_cfg),
      .csr_lfsr_seed(csr_lfsr_seed),
      .csr_lfsr_load(csr_lfsr_load),
      .csr_mnt_start(csr_mnt_start),
      .csr_mnt_cmd(csr_mnt_cmd),
      .csr_mnt_arg0(csr_mnt_arg0),
      .csr_mnt_arg1(csr_mnt_arg1),
      .csr_mnt_arg2(csr_mnt_arg2),
      .mnt_busy(mnt_busy),
      .mnt_done(mnt_done),
      .tag_ev_valid(tag_ev_valid),
      .tag_ev_part(tag_ev_part),
      .tag_ev_hit(tag_ev_hit),
      .tag_ev_miss(tag_ev_miss),
      .tag_ev_pf_issue(tag_ev_pf_issue),
      .tag_ev_pf_used(tag_ev_pf_used),
      .tag_ev_evict(tag_ev_evict),
      .tag_ev_inval(tag_ev_inval),
      .tag_ev_vpart(tag_ev_vpart),
      .tag_ev_vunused(tag_ev_vunused),
      .qos_occupancy(qos_occupancy),
      .thr_level(thr_level),
      .thr_stat_level(thr_stat_level),
      .thr_stat_avg(thr_stat_avg),
      .thr_stat_raw(thr_stat_raw),
      .thr_stat_cnt0(thr_stat_cnt0),
      .thr_stat_cnt1(thr_stat_cnt1),
      .thr_stat_cnt2(thr_stat_cnt2),
      .qos_lfsr(qos_lfsr),
      .mnt_ready(mnt_ready),
      .mnt_wb_err(mnt_wb_err),
      .axs_misroute_evt(axs_misroute_evt),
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
      .csr_irq_error(csr_irq_error),
      .csr_irq_maint(csr_irq_maint)
  );

  int cycle;
  int errors;

  function automatic void fail(string msg);
    $error("cycle %0d: %s", cycle, msg);
    errors++;
  endfunction

  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (cycle > WATCHDOG) begin
      $display("TEST FAILED: watchdog");
      $finish;
    end
  end

  function automatic logic [SET_W-1:0] ref_set(logic [LA_W-1:0] la);
    logic [SET_W-1:0] s;
    s = la[SET_W-1:0];
    for (int b = SET_W; b < LA_W; b++) s[(b-SET_W)%SET_W] ^= la[b];
    return s;
  endfunction

  // register access: a write in one cycle, a read as an APB setup cycle with the address
  // followed by the access cycle, whose data the slice registered from the setup cycle
  task automatic wr(logic [15:0] addr, logic [31:0] data, logic [3:0] strb = 4'hF);
    top_reg_wr <= 1'b1;
    top_reg_addr <= addr;
    top_reg_wdata <= data;
    top_reg_strb <= strb;
    @(negedge clk);
    top_reg_wr <= 1'b0;
    top_reg_wdata <= $urandom;
  endtask

  task automatic rd(logic [15:0] addr, output logic [31:0] data, output logic err);
    top_reg_addr <= addr;
    @(negedge clk);
    top_reg_rd <= 1'b1;
    #0.5;
    data = csr_reg_rdata;
    err  = csr_reg_err;
    @(negedge clk);
    top_reg_rd <= 1'b0;
  endtask

  // a write and a read whose setup cycle follows the write's transfer at once
  task automatic wr_rd(logic [15:0] waddr, logic [31:0] wdata, logic [15:0] raddr,
                       output logic [31:0] data);
    top_reg_wr <= 1'b1;
    top_reg_addr <= waddr;
    top_reg_wdata <= wdata;
    top_reg_strb <= 4'hF;
    @(negedge clk);
    top_reg_wr <= 1'b0;
    top_reg_addr <= raddr;
    @(negedge clk);
    top_reg_rd <= 1'b1;
    #0.1;
    data = csr_reg_rdata;
    @(negedge clk);
    top_reg_rd <= 1'b0;
  endtask

  task automatic expect_rd(logic [15:0] addr, logic [31:0] value, string what,
                           logic [31:0] mask = '1);
    logic [31:0] data;
    logic err;
    rd(addr, data, err);
    if (err) fail($sformatf("%s (%h): PSLVERR on a mapped register", what, addr));
    else if ((data & mask) !== (value & mask))
      fail($sformatf("%s (%h): read %h, expected %h", what, addr, data, value));
  endtask

  // register table from the specification: address, reset, read-write bits, write-one-to-clear bits
  typedef struct {
    string name;
    logic [15:0] addr;
    logic [31:0] reset;
    logic [31:0] rw;
    logic [31:0] w1c;
  } reg_t;
  reg_t regs[$];

  function automatic void add(string name, logic [15:0] addr, logic [31:0] reset, logic [31:0] rw,
                              logic [31:0] w1c = 0);
    reg_t r;
    r.name = name;
    r.addr = addr;
    r.reset = reset;
    r.rw = rw;
    r.w1c = w1c;
    regs.push_back(r);
  endfunction

  function automatic void build_table();
    add("ID", 16'h000, 32'h464C0100, 0);
    add("BUILD0", 16'h004, BUILD0_SPEC, 0);
    add("BUILD1", 16'h008, BUILD1_SPEC, 0);
    add("BUILD2", 16'h00C, BUILD2_SPEC, 0);
    add("CTRL", 16'h010, 0, 0);
    add("STATUS", 16'h014, 0, 0);
    add("MAINT_CMD", 16'h020, 0, 32'h0FFF0FFF);
    add("MAINT_ADDR_LO", 16'h024, 0, 32'hFFFFFFC0);
    add("MAINT_ADDR_HI", 16'h028, 0, 32'h0000FFFF);
    add("MAINT_SIZE", 16'h02C, 0, 32'hFFFFFFFF);
    add("MAINT_STATUS", 16'h030, 1, 0);
    add("INT_STATUS", 16'h040, 0, 0, 32'h7F);
    add("INT_ENABLE", 16'h044, 32'h0A, 32'h7F);
    add("SCRUB", 16'h050, 0, 32'h00FFFFFF);
    add("DRAIN", 16'h054, 32'h40C, 32'h1F1F);
    add("LFSR_SEED", 16'h058, 32'h1D2BACE1, 32'hFFFFFFFF);
    for (int p = 0; p < PARTS; p++) begin
      logic [15:0] b = 16'h1000 + 16'(p) * 16'h100;
      add($sformatf("PART%0d.WAYS", p), b + 16'h00, WAYS_SPEC, WAYS_SPEC);
      add($sformatf("PART%0d.MSHR_MAX", p), b + 16'h04, MSHR_MAX_SPEC, 32'h7F);
      add($sformatf("PART%0d.PF_TOKENS", p), b + 16'h08, 32'h00400040, 32'hFFFF00FF);
      add($sformatf("PART%0d.RETAIN", p), b + 16'h0C, 0, 32'h33);
      add($sformatf("PART%0d.PF", p), b + 16'h10, 32'h30, 32'h173);
      add($sformatf("PART%0d.PF_REUSE", p), b + 16'h14, 32'h05190800, 32'h7F7FFFFF);
      add($sformatf("PART%0d.PF_ACC", p), b + 16'h18, 32'h50, 32'h7F);
      add($sformatf("PART%0d.WB_MAX", p), b + 16'h1C, WB_MAX_SPEC, 32'h3F);
      add($sformatf("PART%0d.ENTRIES", p), b + 16'h20, ENTRIES_SPEC, 32'h003F00FF);
    end
    add("SLICE_STATUS", SBASE + 16'h000, 0, 0);
    add("ERR_COUNT", SBASE + 16'h010, 0, 0);
    add("ERR_INFO", SBASE + 16'h014, 0, 0, 32'h3);
    add("ERR_ADDR_LO", SBASE + 16'h018, 0, 0);
    add("ERR_ADDR_HI", SBASE + 16'h01C, 0, 0);
    add("PQ_HEAD_HI", SBASE + 16'h020, 0, 0);
    add("PQ_POP", SBASE + 16'h024, 0, 0);
    add("PQ_STATUS", SBASE + 16'h028, 0, 0, 32'h100);
    add("LFSR_STATE", SBASE + 16'h030, 32'h1D2BACE1, 0);
    for (int p = 0; p < PARTS; p++) begin
      logic [15:0] b = SBASE + 16'h400 + 16'(p) * 16'h40;
      add($sformatf("S.P%0d.HIT", p), b + 16'h00, 0, 0);
      add($sformatf("S.P%0d.MISS", p), b + 16'h04, 0, 0);
      add($sformatf("S.P%0d.PF_ISSUED", p), b + 16'h08, 0, 0);
      add($sformatf("S.P%0d.PF_USED", p), b + 16'h0C, 0, 0);
      add($sformatf("S.P%0d.EVICT_UNUSED", p), b + 16'h10, 0, 0);
      add($sformatf("S.P%0d.OCCUPANCY", p), b + 16'h14, 0, 0);
      add($sformatf("S.P%0d.THR_LEVEL", p), b + 16'h18, 3, 0);
      add($sformatf("S.P%0d.THR_AVG", p), b + 16'h1C, 0, 0);
      add($sformatf("S.P%0d.THR_RAW", p), b + 16'h20, 0, 0);
      add($sformatf("S.P%0d.THR_CNT0", p), b + 16'h24, 0, 0);
      add($sformatf("S.P%0d.THR_CNT1", p), b + 16'h28, 0, 0);
      add($sformatf("S.P%0d.THR_CNT2", p), b + 16'h2C, 0, 0);
    end
  endfunction

  // exported copies of the global and partition registers
  function automatic logic [31:0] exported(logic [15:0] addr, output bit known);
    int p;
    known = 1;
    p = (addr - 16'h1000) >> 8;
    case (addr)
      16'h020: return csr_mnt_cmd;
      16'h024: return csr_mnt_arg0;
      16'h028: return csr_mnt_arg1;
      16'h02C: return csr_mnt_arg2;
      16'h050: return csr_scrub_cfg;
      16'h054: return csr_drain_cfg;
      16'h058: return csr_lfsr_seed;
      default: ;
    endcase
    if (addr[15:12] == 4'h1) begin
      case (addr[7:0])
        8'h00:   return csr_part_ways[p*REG_W+:REG_W];
        8'h04:   return csr_part_mshr_max[p*REG_W+:REG_W];
        8'h08:   return csr_part_pf_tokens[p*REG_W+:REG_W];
        8'h0C:   return csr_part_retain[p*REG_W+:REG_W];
        8'h10:   return csr_part_pf[p*REG_W+:REG_W];
        8'h14:   return csr_part_pf_reuse[p*REG_W+:REG_W];
        8'h18:   return csr_part_pf_acc[p*REG_W+:REG_W];
        8'h1C:   return csr_part_wb_max[p*REG_W+:REG_W];
        8'h20:   return csr_part_entries[p*REG_W+:REG_W];
        default: ;
      endcase
    end
    known = 0;
    return 0;
  endfunction

  task automatic check_value(reg_t r, logic [31:0] value, string step);
    bit known;
    logic [31:0] out;
    expect_rd(r.addr, value, $sformatf("%s %s", r.name, step));
    out = exported(r.addr, known);
    if (known && out !== value)
      fail($sformatf("%s %s: exported %h, expected %h", r.name, step, out, value));
  endtask

  // every register: reset value, then writes of ones, lanes and zeros by its access type
  task automatic test_table();
    foreach (regs[i]) check_value(regs[i], regs[i].reset, "reset");
    foreach (regs[i]) begin
      reg_t r = regs[i];
      logic [31:0] lanes = 32'h00FF00FF;
      logic [31:0] v = r.reset;
      wr(r.addr, 32'hFFFFFFFF);
      v = (v & ~r.rw) | r.rw;
      v = v & ~r.w1c;
      check_value(r, v, "after ones");
      wr(r.addr, 32'h0, 4'b0101);
      v = v & ~(r.rw & lanes);
      check_value(r, v, "after zeros in lanes 0 and 2");
      wr(r.addr, 32'h0);
      v = v & ~r.rw;
      check_value(r, v, "after zeros");
      wr(r.addr, r.reset);
      check_value(r, (r.reset & r.rw) | (r.reset & ~r.rw & ~r.w1c), "after restore");
    end
  endtask

  // unmapped addresses read 0 with an error and write nothing
  task automatic test_unmapped();
    logic [15:0] list[$];
    list = {
      16'h018,
      16'h01C,
      16'h034,
      16'h048,
      16'h05C,
      16'h0FFC,
      16'h1024,
      16'h10FC,
      16'h2000,
      16'h7FFC,
      SBASE + 16'h004,
      SBASE + 16'h034,
      SBASE + 16'h3FC,
      SBASE + 16'h430,
      SBASE + 16'h43C,
      SBASE + 16'h800,
      SBASE + 16'hFFC
    };
    if (PARTS < 16) begin
      list.push_back(16'h1000 + 16'(PARTS) * 16'h100);
      list.push_back(SBASE + 16'h400 + 16'(PARTS) * 16'h40);
    end
    if (SLICES < 8) list.push_back(16'h8000 + 16'(SLICES) * 16'h1000);
    if (SLICES > 1) list.push_back(16'h8000 + 16'((SLICE + 1) % SLICES) * 16'h1000);
    foreach (list[i]) begin
      logic [31:0] data;
      logic err;
      rd(list[i], data, err);
      if (!err || data != 0) fail($sformatf("unmapped %h: read %h err %0b", list[i], data, err));
      top_reg_addr <= list[i];
      @(negedge clk);
      top_reg_wr <= 1'b1;
      top_reg_wdata <= 32'hFFFFFFFF;
      top_reg_strb <= 4'hF;
      #0.5;
      if (!csr_reg_err) fail($sformatf("unmapped %h: write without error", list[i]));
      @(negedge clk);
      top_reg_wr <= 1'b0;
    end
    foreach (regs[i])
      if (regs[i].addr[15:12] < 4'h2 && regs[i].w1c == 0)
        check_value(regs[i], regs[i].reset, "after unmapped writes");
  endtask

  // maintenance command: start one cycle after an accepted write, refused cases, done masking
  int starts;
  always @(posedge clk) if (csr_mnt_start) starts++;

  task automatic test_maint();
    int starts_prev;
    logic [31:0] data;
    mnt_busy = 1'b0;
    mnt_done = 1'b1;
    starts_prev = starts;
    wr(16'h024, 32'h12345678);
    wr(16'h028, 32'hFFFF_ABCD);
    wr(16'h02C, 32'h00100000);
    top_reg_wr <= 1'b1;
    top_reg_addr <= 16'h020;
    top_reg_wdata <= 32'h0123_0A53;
    top_reg_strb <= 4'hF;
    @(negedge clk);
    // the next transfer's setup cycle follows the write at once: DONE must already read 0 there,
    // while the maintenance unit still reports done
    top_reg_wr <= 1'b0;
    top_reg_addr <= 16'h030;
    #0.5;
    if (!csr_mnt_start) fail("no start pulse after a MAINT_CMD write");
    if (csr_mnt_cmd != 32'h0123_0A53 || csr_mnt_arg0 != 32'h12345640 || csr_mnt_arg1 != 32'h0000ABCD ||
        csr_mnt_arg2 != 32'h00100000)
      fail("command and arguments at the start pulse");
    @(negedge clk);
    top_reg_rd <= 1'b1;
    #0.1;
    if (csr_reg_rdata[0]) fail("MAINT_STATUS.DONE high in the read right after the command");
    @(negedge clk);
    top_reg_rd <= 1'b0;
    if (starts != starts_prev + 1) fail("start pulse count");
    mnt_busy = 1'b1;
    mnt_done = 1'b0;
    expect_rd(16'h030, 0, "MAINT_STATUS while busy");
    expect_rd(SBASE, 32'h2, "SLICE_STATUS while busy", 32'h2);

    // refused: while busy, flagged by the decode, reserved, or without the op lane
    wr(16'h020, 32'h0000_000F);
    mnt_busy = 1'b0;
    mnt_done = 1'b1;
    wr(16'h020, 32'h8000_000E);
    expect_rd(16'h020, 32'h0000_000E, "MAINT_CMD after a refused write");
    wr(16'h020, 32'h0000_0000);
    wr(16'h020, 32'h0000_0004);
    wr(16'h020, 32'h0000_000C);
    wr(16'h020, 32'h0000_0F00, 4'b0010);
    repeat (2) @(negedge clk);
    if (starts != starts_prev + 1)
      fail($sformatf("%0d starts from refused writes", starts - starts_prev - 1));
    wr(16'h020, 32'h0000_0008);
    @(negedge clk);
    if (starts != starts_prev + 2) fail("release by partition did not start");

    // write-back error flag and done, as given by the maintenance unit
    mnt_wb_err = 1'b1;
    expect_rd(16'h030, 3, "MAINT_STATUS with a write-back error");

    // the next command clears the error for a read set up right behind it
    starts_prev = starts;
    wr_rd(16'h020, 32'h0000_0008, 16'h030, data);
    if (starts != starts_prev + 1) fail("command after a write-back error did not start");
    if (data[1:0] !== 2'b00)
      fail($sformatf("MAINT_STATUS read right after the command returned %b, expected 00", data[1:0]));
    mnt_wb_err = 1'b0;
  endtask

  // a WAYS write reaches the partition block in the cycle after the transfer, well inside the
  // four cycles a commit may still see the old mask
  task automatic test_ways_latency();
    logic [WAYS-1:0] mask;
    int p = PARTS - 1;
    mask = WAYS'(32'h0000_A5C3);
    wr(16'h1000 + 16'(p) * 16'h0100, 32'(mask));
    #0.5;
    if (csr_part_ways[p*REG_W+:WAYS] != mask)
      fail($sformatf(
           "WAYS of partition %0d is %h one cycle after the write, expected %h",
           p,
           csr_part_ways[p*REG_W+:WAYS],
           mask
           ));
    wr(16'h1000 + 16'(p) * 16'h0100, 32'((1 << WAYS) - 1));
  endtask

  // seed writes load the lfsrs
  task automatic test_seed();
    logic [31:0] data;
    wr(16'h058, 32'h0000_1234, 4'b0011);
    #0.5;
    if (!csr_lfsr_load || csr_lfsr_seed != 32'h1D2B1234) fail("LFSR load pulse with the new seed");
    @(negedge clk);
    if (csr_lfsr_load) fail("LFSR load longer than one cycle");
    qos_lfsr = 32'hBEEF_0001;
    expect_rd(SBASE + 16'h030, 32'hBEEF0001, "LFSR_STATE");
    expect_rd(16'h058, 32'h1D2B1234, "LFSR_SEED returns the seed");

    // a read set up in the cycle after the write sees the seeds, a zero field as 1
    wr_rd(16'h058, 32'h0000_5678, SBASE + 16'h030, data);
    if (data !== 32'h0001_5678)
      fail($sformatf("LFSR_STATE read right after the seed write returned %h, expected 00015678", data));
    wr(16'h058, 32'h1D2BACE1);
  endtask

  // each record stands for one event of its class, pipe 0 for tag_extra more
  always_comb begin
    for (int p = 0; p < PIPES; p++) begin
      logic [ERR_W-1:0] code;
      code = tag_err_code[p*ERR_W+:ERR_W];
      tag_err_ce_cnt[p*(WAY_W+1)+:WAY_W+1] = (tag_err_valid[p] && code != ERR_TAG_UE) ?
          (WAY_W + 1)'(1 + ((p == 0) ? tag_extra : 0)) : '0;
      tag_err_ue_cnt[p*(WAY_W+1)+:WAY_W+1] = (tag_err_valid[p] && code == ERR_TAG_UE) ? (WAY_W + 1)'(1) : '0;
    end
    dat_err_ce_cnt = (dat_err_valid && dat_err_code == ERR_DATA_CE) ? 3'd1 : 3'd0;
    dat_err_ue_cnt = (dat_err_valid && dat_err_code != ERR_DATA_CE) ? 3'd1 : 3'd0;
  end

  // error events: one per source type and cycle
  task automatic pulse_errors(bit [5:0] which, logic [LA_W-1:0] base);
    tag_err_valid[0] = which[0];
    tag_err_code[0+:ERR_W] = ERR_TAG_CE;
    tag_err_info[0+:LA_W] = LA_W'({SET_W'(base[7:0]), WAY_W'(1)});
    tag_err_valid[1] = which[1];
    tag_err_code[ERR_W+:ERR_W] = ERR_TAG_UE;
    tag_err_info[LA_W+:LA_W] = LA_W'({SET_W'(base[7:0] + 1), WAY_W'(WAYS - 1)});
    dat_err_valid = which[2];
    dat_err_code = ERR_DATA_UE;
    dat_err_info = base + 2;
    msh_err_valid = which[3];
    msh_err_info = base + 3;
    mem_err_valid = which[4];
    mem_err_info = base + 4;
    wbb_perr_valid = which[5];
    wbb_perr_addr = base + 5;
    @(negedge clk);
    tag_err_valid  = '0;
    dat_err_valid  = 1'b0;
    msh_err_valid  = 1'b0;
    mem_err_valid  = 1'b0;
    wbb_perr_valid = 1'b0;
  endtask

  function automatic logic [31:0] addr_lo(logic [LA_W-1:0] la);
    logic [41:0] full = 42'(la);
    return {full[25:0], 6'd0};
  endfunction

  function automatic logic [31:0] addr_hi(logic [LA_W-1:0] la);
    logic [41:0] full = 42'(la);
    return {16'd0, full[41:26]};
  endfunction

  task automatic expect_log(logic [2:0] code, logic [SET_W-1:0] set, logic [WAY_W-1:0] way,
                            logic [LA_W-1:0] la, bit ovf, string what, bit check_way = 1);
    logic [31:0] v = 32'h1 | (32'(ovf) << 1) | (32'(code) << 4) | (32'(way) << 8) | (32'(set) << 16);
    expect_rd(SBASE + 16'h014, v, {what, " ERR_INFO"}, check_way ? 32'hFFFFFFFF : 32'hFFFFF0FF);
    expect_rd(SBASE + 16'h018, addr_lo(la), {what, " ERR_ADDR_LO"});
    expect_rd(SBASE + 16'h01C, addr_hi(la), {what, " ERR_ADDR_HI"});
  endtask

  task automatic clear_log();
    wr(SBASE + 16'h014, 32'h3);
    wr(SBASE + 16'h028, 32'h100);
    wr(16'h040, 32'h7F);
  endtask

  task automatic drain_queue();
    logic [31:0] data;
    logic err;
    repeat (FL_PQ_DEPTH_TB) rd(SBASE + 16'h024, data, err);
    expect_rd(SBASE + 16'h028, 0, "PQ_STATUS after draining", 32'hF);
  endtask

  task automatic test_errors();
    logic [LA_W-1:0] base = LA_W'(42'h2AB_CDEF_0123);
    int ce = 0;
    int ue = 0;
    wr(16'h040, 32'h7F);

    // one event of each source alone
    pulse_errors(6'b000001, base);
    ce++;
    expect_log(ERR_TAG_CE, SET_W'(base[7:0]), 1, 0, 0, "tag CE");
    expect_rd(16'h040, 32'h01, "INT_STATUS after a CE");
    if (csr_irq_error) fail("error interrupt for a CE with the default enables");
    clear_log();

    // a tag record that stands for three correctable ways counts three
    tag_extra = 2;
    pulse_errors(6'b000001, base);
    tag_extra = 0;
    ce += 3;
    expect_log(ERR_TAG_CE, SET_W'(base[7:0]), 1, 0, 0, "tag CE for three ways");
    expect_rd(SBASE + 16'h010, (ue << 16) | ce, "ERR_COUNT of a three-way record");
    clear_log();
    pulse_errors(6'b000010, base);
    ue++;
    expect_log(ERR_TAG_UE, SET_W'(base[7:0] + 1), WAY_W'(WAYS - 1), 0, 0, "tag UE");
    expect_rd(16'h040, 32'h02, "INT_STATUS after a tag UE");
    #0.5;
    if (!csr_irq_error) fail("no error interrupt for a UE");
    clear_log();
    pulse_errors(6'b000100, base);
    ue++;
    expect_log(ERR_DATA_UE, ref_set(base + 2), 0, base + 2, 0, "data UE", 0);
    clear_log();
    pulse_errors(6'b001000, base);
    ue++;
    expect_log(ERR_FILL, 0, 0, base + 3, 0, "fill");
    expect_rd(16'h040, 32'h04, "INT_STATUS after a fill error");
    clear_log();
    pulse_errors(6'b010000, base);
    ue++;
    expect_log(ERR_MEM_WRITE, 0, 0, base + 4, 0, "memory write");
    expect_rd(16'h040, 32'h08, "INT_STATUS after a write error");
    clear_log();
    pulse_errors(6'b100000, base);
    ue++;
    expect_log(ERR_POISON_WB, 0, 0, base + 5, 0, "poisoned write-back");
    expect_rd(16'h040, 32'h12, "INT_STATUS after a poisoned write-back");
    clear_log();
    expect_rd(SBASE + 16'h014, 0, "ERR_INFO after clear", 32'h3);

    // several in one cycle: the highest code, with overflow
    pulse_errors(6'b111111, base);
    ce++;
    ue += 5;
    expect_log(ERR_FILL, 0, 0, base + 3, 1, "six at once");
    expect_rd(16'h040, 32'h1F, "INT_STATUS after six at once");
    clear_log();
    pulse_errors(6'b010011, base);
    ce++;
    ue += 2;
    expect_log(ERR_MEM_WRITE, 0, 0, base + 4, 1, "three at once");
    clear_log();

    // an event while valid only sets overflow; clearing valid alone keeps overflow
    pulse_errors(6'b000001, base);
    pulse_errors(6'b000100, base + 64);
    ce++;
    ue++;
    expect_log(ERR_TAG_CE, SET_W'(base[7:0]), 1, 0, 1, "event while valid");
    wr(SBASE + 16'h014, 32'h1);
    expect_rd(SBASE + 16'h014, 32'h2, "overflow stays", 32'h3);
    pulse_errors(6'b001000, base + 128);
    ue++;
    expect_log(ERR_FILL, 0, 0, base + 128 + 3, 1, "capture after clear");
    wr(SBASE + 16'h014, 32'h2, 4'b0010);
    expect_rd(SBASE + 16'h014, 32'h3, "overflow clear needs its lane", 32'h3);
    wr(SBASE + 16'h014, 32'h2);
    expect_rd(SBASE + 16'h014, 32'h1, "overflow cleared", 32'h3);

    // a clear in the same cycle as an event captures the event
    top_reg_wr <= 1'b1;
    top_reg_addr <= SBASE + 16'h014;
    top_reg_wdata <= 32'h3;
    top_reg_strb <= 4'hF;
    pulse_errors(6'b010000, base + 256);
    top_reg_wr <= 1'b0;
    ue++;
    expect_log(ERR_MEM_WRITE, 0, 0, base + 256 + 4, 0, "event with the clear");
    clear_log();
    expect_rd(SBASE + 16'h010, (ue << 16) | ce, "ERR_COUNT");

    // ERR_COUNT saturates and is cleared by STAT_CLEAR
    tag_err_code[0+:ERR_W] = ERR_RSTATE;
    tag_err_code[ERR_W+:ERR_W] = ERR_TAG_CE;
    dat_err_code = ERR_DATA_CE;
    tag_err_valid = '1;
    dat_err_valid = 1'b1;
    msh_err_valid = 1'b1;
    mem_err_valid = 1'b1;
    wbb_perr_valid = 1'b1;
    repeat (65536 / 3 + 2) @(negedge clk);
    tag_err_valid  = '0;
    dat_err_valid  = 1'b0;
    msh_err_valid  = 1'b0;
    mem_err_valid  = 1'b0;
    wbb_perr_valid = 1'b0;
    expect_rd(SBASE + 16'h010, 32'hFFFFFFFF, "ERR_COUNT saturated");
    expect_rd(SBASE + 16'h014, 32'h73, "RSTATE is not above FILL", 32'h73);
    wr(16'h010, 32'h1);
    expect_rd(SBASE + 16'h010, 0, "ERR_COUNT after STAT_CLEAR");
    expect_rd(16'h010, 0, "CTRL reads 0");
    expect_rd(SBASE + 16'h028, 32'h108, "PQ_STATUS after many pushes");
    drain_queue();

    // misroute, maintenance done, enables
    axs_misroute_evt = 1'b1;
    @(negedge clk);
    axs_misroute_evt = 1'b0;
    mnt_done = 1'b0;
    @(negedge clk);
    mnt_done = 1'b1;
    @(negedge clk);
    expect_rd(16'h040, 32'h60, "INT_STATUS misroute and done", 32'h60);
    #0.5;
    if (csr_irq_maint) fail("maintenance interrupt while disabled");
    wr(16'h044, 32'h20);
    #0.5;
    if (!csr_irq_maint || csr_irq_error) fail("maintenance interrupt enable");
    wr(16'h040, 32'h20, 4'b0010);
    expect_rd(16'h040, 32'h20, "W1C needs its lane", 32'h20);
    wr(16'h040, 32'h20);
    #0.5;
    if (csr_irq_maint) fail("maintenance interrupt after clear");
    wr(16'h044, 32'h40);
    #0.5;
    if (!csr_irq_error) fail("misroute interrupt when enabled");
    wr(16'h040, 32'h7F);
    wr(16'h044, 32'h0A);
    wr(SBASE + 16'h014, 32'h3);
    wr(SBASE + 16'h028, 32'h100);
  endtask

  // poisoned-address queue
  task automatic test_queue();
    logic [LA_W-1:0] addrs[$];
    logic [31:0] data;
    logic err;
    for (int i = 0; i < 10; i++) begin
      logic [LA_W-1:0] a = LA_W'({$urandom, $urandom});
      addrs.push_back(a);
      wbb_perr_valid = 1'b1;
      wbb_perr_addr  = a;
      @(negedge clk);
      wbb_perr_valid = 1'b0;
    end
    expect_rd(SBASE + 16'h028, 32'h108, "PQ_STATUS full with overflow");
    expect_rd(16'h040, 32'h12, "INT_STATUS after pushes", 32'h12);

    // pop and push in the same cycle on a full queue: the push is kept
    top_reg_addr <= SBASE + 16'h024;
    @(negedge clk);
    top_reg_rd <= 1'b1;
    wbb_perr_valid = 1'b1;
    wbb_perr_addr  = LA_W'(42'h155);
    #0.5;
    data = csr_reg_rdata;
    @(negedge clk);
    top_reg_rd <= 1'b0;
    wbb_perr_valid = 1'b0;
    if (data != (addr_lo(addrs[0]) | 1)) fail("pop of a full queue");
    addrs.push_back(LA_W'(42'h155));
    wr(SBASE + 16'h028, 32'h100);
    expect_rd(SBASE + 16'h028, 32'h008, "PQ_STATUS after the overflow clear");
    for (int i = 1; i < 8; i++) begin
      expect_rd(SBASE + 16'h020, 32'h80000000 | addr_hi(addrs[i]), $sformatf("PQ_HEAD_HI %0d", i));
      expect_rd(SBASE + 16'h024, addr_lo(addrs[i]) | 1, $sformatf("PQ_POP %0d", i));
    end
    expect_rd(SBASE + 16'h020, 32'h80000000 | addr_hi(addrs[10]), "PQ_HEAD_HI of the pushed entry");
    expect_rd(SBASE + 16'h024, addr_lo(addrs[10]) | 1, "PQ_POP of the pushed entry");
    expect_rd(SBASE + 16'h028, 0, "PQ_STATUS empty");
    expect_rd(SBASE + 16'h024, 0, "PQ_POP of an empty queue");
    expect_rd(SBASE + 16'h020, 0, "PQ_HEAD_HI of an empty queue");
    expect_rd(SBASE + 16'h028, 0, "PQ_STATUS still empty");

    // a report that arrives in the setup cycle of a pop of the empty queue is kept for the next pop
    top_reg_addr <= SBASE + 16'h024;
    wbb_perr_valid = 1'b1;
    wbb_perr_addr  = LA_W'(42'h2A7);
    @(negedge clk);
    wbb_perr_valid = 1'b0;
    top_reg_rd <= 1'b1;
    #0.5;
    data = csr_reg_rdata;
    @(negedge clk);
    top_reg_rd <= 1'b0;
    if (data != 0) fail("pop with an empty queue at its setup returned data");
    expect_rd(SBASE + 16'h028, 32'h001, "PQ_STATUS after a report beside an empty pop");
    expect_rd(SBASE + 16'h024, addr_lo(LA_W'(42'h2A7)) | 1, "PQ_POP of the report beside an empty pop");
    expect_rd(SBASE + 16'h028, 0, "PQ_STATUS empty again");
    wr(SBASE + 16'h014, 32'h3);
    wr(16'h040, 32'h7F);
  endtask

  // statistics counters against a model of the events
  longint unsigned model[5][PARTS];

  task automatic test_counters();
    for (int i = 0; i < 5; i++) for (int p = 0; p < PARTS; p++) model[i][p] = 0;
    repeat (3000) begin
      for (int k = 0; k < PIPES; k++) begin
        int part = $urandom_range(PARTS - 1);
        int vpart = ($urandom_range(3) == 0) ? part : $urandom_range(PARTS - 1);
        bit v = $urandom_range(9) < 8;
        bit hit = $urandom_range(1);
        bit miss = !hit && $urandom_range(1);
        bit pfi = !hit && !miss && $urandom_range(1);
        bit pfu = hit && $urandom_range(1);
        bit evict = (miss || pfi) && $urandom_range(1);
        bit unused = $urandom_range(1);
        if (k == 1 && $urandom_range(3) == 0) part = tag_ev_part[0+:PART_W];
        tag_ev_valid[k] = v;
        tag_ev_part[k*PART_W+:PART_W] = PART_W'(part);
        tag_ev_vpart[k*PART_W+:PART_W] = PART_W'(vpart);
        tag_ev_hit[k] = hit;
        tag_ev_miss[k] = miss;
        tag_ev_pf_issue[k] = pfi;
        tag_ev_pf_used[k] = pfu;
        tag_ev_evict[k] = evict;
        tag_ev_vunused[k] = unused;
        tag_ev_inval[k] = !evict && $urandom_range(1);
        if (v) begin
          if (hit) model[0][part]++;
          if (miss) model[1][part]++;
          if (pfi) model[2][part]++;
          if (pfu) model[3][vpart]++;
          if (evict && unused) model[4][vpart]++;
        end
      end
      @(negedge clk);
    end
    tag_ev_valid = '0;
    for (int p = 0; p < PARTS; p++)
      for (int i = 0; i < 5; i++)
        expect_rd(SBASE + 16'h400 + 16'(p) * 16'h40 + 16'(i) * 4, 32'(model[i][p]), $sformatf(
                  "counter %0d of part %0d", i, p));

    // state shown from the other units, reserved bits read 0
    for (int p = 0; p < PARTS; p++) begin
      logic [15:0] b = SBASE + 16'h400 + 16'(p) * 16'h40;
      qos_occupancy[p*REG_W+:REG_W]  = $urandom;
      thr_level[p*LEVEL_W+:LEVEL_W]  = LEVEL_W'($urandom_range(5));
      thr_stat_level[p*REG_W+:REG_W] = $urandom;
      thr_stat_avg[p*REG_W+:REG_W]   = $urandom;
      thr_stat_raw[p*REG_W+:REG_W]   = $urandom;
      thr_stat_cnt0[p*REG_W+:REG_W]  = $urandom;
      thr_stat_cnt1[p*REG_W+:REG_W]  = $urandom;
      thr_stat_cnt2[p*REG_W+:REG_W]  = $urandom;
      expect_rd(b + 16'h14, qos_occupancy[p*REG_W+:REG_W] & 32'hFFFF, "OCCUPANCY");
      expect_rd(
          b + 16'h18,
          (thr_stat_level[p*REG_W+:REG_W] & 32'hFFFF0000) | 32'(thr_level[p*LEVEL_W+:LEVEL_W]),
          "THR_LEVEL");
      expect_rd(b + 16'h1C, thr_stat_avg[p*REG_W+:REG_W], "THR_AVG");
      expect_rd(b + 16'h20, thr_stat_raw[p*REG_W+:REG_W] & 32'hFFFF, "THR_RAW");
      expect_rd(b + 16'h24, thr_stat_cnt0[p*REG_W+:REG_W], "THR_CNT0");
      expect_rd(b + 16'h28, thr_stat_cnt1[p*REG_W+:REG_W] & 32'hFFFF, "THR_CNT1");
      expect_rd(b + 16'h2C, thr_stat_cnt2[p*REG_W+:REG_W], "THR_CNT2");
    end

    // STAT_CLEAR needs its lane and bit
    wr(16'h010, 32'h1, 4'b1110);
    wr(16'h010, 32'h2);
    expect_rd(SBASE + 16'h400, 32'(model[0][0]), "HIT after writes that do not clear");
    wr(16'h010, 32'h1);
    for (int p = 0; p < PARTS; p++)
      for (int i = 0; i < 5; i++)
        expect_rd(SBASE + 16'h400 + 16'(p) * 16'h40 + 16'(i) * 4, 0, $sformatf(
                  "counter %0d of part %0d after clear", i, p));
  endtask

  initial begin
    errors = 0;
    cycle = 0;
    top_reg_wr = 1'b0;
    top_reg_rd = 1'b0;
    top_reg_addr = '0;
    top_reg_wdata = '0;
    top_reg_strb = '0;
    mnt_busy = 1'b0;
    mnt_done = 1'b1;
    mnt_ready = 1'b0;
    mnt_wb_err = 1'b0;
    tag_ev_valid = '0;
    tag_ev_part = '0;
    tag_ev_hit = '0;
    tag_ev_miss = '0;
    tag_ev_pf_issue = '0;
    tag_ev_pf_used = '0;
    tag_ev_evict = '0;
    tag_ev_inval = '0;
    tag_ev_vpart = '0;
    tag_ev_vunused = '0;
    qos_occupancy = '0;
    thr_level = {PARTS{3'd3}};
    thr_stat_level = '0;
    thr_stat_avg = '0;
    thr_stat_raw = '0;
    thr_stat_cnt0 = '0;
    thr_stat_cnt1 = '0;
    thr_stat_cnt2 = '0;
    qos_lfsr = 32'h1D2BACE1;
    axs_misroute_evt = 1'b0;
    tag_err_valid = '0;
    tag_err_code = '0;
    tag_err_info = '0;
    dat_err_valid = 1'b0;
    dat_err_code = ERR_DATA_CE;
    dat_err_info = '0;
    msh_err_valid = 1'b0;
    msh_err_code = ERR_FILL;
    msh_err_info = '0;
    mem_err_valid = 1'b0;
    mem_err_code = ERR_MEM_WRITE;
    mem_err_info = '0;
    wbb_perr_valid = 1'b0;
    wbb_perr_addr = '0;
    build_table();
    repeat (3) @(negedge clk);
    rst_n = 1'b1;
    @(negedge clk);

    // the table walk writes MAINT_CMD only with the refused bit or a reserved operation
    test_table();
    if (starts != 0) fail("a table write started maintenance");
    test_unmapped();
    mnt_ready = 1'b1;
    expect_rd(16'h014, 1, "STATUS.INIT_DONE");
    expect_rd(SBASE, 1, "SLICE_STATUS.INIT_DONE");
    test_maint();
    test_seed();
    test_ways_latency();
    test_errors();
    test_queue();
    test_counters();

    // reset returns every register
    rst_n = 1'b0;
    @(negedge clk);
    rst_n = 1'b1;
    mnt_ready = 1'b0;
    qos_lfsr = 32'h1D2BACE1;
    qos_occupancy = '0;
    thr_level = {PARTS{3'd3}};
    thr_stat_level = '0;
    thr_stat_avg = '0;
    thr_stat_raw = '0;
    thr_stat_cnt0 = '0;
    thr_stat_cnt1 = '0;
    thr_stat_cnt2 = '0;
    @(negedge clk);
    foreach (regs[i]) check_value(regs[i], regs[i].reset, "after a second reset");

    if (errors == 0) $display("TEST PASSED");
    else $display("TEST FAILED: %0d errors", errors);
    $finish;
  end
endmodule
