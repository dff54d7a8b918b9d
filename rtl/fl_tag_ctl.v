module fl_tag_ctl (
    clk,
    rst_n,
    mnt_init_start,
    msh_free_evt,
    wbb_free_evt,
    tag_grant_s1,
    tag_req_s1,
    tag_leave_s5,
    tag_drd_stall_s4,
    tag_init_busy_q,
    tag_init_done_q,
    tag_init_idx_q,
    tag_adv,
    tag_hold_s5,
    tag_evt,
    tag_skid_valid_q,
    tag_skid_req_q,
    tag_valid_s2,
    tag_fresh_s2,
    tag_req_s2,
    tag_mlk_valid_q,
    tag_blk_mnt_q,
    tag_wdb_rd_q,
    tag_look_addr_q,
    tag_look_set_q,
    tag_look_wdb_q,
    tag_valid_s3,
    tag_req_s3,
    tag_valid_s4,
    tag_req_s4,
    tag_park_valid_q,
    tag_park_req_q,
    tag_valid_s5,
    tag_req_s5,
    tag_saw_s5
);
  parameter integer BUILD = 0;

  `include "fl_params.vh"
  `include "fl_defs.vh"
  `include "fl_tag_req.vh"

  input wire clk;
  input wire rst_n;
  input wire mnt_init_start;
  input wire msh_free_evt;
  input wire wbb_free_evt;
  input wire [SRCS-1:0] tag_grant_s1;
  input wire [REQ_W-1:0] tag_req_s1;
  input wire tag_leave_s5;
  input wire tag_drd_stall_s4;

  output reg tag_init_busy_q;
  output reg tag_init_done_q;
  output reg [RSROW_W-1:0] tag_init_idx_q;
  output wire tag_adv;
  output wire tag_hold_s5;
  output wire [WAKE_W-1:0] tag_evt;
  output reg tag_skid_valid_q;
  output reg [REQ_W-1:0] tag_skid_req_q;
  output reg tag_valid_s2;
  output reg tag_fresh_s2;
  output reg [REQ_W-1:0] tag_req_s2;
  output reg tag_mlk_valid_q;
  output reg tag_blk_mnt_q;
  output reg tag_wdb_rd_q;
  output wire [LA_W-1:0] tag_look_addr_q;
  output wire [SET_W-1:0] tag_look_set_q;
  output wire [WDB_W-1:0] tag_look_wdb_q;
  output reg tag_valid_s3;
  output reg [REQ_W-1:0] tag_req_s3;
  output reg tag_valid_s4;
  output reg [REQ_W-1:0] tag_req_s4;
  output reg tag_park_valid_q;
  output reg [REQ_W-1:0] tag_park_req_q;
  output reg tag_valid_s5;
  output reg [REQ_W-1:0] tag_req_s5;
  output reg [WAKE_W-1:0] tag_saw_s5;

  // The stage-2 lookups leave registers of their own, loaded with stage 2 and kept apart from
  // it, because the stage-2 record also drives the array reads and the blocking test.
  wire tag_valid_s2_d = tag_skid_valid_q | (|tag_grant_s1);
  // the lookups take the source, line, set, operation and write-data slot of the record
  /* verilator lint_off UNUSEDSIGNAL */
  wire [REQ_W-1:0] tag_req_s2_d = tag_skid_valid_q ? tag_skid_req_q : tag_req_s1;
  /* verilator lint_on UNUSEDSIGNAL */
  wire [MSRC_W-1:0] tag_src_s2_d = tag_req_s2_d[R_SRC+:MSRC_W];
  wire [MOP_W-1:0] tag_mop_s2_d = tag_req_s2_d[R_MOP+:MOP_W];
  (* keep *) reg [LA_W-1:0] tag_look_addr_r;
  (* keep *) reg [SET_W-1:0] tag_look_set_r;
  (* keep *) reg [WDB_W-1:0] tag_look_wdb_r;

  assign tag_look_addr_q = tag_look_addr_r;
  assign tag_look_set_q  = tag_look_set_r;
  assign tag_look_wdb_q  = tag_look_wdb_r;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      tag_mlk_valid_q <= 1'b0;
      tag_blk_mnt_q <= 1'b0;
      tag_wdb_rd_q <= 1'b0;
      tag_look_addr_r <= {LA_W{1'b0}};
      tag_look_set_r <= {SET_W{1'b0}};
      tag_look_wdb_r <= {WDB_W{1'b0}};
    end else if (tag_adv) begin
      tag_mlk_valid_q <= tag_valid_s2_d & (tag_src_s2_d != MSRC_FILLUPD);
      tag_blk_mnt_q <= (tag_src_s2_d == MSRC_MAINT) & ((tag_mop_s2_d == MOP_CLEAN_ADDR) |
          (tag_mop_s2_d == MOP_INV_ADDR) | (tag_mop_s2_d == MOP_CINV_ADDR));
      tag_wdb_rd_q <= tag_valid_s2_d & (tag_src_s2_d == MSRC_WRITE);
      tag_look_addr_r <= tag_req_s2_d[R_ADDR+:LA_W];
      tag_look_set_r <= tag_req_s2_d[R_SET+:SET_W];
      tag_look_wdb_r <= tag_req_s2_d[R_WDB+:WDB_W];
    end
  end

  // initialization

  wire tag_init_last = (tag_init_idx_q == RSTATE_ROWS[RSROW_W-1:0] - 1'b1);

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      tag_init_busy_q <= 1'b0;
      tag_init_done_q <= 1'b0;
      tag_init_idx_q  <= {RSROW_W{1'b0}};
    end else if (mnt_init_start) begin
      tag_init_busy_q <= 1'b1;
      tag_init_done_q <= 1'b0;
      tag_init_idx_q  <= {RSROW_W{1'b0}};
    end else if (tag_init_busy_q) begin
      tag_init_idx_q <= tag_init_idx_q + 1'b1;
      if (tag_init_last) begin
        tag_init_busy_q <= 1'b0;
        tag_init_done_q <= 1'b1;
      end
    end
  end

  // pipeline control

  // A stage 5 that waits holds only itself. The request behind it parks, and the pipe holds from
  // the next cycle, so the owners' answers never reach the enables of stages 2 to 4.
  assign tag_hold_s5 = tag_valid_s5 & ~tag_leave_s5;
  assign tag_adv = ~tag_park_valid_q & ~tag_drd_stall_s4;
  assign tag_evt = {wbb_free_evt, msh_free_evt};

  reg [WAKE_W-1:0] tag_saw_s2;
  reg [WAKE_W-1:0] tag_saw_s3;
  reg [WAKE_W-1:0] tag_saw_s4;
  wire tag_grant_any_s1 = |tag_grant_s1;
  wire tag_load_s5 = ~tag_hold_s5;
  wire tag_enter_s5 = tag_valid_s4 & tag_adv;
  reg [WAKE_W-1:0] tag_park_saw_q;

  // a grant made while stage 2 is held waits in the skid register, so ready never sees owner naks
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      tag_skid_valid_q <= 1'b0;
      tag_skid_req_q <= {REQ_W{1'b0}};
      tag_valid_s2 <= 1'b0;
      tag_fresh_s2 <= 1'b0;
      tag_req_s2 <= {REQ_W{1'b0}};
      tag_saw_s2 <= {WAKE_W{1'b0}};
      tag_valid_s3 <= 1'b0;
      tag_req_s3 <= {REQ_W{1'b0}};
      tag_saw_s3 <= {WAKE_W{1'b0}};
    end else begin
      if (tag_adv) begin
        tag_fresh_s2 <= 1'b1;
        tag_valid_s2 <= tag_skid_valid_q | tag_grant_any_s1;
        tag_req_s2 <= tag_skid_valid_q ? tag_skid_req_q : tag_req_s1;
        tag_saw_s2 <= {WAKE_W{1'b0}};
        tag_skid_valid_q <= 1'b0;
        tag_valid_s3 <= tag_valid_s2;
        tag_req_s3 <= tag_req_s2;
        tag_saw_s3 <= tag_saw_s2 | tag_evt;
      end else begin
        tag_fresh_s2 <= 1'b0;
        if (tag_grant_any_s1) begin
          tag_skid_valid_q <= 1'b1;
          tag_skid_req_q   <= tag_req_s1;
        end
        tag_saw_s2 <= tag_saw_s2 | tag_evt;
        tag_saw_s3 <= tag_saw_s3 | tag_evt;
      end
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      tag_valid_s4 <= 1'b0;
      tag_req_s4   <= {REQ_W{1'b0}};
      tag_saw_s4   <= {WAKE_W{1'b0}};
    end else if (tag_adv) begin
      tag_valid_s4 <= tag_valid_s3;
      tag_req_s4   <= tag_req_s3;
      tag_saw_s4   <= tag_saw_s3 | tag_evt;
    end else begin
      tag_saw_s4 <= tag_saw_s4 | tag_evt;
    end
  end

  // parking slot
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      tag_park_valid_q <= 1'b0;
      tag_park_req_q   <= {REQ_W{1'b0}};
      tag_park_saw_q   <= {WAKE_W{1'b0}};
    end else if (!tag_park_valid_q) begin
      tag_park_valid_q <= tag_enter_s5 & tag_hold_s5;
      tag_park_req_q   <= tag_req_s4;
      tag_park_saw_q   <= tag_saw_s4 | tag_evt;
    end else begin
      tag_park_valid_q <= tag_hold_s5;
      tag_park_saw_q   <= tag_park_saw_q | tag_evt;
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      tag_valid_s5 <= 1'b0;
      tag_req_s5   <= {REQ_W{1'b0}};
      tag_saw_s5   <= {WAKE_W{1'b0}};
    end else if (tag_load_s5) begin
      tag_valid_s5 <= tag_park_valid_q | tag_enter_s5;
      tag_req_s5   <= tag_park_valid_q ? tag_park_req_q : tag_req_s4;
      tag_saw_s5   <= (tag_park_valid_q ? tag_park_saw_q : tag_saw_s4) | tag_evt;
    end else begin
      tag_saw_s5 <= tag_saw_s5 | tag_evt;
    end
  end
endmodule
