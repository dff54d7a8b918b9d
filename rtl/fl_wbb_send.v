module fl_wbb_send (
    clk,
    rst_n,
    mem_mwr_ready,
    mnt_snap,
    mnt_drain,
    ram_wen,
    ram_waddr,
    ram_wdata,
    ent_occ_q,
    ent_live_q,
    ent_dat_q,
    ent_fwd_q,
    ent_urg_q,
    ent_chg_q,
    ent_snap_q,
    ent_older,
    ent_addr,
    ent_part,
    ent_mshr,
    ent_poison,
    prm_vec,
    ent_new_vec,
    wbb_fwd_valid,
    wbb_fwd_mshr,
    wbb_fwd_data,
    wbb_fwd_poison,
    wbb_mwr_valid,
    wbb_mwr_addr,
    wbb_mwr_data,
    wbb_mwr_strb,
    wbb_mwr_part,
    wbb_mwr_urgent,
    wbb_mwr_charged,
    wbb_mwr_snap,
    wbb_perr_valid,
    wbb_perr_addr,
    fwd_go,
    fwd_pick,
    snd_take,
    snd_load,
    snd_idx_q,
    rd_idx_q,
    ent_staged
);
  parameter integer BUILD = 0;

  `include "fl_params.vh"
  `include "fl_defs.vh"

  localparam integer ROW_W = DATA_W + STRB_W;

  input wire clk;
  input wire rst_n;
  input wire mem_mwr_ready;
  input wire mnt_snap;
  input wire mnt_drain;

  // ram write port
  input wire ram_wen;
  input wire [WBB_W-1:0] ram_waddr;
  input wire [ROW_W-1:0] ram_wdata;

  // entry state
  input wire [WBBS-1:0] ent_occ_q;
  input wire [WBBS-1:0] ent_live_q;
  input wire [WBBS-1:0] ent_dat_q;
  input wire [WBBS-1:0] ent_fwd_q;
  input wire [WBBS-1:0] ent_urg_q;
  input wire [WBBS-1:0] ent_chg_q;
  input wire [WBBS-1:0] ent_snap_q;
  input wire [WBBS*WBBS-1:0] ent_older;
  input wire [WBBS*LA_W-1:0] ent_addr;
  input wire [WBBS*PART_W-1:0] ent_part;
  input wire [WBBS*MSHR_W-1:0] ent_mshr;
  input wire [WBBS*ECC_WORDS-1:0] ent_poison;
  input wire [WBBS-1:0] prm_vec;
  input wire [WBBS-1:0] ent_new_vec;

  // forwarding to the mshrs
  output wire wbb_fwd_valid;
  output wire [MSHR_W-1:0] wbb_fwd_mshr;
  output wire [DATA_W-1:0] wbb_fwd_data;
  output wire [ECC_WORDS-1:0] wbb_fwd_poison;

  // memory writes
  output wire wbb_mwr_valid;
  output wire [LA_W-1:0] wbb_mwr_addr;
  output wire [DATA_W-1:0] wbb_mwr_data;
  output wire [STRB_W-1:0] wbb_mwr_strb;
  output wire [PART_W-1:0] wbb_mwr_part;
  output wire wbb_mwr_urgent;
  output wire wbb_mwr_charged;
  output wire wbb_mwr_snap;
  output wire wbb_perr_valid;
  output wire [LA_W-1:0] wbb_perr_addr;

  // entry updates
  output wire fwd_go;
  output reg [WBB_W-1:0] fwd_pick;
  output wire snd_take;
  output wire snd_load;
  output reg [WBB_W-1:0] snd_idx_q;
  output reg [WBB_W-1:0] rd_idx_q;
  output reg [WBBS-1:0] ent_staged;

  integer e;

  // memory write offer, with the row read one cycle ahead of it
  reg rd_valid_q;
  reg snd_valid_q;
  (* dont_touch = "true" *) reg mwr_valid_q;
  reg [ROW_W-1:0] snd_row_q;
  reg [LA_W-1:0] snd_addr_q;
  reg [PART_W-1:0] snd_part_q;
  reg snd_chg_q;
  reg snd_snap_q;
  assign snd_take = snd_valid_q & mem_mwr_ready;

  wire [WBBS-1:0] ent_urg = ent_urg_q | {WBBS{mnt_drain}};
  reg [WBBS-1:0] ent_read;

  always @(*) begin
    ent_staged = {WBBS{1'b0}};
    ent_staged[snd_idx_q] = snd_valid_q;
    ent_read = {WBBS{1'b0}};
    ent_read[rd_idx_q] = rd_valid_q;
  end

  // The row read last cycle moves into the offer register when that is free, unless its entry
  // is promised now. Otherwise it is dropped and read again, which keeps one write per cycle
  // without a second row register. The row and its fields are loaded without the promises of
  // this cycle, which only the valid flag waits for, to keep the answers off the read address
  // and the row enables.
  wire snd_free = ~snd_valid_q | snd_take;
  wire snd_move = rd_valid_q & snd_free & ~prm_vec[rd_idx_q];
  assign snd_load = snd_move & ~ent_new_vec[rd_idx_q];

  // ram read port: forwards first, then the row for the memory write offer
  reg [WBBS-1:0] fwd_cand;
  reg [WBBS-1:0] snd_cand;
  reg [WBB_W-1:0] pick_kept;
  reg [WBB_W-1:0] pick_moved;

  function [WBB_W-1:0] oldest_of;
    input [WBBS-1:0] cand;
    input [WBBS*WBBS-1:0] older;
    input [WBBS-1:0] urgent;
    reg [WBBS-1:0] use_set;
    reg sel;
    integer k;
    integer m;
    begin
      use_set   = (|(cand & urgent)) ? (cand & urgent) : cand;
      oldest_of = {WBB_W{1'b0}};
      for (k = 0; k < WBBS; k = k + 1) begin
        sel = use_set[k];
        for (m = 0; m < WBBS; m = m + 1) begin
          if (use_set[m] && older[m*WBBS+k]) sel = 1'b0;
        end
        if (sel) oldest_of = k[WBB_W-1:0];
      end
    end
  endfunction

  always @(*) begin
    fwd_cand = ent_occ_q & ent_fwd_q & ent_dat_q;
    fwd_pick = {WBB_W{1'b0}};
    for (e = WBBS - 1; e >= 0; e = e - 1) begin
      if (fwd_cand[e]) fwd_pick = e[WBB_W-1:0];
    end
    snd_cand   = ent_live_q & ent_dat_q & ~ent_fwd_q & ~ent_staged & ~prm_vec;
    pick_kept  = oldest_of(snd_cand, ent_older, ent_urg);
    pick_moved = oldest_of(snd_cand & ~ent_read, ent_older, ent_urg);
  end

  // the two picks differ only in the row read last cycle, which is left out when it moves on
  assign fwd_go = |fwd_cand;
  wire snd_any = snd_move ? |(snd_cand & ~ent_read) : |snd_cand;
  wire snd_read = snd_any & ~fwd_go;
  wire [WBB_W-1:0] snd_pick = snd_move ? pick_moved : pick_kept;
  wire ram_ren = fwd_go | snd_read;
  wire [WBB_W-1:0] ram_raddr = fwd_go ? fwd_pick : snd_pick;
  wire [ROW_W-1:0] ram_rdata;

  fl_ram_1r1w #(
      .DEPTH(WBBS),
      .WIDTH(ROW_W)
  ) u_data (
      .clk  (clk),
      .wen  (ram_wen),
      .waddr(ram_waddr),
      .wdata(ram_wdata),
      .ren  (ram_ren),
      .raddr(ram_raddr),
      .rdata(ram_rdata)
  );

  // forwarding to an mshr
  reg fwd_valid_q;
  reg [MSHR_W-1:0] fwd_mshr_q;
  reg [ECC_WORDS-1:0] fwd_poison_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      fwd_valid_q <= 1'b0;
    end else begin
      fwd_valid_q <= fwd_go;
    end
  end

  always @(posedge clk) begin
    if (fwd_go) begin
      fwd_mshr_q   <= ent_mshr[fwd_pick*MSHR_W+:MSHR_W];
      fwd_poison_q <= ent_poison[fwd_pick*ECC_WORDS+:ECC_WORDS];
    end
  end

  assign wbb_fwd_valid  = fwd_valid_q;
  assign wbb_fwd_mshr   = fwd_mshr_q;
  assign wbb_fwd_data   = ram_rdata[DATA_W-1:0];
  assign wbb_fwd_poison = fwd_poison_q;

  // memory write offer holds until taken; a live entry's snapshot flag follows mnt_snap, and a
  // push never lands on a live entry
  wire [WBB_W-1:0] snd_idx_next = snd_move ? rd_idx_q : snd_idx_q;
  wire [WBBS-1:0] snap_live = mnt_snap ? ent_live_q : ent_snap_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rd_valid_q  <= 1'b0;
      rd_idx_q    <= {WBB_W{1'b0}};
      snd_valid_q <= 1'b0;
      mwr_valid_q <= 1'b0;
      snd_idx_q   <= {WBB_W{1'b0}};
      snd_snap_q  <= 1'b0;
    end else begin
      rd_valid_q <= snd_read;
      if (snd_read) rd_idx_q <= snd_pick;
      snd_snap_q <= snap_live[snd_idx_next];
      if (snd_move) snd_idx_q <= rd_idx_q;
      if (snd_load) snd_valid_q <= 1'b1;
      else if (snd_take) snd_valid_q <= 1'b0;
      if (snd_load) mwr_valid_q <= 1'b1;
      else if (snd_take) mwr_valid_q <= 1'b0;
    end
  end

  always @(posedge clk) begin
    if (snd_move) begin
      snd_row_q  <= ram_rdata;
      snd_addr_q <= ent_addr[rd_idx_q*LA_W+:LA_W];
      snd_part_q <= ent_part[rd_idx_q*PART_W+:PART_W];
      snd_chg_q  <= ent_chg_q[rd_idx_q];
    end
  end

  assign wbb_mwr_valid = mwr_valid_q;
  assign wbb_mwr_addr  = snd_addr_q;
  assign wbb_mwr_data  = snd_row_q[DATA_W-1:0];
  assign wbb_mwr_strb  = snd_row_q[DATA_W+:STRB_W];
  assign wbb_mwr_part  = snd_part_q;

  // the urgency of the offer, or of any entry behind it, as of the last cycle
  reg urgent_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) urgent_q <= 1'b0;
    else urgent_q <= ent_urg[snd_idx_q] | (|(snd_cand & ent_urg));
  end

  assign wbb_mwr_urgent = urgent_q;
  assign wbb_mwr_charged = snd_chg_q;
  assign wbb_mwr_snap = snd_snap_q;

  // poisoned write-back report
  reg perr_valid_q;
  reg [LA_W-1:0] perr_addr_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      perr_valid_q <= 1'b0;
      perr_addr_q  <= {LA_W{1'b0}};
    end else begin
      perr_valid_q <= snd_take & (|ent_poison[snd_idx_q*ECC_WORDS+:ECC_WORDS]);
      if (snd_take) perr_addr_q <= snd_addr_q;
    end
  end

  assign wbb_perr_valid = perr_valid_q;
  assign wbb_perr_addr  = perr_addr_q;

endmodule
