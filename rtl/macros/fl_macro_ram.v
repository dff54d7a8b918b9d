module fl_macro_ram #(
    parameter integer WORDS = 64,
    parameter integer BITS  = 256
) (
    input  wire                     clk,
    input  wire                     ce_in,
    input  wire                     we_in,
    input  wire [$clog2(WORDS)-1:0] addr_in,
    input  wire [         BITS-1:0] wd_in,
    output wire [         BITS-1:0] rd_out
);

  reg     [BITS-1:0] macro_mem     [0:WORDS-1];
  reg     [BITS-1:0] macro_rdata_q;
  integer            word;

  // an access with unknown controls or address spoils every word
  // rd_out holds while ce_in is low, as the output latch of an SRAM does and the wrapper expects
  always @(posedge clk) begin
    if (ce_in !== 1'b0) begin
      if (ce_in !== 1'b1 || (we_in !== 1'b0 && we_in !== 1'b1) || ^addr_in === 1'bx) begin
        if (we_in !== 1'b0) begin
          for (word = 0; word < WORDS; word = word + 1) begin
            macro_mem[word] <= {BITS{1'bx}};
          end
        end
        macro_rdata_q <= {BITS{1'bx}};
      end else if (we_in) begin
        macro_mem[addr_in] <= wd_in;
        macro_rdata_q      <= {BITS{1'bx}};
      end else begin
        macro_rdata_q <= macro_mem[addr_in];
      end
    end
  end

  assign rd_out = macro_rdata_q;

endmodule
