module fl_macro_regfile #(
    parameter integer WORDS = 32,
    parameter integer BITS  = 46
) (
    input  wire                     wclk,
    input  wire                     wen_in,
    input  wire [$clog2(WORDS)-1:0] waddr_in,
    input  wire [         BITS-1:0] wdata_in,
    input  wire [         BITS-1:0] wmask_in,
    input  wire                     rclk,
    input  wire                     ren_in,
    input  wire [$clog2(WORDS)-1:0] raddr_in,
    output wire [         BITS-1:0] rdata_out
);

  reg     [BITS-1:0] macro_mem     [0:WORDS-1];
  reg     [BITS-1:0] macro_rdata_q;
  integer            word;

  // write, bits under a set mask bit only
  always @(posedge wclk) begin
    if (wen_in !== 1'b0) begin
      if (wen_in !== 1'b1 || ^waddr_in === 1'bx) begin
        for (word = 0; word < WORDS; word = word + 1) begin
          macro_mem[word] <= {BITS{1'bx}};
        end
      end else begin
        macro_mem[waddr_in] <= (macro_mem[waddr_in] & ~wmask_in) | (wdata_in & wmask_in);
      end
    end
  end

  // read of the old word, held while ren_in is low
  // a read of the word under write gives x; the check compares the write port as seen at the
  // read edge, which holds only while both ports share one clock, as they do in the design
  always @(posedge rclk) begin
    if (ren_in !== 1'b0) begin
      if (ren_in !== 1'b1 || ^raddr_in === 1'bx) begin
        macro_rdata_q <= {BITS{1'bx}};
      end else if (wen_in !== 1'b0 && (^waddr_in === 1'bx || waddr_in == raddr_in)) begin
        macro_rdata_q <= {BITS{1'bx}};
      end else begin
        macro_rdata_q <= macro_mem[raddr_in];
      end
    end
  end

  assign rdata_out = macro_rdata_q;

endmodule
