`timescale 1ns / 1ps

`ifndef FL_BUILD
`define FL_BUILD 1
`endif

// a netlist has its build fixed and takes no parameter
`ifdef FL_NETLIST
`define FL_TOP_PARAMETERS
`else
`define FL_TOP_PARAMETERS #(.BUILD(BUILD))
`endif

module tb_gls_reset;

  parameter integer BUILD = `FL_BUILD;
  `include "fl_params.vh"

  localparam integer RESET_CYCLES = 16;
  localparam integer CHECK_CYCLES = 200;

  reg                         clk = 1'b0;
  reg                         rst_n = 1'b0;
  integer                     cycle = 0;
  integer                     errors = 0;

  // idle inputs
  wire                        psel = 1'b0;
  wire                        penable = 1'b0;
  wire                        pwrite = 1'b0;
  wire [                15:0] paddr = 16'd0;
  wire [                31:0] pwdata = 32'd0;
  wire [                 3:0] pstrb = 4'd0;
  wire [                 2:0] pprot = 3'd0;
  wire [          SLICES-1:0] s_awvalid = {SLICES{1'b0}};
  wire [ SLICES*AXI_ID_W-1:0] s_awid = {SLICES * AXI_ID_W{1'b0}};
  wire [     SLICES*PA_W-1:0] s_awaddr = {SLICES * PA_W{1'b0}};
  wire [        SLICES*8-1:0] s_awlen = {SLICES * 8{1'b0}};
  wire [        SLICES*3-1:0] s_awsize = {SLICES * 3{1'b0}};
  wire [        SLICES*2-1:0] s_awburst = {SLICES * 2{1'b0}};
  wire [          SLICES-1:0] s_awlock = {SLICES{1'b0}};
  wire [SLICES*AXI_USER_W-1:0] s_awuser = {SLICES * AXI_USER_W{1'b0}};
  wire [          SLICES-1:0] s_wvalid = {SLICES{1'b0}};
  wire [   SLICES*DATA_W-1:0] s_wdata = {SLICES * DATA_W{1'b0}};
  wire [   SLICES*STRB_W-1:0] s_wstrb = {SLICES * STRB_W{1'b0}};
  wire [          SLICES-1:0] s_wlast = {SLICES{1'b0}};
  wire [          SLICES-1:0] s_bready = {SLICES{1'b1}};
  wire [          SLICES-1:0] s_arvalid = {SLICES{1'b0}};
  wire [ SLICES*AXI_ID_W-1:0] s_arid = {SLICES * AXI_ID_W{1'b0}};
  wire [     SLICES*PA_W-1:0] s_araddr = {SLICES * PA_W{1'b0}};
  wire [        SLICES*8-1:0] s_arlen = {SLICES * 8{1'b0}};
  wire [        SLICES*3-1:0] s_arsize = {SLICES * 3{1'b0}};
  wire [        SLICES*2-1:0] s_arburst = {SLICES * 2{1'b0}};
  wire [          SLICES-1:0] s_arlock = {SLICES{1'b0}};
  wire [SLICES*AXI_USER_W-1:0] s_aruser = {SLICES * AXI_USER_W{1'b0}};
  wire [          SLICES-1:0] s_rready = {SLICES{1'b1}};
  wire [          SLICES-1:0] m_awready = {SLICES{1'b1}};
  wire [          SLICES-1:0] m_wready = {SLICES{1'b1}};
  wire [          SLICES-1:0] m_bvalid = {SLICES{1'b0}};
  wire [ SLICES*MEM_ID_W-1:0] m_bid = {SLICES * MEM_ID_W{1'b0}};
  wire [        SLICES*2-1:0] m_bresp = {SLICES * 2{1'b0}};
  wire [          SLICES-1:0] m_arready = {SLICES{1'b1}};
  wire [          SLICES-1:0] m_rvalid = {SLICES{1'b0}};
  wire [ SLICES*MEM_ID_W-1:0] m_rid = {SLICES * MEM_ID_W{1'b0}};
  wire [   SLICES*DATA_W-1:0] m_rdata = {SLICES * DATA_W{1'b0}};
  wire [        SLICES*2-1:0] m_rresp = {SLICES * 2{1'b0}};
  wire [          SLICES-1:0] m_rlast = {SLICES{1'b0}};

  // outputs
  wire                        pready;
  wire [                31:0] prdata;
  wire                        pslverr;
  wire                        irq_error;
  wire                        irq_maint;
  wire [          SLICES-1:0] s_awready;
  wire [          SLICES-1:0] s_wready;
  wire [          SLICES-1:0] s_bvalid;
  wire [ SLICES*AXI_ID_W-1:0] s_bid;
  wire [        SLICES*2-1:0] s_bresp;
  wire [          SLICES-1:0] s_arready;
  wire [          SLICES-1:0] s_rvalid;
  wire [ SLICES*AXI_ID_W-1:0] s_rid;
  wire [   SLICES*DATA_W-1:0] s_rdata;
  wire [        SLICES*2-1:0] s_rresp;
  wire [          SLICES-1:0] s_rlast;
  wire [          SLICES-1:0] m_awvalid;
  wire [ SLICES*MEM_ID_W-1:0] m_awid;
  wire [     SLICES*PA_W-1:0] m_awaddr;
  wire [        SLICES*8-1:0] m_awlen;
  wire [        SLICES*3-1:0] m_awsize;
  wire [        SLICES*2-1:0] m_awburst;
  wire [          SLICES-1:0] m_wvalid;
  wire [   SLICES*DATA_W-1:0] m_wdata;
  wire [   SLICES*STRB_W-1:0] m_wstrb;
  wire [          SLICES-1:0] m_wlast;
  wire [          SLICES-1:0] m_bready;
  wire [          SLICES-1:0] m_arvalid;
  wire [ SLICES*MEM_ID_W-1:0] m_arid;
  wire [     SLICES*PA_W-1:0] m_araddr;
  wire [        SLICES*8-1:0] m_arlen;
  wire [        SLICES*3-1:0] m_arsize;
  wire [        SLICES*2-1:0] m_arburst;
  wire [          SLICES-1:0] m_rready;

  fl_top `FL_TOP_PARAMETERS u_top (
      .clk      (clk),
      .rst_n    (rst_n),
      .psel     (psel),
      .penable  (penable),
      .pwrite   (pwrite),
      .paddr    (paddr),
      .pwdata   (pwdata),
      .pstrb    (pstrb),
      .pprot    (pprot),
      .pready   (pready),
      .prdata   (prdata),
      .pslverr  (pslverr),
      .irq_error(irq_error),
      .irq_maint(irq_maint),
      .s_awvalid(s_awvalid),
      .s_awready(s_awready),
      .s_awid   (s_awid),
      .s_awaddr (s_awaddr),
      .s_awlen  (s_awlen),
      .s_awsize (s_awsize),
      .s_awburst(s_awburst),
      .s_awlock (s_awlock),
      .s_awuser (s_awuser),
      .s_wvalid (s_wvalid),
      .s_wready (s_wready),
      .s_wdata  (s_wdata),
      .s_wstrb  (s_wstrb),
      .s_wlast  (s_wlast),
      .s_bvalid (s_bvalid),
      .s_bready (s_bready),
      .s_bid    (s_bid),
      .s_bresp  (s_bresp),
      .s_arvalid(s_arvalid),
      .s_arready(s_arready),
      .s_arid   (s_arid),
      .s_araddr (s_araddr),
      .s_arlen  (s_arlen),
      .s_arsize (s_arsize),
      .s_arburst(s_arburst),
      .s_arlock (s_arlock),
      .s_aruser (s_aruser),
      .s_rvalid (s_rvalid),
      .s_rready (s_rready),
      .s_rid    (s_rid),
      .s_rdata  (s_rdata),
      .s_rresp  (s_rresp),
      .s_rlast  (s_rlast),
      .m_awvalid(m_awvalid),
      .m_awready(m_awready),
      .m_awid   (m_awid),
      .m_awaddr (m_awaddr),
      .m_awlen  (m_awlen),
      .m_awsize (m_awsize),
      .m_awburst(m_awburst),
      .m_wvalid (m_wvalid),
      .m_wready (m_wready),
      .m_wdata  (m_wdata),
      .m_wstrb  (m_wstrb),
      .m_wlast  (m_wlast),
      .m_bvalid (m_bvalid),
      .m_bready (m_bready),
      .m_bid    (m_bid),
      .m_bresp  (m_bresp),
      .m_arvalid(m_arvalid),
      .m_arready(m_arready),
      .m_arid   (m_arid),
      .m_araddr (m_araddr),
      .m_arlen  (m_arlen),
      .m_arsize (m_arsize),
      .m_arburst(m_arburst),
      .m_rvalid (m_rvalid),
      .m_rready (m_rready),
      .m_rid    (m_rid),
      .m_rdata  (m_rdata),
      .m_rresp  (m_rresp),
      .m_rlast  (m_rlast)
  );

  always #1 clk = ~clk;

  // outputs are read at the falling edge, half a cycle after they change
  task automatic check_known(input [8*16-1:0] name, input [SLICES-1:0] value);
    if ($isunknown(value)) begin
      $display("ERROR cycle %0d: %0s is %b after reset", cycle, name, value);
      errors = errors + 1;
    end
  endtask

  initial begin
    repeat (RESET_CYCLES) @(posedge clk);
    @(negedge clk) rst_n = 1'b1;
    repeat (CHECK_CYCLES) begin
      @(negedge clk);
      cycle = cycle + 1;
      check_known("pready", pready);
      check_known("pslverr", pslverr);
      check_known("irq_error", irq_error);
      check_known("irq_maint", irq_maint);
      check_known("s_awready", s_awready);
      check_known("s_wready", s_wready);
      check_known("s_bvalid", s_bvalid);
      check_known("s_arready", s_arready);
      check_known("s_rvalid", s_rvalid);
      check_known("m_awvalid", m_awvalid);
      check_known("m_wvalid", m_wvalid);
      check_known("m_bready", m_bready);
      check_known("m_arvalid", m_arvalid);
      check_known("m_rready", m_rready);
    end
    if (errors == 0) begin
      $display("TEST PASSED");
    end else begin
      $fatal(1, "TEST FAILED: %0d unknown control outputs", errors);
    end
    $finish;
  end

endmodule
