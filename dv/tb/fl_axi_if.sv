interface fl_axi_if (
    input logic clk,
    input logic rst_n
);
  logic         awvalid;
  logic         awready;
  logic [ 11:0] awid;
  logic [ 47:0] awaddr;
  logic [  7:0] awlen;
  logic [  2:0] awsize;
  logic [  1:0] awburst;
  logic         awlock;
  logic [  3:0] awuser;
  logic         wvalid;
  logic         wready;
  logic [511:0] wdata;
  logic [ 63:0] wstrb;
  logic         wlast;
  logic         bvalid;
  logic         bready;
  logic [ 11:0] bid;
  logic [  1:0] bresp;
  logic         arvalid;
  logic         arready;
  logic [ 11:0] arid;
  logic [ 47:0] araddr;
  logic [  7:0] arlen;
  logic [  2:0] arsize;
  logic [  1:0] arburst;
  logic         arlock;
  logic [  3:0] aruser;
  logic         rvalid;
  logic         rready;
  logic [ 11:0] rid;
  logic [511:0] rdata;
  logic [  1:0] rresp;
  logic         rlast;
endinterface
