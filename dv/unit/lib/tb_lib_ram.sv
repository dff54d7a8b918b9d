module tb_lib_ram #(
    parameter integer DEPTH  = 64,
    parameter integer WIDTH  = 40,
    parameter integer SEL_GROUP = 0,
    parameter integer CYCLES = 4000
) (
    input  logic clk,
    output logic done,
    output int   errors
);

  localparam int AW = $clog2(DEPTH);

  // one-port array
  logic             p_en;
  logic             p_we;
  logic [   AW-1:0] p_addr;
  logic [WIDTH-1:0] p_wdata;
  logic [WIDTH-1:0] p_rdata;

  // one-read-one-write array
  logic             d_wen;
  logic [   AW-1:0] d_waddr;
  logic [WIDTH-1:0] d_wdata;
  logic             d_ren;
  logic [   AW-1:0] d_raddr;
  logic [WIDTH-1:0] d_rdata;

  fl_ram_1rw #(
      .DEPTH(DEPTH),
      .WIDTH(WIDTH),
      .SEL_GROUP(SEL_GROUP)
  ) u_1rw (
      .clk  (clk),
      .en   (p_en),
      .we   (p_we),
      .addr (p_addr),
      .wdata(p_wdata),
      .rdata(p_rdata)
  );

  fl_ram_1r1w #(
      .DEPTH(DEPTH),
      .WIDTH(WIDTH)
  ) u_1r1w (
      .clk  (clk),
      .wen  (d_wen),
      .waddr(d_waddr),
      .wdata(d_wdata),
      .ren  (d_ren),
      .raddr(d_raddr),
      .rdata(d_rdata)
  );

  // reference contents, x where never written
  logic [WIDTH-1:0] p_mem[DEPTH];
  logic [WIDTH-1:0] d_mem[DEPTH];
  logic [WIDTH-1:0] p_expect;
  logic [WIDTH-1:0] d_expect;

  function automatic logic [WIDTH-1:0] rand_word();
    logic [WIDTH-1:0] w;
    for (int i = 0; i < WIDTH; i += 32) w[i+:32] = $urandom();
    return w;
  endfunction

  // low addresses more often, so reads find written rows
  function automatic logic [AW-1:0] rand_addr();
    if ($urandom_range(3) == 0) return AW'($urandom_range(DEPTH - 1));
    return AW'($urandom_range((DEPTH > 8) ? 7 : DEPTH - 1));
  endfunction

  task automatic fail(input string what);
    errors++;
    if (errors <= 10) $error("ram %0dx%0d: %s", DEPTH, WIDTH, what);
  endtask

  int p_reads;
  int d_reads;
  int d_collisions;
  int unknown_reads;

  initial begin
    done = 0;
    errors = 0;
    p_reads = 0;
    d_reads = 0;
    d_collisions = 0;
    unknown_reads = 0;
    p_en = 0;
    p_we = 0;
    d_wen = 0;
    d_ren = 0;
    for (int i = 0; i < DEPTH; i++) begin
      p_mem[i] = 'x;
      d_mem[i] = 'x;
    end
    p_expect = 'x;
    d_expect = 'x;

    for (int n = 0; n < CYCLES; n++) begin
      @(negedge clk);

      // one-port: idle, read or write
      case ($urandom_range(
          3
      ))
        0: p_en = 1'b0;
        1: begin
          p_en = 1'b1;
          p_we = 1'b1;
        end
        default: begin
          p_en = 1'b1;
          p_we = 1'b0;
        end
      endcase
      // a two-row ram can be written whole before its first read, so the first cycle reads
      if (n == 0) begin
        p_en = 1'b1;
        p_we = 1'b0;
      end
      p_addr  = rand_addr();
      p_wdata = rand_word();

      d_wen   = ($urandom_range(2) == 0);
      d_ren   = ($urandom_range(2) != 0);
      d_waddr = rand_addr();
      d_raddr = ($urandom_range(7) == 0) ? d_waddr : rand_addr();
      d_wdata = rand_word();

      @(posedge clk);
      #1;

      // one-port: read data one cycle on, x after a write, held when idle
      if (p_en && p_we) begin
        p_mem[p_addr] = p_wdata;
        p_expect = 'x;
      end else if (p_en) begin
        p_expect = p_mem[p_addr];
        p_reads++;
      end
      if (p_rdata !== p_expect) fail($sformatf("1rw rdata %h, expected %h", p_rdata, p_expect));
      if ($isunknown(p_expect) && p_en && !p_we) unknown_reads++;

      // one-read-one-write: old contents, x when the row is being written
      if (d_ren) begin
        d_reads++;
        if (d_wen && d_waddr == d_raddr) begin
          d_expect = 'x;
          d_collisions++;
        end else begin
          d_expect = d_mem[d_raddr];
        end
      end
      if (d_wen) d_mem[d_waddr] = d_wdata;
      if (d_rdata !== d_expect) fail($sformatf("1r1w rdata %h, expected %h", d_rdata, d_expect));
    end

    if (p_reads < CYCLES / 4 || d_reads < CYCLES / 2 || d_collisions == 0 || unknown_reads == 0)
      fail($sformatf(
           "too few cases: %0d, %0d, %0d, %0d", p_reads, d_reads, d_collisions, unknown_reads));

    @(negedge clk);
    p_en  = 0;
    d_wen = 0;
    d_ren = 0;
    $display("ram %0dx%0d: %0d one-port reads, %0d two-port reads, %0d collisions, %0d errors",
             DEPTH, WIDTH, p_reads, d_reads, d_collisions, errors);
    done = 1;
  end

endmodule
