module fl_dat_chk #(
    parameter integer BUILD = 0
) (
    input logic clk,
    input logic rst_n,
    input logic [1:0] tag_dop_valid,
    input logic [1:0] tag_dop_fire,
    input logic msh_fill_valid,
    input logic dat_fill_ready,
    input logic [1:0] msh_fill_bank,
    input logic [63:0] msh_fill_row,
    input logic dat_rret_valid,
    input logic axs_dret_ready,
    input logic [15:0] dat_rret_rob,
    input logic [1:0] dat_rret_resp,
    input logic [511:0] dat_rret_data,
    input logic [3:0] ret_credit0,
    input logic [3:0] ret_credit1,
    input logic [3:0] ret_count0,
    input logic [3:0] ret_count1,
    input logic [3:0] vic_credit0,
    input logic [3:0] vic_credit1,
    input logic [3:0] vic_count0,
    input logic [3:0] vic_count1,
    input logic [3:0] bank_ret_valid,
    input logic [3:0] bank_vic_valid,
    input logic [3:0] bank_drd_flight,
    input logic [3:0] bank_vic_flight,
    input logic dat_err_valid,
    input logic [2:0] dat_err_code,
    input logic [2:0] dat_err_ce_cnt,
    input logic [2:0] dat_err_ue_cnt
);
  localparam int RET_DEPTH = 4;
  localparam int VIC_DEPTH = 2;

  default clocking cb @(posedge clk);
  endclocking
  default disable iff (!rst_n);

  // read return handshake
  a_rret_stable :
  assert property (dat_rret_valid && !axs_dret_ready |=> dat_rret_valid && $stable(
      dat_rret_rob
  ) && $stable(
      dat_rret_resp
  ) && $stable(
      dat_rret_data
  ));

  // fill handshake from the mshrs
  a_fill_stable :
  assert property (msh_fill_valid && !dat_fill_ready |=> msh_fill_valid && $stable(
      msh_fill_bank
  ) && $stable(
      msh_fill_row
  ));

  // a fire always comes with its operation
  for (genvar p = 0; p < 2; p++) begin : g_pipe
    a_fire_valid :
    assert property (tag_dop_fire[p] |-> tag_dop_valid[p]);
  end

  // queue bounds: credit covers reads in flight plus entries held
  a_ret_credit0 :
  assert property (ret_credit0 <= RET_DEPTH && ret_count0 <= ret_credit0);
  a_ret_credit1 :
  assert property (ret_credit1 <= RET_DEPTH && ret_count1 <= ret_credit1);
  a_vic_credit0 :
  assert property (vic_credit0 <= VIC_DEPTH && vic_count0 <= vic_credit0);
  a_vic_credit1 :
  assert property (vic_credit1 <= VIC_DEPTH && vic_count1 <= vic_credit1);

  // one return and one victim per pipe per cycle, from one read of the pipe per array cycle
  a_ret_one_pipe0 :
  assert property (!(bank_ret_valid[0] && bank_ret_valid[2]));
  a_ret_one_pipe1 :
  assert property (!(bank_ret_valid[1] && bank_ret_valid[3]));
  a_vic_one_pipe0 :
  assert property (!(bank_vic_valid[0] && bank_vic_valid[2]));
  a_vic_one_pipe1 :
  assert property (!(bank_vic_valid[1] && bank_vic_valid[3]));
  a_read_one_pipe0 :
  assert property (!(bank_drd_flight[0] && bank_drd_flight[2]) && !(bank_vic_flight[0] && bank_vic_flight[2]));
  a_read_one_pipe1 :
  assert property (!(bank_drd_flight[1] && bank_drd_flight[3]) && !(bank_vic_flight[1] && bank_vic_flight[3]));

  // every logged record stands for at least its own event and at most one per bank and cycle waited
  a_err_counts :
  assert property (dat_err_valid |-> (dat_err_ce_cnt + dat_err_ue_cnt) >= 1 &&
                   (dat_err_ce_cnt + dat_err_ue_cnt) <= 4);
  a_err_counts_idle :
  assert property (!dat_err_valid |-> dat_err_ce_cnt == 0 && dat_err_ue_cnt == 0);
  a_err_own_class :
  assert property (dat_err_valid |-> (dat_err_code == 3'd2 ? dat_err_ce_cnt : dat_err_ue_cnt) != 0);
endmodule

module fl_dat_bank_chk (
    input logic clk,
    input logic rst_n,
    input logic fill_go,
    input logic fill_valid,
    input logic fill_arrive,
    input logic [63:0] fill_arrive_row,
    input logic [63:0] fill_row,
    input logic dop_go,
    input logic drd_go,
    input logic dop_arrive,
    input logic drd_arrive,
    input logic [63:0] dop_row,
    input logic [63:0] drd_row,
    input logic dop_rd,
    input logic [63:0] op_row,
    input logic [63:0] rd_row,
    input logic op_rd,
    input logic [3:0] dop_slot_valid_q,
    input logic [3:0] drd_slot_valid_q,
    input logic dop_credit,
    input logic drd_credit,
    input logic rcw_issue,
    input logic wb_valid_q,
    input logic lock_q,
    input logic rcw_push,
    input logic [1:0] rcw_cnt_q,
    input logic s2_valid_q,
    input logic s2_rmw_q,
    input logic s2_rcw_q,
    input logic ram_we,
    input logic ram_rd,
    input logic s2_vic_q,
    input logic s2_any_ce,
    input logic s2_any_ue,
    input logic [63:0] wb_strb_q,
    input logic err_valid
);
  localparam int DOP_SLOTS = 2;
  localparam int DRD_SLOTS = 2;

  default clocking cb @(posedge clk);
  endclocking
  default disable iff (!rst_n);

  // one array operation per cycle
  a_one_op :
  assert property ($onehot0({fill_go, dop_go, drd_go, rcw_issue, wb_valid_q}));
  a_one_access :
  assert property (!(ram_we && ram_rd));

  // nothing enters a locked bank
  a_locked :
  assert property (lock_q |-> !(fill_go || dop_go || drd_go || rcw_issue));

  // read-correct-write queue never overflows
  a_rcw_bound :
  assert property (rcw_cnt_q <= 3);
  a_rcw_room :
  assert property (rcw_push && rcw_cnt_q == 3 |-> rcw_issue);

  // a locked read ends by its check stage
  a_lock_ends :
  assert property (s2_valid_q && (s2_rmw_q || s2_rcw_q) |=> !lock_q);

  // a poisoned victim is logged by the write-back buffer only
  a_vic_no_ue :
  assert property (err_valid && s2_vic_q |-> !s2_any_ue);

  // a scrub that found the row clean writes nothing
  a_scrub_clean :
  assert property (s2_valid_q && s2_rmw_q && wb_strb_q == '0 && !s2_any_ce && !s2_any_ue |=> !wb_valid_q);

  // a fire always finds a free slot, counted before the issues of its own cycle
  a_dop_slot :
  assert property (dop_arrive |-> !(&dop_slot_valid_q[DOP_SLOTS-1:0]));
  a_drd_slot :
  assert property (drd_arrive |-> !(&drd_slot_valid_q[DRD_SLOTS-1:0]));

  // every credit pulse follows exactly one issue
  a_dop_credit :
  assert property (dop_credit == $past(dop_go));
  a_drd_credit :
  assert property (drd_credit == $past(drd_go));

  c_read_passes_fill :
  cover property (drd_go && drd_slot_valid_q == 0 && fill_valid && !fill_go);
  c_read_passes_fill_and_dop :
  cover property (drd_go && drd_slot_valid_q == 0 && fill_valid && !fill_go && dop_arrive);

  // Shadow model of the arrivals in order, with their cycle, and of the fills taken into the fill
  // buffer. Pipe operations of both queues issue in arrival order and never pass an older fill,
  // and a fill never passes an older entry of its row. A fill counts as older than a pipe
  // operation of its own cycle, and a stage-5 operation as older than a read of its own cycle.
  // There are two exceptions. In the pass, a read that arrives to empty queues goes ahead of the
  // one fill of its bank, for another row, and of a stage-5 operation of its own cycle, which must
  // be of another row as well. A fill is never passed in two cycles in a row. A read that issues
  // in its arrival cycle, with no stage-5 operation queued or arriving, may also go ahead of a fill
  // of another row taken in that cycle behind the head of the fill buffer, which is no pass.
  int cycle;
  bit late_ok;
  bit pass_ok;
  bit passes;
  bit passed_last;
  int dop_cycle[$];
  logic [63:0] dop_rows[$];
  logic dop_vic[$];
  int drd_cycle[$];
  logic [63:0] drd_rows[$];
  int fill_cycle[$];
  logic [63:0] fill_rows[$];
  int dop_issue_cycle;
  int drd_issue_cycle;
  int fill_issue_cycle;

  always @(posedge clk) begin
    if (!rst_n) begin
      cycle = 0;
      passed_last = 0;
      dop_cycle.delete();
      dop_rows.delete();
      dop_vic.delete();
      drd_cycle.delete();
      drd_rows.delete();
      fill_cycle.delete();
      fill_rows.delete();
    end else begin
      cycle++;
      passes = 0;
      if (fill_arrive) begin
        fill_cycle.push_back(cycle);
        fill_rows.push_back(fill_arrive_row);
      end
      if (dop_arrive) begin
        dop_cycle.push_back(cycle);
        dop_rows.push_back(dop_row);
        dop_vic.push_back(dop_rd);
      end
      if (drd_arrive) begin
        drd_cycle.push_back(cycle);
        drd_rows.push_back(drd_row);
      end

      if (fill_go) begin
        a_fill_known : assert (fill_cycle.size() != 0);
        a_fill_order : assert (fill_rows[0] == fill_row);
        fill_issue_cycle = fill_cycle.pop_front();
        void'(fill_rows.pop_front());
        foreach (dop_rows[i]) begin
          a_victim_before_fill :
          assert (!(dop_vic[i] && dop_rows[i] == fill_row && dop_cycle[i] < fill_issue_cycle));
          a_dop_before_fill :
          assert (!(dop_rows[i] == fill_row && dop_cycle[i] < fill_issue_cycle));
        end
        foreach (drd_rows[i]) begin
          a_drd_before_fill :
          assert (!(drd_rows[i] == fill_row && drd_cycle[i] < fill_issue_cycle));
        end
      end

      if (dop_go) begin
        a_dop_known : assert (dop_rows.size() != 0);
        a_dop_order : assert (dop_rows[0] == op_row && dop_vic[0] == op_rd);
        dop_issue_cycle = dop_cycle[0];
        foreach (fill_cycle[i]) begin
          a_fill_before_dop : assert (fill_cycle[i] > dop_issue_cycle);
        end
        foreach (drd_rows[i]) begin
          a_read_before_dop : assert (drd_cycle[i] >= dop_issue_cycle);
        end
        void'(dop_cycle.pop_front());
        void'(dop_rows.pop_front());
        void'(dop_vic.pop_front());
      end

      if (drd_go) begin
        a_drd_known : assert (drd_rows.size() != 0);
        a_drd_order : assert (drd_rows[0] == rd_row);
        drd_issue_cycle = drd_cycle[0];
        pass_ok = !passed_last && drd_issue_cycle == cycle && drd_rows.size() == 1 && fill_cycle.size() == 1 &&
            fill_valid && fill_row != rd_row &&
            (dop_rows.size() == 0 || (dop_rows.size() == 1 && dop_cycle[0] == cycle && dop_rows[0] != rd_row));
        late_ok = drd_issue_cycle == cycle && drd_rows.size() == 1 && !fill_valid && dop_rows.size() == 0;
        foreach (fill_cycle[i]) begin
          if (fill_cycle[i] <= drd_issue_cycle && (fill_cycle[i] != cycle || fill_rows[i] == rd_row))
            late_ok = 0;
        end
        foreach (fill_cycle[i]) begin
          a_fill_before_drd : assert (fill_cycle[i] > drd_issue_cycle || pass_ok || late_ok);
          if (fill_cycle[i] <= drd_issue_cycle && !late_ok) passes = 1;
        end
        foreach (dop_rows[i]) begin
          a_dop_before_read : assert (dop_cycle[i] > drd_issue_cycle || (pass_ok && passes));
        end
        void'(drd_cycle.pop_front());
        void'(drd_rows.pop_front());
      end
      passed_last = passes;
    end
  end
endmodule

bind fl_dat fl_dat_chk #(
    .BUILD(BUILD)
) u_fl_dat_chk (
    .clk(clk),
    .rst_n(rst_n),
    .tag_dop_valid(tag_dop_valid),
    .tag_dop_fire(tag_dop_fire),
    .msh_fill_valid(msh_fill_valid),
    .dat_fill_ready(dat_fill_ready),
    .msh_fill_bank(msh_fill_bank),
    .msh_fill_row(64'(msh_fill_row)),
    .dat_rret_valid(dat_rret_valid),
    .axs_dret_ready(axs_dret_ready),
    .dat_rret_rob(16'(dat_rret_rob)),
    .dat_rret_resp(dat_rret_resp),
    .dat_rret_data(dat_rret_data),
    .ret_credit0(4'(ret_credit_q[0])),
    .ret_credit1(4'(ret_credit_q[1])),
    .ret_count0(4'(ret_count[2:0])),
    .ret_count1(4'(ret_count[5:3])),
    .vic_credit0(4'(vic_credit_q[0])),
    .vic_credit1(4'(vic_credit_q[1])),
    .vic_count0(4'(vic_count[1:0])),
    .vic_count1(4'(vic_count[3:2])),
    .bank_ret_valid(bank_ret_valid),
    .bank_vic_valid(bank_vic_valid),
    .bank_drd_flight(bank_drd_flight),
    .bank_vic_flight(bank_vic_flight),
    .dat_err_valid(dat_err_valid),
    .dat_err_code(dat_err_code),
    .dat_err_ce_cnt(dat_err_ce_cnt),
    .dat_err_ue_cnt(dat_err_ue_cnt)
);

bind fl_dat_bank fl_dat_bank_chk u_fl_dat_bank_chk (
    .clk(clk),
    .rst_n(rst_n),
    .fill_go(fill_go),
    .fill_valid(fill_valid),
    .fill_arrive(fill_arrive),
    .fill_arrive_row(64'(fill_arrive_row)),
    .fill_row(64'(fill_row)),
    .dop_go(dop_go),
    .drd_go(drd_go),
    .dop_arrive(dop_arrive),
    .drd_arrive(drd_arrive),
    .dop_row(64'(dop_row)),
    .drd_row(64'(drd_row)),
    .dop_rd(dop_rd),
    .op_row(64'(op_row)),
    .rd_row(64'(rd_row)),
    .op_rd(op_rd),
    .dop_slot_valid_q(4'(dop_slot_valid_q)),
    .drd_slot_valid_q(4'(drd_slot_valid_q)),
    .dop_credit(dop_credit),
    .drd_credit(drd_credit),
    .rcw_issue(rcw_issue),
    .wb_valid_q(wb_valid_q),
    .lock_q(lock_q),
    .rcw_push(rcw_push),
    .rcw_cnt_q(rcw_cnt_q),
    .s2_valid_q(s2_valid_q),
    .s2_rmw_q(s2_rmw_q),
    .s2_rcw_q(s2_rcw_q),
    .ram_we(ram_we),
    .ram_rd(ram_rd),
    .s2_vic_q(s2_vic_q),
    .s2_any_ce(s2_any_ce),
    .s2_any_ue(s2_any_ue),
    .wb_strb_q(wb_strb_q),
    .err_valid(s2_err)
);
