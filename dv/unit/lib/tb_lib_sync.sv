module tb_lib_sync (
    input  logic clk,
    output logic done,
    output int   errors
);

  logic rst_n_in;
  logic rst_n_out;

  fl_reset_sync u_sync (
      .clk      (clk),
      .rst_n_in (rst_n_in),
      .rst_n_out(rst_n_out)
  );

  task automatic expect_out(input logic value, input string when);
    if (rst_n_out !== value) begin
      errors++;
      $error("reset sync: %s, output %b, expected %b", when, rst_n_out, value);
    end
  endtask

  initial begin
    done   = 0;
    errors = 0;
    for (int round = 0; round < 8; round++) begin
      // assert between edges, without a clock edge
      @(posedge clk);
      #($urandom_range(1, 4));
      rst_n_in = 1'b0;
      #1;
      expect_out(1'b0, "just after assertion");

      // hold a few cycles, release between edges
      repeat ($urandom_range(1, 4)) @(posedge clk);
      #($urandom_range(1, 4));
      rst_n_in = 1'b1;
      @(posedge clk);
      #1;
      expect_out(1'b0, "one edge after release");
      @(posedge clk);
      #1;
      expect_out(1'b1, "two edges after release");
      repeat ($urandom_range(0, 3)) @(posedge clk);
      #1;
      expect_out(1'b1, "while released");
    end
    $display("reset sync: 8 rounds, %0d errors", errors);
    done = 1;
  end

endmodule
