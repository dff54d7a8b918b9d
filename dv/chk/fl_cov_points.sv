module fl_cov_top (
    clk,
    rst_n,
    psel,
    penable,
    pwrite,
    paddr,
    prdata,
    pready,
    pslverr,
    s_awvalid,
    s_awready,
    s_awaddr,
    s_awlen,
    s_awsize,
    s_awburst,
    s_arvalid,
    s_arready,
    s_araddr,
    s_arlen,
    s_arsize,
    s_arburst,
    s_rvalid,
    s_rready,
    m_bvalid,
    m_bready,
    m_bresp,
    m_rvalid,
    m_rready,
    m_rresp
);
  parameter integer BUILD = 0;

  `include "fl_params.vh"

  localparam [15:0] MAINT_CMD_ADDR = 16'h0020;
  localparam [15:0] MAINT_STATUS_ADDR = 16'h0030;
  localparam [1:0] BURST_INCR = 2'd1;
  localparam [1:0] BURST_WRAP = 2'd2;

  input wire clk;
  input wire rst_n;
  input wire psel;
  input wire penable;
  input wire pwrite;
  input wire [15:0] paddr;
  input wire [31:0] prdata;
  input wire pready;
  input wire pslverr;
  input wire [SLICES-1:0] s_awvalid;
  input wire [SLICES-1:0] s_awready;
  input wire [SLICES*PA_W-1:0] s_awaddr;
  input wire [SLICES*8-1:0] s_awlen;
  input wire [SLICES*3-1:0] s_awsize;
  input wire [SLICES*2-1:0] s_awburst;
  input wire [SLICES-1:0] s_arvalid;
  input wire [SLICES-1:0] s_arready;
  input wire [SLICES*PA_W-1:0] s_araddr;
  input wire [SLICES*8-1:0] s_arlen;
  input wire [SLICES*3-1:0] s_arsize;
  input wire [SLICES*2-1:0] s_arburst;
  input wire [SLICES-1:0] s_rvalid;
  input wire [SLICES-1:0] s_rready;
  input wire [SLICES-1:0] m_bvalid;
  input wire [SLICES-1:0] m_bready;
  input wire [SLICES*2-1:0] m_bresp;
  input wire [SLICES-1:0] m_rvalid;
  input wire [SLICES-1:0] m_rready;
  input wire [SLICES*2-1:0] m_rresp;

  // slice hash of the interface specification
  function automatic integer home_of(input [PA_W-1:0] addr);
    integer bit_index;
    integer home;
    home = 0;
    if (SLICES > 1)
      for (bit_index = 12; bit_index < PA_W; bit_index++)
      if (addr[bit_index]) home = home ^ (1 << ((bit_index - 12) % SLICE_W));
    return home;
  endfunction

  // a WRAP whose container spans lines and whose start is inside a line comes back to that line
  function automatic bit wrap_returns(input [PA_W-1:0] addr, input [7:0] len, input [2:0] size, input [1:0] burst);
    bit legal;
    legal = (len == 8'd1 || len == 8'd3 || len == 8'd7 || len == 8'd15) && size <= 3'd6 &&
        (addr & ((PA_W'(1) << size) - 1)) == 0;
    return burst == BURST_WRAP && legal && ((32'(len) + 1) << size) > 32'd64 && addr[5:0] != 6'd0;
  endfunction

  function automatic bit narrow(input [2:0] size, input [1:0] burst);
    return size < 3'd6 && (burst == BURST_INCR || burst == BURST_WRAP);
  endfunction

  wire  [SLICES-1:0] ar_fire = s_arvalid & s_arready;
  wire  [SLICES-1:0] aw_fire = s_awvalid & s_awready;
  logic [SLICES-1:0] misrouted;
  logic [SLICES-1:0] wrap_back;
  logic [SLICES-1:0] narrow_burst;
  logic [SLICES-1:0] r_slverr;
  logic [SLICES-1:0] r_decerr;
  logic [SLICES-1:0] b_slverr;
  logic [SLICES-1:0] b_decerr;

  for (genvar s = 0; s < SLICES; s++) begin : g_slice
    wire [PA_W-1:0] araddr = s_araddr[s*PA_W+:PA_W];
    wire [PA_W-1:0] awaddr = s_awaddr[s*PA_W+:PA_W];
    wire ar_home = home_of(araddr) == s;
    wire aw_home = home_of(awaddr) == s;

    assign misrouted[s] = (ar_fire[s] && !ar_home) || (aw_fire[s] && !aw_home);
    assign wrap_back[s] = (ar_fire[s] && ar_home && wrap_returns(
        araddr, s_arlen[s*8+:8], s_arsize[s*3+:3], s_arburst[s*2+:2]
    )) || (aw_fire[s] && aw_home && wrap_returns(
        awaddr, s_awlen[s*8+:8], s_awsize[s*3+:3], s_awburst[s*2+:2]
    ));
    assign narrow_burst[s] = (ar_fire[s] && ar_home && narrow(
        s_arsize[s*3+:3], s_arburst[s*2+:2]
    )) || (aw_fire[s] && aw_home && narrow(
        s_awsize[s*3+:3], s_awburst[s*2+:2]
    ));
    assign r_slverr[s] = m_rvalid[s] && m_rready[s] && m_rresp[s*2+:2] == RESP_SLVERR;
    assign r_decerr[s] = m_rvalid[s] && m_rready[s] && m_rresp[s*2+:2] == RESP_DECERR;
    assign b_slverr[s] = m_bvalid[s] && m_bready[s] && m_bresp[s*2+:2] == RESP_SLVERR;
    assign b_decerr[s] = m_bvalid[s] && m_bready[s] && m_bresp[s*2+:2] == RESP_DECERR;
  end

  // maintenance status as firmware polls it
  wire  apb_done = psel && penable && pready;
  wire  maint_cmd_refused = apb_done && pwrite && paddr[15:2] == MAINT_CMD_ADDR[15:2] && pslverr;
  wire  status_read = apb_done && !pwrite && paddr[15:2] == MAINT_STATUS_ADDR[15:2] && !pslverr;
  logic done_low_seen;

  always @(posedge clk or negedge rst_n)
    if (!rst_n) done_low_seen <= 1'b0;
    else if (status_read) done_low_seen <= !prdata[0];

  c_mem_r_slverr :
  cover property (@(posedge clk) disable iff (!rst_n) |r_slverr);
  c_mem_r_decerr :
  cover property (@(posedge clk) disable iff (!rst_n) |r_decerr);
  c_mem_b_slverr :
  cover property (@(posedge clk) disable iff (!rst_n) |b_slverr);
  c_mem_b_decerr :
  cover property (@(posedge clk) disable iff (!rst_n) |b_decerr);
  c_misrouted_burst :
  cover property (@(posedge clk) disable iff (!rst_n) |misrouted);
  c_wrap_back_to_first_line :
  cover property (@(posedge clk) disable iff (!rst_n) |wrap_back);
  c_narrow_burst :
  cover property (@(posedge clk) disable iff (!rst_n) |narrow_burst);
  c_r_backpressure :
  cover property (@(posedge clk) disable iff (!rst_n) |(s_rvalid & ~s_rready));
  c_maint_cmd_refused :
  cover property (@(posedge clk) disable iff (!rst_n) maint_cmd_refused);
  c_maint_done_rise :
  cover property (@(posedge clk) disable iff (!rst_n) status_read && prdata[0] && done_low_seen);

  // accesses waiting when reset ends and when each slave port first opens
  logic              out_of_reset;
  logic [SLICES-1:0] ar_opened;
  logic [SLICES-1:0] aw_opened;

  always @(posedge clk or negedge rst_n)
    if (!rst_n) begin
      out_of_reset <= 1'b0;
      ar_opened <= '0;
      aw_opened <= '0;
    end else begin
      out_of_reset <= 1'b1;
      ar_opened <= ar_opened | s_arready;
      aw_opened <= aw_opened | s_awready;
    end

  c_apb_first_cycle :
  cover property (@(posedge clk) disable iff (!rst_n) psel && !out_of_reset);
  c_ar_at_port_open :
  cover property (@(posedge clk) disable iff (!rst_n) |(ar_fire & ~ar_opened));
  c_aw_at_port_open :
  cover property (@(posedge clk) disable iff (!rst_n) |(aw_fire & ~aw_opened));
endmodule

module fl_cov_tag (
    clk,
    rst_n,
    tag_mon_valid,
    tag_mon_src,
    tag_mon_out,
    tag_ev_valid,
    tag_ev_pf_used,
    tag_ev_retain,
    tag_ev_release,
    tag_rans_valid,
    tag_rans_kind,
    tag_rans_wake,
    tag_rans_now,
    tag_wans_valid,
    tag_wans_kind,
    tag_wans_wake,
    tag_wans_now,
    tag_bcmd_valid,
    tag_bcmd_op,
    tag_bcmd_fire
);
  parameter integer BUILD = 0;

  `include "fl_params.vh"
  `include "fl_defs.vh"

  input wire clk;
  input wire rst_n;
  input wire tag_mon_valid;
  input wire [MSRC_W-1:0] tag_mon_src;
  input wire [MOUT_W-1:0] tag_mon_out;
  input wire tag_ev_valid;
  input wire tag_ev_pf_used;
  input wire tag_ev_retain;
  input wire tag_ev_release;
  input wire tag_rans_valid;
  input wire [1:0] tag_rans_kind;
  input wire [WAKE_W-1:0] tag_rans_wake;
  input wire tag_rans_now;
  input wire tag_wans_valid;
  input wire [1:0] tag_wans_kind;
  input wire [WAKE_W-1:0] tag_wans_wake;
  input wire tag_wans_now;
  input wire tag_bcmd_valid;
  input wire [BCMD_W-1:0] tag_bcmd_op;
  input wire tag_bcmd_fire;

  wire read_commit = tag_mon_valid && tag_mon_src == MSRC_READ;
  wire write_commit = tag_mon_valid && tag_mon_src == MSRC_WRITE;
  wire probe_commit = tag_mon_valid && tag_mon_src == MSRC_PREFETCH;
  wire maint_commit = tag_mon_valid && tag_mon_src == MSRC_MAINT;
  wire read_refused = tag_rans_valid && tag_rans_kind == RANS_REFUSE;
  wire write_refused = tag_wans_valid && tag_wans_kind == WANS_REFUSE;
  wire bcmd_commit = tag_bcmd_valid && tag_bcmd_fire;

  // read outcomes
  c_read_hit :
  cover property (@(posedge clk) disable iff (!rst_n) read_commit && tag_mon_out == MOUT_HIT);
  c_read_merge :
  cover property (@(posedge clk) disable iff (!rst_n) read_commit && tag_mon_out == MOUT_MERGE);
  c_read_alloc :
  cover property (@(posedge clk) disable iff (!rst_n) read_commit && tag_mon_out == MOUT_ALLOC);
  c_read_noalloc :
  cover property (@(posedge clk) disable iff (!rst_n) read_commit && tag_mon_out == MOUT_NOALLOC);
  c_read_error :
  cover property (@(posedge clk) disable iff (!rst_n) read_commit && tag_mon_out == MOUT_ERROR);
  c_read_refuse :
  cover property (@(posedge clk) disable iff (!rst_n) read_commit && tag_mon_out == MOUT_REFUSE);

  // write outcomes
  c_write_hit :
  cover property (@(posedge clk) disable iff (!rst_n) write_commit && tag_mon_out == MOUT_HIT);
  c_write_merge :
  cover property (@(posedge clk) disable iff (!rst_n) write_commit && tag_mon_out == MOUT_MERGE);
  c_write_alloc :
  cover property (@(posedge clk) disable iff (!rst_n) write_commit && tag_mon_out == MOUT_ALLOC);
  c_write_fullwrite :
  cover property (@(posedge clk) disable iff (!rst_n) write_commit && tag_mon_out == MOUT_FULLWRITE);
  c_write_noalloc :
  cover property (@(posedge clk) disable iff (!rst_n) write_commit && tag_mon_out == MOUT_NOALLOC);
  c_write_error :
  cover property (@(posedge clk) disable iff (!rst_n) write_commit && tag_mon_out == MOUT_ERROR);
  c_write_refuse :
  cover property (@(posedge clk) disable iff (!rst_n) write_commit && tag_mon_out == MOUT_REFUSE);

  // probes and maintenance
  c_probe_alloc :
  cover property (@(posedge clk) disable iff (!rst_n) probe_commit && tag_mon_out == MOUT_ALLOC);
  c_probe_drop :
  cover property (@(posedge clk) disable iff (!rst_n) probe_commit && tag_mon_out == MOUT_DROP);
  c_maint_step :
  cover property (@(posedge clk) disable iff (!rst_n) maint_commit && tag_mon_out == MOUT_MAINT);

  // refusal wake classes
  c_refuse_wake_mshr :
  cover property (@(posedge clk) disable iff (!rst_n)
      (read_refused && tag_rans_wake[WAKE_MSHR]) || (write_refused && tag_wans_wake[WAKE_MSHR]));
  c_refuse_wake_wbb :
  cover property (@(posedge clk) disable iff (!rst_n)
      (read_refused && tag_rans_wake[WAKE_WBB]) || (write_refused && tag_wans_wake[WAKE_WBB]));
  c_refuse_now :
  cover property (@(posedge clk) disable iff (!rst_n) (read_refused && tag_rans_now) ||
                  (write_refused && tag_wans_now));

  // write-back buffer commands
  c_bcmd_push_victim :
  cover property (@(posedge clk) disable iff (!rst_n) bcmd_commit && tag_bcmd_op == BCMD_PUSH_VICTIM);
  c_bcmd_push_partial :
  cover property (@(posedge clk) disable iff (!rst_n) bcmd_commit && tag_bcmd_op == BCMD_PUSH_PARTIAL);
  c_bcmd_take :
  cover property (@(posedge clk) disable iff (!rst_n) bcmd_commit && tag_bcmd_op == BCMD_TAKE);
  c_bcmd_copy :
  cover property (@(posedge clk) disable iff (!rst_n) bcmd_commit && tag_bcmd_op == BCMD_COPY);
  c_bcmd_drop :
  cover property (@(posedge clk) disable iff (!rst_n) bcmd_commit && tag_bcmd_op == BCMD_DROP);

  // retention and prefetch use
  c_retain_adopt :
  cover property (@(posedge clk) disable iff (!rst_n) tag_ev_valid && tag_ev_retain);
  c_retain_release :
  cover property (@(posedge clk) disable iff (!rst_n) tag_ev_valid && tag_ev_release);
  c_prefetch_used :
  cover property (@(posedge clk) disable iff (!rst_n) tag_ev_valid && tag_ev_pf_used);
endmodule

module fl_cov_thr (
    clk,
    rst_n,
    thr_mon_valid,
    thr_mon_part,
    thr_mon_level,
    thr_mon_phase
);
  parameter integer BUILD = 0;

  `include "fl_params.vh"

  input wire clk;
  input wire rst_n;
  input wire thr_mon_valid;
  input wire [PART_W-1:0] thr_mon_part;
  input wire [LEVEL_W-1:0] thr_mon_level;
  input wire thr_mon_phase;

  // level of each partition's previous computation
  logic [LEVEL_W-1:0] last_level [PARTS];
  logic [  PARTS-1:0] last_known;

  always @(posedge clk or negedge rst_n)
    if (!rst_n) last_known <= '0;
    else if (thr_mon_valid) begin
      last_known[thr_mon_part] <= 1'b1;
      last_level[thr_mon_part] <= thr_mon_level;
    end

  wire known = thr_mon_valid && last_known[thr_mon_part];

  c_level_rise :
  cover property (@(posedge clk) disable iff (!rst_n)
      known && !thr_mon_phase && thr_mon_level > last_level[thr_mon_part]);
  c_level_fall :
  cover property (@(posedge clk) disable iff (!rst_n) known && thr_mon_level < last_level[thr_mon_part]);
  c_phase_reset :
  cover property (@(posedge clk) disable iff (!rst_n) thr_mon_valid && thr_mon_phase);
endmodule

// a netlist keeps the top's ports only, so the tag and throttle points are left out there
`ifdef FL_NETLIST
bind fl_top fl_cov_top #(.BUILD(`FL_BUILD)) u_cov_top (.*);
`else
bind fl_top fl_cov_top #(.BUILD(BUILD)) u_cov_top (.*);
bind fl_tag fl_cov_tag #(.BUILD(BUILD)) u_cov_tag (.*);
bind fl_thr fl_cov_thr #(.BUILD(BUILD)) u_cov_thr (.*);
`endif
