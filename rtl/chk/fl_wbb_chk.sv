module fl_wbb_chk #(
    parameter integer BUILD = 0
) (
    clk,
    rst_n,
    tag_bcmd_valid,
    tag_bcmd_op,
    tag_bcmd_idx,
    tag_bcmd_addr,
    tag_bcmd_mnt,
    tag_bcmd_fire,
    wbb_bcmd_nak,
    wbb_wb_inc,
    mnt_snap,
    mnt_hold,
    wbb_snap_busy,
    dat_vic_valid,
    dat_vic_wbb,
    wbb_mwr_valid,
    mem_mwr_ready,
    wbb_mwr_addr,
    wbb_mwr_data,
    wbb_mwr_strb,
    wbb_mwr_part,
    wbb_count,
    ent_occ_q,
    ent_live_q,
    ent_dat_q,
    ent_urg_q,
    ent_hold_q,
    ent_chg_q,
    ent_snap_q,
    ent_addr_q
);
  `include "fl_params.vh"
  `include "fl_defs.vh"

  input logic clk;
  input logic rst_n;
  input logic [PIPES-1:0] tag_bcmd_valid;
  input logic [PIPES*BCMD_W-1:0] tag_bcmd_op;
  input logic [PIPES*WBB_W-1:0] tag_bcmd_idx;
  input logic [PIPES*LA_W-1:0] tag_bcmd_addr;
  input logic [PIPES-1:0] tag_bcmd_mnt;
  input logic [PIPES-1:0] tag_bcmd_fire;
  input logic [PIPES*NAK_W-1:0] wbb_bcmd_nak;
  input logic [PIPES-1:0] wbb_wb_inc;
  input logic mnt_snap;
  input logic mnt_hold;
  input logic wbb_snap_busy;
  input logic dat_vic_valid;
  input logic [WBB_W-1:0] dat_vic_wbb;
  input logic wbb_mwr_valid;
  input logic mem_mwr_ready;
  input logic [LA_W-1:0] wbb_mwr_addr;
  input logic [DATA_W-1:0] wbb_mwr_data;
  input logic [STRB_W-1:0] wbb_mwr_strb;
  input logic [PART_W-1:0] wbb_mwr_part;
  input logic [WBB_CNT_W-1:0] wbb_count;
  input logic [WBBS-1:0] ent_occ_q;
  input logic [WBBS-1:0] ent_live_q;
  input logic [WBBS-1:0] ent_dat_q;
  input logic [WBBS-1:0] ent_urg_q;
  input logic [WBBS-1:0] ent_hold_q;
  input logic [WBBS-1:0] ent_chg_q;
  input logic [WBBS-1:0] ent_snap_q;
  input logic [LA_W-1:0] ent_addr_q[WBBS];

  default clocking cb @(posedge clk);
  endclocking
  default disable iff (!rst_n);

  function automatic logic line_live(input logic [WBBS-1:0] live, input logic [LA_W-1:0] addr[WBBS],
                                     input logic [LA_W-1:0] line);
    line_live = 1'b0;
    for (int i = 0; i < WBBS; i++) begin
      if (live[i] && addr[i] == line) line_live = 1'b1;
    end
  endfunction

  // one unsent copy of a line
  always_ff @(posedge clk) begin
    if (rst_n) begin
      for (int i = 0; i < WBBS; i++) begin
        for (int j = i + 1; j < WBBS; j++) begin
          a_one_per_line :
          assert (!(ent_live_q[i] && ent_live_q[j] && ent_addr_q[i] == ent_addr_q[j]))
          else $error("entries %0d and %0d hold line %h", i, j, ent_addr_q[i]);
        end
      end
    end
  end

  for (genvar p = 0; p < PIPES; p++) begin : g_pipe
    wire push = tag_bcmd_valid[p] && (tag_bcmd_op[p*BCMD_W+:BCMD_W] == BCMD_PUSH_VICTIM ||
        tag_bcmd_op[p*BCMD_W+:BCMD_W] == BCMD_PUSH_PARTIAL);
    a_push_new_line :
    assert property (push && tag_bcmd_fire[p] |-> !line_live(
        ent_live_q, ent_addr_q, tag_bcmd_addr[p*LA_W+:LA_W]
    ));
    a_fire_clean :
    assert property (tag_bcmd_valid[p] && tag_bcmd_fire[p] |-> wbb_bcmd_nak[p*NAK_W+:NAK_W] == NAK_NONE);
    a_fire_valid :
    assert property (tag_bcmd_fire[p] |-> tag_bcmd_valid[p]);

    // maintenance holds, and charges no partition
    wire cancel = tag_bcmd_valid[p] && (tag_bcmd_op[p*BCMD_W+:BCMD_W] == BCMD_TAKE ||
        tag_bcmd_op[p*BCMD_W+:BCMD_W] == BCMD_DROP);
    a_held_kept :
    assert property (cancel && tag_bcmd_fire[p] |-> !mnt_hold && !ent_hold_q[tag_bcmd_idx[p*WBB_W+:WBB_W]] &&
        ent_chg_q[tag_bcmd_idx[p*WBB_W+:WBB_W]]);
    a_mnt_no_quota :
    assert property (push && tag_bcmd_mnt[p] |-> wbb_bcmd_nak[p*NAK_W+:NAK_W] != NAK_PART);
    a_mnt_no_charge :
    assert property (!tag_bcmd_mnt[p] && push && tag_bcmd_fire[p] |=> wbb_wb_inc[p]);
    a_charge_registered :
    assert property (wbb_wb_inc[p] |-> $past(!tag_bcmd_mnt[p] && push && tag_bcmd_fire[p]));
  end
  a_held_urgent :
  assert property ((ent_live_q & ent_hold_q & ~ent_urg_q) == '0);

  // the snapshot only shrinks between snapshots
  a_snap_shrinks :
  assert property (!mnt_snap |=> $countones(
      ent_live_q & ent_snap_q
  ) <= $past(
      $countones(ent_live_q & ent_snap_q)
  ));
  a_snap_busy :
  assert property (wbb_snap_busy == ((ent_live_q & ent_snap_q) != '0));
  a_two_push_lines :
  assert property (&tag_bcmd_fire && &tag_bcmd_valid |-> tag_bcmd_addr[0+:LA_W] != tag_bcmd_addr[LA_W+:LA_W]);

  // counts and entry states
  a_count :
  assert property (wbb_count == $countones(ent_occ_q) && wbb_count <= WBBS);
  a_live_occupied :
  assert property ((ent_live_q & ~ent_occ_q) == '0);
  a_victim_slot :
  assert property (dat_vic_valid |-> ent_occ_q[dat_vic_wbb] && !ent_dat_q[dat_vic_wbb]);

  // memory write offer holds until taken
  a_mwr_stable :
  assert property (wbb_mwr_valid && !mem_mwr_ready |=> wbb_mwr_valid && $stable(
      wbb_mwr_addr
  ) && $stable(
      wbb_mwr_data
  ) && $stable(
      wbb_mwr_strb
  ) && $stable(
      wbb_mwr_part
  ));

endmodule

bind fl_wbb fl_wbb_chk #(
    .BUILD(BUILD)
) u_fl_wbb_chk (
    .clk(clk),
    .rst_n(rst_n),
    .tag_bcmd_valid(tag_bcmd_valid),
    .tag_bcmd_op(tag_bcmd_op),
    .tag_bcmd_idx(tag_bcmd_idx),
    .tag_bcmd_addr(tag_bcmd_addr),
    .tag_bcmd_mnt(tag_bcmd_mnt),
    .tag_bcmd_fire(tag_bcmd_fire),
    .wbb_bcmd_nak(wbb_bcmd_nak),
    .wbb_wb_inc(wbb_wb_inc),
    .mnt_snap(mnt_snap),
    .mnt_hold(mnt_hold),
    .wbb_snap_busy(wbb_snap_busy),
    .dat_vic_valid(dat_vic_valid),
    .dat_vic_wbb(dat_vic_wbb),
    .wbb_mwr_valid(wbb_mwr_valid),
    .mem_mwr_ready(mem_mwr_ready),
    .wbb_mwr_addr(wbb_mwr_addr),
    .wbb_mwr_data(wbb_mwr_data),
    .wbb_mwr_strb(wbb_mwr_strb),
    .wbb_mwr_part(wbb_mwr_part),
    .wbb_count(wbb_count),
    .ent_occ_q(ent_occ_q),
    .ent_live_q(ent_live_q),
    .ent_dat_q(ent_dat_q),
    .ent_urg_q(ent_urg_q),
    .ent_hold_q(ent_hold_q),
    .ent_chg_q(ent_chg_q),
    .ent_snap_q(ent_snap_q),
    .ent_addr_q(ent_addr_q)
);
