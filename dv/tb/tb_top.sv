`ifndef FL_BUILD
`define FL_BUILD 1
`endif

module tb_top;
  parameter integer BUILD = `FL_BUILD;

  `include "fl_params.vh"

  localparam integer HALF_PERIOD = 1111;

  logic clk = 1'b0;
  wire  rst_n;

  always #HALF_PERIOD clk = ~clk;

  fl_rst_if u_rst (.clk(clk));
  assign rst_n = u_rst.rst_n;

  fl_apb_if u_apb (
      .clk  (clk),
      .rst_n(rst_n)
  );

  wire                        irq_error;
  wire                        irq_maint;

  assign u_apb.irq_error = irq_error;
  assign u_apb.irq_maint = irq_maint;

  wire [         SLICES-1:0] s_awvalid;
  wire [         SLICES-1:0] s_awready;
  wire [SLICES*AXI_ID_W-1:0] s_awid;
  wire [    SLICES*PA_W-1:0] s_awaddr;
  wire [       SLICES*8-1:0] s_awlen;
  wire [       SLICES*3-1:0] s_awsize;
  wire [       SLICES*2-1:0] s_awburst;
  wire [         SLICES-1:0] s_awlock;
  wire [SLICES*AXI_USER_W-1:0] s_awuser;
  wire [         SLICES-1:0] s_wvalid;
  wire [         SLICES-1:0] s_wready;
  wire [  SLICES*DATA_W-1:0] s_wdata;
  wire [  SLICES*STRB_W-1:0] s_wstrb;
  wire [         SLICES-1:0] s_wlast;
  wire [         SLICES-1:0] s_bvalid;
  wire [         SLICES-1:0] s_bready;
  wire [SLICES*AXI_ID_W-1:0] s_bid;
  wire [       SLICES*2-1:0] s_bresp;
  wire [         SLICES-1:0] s_arvalid;
  wire [         SLICES-1:0] s_arready;
  wire [SLICES*AXI_ID_W-1:0] s_arid;
  wire [    SLICES*PA_W-1:0] s_araddr;
  wire [       SLICES*8-1:0] s_arlen;
  wire [       SLICES*3-1:0] s_arsize;
  wire [       SLICES*2-1:0] s_arburst;
  wire [         SLICES-1:0] s_arlock;
  wire [SLICES*AXI_USER_W-1:0] s_aruser;
  wire [         SLICES-1:0] s_rvalid;
  wire [         SLICES-1:0] s_rready;
  wire [SLICES*AXI_ID_W-1:0] s_rid;
  wire [  SLICES*DATA_W-1:0] s_rdata;
  wire [       SLICES*2-1:0] s_rresp;
  wire [         SLICES-1:0] s_rlast;

  wire [         SLICES-1:0] m_awvalid;
  wire [         SLICES-1:0] m_awready;
  wire [SLICES*MEM_ID_W-1:0] m_awid;
  wire [    SLICES*PA_W-1:0] m_awaddr;
  wire [       SLICES*8-1:0] m_awlen;
  wire [       SLICES*3-1:0] m_awsize;
  wire [       SLICES*2-1:0] m_awburst;
  wire [         SLICES-1:0] m_wvalid;
  wire [         SLICES-1:0] m_wready;
  wire [  SLICES*DATA_W-1:0] m_wdata;
  wire [  SLICES*STRB_W-1:0] m_wstrb;
  wire [         SLICES-1:0] m_wlast;
  wire [         SLICES-1:0] m_bvalid;
  wire [         SLICES-1:0] m_bready;
  wire [SLICES*MEM_ID_W-1:0] m_bid;
  wire [       SLICES*2-1:0] m_bresp;
  wire [         SLICES-1:0] m_arvalid;
  wire [         SLICES-1:0] m_arready;
  wire [SLICES*MEM_ID_W-1:0] m_arid;
  wire [    SLICES*PA_W-1:0] m_araddr;
  wire [       SLICES*8-1:0] m_arlen;
  wire [       SLICES*3-1:0] m_arsize;
  wire [       SLICES*2-1:0] m_arburst;
  wire [         SLICES-1:0] m_rvalid;
  wire [         SLICES-1:0] m_rready;
  wire [SLICES*MEM_ID_W-1:0] m_rid;
  wire [  SLICES*DATA_W-1:0] m_rdata;
  wire [       SLICES*2-1:0] m_rresp;
  wire [         SLICES-1:0] m_rlast;

  // a synthesized top has no parameters
`ifdef FL_NETLIST
  fl_top u_dut (
`else
  fl_top #(
      .BUILD(BUILD)
  ) u_dut (
`endif
      .clk(clk),
      .rst_n(rst_n),
      .psel(u_apb.psel),
      .penable(u_apb.penable),
      .pwrite(u_apb.pwrite),
      .paddr(u_apb.paddr),
      .pwdata(u_apb.pwdata),
      .pstrb(u_apb.pstrb),
      .pprot(u_apb.pprot),
      .pready(u_apb.pready),
      .prdata(u_apb.prdata),
      .pslverr(u_apb.pslverr),
      .irq_error(irq_error),
      .irq_maint(irq_maint),
      .s_awvalid(s_awvalid),
      .s_awready(s_awready),
      .s_awid(s_awid),
      .s_awaddr(s_awaddr),
      .s_awlen(s_awlen),
      .s_awsize(s_awsize),
      .s_awburst(s_awburst),
      .s_awlock(s_awlock),
      .s_awuser(s_awuser),
      .s_wvalid(s_wvalid),
      .s_wready(s_wready),
      .s_wdata(s_wdata),
      .s_wstrb(s_wstrb),
      .s_wlast(s_wlast),
      .s_bvalid(s_bvalid),
      .s_bready(s_bready),
      .s_bid(s_bid),
      .s_bresp(s_bresp),
      .s_arvalid(s_arvalid),
      .s_arready(s_arready),
      .s_arid(s_arid),
      .s_araddr(s_araddr),
      .s_arlen(s_arlen),
      .s_arsize(s_arsize),
      .s_arburst(s_arburst),
      .s_arlock(s_arlock),
      .s_aruser(s_aruser),
      .s_rvalid(s_rvalid),
      .s_rready(s_rready),
      .s_rid(s_rid),
      .s_rdata(s_rdata),
      .s_rresp(s_rresp),
      .s_rlast(s_rlast),
      .m_awvalid(m_awvalid),
      .m_awready(m_awready),
      .m_awid(m_awid),
      .m_awaddr(m_awaddr),
      .m_awlen(m_awlen),
      .m_awsize(m_awsize),
      .m_awburst(m_awburst),
      .m_wvalid(m_wvalid),
      .m_wready(m_wready),
      .m_wdata(m_wdata),
      .m_wstrb(m_wstrb),
      .m_wlast(m_wlast),
      .m_bvalid(m_bvalid),
      .m_bready(m_bready),
      .m_bid(m_bid),
      .m_bresp(m_bresp),
      .m_arvalid(m_arvalid),
      .m_arready(m_arready),
      .m_arid(m_arid),
      .m_araddr(m_araddr),
      .m_arlen(m_arlen),
      .m_arsize(m_arsize),
      .m_arburst(m_arburst),
      .m_rvalid(m_rvalid),
      .m_rready(m_rready),
      .m_rid(m_rid),
      .m_rdata(m_rdata),
      .m_rresp(m_rresp),
      .m_rlast(m_rlast)
  );

  // per-slice bus views
  for (genvar s = 0; s < SLICES; s++) begin : g_slice
    fl_axi_if u_s (
        .clk  (clk),
        .rst_n(rst_n)
    );
    fl_axi_if u_m (
        .clk  (clk),
        .rst_n(rst_n)
    );

    assign s_awvalid[s] = u_s.awvalid;
    assign s_awid[s*AXI_ID_W+:AXI_ID_W] = u_s.awid;
    assign s_awaddr[s*PA_W+:PA_W] = u_s.awaddr[PA_W-1:0];
    assign s_awlen[s*8+:8] = u_s.awlen;
    assign s_awsize[s*3+:3] = u_s.awsize;
    assign s_awburst[s*2+:2] = u_s.awburst;
    assign s_awlock[s] = u_s.awlock;
    assign s_awuser[s*AXI_USER_W+:AXI_USER_W] = u_s.awuser;
    assign s_wvalid[s] = u_s.wvalid;
    assign s_wdata[s*DATA_W+:DATA_W] = u_s.wdata;
    assign s_wstrb[s*STRB_W+:STRB_W] = u_s.wstrb;
    assign s_wlast[s] = u_s.wlast;
    assign s_bready[s] = u_s.bready;
    assign s_arvalid[s] = u_s.arvalid;
    assign s_arid[s*AXI_ID_W+:AXI_ID_W] = u_s.arid;
    assign s_araddr[s*PA_W+:PA_W] = u_s.araddr[PA_W-1:0];
    assign s_arlen[s*8+:8] = u_s.arlen;
    assign s_arsize[s*3+:3] = u_s.arsize;
    assign s_arburst[s*2+:2] = u_s.arburst;
    assign s_arlock[s] = u_s.arlock;
    assign s_aruser[s*AXI_USER_W+:AXI_USER_W] = u_s.aruser;
    assign s_rready[s] = u_s.rready;
    assign u_s.awready = s_awready[s];
    assign u_s.wready = s_wready[s];
    assign u_s.bvalid = s_bvalid[s];
    assign u_s.bid = s_bid[s*AXI_ID_W+:AXI_ID_W];
    assign u_s.bresp = s_bresp[s*2+:2];
    assign u_s.arready = s_arready[s];
    assign u_s.rvalid = s_rvalid[s];
    assign u_s.rid = s_rid[s*AXI_ID_W+:AXI_ID_W];
    assign u_s.rdata = s_rdata[s*DATA_W+:DATA_W];
    assign u_s.rresp = s_rresp[s*2+:2];
    assign u_s.rlast = s_rlast[s];

    assign u_m.awvalid = m_awvalid[s];
    assign u_m.awid = 12'(m_awid[s*MEM_ID_W+:MEM_ID_W]);
    assign u_m.awaddr = 48'(m_awaddr[s*PA_W+:PA_W]);
    assign u_m.awlen = m_awlen[s*8+:8];
    assign u_m.awsize = m_awsize[s*3+:3];
    assign u_m.awburst = m_awburst[s*2+:2];
    assign u_m.awlock = 1'b0;
    assign u_m.awuser = 4'd0;
    assign u_m.wvalid = m_wvalid[s];
    assign u_m.wdata = m_wdata[s*DATA_W+:DATA_W];
    assign u_m.wstrb = m_wstrb[s*STRB_W+:STRB_W];
    assign u_m.wlast = m_wlast[s];
    assign u_m.bready = m_bready[s];
    assign u_m.arvalid = m_arvalid[s];
    assign u_m.arid = 12'(m_arid[s*MEM_ID_W+:MEM_ID_W]);
    assign u_m.araddr = 48'(m_araddr[s*PA_W+:PA_W]);
    assign u_m.arlen = m_arlen[s*8+:8];
    assign u_m.arsize = m_arsize[s*3+:3];
    assign u_m.arburst = m_arburst[s*2+:2];
    assign u_m.arlock = 1'b0;
    assign u_m.aruser = 4'd0;
    assign u_m.rready = m_rready[s];
    assign m_awready[s] = u_m.awready;
    assign m_wready[s] = u_m.wready;
    assign m_bvalid[s] = u_m.bvalid;
    assign m_bid[s*MEM_ID_W+:MEM_ID_W] = u_m.bid[MEM_ID_W-1:0];
    assign m_bresp[s*2+:2] = u_m.bresp;
    assign m_arready[s] = u_m.arready;
    assign m_rvalid[s] = u_m.rvalid;
    assign m_rid[s*MEM_ID_W+:MEM_ID_W] = u_m.rid[MEM_ID_W-1:0];
    assign m_rdata[s*DATA_W+:DATA_W] = u_m.rdata;
    assign m_rresp[s*2+:2] = u_m.rresp;
    assign m_rlast[s] = u_m.rlast;

    initial begin
      fl_tb_pkg::axi_vif[s] = u_s;
      fl_tb_pkg::mem_vif[s] = u_m;
    end
  end

  // cycle count and watchdog
  always @(posedge clk) begin
    fl_tb_pkg::cycle <= fl_tb_pkg::cycle + 1;
    if (fl_tb_pkg::max_cycles != 0 && fl_tb_pkg::cycle >= fl_tb_pkg::max_cycles) begin
      $display("watchdog: %0d cycles reached in test %s", fl_tb_pkg::cycle, fl_tb_pkg::test_name);
      $display("TEST FAILED");
      $fatal(1, "TEST FAILED");
    end
  end

  initial begin
    fl_tb_pkg::fl_tests tests;

    fl_tb_pkg::apb_vif = u_apb;
    fl_tb_pkg::rst_vif = u_rst;
    #1;
    tests = new(BUILD);
    tests.main();
  end
endmodule
