class fl_mem_txn;
  bit        write;
  bit [11:0] id;
  addr_t     addr;
  int        len;
  longint    t_accept;
  longint    due;
  line_t     data[$];
  strb_t     strb[$];
endclass

class fl_mem_slave;
  virtual fl_axi_if vif;
  fl_env env;
  int slice;

  // own memory image, by line address
  line_t img[addr_t];

  // error injection by line address
  bit [1:0] rd_err[addr_t];
  bit [1:0] wr_err[addr_t];

  // timing
  int lat_min = 100;
  int lat_max = 100;
  int ar_pct = 100;
  int aw_pct = 100;
  int w_pct = 100;
  bit one_line = 0;
  bit out_of_order = 1;

  fl_mem_txn rd_q[$];
  fl_mem_txn aw_q[$];
  fl_mem_txn wr_done_q[$];
  line_t w_early[$];
  strb_t w_early_strb[$];
  fl_mem_txn r_cur;
  fl_mem_txn b_cur;
  int r_beat;
  bit r_active;
  bit prefer_aw;

  int rd_line[addr_t];
  int wr_line[addr_t];
  bit rd_id[int];
  bit wr_id[int];

  // statistics
  longint reads;
  longint writes;
  longint r_lines;
  longint rd_out_max;

  function new(fl_env env, int slice, virtual fl_axi_if vif);
    this.env = env;
    this.slice = slice;
    this.vif = vif;
  endfunction

  // a read of the line is outstanding here
  function bit reading(addr_t la);
    return rd_line.exists(la) && rd_line[la] > 0;
  endfunction

  function line_t peek(addr_t la);
    if (img.exists(la)) return img[la];
    return fl_mem_init_line(la);
  endfunction

  function void abandon();
    rd_q.delete();
    aw_q.delete();
    wr_done_q.delete();
    w_early.delete();
    w_early_strb.delete();
    rd_line.delete();
    wr_line.delete();
    rd_id.delete();
    wr_id.delete();
    r_cur = null;
    b_cur = null;
    r_active = 0;
  endfunction

  function int latency();
    return $urandom_range(lat_max, lat_min);
  endfunction

  task run();
    vif.arready <= 1'b0;
    vif.awready <= 1'b0;
    vif.wready <= 1'b0;
    vif.rvalid <= 1'b0;
    vif.bvalid <= 1'b0;
    vif.rid <= '0;
    vif.rdata <= '0;
    vif.rresp <= '0;
    vif.rlast <= '0;
    vif.bid <= '0;
    vif.bresp <= '0;
    fork
      addr_loop();
      w_loop();
      r_loop();
      b_loop();
    join_none
  endtask

  task addr_loop();
    forever begin
      bit ar_ok;
      bit aw_ok;
      bit ar_wait;
      bit aw_wait;
      @(posedge vif.clk);
      if (vif.rst_n !== 1'b1) begin
        vif.arready <= 1'b0;
        vif.awready <= 1'b0;
        continue;
      end
      if (vif.arvalid === 1'b1 && vif.arready === 1'b1) accept(0);
      if (vif.awvalid === 1'b1 && vif.awready === 1'b1) accept(1);
      ar_ok = $urandom_range(99) < ar_pct;
      aw_ok = $urandom_range(99) < aw_pct;
      if (one_line && ar_ok && aw_ok) begin
        ar_wait = vif.arvalid === 1'b1 && vif.arready !== 1'b1;
        aw_wait = vif.awvalid === 1'b1 && vif.awready !== 1'b1;
        if (aw_wait && (!ar_wait || prefer_aw)) ar_ok = 0;
        else aw_ok = 0;
        if (ar_wait && aw_wait) prefer_aw = !prefer_aw;
      end
      vif.arready <= ar_ok;
      vif.awready <= aw_ok;
    end
  endtask

  function void accept(bit write);
    fl_mem_txn t = new;
    addr_t la;
    t.write = write;
    t.id = write ? vif.awid : vif.arid;
    t.addr = write ? vif.awaddr : vif.araddr;
    t.len = write ? int'(vif.awlen) : int'(vif.arlen);
    t.t_accept = cycle;
    t.due = cycle + latency();
    la = t.addr >> 6;
    if ((write ? vif.awlen : vif.arlen) != 0 || (write ? vif.awsize : vif.arsize) != 3'd6 ||
        (write ? vif.awburst : vif.arburst) != 2'(INCR) || t.addr[5:0] != 0)
      env.error($sformatf("memory %0d: %s 0x%0h is not one aligned line (len %0d size %0d burst %0d)", slice,
                          write ? "write" : "read", t.addr, write ? vif.awlen : vif.arlen,
                          write ? vif.awsize : vif.arsize, write ? vif.awburst : vif.arburst));
    if (write) begin
      if (wr_id.exists(t.id)) env.error($sformatf("memory %0d: AWID 0x%0h reused while outstanding", slice, t.id));
      if (wr_line.exists(la) && wr_line[la] > 0)
        env.error($sformatf("memory %0d: write of line 0x%0h while a write of it is outstanding", slice, t.addr));
      if (rd_line.exists(la) && rd_line[la] > 0)
        env.error($sformatf("memory %0d: write of line 0x%0h while a read of it is outstanding", slice, t.addr));
      wr_id[t.id] = 1;
      wr_line[la] = wr_line.exists(la) ? wr_line[la] + 1 : 1;
      if (wr_id.num() > env.cfg.mwrs)
        env.error($sformatf("memory %0d: %0d writes outstanding, limit %0d", slice, wr_id.num(), env.cfg.mwrs));
      writes++;
      aw_q.push_back(t);
      while (w_early.size() > 0 && aw_q.size() > 0) w_data(w_early.pop_front(), w_early_strb.pop_front());
    end else begin
      if (rd_id.exists(t.id)) env.error($sformatf("memory %0d: ARID 0x%0h reused while outstanding", slice, t.id));
      if (rd_line.exists(la) && rd_line[la] > 0)
        env.error($sformatf("memory %0d: second read of line 0x%0h outstanding", slice, t.addr));
      if (wr_line.exists(la) && wr_line[la] > 0)
        env.error($sformatf("memory %0d: read of line 0x%0h while a write of it is outstanding", slice, t.addr));
      rd_id[t.id] = 1;
      rd_line[la] = rd_line.exists(la) ? rd_line[la] + 1 : 1;
      if (rd_id.num() > env.cfg.mshrs)
        env.error($sformatf("memory %0d: %0d reads outstanding, limit %0d", slice, rd_id.num(), env.cfg.mshrs));
      if (rd_id.num() > rd_out_max) rd_out_max = rd_id.num();
      reads++;
      rd_q.push_back(t);
    end
  endfunction

  // a W beat goes to the oldest write still short of data
  function void w_data(line_t data, strb_t strb);
    foreach (aw_q[i])
      if (aw_q[i].data.size() <= aw_q[i].len) begin
        aw_q[i].data.push_back(data);
        aw_q[i].strb.push_back(strb);
        if (aw_q[i].data.size() == aw_q[i].len + 1) begin
          fl_mem_txn t = aw_q[i];
          aw_q.delete(i);
          env.model.mem_write(slice, t.addr >> 6, t.data[0], t.strb[0], cycle);
          t.due = (t.due > cycle + 1) ? t.due : cycle + 1;
          wr_done_q.push_back(t);
        end
        return;
      end
    w_early.push_back(data);
    w_early_strb.push_back(strb);
  endfunction

  task w_loop();
    forever begin
      @(posedge vif.clk);
      if (vif.rst_n !== 1'b1) begin
        vif.wready <= 1'b0;
        continue;
      end
      if (vif.wvalid === 1'b1 && vif.wready === 1'b1) begin
        if (vif.wlast !== 1'b1) env.error($sformatf("memory %0d: WLAST low on a one-beat write", slice));
        w_data(vif.wdata, vif.wstrb);
      end
      vif.wready <= ($urandom_range(99) < w_pct);
    end
  endtask

  // oldest due entry, or a random due one when completing out of order
  function int pick(ref fl_mem_txn q[$]);
    int due_idx[$];
    foreach (q[i]) begin
      bit older_same_id = 0;
      for (int j = 0; j < i; j++) if (q[j].id == q[i].id) older_same_id = 1;
      if (q[i].due <= cycle + 1 && !older_same_id) due_idx.push_back(i);
    end
    if (due_idx.size() == 0) return -1;
    if (!out_of_order) return due_idx[0];
    return due_idx[$urandom_range(due_idx.size() - 1)];
  endfunction

  task r_loop();
    forever begin
      @(posedge vif.clk);
      if (vif.rst_n !== 1'b1) begin
        vif.rvalid <= 1'b0;
        continue;
      end
      if (r_active && vif.rready === 1'b1) begin
        r_active = 0;
        vif.rvalid <= 1'b0;
        if (r_beat == r_cur.len) begin
          addr_t la = r_cur.addr >> 6;
          rd_line[la]--;
          rd_id.delete(r_cur.id);
          r_lines++;
          r_cur = null;
        end else begin
          r_beat++;
        end
      end
      if (r_cur == null) begin
        int i = pick(rd_q);
        if (i >= 0) begin
          r_cur = rd_q[i];
          rd_q.delete(i);
          r_beat = 0;
        end
      end
      if (r_cur != null && !r_active) begin
        addr_t la = (r_cur.addr >> 6) + addr_t'(r_beat);
        bit [1:0] resp = rd_err.exists(la) ? rd_err[la] : OKAY;
        vif.rid <= r_cur.id;
        vif.rdata <= (resp == OKAY) ? peek(la) : {16{32'hDEAD_BEEF}};
        vif.rresp <= resp;
        vif.rlast <= (r_beat == r_cur.len);
        vif.rvalid <= 1'b1;
        r_active = 1;
      end
    end
  endtask

  task b_loop();
    forever begin
      @(posedge vif.clk);
      if (vif.rst_n !== 1'b1) begin
        vif.bvalid <= 1'b0;
        continue;
      end
      if (b_cur != null && vif.bready === 1'b1) begin
        addr_t la = b_cur.addr >> 6;
        wr_line[la]--;
        wr_id.delete(b_cur.id);
        b_cur = null;
        vif.bvalid <= 1'b0;
      end
      if (b_cur == null) begin
        int i = pick(wr_done_q);
        if (i >= 0) begin
          addr_t la;
          bit [1:0] resp;
          b_cur = wr_done_q[i];
          wr_done_q.delete(i);
          la = b_cur.addr >> 6;
          resp = wr_err.exists(la) ? wr_err[la] : OKAY;
          // the write lands when its B is sent
          if (resp == OKAY) begin
            line_t line = peek(la);
            for (int k = 0; k < 64; k++) if (b_cur.strb[0][k]) line[k*8+:8] = b_cur.data[0][k*8+:8];
            img[la] = line;
          end
          vif.bid <= b_cur.id;
          vif.bresp <= resp;
          vif.bvalid <= 1'b1;
        end
      end
    end
  endtask
endclass
