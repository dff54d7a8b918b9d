module tb_lib;

  localparam int PARTS = 19;

  logic             clk = 1'b0;
  logic [PARTS-1:0] done;
  int               errors     [PARTS];

  always #5 clk = ~clk;

  // secded: data words, then the tag entry of each build
  tb_lib_ecc #(
      .DW(64),
      .CW(8)
  ) u_ecc_data (
      .done  (done[0]),
      .errors(errors[0])
  );

  tb_lib_ecc_tag #(
      .BUILD(0)
  ) u_ecc_tag_large (
      .done  (done[1]),
      .errors(errors[1])
  );

  tb_lib_ecc_tag #(
      .BUILD(1)
  ) u_ecc_tag_small (
      .done  (done[2]),
      .errors(errors[2])
  );

  tb_lib_ecc_tag #(
      .BUILD(2)
  ) u_ecc_tag_formal (
      .done  (done[3]),
      .errors(errors[3])
  );

  // hashes of each build
  tb_lib_hash #(
      .BUILD(0)
  ) u_hash_large (
      .done  (done[4]),
      .errors(errors[4])
  );

  tb_lib_hash #(
      .BUILD(1)
  ) u_hash_small (
      .done  (done[5]),
      .errors(errors[5])
  );

  tb_lib_hash #(
      .BUILD(2)
  ) u_hash_formal (
      .done  (done[6]),
      .errors(errors[6])
  );

  // rams: small, odd depth, over the flop limit
  tb_lib_ram #(
      .DEPTH(16),
      .WIDTH(8)
  ) u_ram_small (
      .clk   (clk),
      .done  (done[7]),
      .errors(errors[7])
  );

  tb_lib_ram #(
      .DEPTH(96),
      .WIDTH(77)
  ) u_ram_odd (
      .clk   (clk),
      .done  (done[8]),
      .errors(errors[8])
  );

  tb_lib_ram #(
      .DEPTH(512),
      .WIDTH(72)
  ) u_ram_large (
      .clk   (clk),
      .done  (done[9]),
      .errors(errors[9])
  );

  tb_lib_ram #(
      .DEPTH(2),
      .WIDTH(576)
  ) u_ram_wide (
      .clk   (clk),
      .done  (done[10]),
      .errors(errors[10])
  );

  // rows and columns of macros, with a part-filled last column
  tb_lib_ram #(
      .DEPTH(512),
      .WIDTH(300)
  ) u_ram_tiled (
      .clk   (clk),
      .done  (done[13]),
      .errors(errors[13])
  );

  // the same with a row-tile select copy per 16 bits
  tb_lib_ram #(
      .DEPTH(512),
      .WIDTH(300),
      .SEL_GROUP(16)
  ) u_ram_grouped (
      .clk   (clk),
      .done  (done[18]),
      .errors(errors[18])
  );

  tb_lib_sync u_sync (
      .clk   (clk),
      .done  (done[11]),
      .errors(errors[11])
  );

  tb_lib_ecc #(
      .DW(8),
      .CW(5)
  ) u_ecc_byte (
      .done  (done[12]),
      .errors(errors[12])
  );

  tb_lib_rx_buf u_rx_buf (
      .clk   (clk),
      .done  (done[14]),
      .errors(errors[14])
  );

  // tag pipe stage 1 of each build
  tb_lib_tag_s1 #(
      .BUILD(0)
  ) u_tag_s1_large (
      .clk   (clk),
      .done  (done[15]),
      .errors(errors[15])
  );

  tb_lib_tag_s1 #(
      .BUILD(1)
  ) u_tag_s1_small (
      .clk   (clk),
      .done  (done[16]),
      .errors(errors[16])
  );

  tb_lib_tag_s1 #(
      .BUILD(2)
  ) u_tag_s1_formal (
      .clk   (clk),
      .done  (done[17]),
      .errors(errors[17])
  );

  // cycle watchdog
  initial begin
    int total;
    fork
      wait (&done);
      begin
        repeat (200000) @(posedge clk);
        $error("watchdog: parts done %b", done);
      end
    join_any
    total = 0;
    for (int i = 0; i < PARTS; i++) total += errors[i];
    if (&done && total == 0) begin
      $display("TEST PASSED");
    end else begin
      $error("%0d errors", total);
      $display("TEST FAILED");
    end
    $finish;
  end

endmodule

module tb_lib_ecc_tag #(
    parameter integer BUILD = 0
) (
    output logic done,
    output int   errors
);

  `include "fl_params.vh"

tb_lib_ecc #(
      .DW(TENT_W),
      .CW(TCHK_W)
  ) u_ecc (
      .done  (done),
      .errors(errors)
  );

endmodule
