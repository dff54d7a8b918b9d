module fl_axi_chk #(
    parameter string  NAME     = "axi",
    parameter integer INDEX    = 0,
    parameter integer ID_W     = 12,
    parameter integer ADDR_W   = 48,
    parameter integer USER_W   = 4,
    // 1 when the design is the slave on this port, 0 when it is the master
    parameter bit     DUT_SLAVE = 1'b1
) (
    input logic              clk,
    input logic              rst_n,
    input logic              awvalid,
    input logic              awready,
    input logic [  ID_W-1:0] awid,
    input logic [ADDR_W-1:0] awaddr,
    input logic [       7:0] awlen,
    input logic [       2:0] awsize,
    input logic [       1:0] awburst,
    input logic              awlock,
    input logic [USER_W-1:0] awuser,
    input logic              wvalid,
    input logic              wready,
    input logic [     511:0] wdata,
    input logic [      63:0] wstrb,
    input logic              wlast,
    input logic              bvalid,
    input logic              bready,
    input logic [  ID_W-1:0] bid,
    input logic [       1:0] bresp,
    input logic              arvalid,
    input logic              arready,
    input logic [  ID_W-1:0] arid,
    input logic [ADDR_W-1:0] araddr,
    input logic [       7:0] arlen,
    input logic [       2:0] arsize,
    input logic [       1:0] arburst,
    input logic              arlock,
    input logic [USER_W-1:0] aruser,
    input logic              rvalid,
    input logic              rready,
    input logic [  ID_W-1:0] rid,
    input logic [     511:0] rdata,
    input logic [       1:0] rresp,
    input logic              rlast
);
  import fl_chk_pkg::fail;

  // known handshake signals
  a_valid_known :
  assert property (@(posedge clk) disable iff (!rst_n) !$isunknown({awvalid, wvalid, bvalid, arvalid, rvalid}))
  else fail($sformatf("%s %0d: X on a VALID", NAME, INDEX));

  a_ready_known :
  assert property (@(posedge clk) disable iff (!rst_n) !$isunknown({awready, wready, bready, arready, rready}))
  else fail($sformatf("%s %0d: X on a READY", NAME, INDEX));

  // payload known while valid
  a_aw_known :
  assert property (@(posedge clk) disable iff (!rst_n)
                   awvalid |-> !$isunknown({awid, awaddr, awlen, awsize, awburst, awlock, awuser}))
  else fail($sformatf("%s %0d: X in AW payload", NAME, INDEX));

  a_w_known :
  assert property (@(posedge clk) disable iff (!rst_n) wvalid |-> !$isunknown({wstrb, wlast}))
  else fail($sformatf("%s %0d: X in W strobes or WLAST", NAME, INDEX));

  a_b_known :
  assert property (@(posedge clk) disable iff (!rst_n) bvalid |-> !$isunknown({bid, bresp}))
  else fail($sformatf("%s %0d: X in B payload", NAME, INDEX));

  a_ar_known :
  assert property (@(posedge clk) disable iff (!rst_n)
                   arvalid |-> !$isunknown({arid, araddr, arlen, arsize, arburst, arlock, aruser}))
  else fail($sformatf("%s %0d: X in AR payload", NAME, INDEX));

  a_r_known :
  assert property (@(posedge clk) disable iff (!rst_n) rvalid |-> !$isunknown({rid, rresp, rlast}))
  else fail($sformatf("%s %0d: X in R id, resp or last", NAME, INDEX));

  a_rdata_known :
  assert property (@(posedge clk) disable iff (!rst_n) rvalid && rresp == 2'b00 |-> !$isunknown(rdata))
  else fail($sformatf("%s %0d: X in RDATA of an OKAY beat", NAME, INDEX));

  // valid held and payload stable until ready
  a_aw_stable :
  assert property (@(posedge clk) disable iff (!rst_n)
                   awvalid && !awready |=> awvalid && $stable({awid, awaddr, awlen, awsize, awburst, awlock, awuser}))
  else fail($sformatf("%s %0d: AW dropped or changed before AWREADY", NAME, INDEX));

  a_w_stable :
  assert property (@(posedge clk) disable iff (!rst_n)
                   wvalid && !wready |=> wvalid && $stable({wdata, wstrb, wlast}))
  else fail($sformatf("%s %0d: W dropped or changed before WREADY", NAME, INDEX));

  a_b_stable :
  assert property (@(posedge clk) disable iff (!rst_n) bvalid && !bready |=> bvalid && $stable({bid, bresp}))
  else fail($sformatf("%s %0d: B dropped or changed before BREADY", NAME, INDEX));

  a_ar_stable :
  assert property (@(posedge clk) disable iff (!rst_n)
                   arvalid && !arready |=> arvalid && $stable({arid, araddr, arlen, arsize, arburst, arlock, aruser}))
  else fail($sformatf("%s %0d: AR dropped or changed before ARREADY", NAME, INDEX));

  a_r_stable :
  assert property (@(posedge clk) disable iff (!rst_n)
                   rvalid && !rready |=> rvalid && $stable({rid, rdata, rresp, rlast}))
  else fail($sformatf("%s %0d: R dropped or changed before RREADY", NAME, INDEX));

  // The design drives nothing while in reset. From a random two-state start a
  // reset synchronizer that begins low gives its flops no edge, so they only
  // clear at the first clock, and the check starts at the second.
  bit clocked = 1'b0;
  always @(posedge clk) clocked <= 1'b1;

  if (DUT_SLAVE) begin : g_slave_reset
    a_reset_quiet :
    assert property (@(posedge clk) !rst_n && clocked |-> !awready && !wready && !arready && !bvalid && !rvalid)
    else fail($sformatf("%s %0d: slave output high during reset", NAME, INDEX));
  end else begin : g_master_reset
    a_reset_quiet :
    assert property (@(posedge clk) !rst_n && clocked |-> !awvalid && !wvalid && !arvalid && !bready && !rready)
    else fail($sformatf("%s %0d: master output high during reset", NAME, INDEX));
  end

  // outstanding transactions
  typedef struct {
    logic [ID_W-1:0] id;
    int              len;
    int              beats;
    longint          seq;
  } txn_t;

  txn_t   rd_q[$];
  txn_t   aw_q[$];
  int     aw_len_q[$];
  int     w_len_q[$];
  int     w_beats;
  longint aw_seq;
  longint w_bursts;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rd_q.delete();
      aw_q.delete();
      aw_len_q.delete();
      w_len_q.delete();
      w_beats = 0;
      aw_seq = 0;
      w_bursts = 0;
    end else begin
      // R before AR, so a response in the cycle of its request is caught
      if (rvalid === 1'b1 && rready === 1'b1) begin
        int idx;
        idx = -1;
        foreach (rd_q[i])
          if (rd_q[i].id == rid) begin
            idx = i;
            break;
          end
        if (idx < 0) fail($sformatf("%s %0d: R with RID 0x%0h and no read outstanding", NAME, INDEX, rid));
        else begin
          if (rlast !== (rd_q[idx].beats == rd_q[idx].len))
            fail($sformatf("%s %0d: RLAST %0b on beat %0d of a %0d-beat burst, RID 0x%0h", NAME, INDEX, rlast,
                           rd_q[idx].beats, rd_q[idx].len + 1, rid));
          if (rd_q[idx].beats == rd_q[idx].len) rd_q.delete(idx);
          else rd_q[idx].beats++;
        end
      end
      if (arvalid === 1'b1 && arready === 1'b1) rd_q.push_back('{arid, int'(arlen), 0, 0});

      // B only for an AW whose last W beat came in an earlier cycle
      if (bvalid === 1'b1 && bready === 1'b1) begin
        int idx;
        idx = -1;
        foreach (aw_q[i])
          if (aw_q[i].id == bid) begin
            idx = i;
            break;
          end
        if (idx < 0) fail($sformatf("%s %0d: B with BID 0x%0h and no write outstanding", NAME, INDEX, bid));
        else begin
          if (aw_q[idx].seq >= w_bursts)
            fail($sformatf("%s %0d: B for BID 0x%0h before its last W beat", NAME, INDEX, bid));
          aw_q.delete(idx);
        end
      end
      if (wvalid === 1'b1 && wready === 1'b1) begin
        w_beats++;
        if (wlast === 1'b1) begin
          w_len_q.push_back(w_beats);
          w_beats = 0;
          w_bursts++;
        end
      end
      if (awvalid === 1'b1 && awready === 1'b1) begin
        aw_q.push_back('{awid, int'(awlen), 0, aw_seq});
        aw_len_q.push_back(int'(awlen) + 1);
        aw_seq++;
      end

      // W bursts follow AW order, WLAST on beat AWLEN
      while (aw_len_q.size() > 0 && w_len_q.size() > 0) begin
        int want;
        int got;
        want = aw_len_q.pop_front();
        got = w_len_q.pop_front();
        if (want != got) fail($sformatf("%s %0d: W burst of %0d beats for an AW of %0d beats", NAME, INDEX, got, want));
      end
      if (aw_len_q.size() > 0 && w_beats >= aw_len_q[0]) begin
        fail($sformatf("%s %0d: no WLAST on beat %0d of a W burst", NAME, INDEX, aw_len_q[0]));
        w_beats = 0;
      end
    end
  end
endmodule
