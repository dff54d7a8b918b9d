module fl_apb_chk #(
    parameter integer BUILD = 0
) (
    clk,
    rst_n,
    psel,
    penable,
    pwrite,
    paddr,
    pready,
    prdata,
    pslverr,
    top_reg_wr,
    top_reg_rd,
    top_reg_addr,
    top_reg_wdata,
    irq_error,
    irq_maint
);
  `include "fl_params.vh"

  input logic clk;
  input logic rst_n;
  input logic psel;
  input logic penable;
  input logic pwrite;
  // only the window bits of the address and the refused bit of the data are checked
  /* verilator lint_off UNUSEDSIGNAL */
  input logic [APB_ADDR_W-1:0] paddr;
  input logic pready;
  input logic [REG_W-1:0] prdata;
  input logic pslverr;
  input logic [SLICES-1:0] top_reg_wr;
  input logic [SLICES-1:0] top_reg_rd;
  input logic [APB_ADDR_W-1:0] top_reg_addr;
  input logic [REG_W-1:0] top_reg_wdata;
  /* verilator lint_on UNUSEDSIGNAL */
  input logic irq_error;
  input logic irq_maint;

  default clocking cb @(posedge clk);
  endclocking

  // disable iff sees the reset release in the same step as the sampled values of reset, so checks start one cycle later
  logic run_q;
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) run_q <= 1'b0;
    else run_q <= 1'b1;
  end

  wire access = psel && penable;
  wire broadcast = paddr[15:13] == 3'b000;

  // outputs in reset
  a_reset_quiet :
  assert property (!rst_n |-> !pready && !pslverr && prdata == '0 && top_reg_wr == '0 && top_reg_rd == '0);
  a_irq_reset :
  assert property (!rst_n |=> !irq_error && !irq_maint);

  // requester side of the protocol
  a_enable_with_sel :
  assert property (disable iff (!run_q) penable |-> psel);
  a_setup_then_access :
  assert property (disable iff (!run_q) psel && !penable |=> psel && penable);
  a_access_ends :
  assert property (disable iff (!run_q) access && pready |=> !penable);

  // completer side: zero wait states, responses only in an access
  a_zero_wait :
  assert property (disable iff (!run_q) access |-> pready);
  a_resp_in_access :
  assert property (disable iff (!run_q) !access |-> !pslverr && prdata == '0);
  a_write_no_data :
  assert property (disable iff (!run_q) access && pwrite |-> prdata == '0);

  // slice accesses: only in an access, one slice or all of them
  a_slice_access :
  assert property (disable iff (!run_q) (top_reg_wr | top_reg_rd) != '0 |-> access);
  a_wr_dir :
  assert property (disable iff (!run_q) top_reg_wr != '0 |-> pwrite && top_reg_rd == '0);
  a_broadcast :
  assert property (disable iff (!run_q) access && broadcast |-> (top_reg_wr | top_reg_rd) == '1);
  a_single :
  assert property (disable iff (!run_q) access && !broadcast |-> $onehot0(top_reg_wr | top_reg_rd));
  a_addr_word :
  assert property (disable iff (!run_q) top_reg_addr[1:0] == 2'b00);
  a_refused_bit :
  assert property (disable iff (!run_q) top_reg_wr != '0 && top_reg_addr == 16'h0020 |-> top_reg_wdata[31] == pslverr);
endmodule

bind fl_apb fl_apb_chk #(
    .BUILD(BUILD)
) u_fl_apb_chk (
    .clk(clk),
    .rst_n(rst_n),
    .psel(psel),
    .penable(penable),
    .pwrite(pwrite),
    .paddr(paddr),
    .pready(pready),
    .prdata(prdata),
    .pslverr(pslverr),
    .top_reg_wr(top_reg_wr),
    .top_reg_rd(top_reg_rd),
    .top_reg_addr(top_reg_addr),
    .top_reg_wdata(top_reg_wdata),
    .irq_error(irq_error),
    .irq_maint(irq_maint)
);
