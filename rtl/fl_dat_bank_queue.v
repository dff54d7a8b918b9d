module fl_dat_bank_queue (
    clk,
    rst_n,
    bank_open,
    ret_room,
    vic_room,
    turn,
    peer_drd_want,
    peer_vic_want,
    fill_valid,
    fill_arrive,
    fill_arrive_row,
    fill_row,
    fill_ready,
    fill_go,
    dop_arrive,
    dop_row,
    dop_rd,
    dop_wbb,
    dop_wr,
    dop_data,
    dop_strb,
    dop_addr,
    dop_go,
    drd_arrive,
    drd_row,
    drd_rob,
    drd_addr,
    drd_go,
    dop_valid,
    op_row,
    op_rd,
    op_wr,
    op_wbb,
    op_data,
    op_strb,
    op_addr,
    rd_row,
    rd_rob,
    rd_addr,
    dop_slot_valid_q,
    drd_slot_valid_q,
    drd_pend,
    vic_pend,
    dop_credit,
    drd_credit
);
  parameter integer BUILD = 0;

  `include "fl_params.vh"
  `include "fl_defs.vh"

  localparam integer DOP_PTR_W = (DOP_SLOTS > 1) ? $clog2(DOP_SLOTS) : 1;
  localparam integer DRD_PTR_W = (DRD_SLOTS > 1) ? $clog2(DRD_SLOTS) : 1;
  localparam integer DOP_LAST_INDEX = DOP_SLOTS - 1;
  localparam integer DRD_LAST_INDEX = DRD_SLOTS - 1;
  localparam [DOP_PTR_W-1:0] DOP_LAST = DOP_LAST_INDEX[DOP_PTR_W-1:0];
  localparam [DRD_PTR_W-1:0] DRD_LAST = DRD_LAST_INDEX[DRD_PTR_W-1:0];
  localparam integer FILLS_W = 2;

  input wire clk;
  input wire rst_n;

  // bank state and the pipe's queue room, shared with the other bank of the pipe
  input wire bank_open;
  input wire ret_room;
  input wire vic_room;
  input wire turn;
  input wire peer_drd_want;
  input wire peer_vic_want;

  // fill at the head of the fill buffer, and fills taken into the buffer for this bank
  input wire fill_valid;
  input wire fill_arrive;
  input wire [DROW_W-1:0] fill_arrive_row;
  input wire [DROW_W-1:0] fill_row;
  output wire fill_ready;
  output wire fill_go;

  // stage-5 operations
  input wire dop_arrive;
  input wire [DROW_W-1:0] dop_row;
  input wire dop_rd;
  input wire [WBB_W-1:0] dop_wbb;
  input wire dop_wr;
  input wire [DATA_W-1:0] dop_data;
  input wire [STRB_W-1:0] dop_strb;
  input wire [LA_W-1:0] dop_addr;
  output wire dop_go;

  // stage-4 read hits
  input wire drd_arrive;
  input wire [DROW_W-1:0] drd_row;
  input wire [ROB_W-1:0] drd_rob;
  input wire [LA_W-1:0] drd_addr;
  output wire drd_go;

  // candidates: the queue head, or the arriving operation when the queue is empty
  output wire dop_valid;
  output wire [DROW_W-1:0] op_row;
  output wire op_rd;
  output wire op_wr;
  output wire [WBB_W-1:0] op_wbb;
  output wire [DATA_W-1:0] op_data;
  output wire [STRB_W-1:0] op_strb;
  output wire [LA_W-1:0] op_addr;
  output wire [DROW_W-1:0] rd_row;
  output wire [ROB_W-1:0] rd_rob;
  output wire [LA_W-1:0] rd_addr;

  // queue state, pending flags for the other bank and slot credits
  output reg [DOP_SLOTS-1:0] dop_slot_valid_q;
  output reg [DRD_SLOTS-1:0] drd_slot_valid_q;
  output wire drd_pend;
  output wire vic_pend;
  output wire dop_credit;
  output wire drd_credit;

  integer i;

  // operation queue
  reg [DROW_W-1:0] dop_slot_row_q[0:DOP_SLOTS-1];
  reg [DOP_SLOTS-1:0] dop_slot_rd_q;
  reg [DOP_SLOTS-1:0] dop_slot_wr_q;
  reg [WBB_W-1:0] dop_slot_wbb_q[0:DOP_SLOTS-1];
  reg [DATA_W-1:0] dop_slot_data_q[0:DOP_SLOTS-1];
  reg [STRB_W-1:0] dop_slot_strb_q[0:DOP_SLOTS-1];
  reg [LA_W-1:0] dop_slot_addr_q[0:DOP_SLOTS-1];
  reg [FILLS_W-1:0] dop_slot_fills_q[0:DOP_SLOTS-1];
  reg [DRD_SLOTS-1:0] dop_slot_wait_q[0:DOP_SLOTS-1];
  reg [DOP_PTR_W-1:0] dop_head_q;
  reg [DOP_PTR_W-1:0] dop_tail_q;

  // read queue
  reg [DROW_W-1:0] drd_slot_row_q[0:DRD_SLOTS-1];
  reg [ROB_W-1:0] drd_slot_rob_q[0:DRD_SLOTS-1];
  reg [LA_W-1:0] drd_slot_addr_q[0:DRD_SLOTS-1];
  reg [FILLS_W-1:0] drd_slot_fills_q[0:DRD_SLOTS-1];
  reg [DOP_SLOTS-1:0] drd_slot_wait_q[0:DRD_SLOTS-1];
  reg [DRD_PTR_W-1:0] drd_head_q;
  reg [DRD_PTR_W-1:0] drd_tail_q;

  reg [FILLS_W-1:0] fill_count_q;
  reg dop_credit_q;
  reg vic_pend_q;
  reg drd_pend_q;
  reg drd_credit_q;

  // candidates
  wire drd_valid;
  wire dop_clear;
  wire drd_clear;
  wire dop_queued = |dop_slot_valid_q;
  wire drd_queued = |drd_slot_valid_q;
  wire [DROW_W-1:0] dop_head_row = dop_slot_row_q[dop_head_q];
  wire [DROW_W-1:0] drd_head_row = drd_slot_row_q[drd_head_q];

  assign dop_valid = dop_queued | dop_arrive;
  assign drd_valid = drd_queued | drd_arrive;
  assign op_row = dop_queued ? dop_head_row : dop_row;
  assign op_rd = dop_queued ? dop_slot_rd_q[dop_head_q] : dop_rd;
  assign op_wr = dop_queued ? dop_slot_wr_q[dop_head_q] : dop_wr;
  assign op_wbb = dop_queued ? dop_slot_wbb_q[dop_head_q] : dop_wbb;
  assign op_data = dop_queued ? dop_slot_data_q[dop_head_q] : dop_data;
  assign op_strb = dop_queued ? dop_slot_strb_q[dop_head_q] : dop_strb;
  assign op_addr = dop_queued ? dop_slot_addr_q[dop_head_q] : dop_addr;
  assign rd_row = drd_queued ? drd_head_row : drd_row;
  assign rd_rob = drd_queued ? drd_slot_rob_q[drd_head_q] : drd_rob;
  assign rd_addr = drd_queued ? drd_slot_addr_q[drd_head_q] : drd_addr;

  reg fill_block;

  // ordering within the bank
  // Stage-5 operations and stage-4 reads issue in the order in which they arrived, and each waits
  // for the fills taken into the fill buffer before it. A fill waits only for the older entries of
  // its own row, which keeps a victim read ahead of the fill of its way. A fill counts as older
  // than a pipe operation of its cycle, and a stage-5 operation as older than a read of its cycle,
  // except for the two cases below in which a read hit goes ahead of a fill of another row.
  always @(*) begin
    fill_block = 1'b0;
    for (i = 0; i < DRD_SLOTS; i = i + 1) begin
      if (drd_slot_valid_q[i] && (drd_slot_fills_q[i] == {FILLS_W{1'b0}}) &&
          (drd_slot_row_q[i] == fill_row))
        fill_block = 1'b1;
    end
    for (i = 0; i < DOP_SLOTS; i = i + 1) begin
      if (dop_slot_valid_q[i] && (dop_slot_fills_q[i] == {FILLS_W{1'b0}}) &&
          (dop_slot_row_q[i] == fill_row))
        fill_block = 1'b1;
    end
  end

  wire fills_clear = (fill_count_q == {FILLS_W{1'b0}}) & ~fill_arrive;

  // A fill taken behind the head of the fill buffer cannot issue in the cycle it is taken, so a
  // read hit of another row that arrives in that cycle goes first without delaying the fill.
  wire drd_fills_clear = (fill_count_q == {FILLS_W{1'b0}}) &
      ~(fill_arrive & (fill_valid | (fill_arrive_row == drd_row)));

  // A read hit that finds both queues empty goes ahead of the one waiting fill of its bank when
  // the fill is for another row, because that fill cannot change what the read returns. The fill
  // then goes next, so a stream of reads never holds it for more than one cycle.
  // The stage-5 fire comes too late for the fill's ready, so the pass is decided without it and
  // the read also goes ahead of a stage-5 operation fired in the same cycle. The tag pipe sends
  // that operation for another set, and one for the read's own row holds the read as well, which
  // leaves that cycle of the bank unused.
  reg fill_passed_q;
  wire fill_one = fill_arrive ? (fill_count_q == {FILLS_W{1'b0}}) :
      (fill_count_q == {{(FILLS_W - 1) {1'b0}}, 1'b1});
  wire drd_pass = drd_arrive & ~drd_queued & ~dop_queued & fill_one & fill_valid &
      (fill_row != drd_row) & ~fill_passed_q;
  wire dop_on_read_row = dop_arrive & (dop_row == drd_row);
  assign dop_clear = dop_queued ?
      (dop_slot_fills_q[dop_head_q] == {FILLS_W{1'b0}}) & ~|dop_slot_wait_q[dop_head_q] :
      fills_clear & ~drd_queued;
  assign drd_clear = drd_queued ?
      (drd_slot_fills_q[drd_head_q] == {FILLS_W{1'b0}}) & ~|drd_slot_wait_q[drd_head_q] :
      (drd_pass & ~dop_on_read_row) | (drd_fills_clear & ~dop_queued & ~dop_arrive);

  // issue: fill, then the older pipe operation
  // A victim read and a read hit also need room in the pipe's victim or return queue, and take
  // turns with the other bank of the pipe, because each queue takes one entry per cycle.
  wire vic_slot = vic_room & (turn | ~peer_vic_want);
  wire ret_slot = ret_room & (turn | ~peer_drd_want);

  wire drd_passes = drd_pass & bank_open & ret_slot;

  assign fill_ready = bank_open & ~fill_block & ~drd_passes;
  assign fill_go = fill_valid & fill_ready;
  assign dop_go = dop_valid & dop_clear & bank_open & ~fill_go & (~op_rd | vic_slot);
  assign drd_go = drd_valid & drd_clear & bank_open & ~fill_go & ~dop_go & ret_slot;

  assign drd_pend   = drd_pend_q;
  assign vic_pend   = vic_pend_q;
  assign dop_credit = dop_credit_q;
  assign drd_credit = drd_credit_q;

  // push and pop
  wire dop_pop = dop_go & dop_queued;
  wire dop_push = dop_arrive & (dop_queued | ~dop_go);
  wire drd_pop = drd_go & drd_queued;
  wire drd_push = drd_arrive & (drd_queued | ~drd_go);
  wire [FILLS_W-1:0] fill_count_next = fill_count_q + {{(FILLS_W - 1) {1'b0}}, fill_arrive} -
      {{(FILLS_W - 1) {1'b0}}, fill_go};
  wire [DOP_PTR_W-1:0] dop_head_next = (dop_head_q == DOP_LAST) ? {DOP_PTR_W{1'b0}} : dop_head_q + 1'b1;
  wire [DOP_PTR_W-1:0] dop_tail_next = (dop_tail_q == DOP_LAST) ? {DOP_PTR_W{1'b0}} : dop_tail_q + 1'b1;
  wire [DRD_PTR_W-1:0] drd_head_next = (drd_head_q == DRD_LAST) ? {DRD_PTR_W{1'b0}} : drd_head_q + 1'b1;
  wire [DRD_PTR_W-1:0] drd_tail_next = (drd_tail_q == DRD_LAST) ? {DRD_PTR_W{1'b0}} : drd_tail_q + 1'b1;

  reg [DOP_SLOTS-1:0] dop_leave;
  reg [DRD_SLOTS-1:0] drd_leave;
  reg [DOP_SLOTS-1:0] drd_new_wait;
  reg [DRD_SLOTS-1:0] dop_new_wait;

  always @(*) begin
    for (i = 0; i < DOP_SLOTS; i = i + 1) begin
      dop_leave[i] = dop_pop & (dop_head_q == i[DOP_PTR_W-1:0]);
    end
    for (i = 0; i < DRD_SLOTS; i = i + 1) begin
      drd_leave[i] = drd_pop & (drd_head_q == i[DRD_PTR_W-1:0]);
    end
    dop_new_wait = drd_slot_valid_q & ~drd_leave;
    drd_new_wait = dop_slot_valid_q & ~dop_leave;
    for (i = 0; i < DOP_SLOTS; i = i + 1) begin
      if (dop_push && (dop_tail_q == i[DOP_PTR_W-1:0])) drd_new_wait[i] = 1'b1;
    end
  end

  // what the other bank of the pipe sees of this one, kept in flops
  wire [DOP_PTR_W-1:0] dop_head_after = dop_pop ? dop_head_next : dop_head_q;
  wire dop_head_stays = dop_slot_valid_q[dop_head_after] & ~dop_leave[dop_head_after];
  wire vic_pend_next = dop_head_stays ? dop_slot_rd_q[dop_head_after] :
      dop_push & dop_rd & (dop_tail_q == dop_head_after);
  wire drd_pend_next = |(drd_slot_valid_q & ~drd_leave) | drd_push;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      vic_pend_q <= 1'b0;
      drd_pend_q <= 1'b0;
      dop_slot_valid_q <= {DOP_SLOTS{1'b0}};
      drd_slot_valid_q <= {DRD_SLOTS{1'b0}};
      dop_head_q <= {DOP_PTR_W{1'b0}};
      dop_tail_q <= {DOP_PTR_W{1'b0}};
      drd_head_q <= {DRD_PTR_W{1'b0}};
      drd_tail_q <= {DRD_PTR_W{1'b0}};
      fill_count_q <= {FILLS_W{1'b0}};
      fill_passed_q <= 1'b0;
      dop_credit_q <= 1'b0;
      drd_credit_q <= 1'b0;
      for (i = 0; i < DOP_SLOTS; i = i + 1) begin
        dop_slot_fills_q[i] <= {FILLS_W{1'b0}};
        dop_slot_wait_q[i]  <= {DRD_SLOTS{1'b0}};
      end
      for (i = 0; i < DRD_SLOTS; i = i + 1) begin
        drd_slot_fills_q[i] <= {FILLS_W{1'b0}};
        drd_slot_wait_q[i]  <= {DOP_SLOTS{1'b0}};
      end
    end else begin
      fill_count_q <= fill_count_next;
      fill_passed_q <= drd_passes;
      vic_pend_q   <= vic_pend_next;
      drd_pend_q   <= drd_pend_next;
      dop_credit_q <= dop_go;
      drd_credit_q <= drd_go;
      if (dop_pop) dop_head_q <= dop_head_next;
      if (dop_push) dop_tail_q <= dop_tail_next;
      if (drd_pop) drd_head_q <= drd_head_next;
      if (drd_push) drd_tail_q <= drd_tail_next;

      for (i = 0; i < DOP_SLOTS; i = i + 1) begin
        if (dop_push && (dop_tail_q == i[DOP_PTR_W-1:0])) begin
          dop_slot_valid_q[i] <= 1'b1;
          dop_slot_fills_q[i] <= fill_count_next;
          dop_slot_wait_q[i]  <= dop_new_wait;
        end else begin
          if (dop_leave[i]) dop_slot_valid_q[i] <= 1'b0;
          if (fill_go && (dop_slot_fills_q[i] != {FILLS_W{1'b0}}))
            dop_slot_fills_q[i] <= dop_slot_fills_q[i] - 1'b1;
          dop_slot_wait_q[i] <= dop_slot_wait_q[i] & ~drd_leave;
        end
      end

      for (i = 0; i < DRD_SLOTS; i = i + 1) begin
        if (drd_push && (drd_tail_q == i[DRD_PTR_W-1:0])) begin
          drd_slot_valid_q[i] <= 1'b1;
          drd_slot_fills_q[i] <= fill_count_next;
          drd_slot_wait_q[i]  <= drd_new_wait;
        end else begin
          if (drd_leave[i]) drd_slot_valid_q[i] <= 1'b0;
          if (fill_go && (drd_slot_fills_q[i] != {FILLS_W{1'b0}}))
            drd_slot_fills_q[i] <= drd_slot_fills_q[i] - 1'b1;
          drd_slot_wait_q[i] <= drd_slot_wait_q[i] & ~dop_leave;
        end
      end
    end
  end

  always @(posedge clk) begin
    for (i = 0; i < DOP_SLOTS; i = i + 1) begin
      if (dop_push && (dop_tail_q == i[DOP_PTR_W-1:0])) begin
        dop_slot_row_q[i]  <= dop_row;
        dop_slot_rd_q[i]   <= dop_rd;
        dop_slot_wr_q[i]   <= dop_wr;
        dop_slot_wbb_q[i]  <= dop_wbb;
        dop_slot_data_q[i] <= dop_data;
        dop_slot_strb_q[i] <= dop_strb;
        dop_slot_addr_q[i] <= dop_addr;
      end
    end
    for (i = 0; i < DRD_SLOTS; i = i + 1) begin
      if (drd_push && (drd_tail_q == i[DRD_PTR_W-1:0])) begin
        drd_slot_row_q[i]  <= drd_row;
        drd_slot_rob_q[i]  <= drd_rob;
        drd_slot_addr_q[i] <= drd_addr;
      end
    end
  end

endmodule
