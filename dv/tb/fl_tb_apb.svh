// one transfer of a chain, with its result
class fl_apb_op;
  bit write;
  bit [15:0] addr;
  bit [31:0] wdata;
  bit [3:0] strb;
  bit [31:0] rdata;
  bit err;
  // the setup cycle came right after the completing access cycle of another transfer
  bit follows;
  longint setup_cycle;

  function new(bit write, bit [15:0] addr, bit [31:0] wdata = 0, bit [3:0] strb = 4'hF);
    this.write = write;
    this.addr = addr;
    this.wdata = write ? wdata : 32'h0;
    this.strb = write ? strb : 4'h0;
  endfunction
endclass

class fl_apb_master;
  virtual fl_apb_if vif;
  fl_env env;
  bit busy;
  longint transfers;
  // transfers whose setup cycle the port showed right after a completing access cycle
  longint back_to_back;

  function new(fl_env env, virtual fl_apb_if vif);
    this.env = env;
    this.vif = vif;
  endfunction

  function void idle();
    vif.psel <= 1'b0;
    vif.penable <= 1'b0;
    vif.pwrite <= 1'b0;
    vif.paddr <= '0;
    vif.pwdata <= '0;
    vif.pstrb <= '0;
    vif.pprot <= '0;
  endfunction

  // Called at a clock edge. The port still shows the cycle that ends there, so
  // a transfer completing at this edge makes this setup cycle back to back.
  task transfer(fl_apb_op op);
    int waits = 0;
    op.setup_cycle = cycle;
    op.follows = vif.psel === 1'b1 && vif.penable === 1'b1 && vif.pready === 1'b1;
    if (op.follows) back_to_back++;
    vif.psel <= 1'b1;
    vif.penable <= 1'b0;
    vif.pwrite <= op.write;
    vif.paddr <= op.addr;
    vif.pwdata <= op.wdata;
    vif.pstrb <= op.strb;
    vif.pprot <= 3'($urandom);
    @(posedge vif.clk);
    vif.penable <= 1'b1;
    do begin
      @(posedge vif.clk);
      waits++;
    end while (vif.pready !== 1'b1 && waits < 64);
    op.rdata = vif.prdata;
    op.err = vif.pslverr;
    if (waits >= 64) env.error($sformatf("apb: no PREADY for 0x%04h", op.addr));
    else if (waits > 1 && op.setup_cycle > env.rst_release + 3)
      env.error($sformatf("apb: %0d access cycles for 0x%04h, the port has no wait states", waits, op.addr));
    transfers++;
    if (op.write) env.model.apb_write(op.addr, op.wdata, op.strb, op.err, cycle);
    // DONE read as 1 ends the running command for the model, whoever polls it
    else if ((op.addr & 16'hFFFC) == REG_MAINT_STATUS && !op.err && op.rdata[0] === 1'b1) env.model.maint_done_seen();
  endtask

  // one transfer with an idle cycle before it and PSEL low after it
  task xfer(bit write, bit [15:0] addr, bit [31:0] wdata, bit [3:0] strb, output bit [31:0] rdata,
            output bit err);
    fl_apb_op op = new(write, addr, wdata, strb);
    while (busy) @(posedge vif.clk);
    busy = 1;
    @(posedge vif.clk);
    transfer(op);
    vif.psel <= 1'b0;
    vif.penable <= 1'b0;
    busy = 0;
    rdata = op.rdata;
    err = op.err;
  endtask

  // Transfers without idle cycles between them: each setup cycle follows the
  // access cycle before it, with PSEL held high and PENABLE low.
  task chain(fl_apb_op ops[$]);
    while (busy) @(posedge vif.clk);
    busy = 1;
    @(posedge vif.clk);
    foreach (ops[i]) transfer(ops[i]);
    vif.psel <= 1'b0;
    vif.penable <= 1'b0;
    busy = 0;
  endtask

  task write(bit [15:0] addr, bit [31:0] data, output bit err, input bit [3:0] strb = 4'hF);
    bit [31:0] unused;
    xfer(1'b1, addr, data, strb, unused, err);
  endtask

  task read(bit [15:0] addr, output bit [31:0] data, output bit err);
    xfer(1'b0, addr, 32'h0, 4'h0, data, err);
  endtask

  // write that must be accepted
  task wr(bit [15:0] addr, bit [31:0] data);
    bit err;
    write(addr, data, err);
    if (err) env.error($sformatf("apb: PSLVERR on write of 0x%08h to 0x%04h", data, addr));
  endtask

  // read that must be accepted
  task rd(bit [15:0] addr, output bit [31:0] data);
    bit err;
    read(addr, data, err);
    if (err) env.error($sformatf("apb: PSLVERR on read of 0x%04h", addr));
  endtask
endclass
