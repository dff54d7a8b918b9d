module fl_apb (
    clk,
    rst_n,
    psel,
    penable,
    pwrite,
    paddr,
    pwdata,
    pstrb,
    pprot,
    pready,
    prdata,
    pslverr,
    top_reg_wr,
    top_reg_rd,
    top_reg_addr,
    top_reg_wdata,
    top_reg_strb,
    csr_reg_rdata,
    csr_reg_err,
    mnt_busy,
    mnt_done,
    csr_irq_error,
    csr_irq_maint,
    irq_error,
    irq_maint
);
  parameter integer BUILD = 0;

  `include "fl_params.vh"

  input wire clk;
  input wire rst_n;

  // apb4 slave
  input wire psel;
  input wire penable;
  input wire pwrite;
  input wire [APB_ADDR_W-1:0] paddr;
  input wire [REG_W-1:0] pwdata;
  input wire [3:0] pstrb;
  input wire [2:0] pprot;
  output wire pready;
  output wire [REG_W-1:0] prdata;
  output wire pslverr;

  // register access to the slices
  output wire [SLICES-1:0] top_reg_wr;
  output wire [SLICES-1:0] top_reg_rd;
  output wire [APB_ADDR_W-1:0] top_reg_addr;
  output wire [REG_W-1:0] top_reg_wdata;
  output wire [3:0] top_reg_strb;
  input wire [SLICES*REG_W-1:0] csr_reg_rdata;
  input wire [SLICES-1:0] csr_reg_err;

  // maintenance status and interrupts
  input wire [SLICES-1:0] mnt_busy;
  input wire [SLICES-1:0] mnt_done;
  input wire [SLICES-1:0] csr_irq_error;
  input wire [SLICES-1:0] csr_irq_maint;
  output wire irq_error;
  output wire irq_maint;


endmodule
