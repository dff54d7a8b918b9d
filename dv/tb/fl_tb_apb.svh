class fl_apb_master;
  virtual fl_apb_if vif;
  fl_env env;
  bit busy;
  longint transfers;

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

  task xfer(bit write, bit [15:0] addr, bit [31:0] wdata, bit [3:0] strb, output bit [31:0] rdata,
            output bit err);
    int waits = 0;
    longint start;
    while (busy) @(posedge vif.clk);
    busy = 1;
    @(posedge vif.clk);
    start = cycle;
    vif.psel <= 1'b1;
    vif.penable <= 1'b0;
    vif.pwrite <= write;
    vif.paddr <= addr;
    vif.pwdata <= write ? wdata : 32'h0;
    vif.pstrb <= write ? strb : 4'h0;
    vif.pprot <= 3'($urandom);
    @(posedge vif.clk);
    vif.penable <= 1'b1;
    do begin
      @(posedge vif.clk);
      waits++;
    end while (vif.pready !== 1'b1 && waits < 64);
    rdata = vif.prdata;
    err = vif.pslverr;
    if (waits >= 64) env.error($sformatf("apb: no PREADY for 0x%04h", addr));
    else if (waits > 1 && start > env.rst_release + 3)
      env.error($sformatf("apb: %0d access cycles for 0x%04h, the port has no wait states", waits, addr));
    vif.psel <= 1'b0;
    vif.penable <= 1'b0;
    transfers++;
    busy = 0;
    if (write) env.model.apb_write(addr, wdata, strb, err, cycle);
    // DONE read as 1 ends the running command for the model, whoever polls it
    else if ((addr & 16'hFFFC) == REG_MAINT_STATUS && !err && rdata[0] === 1'b1) env.model.maint_done_seen();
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
