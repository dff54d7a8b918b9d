module fl_err_inject (
    input wire clk
);
  parameter integer BUILD = 0;

  `include "fl_params.vh"
  `include "fl_defs.vh"

  localparam integer TROW_BITS = WAYS * TCODE_W;
  localparam integer WORD_CODE_W = 72;
  localparam integer TWB_ENTRIES = 2;
  // A row of the formal build, with four sets, stays busy for a few hundred cycles at a time
  // under random traffic, and longer while a stage-5 commit waits for memory.
  localparam integer LAND_LIMIT = 4096;

  typedef logic [TROW_BITS-1:0] tag_row_t;
  typedef logic [ECC_LINE_W-1:0] dat_row_t;
  typedef logic [RROW_W-1:0] rs_row_t;

  // array access of one tag pipe and of one data bank
  virtual class tag_port;
    pure virtual function tag_row_t read(int bank, int row);
    pure virtual function void write(int bank, int row, tag_row_t value);
    pure virtual function rs_row_t rs_read(int row);
    pure virtual function void rs_write(int row, rs_row_t value);
    pure virtual function bit busy(int set);
    pure virtual function bit buffered(int set, output tag_row_t value);
    pure virtual function bit fill_due(int set, int way);
  endclass

  virtual class dat_port;
    pure virtual function dat_row_t read(int row);
    pure virtual function void write(int row, dat_row_t value);
    pure virtual function bit busy(int row);
  endclass

  // one flip waiting to land
  class flip;
    bit on_tag;
    bit on_rstate;
    int slice;
    int set;
    int bank;
    int row;
    int way;
    int bits;
    bit [47:0] line_addr;
    int word;
    tag_row_t tag_mask;
    dat_row_t dat_mask;
    rs_row_t rs_mask;
    int waited;
  endclass

  tag_port tags[SLICES][PIPES];
  dat_port dats[SLICES][BANKS];
  flip pending[$];
  flip landed[$];
  longint scrub_taken[SLICES][$];

  // hierarchical indices must be constant, so every pipe and bank gets its own port class
  genvar s;
  genvar p;
  genvar b;
  generate
    for (s = 0; s < SLICES; s = s + 1) begin : g_inject
      for (p = 0; p < PIPES; p = p + 1) begin : g_tag
        class tag_port_at extends tag_port;
          function tag_row_t read(int bank, int row);
            if (bank == 0)
              return g_slice[s].u_slice.g_pipe[p].u_tag.g_bank[0].u_ram.g_model.ram_mem[row];
            return g_slice[s].u_slice.g_pipe[p].u_tag.g_bank[1].u_ram.g_model.ram_mem[row];
          endfunction

          function void write(int bank, int row, tag_row_t value);
            if (bank == 0)
              g_slice[s].u_slice.g_pipe[p].u_tag.g_bank[0].u_ram.g_model.ram_mem[row] = value;
            else g_slice[s].u_slice.g_pipe[p].u_tag.g_bank[1].u_ram.g_model.ram_mem[row] = value;
          endfunction

          function rs_row_t rs_read(int row);
            return g_slice[s].u_slice.g_pipe[p].u_tag.u_rstate.g_model.ram_mem[row];
          endfunction

          function void rs_write(int row, rs_row_t value);
            g_slice[s].u_slice.g_pipe[p].u_tag.u_rstate.g_model.ram_mem[row] = value;
          endfunction

          // a request in stages 1 to 5 or a buffered write of the set rewrites its row. A request in the
          // parking slot read the row before the flip and commits on that read, so any parked request
          // holds the flip back, whatever its set.
          function bit busy(int set);
            logic [SET_W-1:0] set_bits = SET_W'(set);
            int r_set = g_slice[s].u_slice.g_pipe[p].u_tag.R_SET;
            bit hit = g_slice[s].u_slice.g_pipe[p].u_tag.tag_init_busy_q;
            hit |= g_slice[s].u_slice.g_pipe[p].u_tag.tag_skid_valid_q &&
                SET_W'(g_slice[s].u_slice.g_pipe[p].u_tag.tag_skid_req_q >> r_set) == set_bits;
            hit |= g_slice[s].u_slice.g_pipe[p].u_tag.tag_valid_s2 &&
                SET_W'(g_slice[s].u_slice.g_pipe[p].u_tag.tag_req_s2 >> r_set) == set_bits;
            hit |= g_slice[s].u_slice.g_pipe[p].u_tag.tag_valid_s3 &&
                SET_W'(g_slice[s].u_slice.g_pipe[p].u_tag.tag_req_s3 >> r_set) == set_bits;
            hit |= g_slice[s].u_slice.g_pipe[p].u_tag.tag_valid_s4 &&
                SET_W'(g_slice[s].u_slice.g_pipe[p].u_tag.tag_req_s4 >> r_set) == set_bits;
            hit |= g_slice[s].u_slice.g_pipe[p].u_tag.tag_valid_s5 &&
                SET_W'(g_slice[s].u_slice.g_pipe[p].u_tag.tag_req_s5 >> r_set) == set_bits;
            hit |= g_slice[s].u_slice.g_pipe[p].u_tag.u_s5.tag_park_valid_q;
            for (int e = 0; e < TWB_ENTRIES; e++) begin
              hit |= g_slice[s].u_slice.g_pipe[p].u_tag.u_twb.twb_valid_q[e] &&
                  g_slice[s].u_slice.g_pipe[p].u_tag.u_twb.twb_set_q[e] == set_bits;
            end
            return hit;
          endfunction

          // newest row of the set still in the write buffer
          function bit buffered(int set, output tag_row_t value);
            logic [SET_W-1:0] set_bits = SET_W'(set);
            bit found = 0;
            for (int e = 0; e < TWB_ENTRIES; e++) begin
              bit younger = (e != int'(g_slice[s].u_slice.g_pipe[p].u_tag.u_twb.twb_older_q));
              if (g_slice[s].u_slice.g_pipe[p].u_tag.u_twb.twb_valid_q[e] &&
                  g_slice[s].u_slice.g_pipe[p].u_tag.u_twb.twb_set_q[e] == set_bits && (!found || younger)) begin
                value = g_slice[s].u_slice.g_pipe[p].u_tag.u_twb.twb_data_q[e];
                found = 1;
              end
            end
            return found;
          endfunction

          // an MSHR that allocated the way has not yet written its fill to the bank
          function bit fill_due(int set, int way);
            for (int e = 0; e < MSHRS; e++) begin
              if (g_slice[s].u_slice.u_msh.u_ent.ent_live_q[e] && !g_slice[s].u_slice.u_msh.u_ent.ent_noalloc_q[e] &&
                  !g_slice[s].u_slice.u_msh.u_ent.ent_written_q[e] &&
                  int'(g_slice[s].u_slice.u_msh.u_ent.ent_set_q[e]) == set &&
                  int'(g_slice[s].u_slice.u_msh.u_ent.ent_way_q[e]) == way)
                return 1;
            end
            return 0;
          endfunction
        endclass

        initial begin
          static tag_port_at port = new();
          tags[s][p] = port;
        end
      end

      for (b = 0; b < BANKS; b = b + 1) begin : g_dat
        class dat_port_at extends dat_port;
          function dat_row_t read(int row);
            return g_slice[s].u_slice.u_dat.g_bank[b].u_bank.u_ram.g_model.ram_mem[row];
          endfunction

          function void write(int row, dat_row_t value);
            g_slice[s].u_slice.u_dat.g_bank[b].u_bank.u_ram.g_model.ram_mem[row] = value;
          endfunction

          // A fill, a write-back, a read that may correct the row or a queued bank entry is still to
          // use it. A buffered fill keeps the whole bank busy, because its row is known only at the head.
          function bit busy(int row);
            logic [DROW_W-1:0] row_bits = DROW_W'(row);
            bit hit = g_slice[s].u_slice.u_dat.g_bank[b].u_bank.lock_q;
            hit |= g_slice[s].u_slice.u_dat.g_bank[b].u_bank.rcw_cnt_q != 0;
            hit |= g_slice[s].u_slice.u_dat.g_bank[b].u_bank.wb_valid_q &&
                g_slice[s].u_slice.u_dat.g_bank[b].u_bank.wb_row_q == row_bits;
            hit |= g_slice[s].u_slice.u_dat.g_bank[b].u_bank.s1_valid_q &&
                g_slice[s].u_slice.u_dat.g_bank[b].u_bank.s1_row_q == row_bits;
            hit |= g_slice[s].u_slice.u_dat.g_bank[b].u_bank.s2_valid_q &&
                g_slice[s].u_slice.u_dat.g_bank[b].u_bank.s2_row_q == row_bits;
            hit |= g_slice[s].u_slice.u_dat.g_bank[b].u_bank.fill_valid &&
                g_slice[s].u_slice.u_dat.g_bank[b].u_bank.fill_row == row_bits;
            hit |= g_slice[s].u_slice.u_dat.g_bank[b].u_bank.u_queue.fill_count_q != 0;
            for (int i = 0; i < DOP_SLOTS; i++) begin
              hit |= g_slice[s].u_slice.u_dat.g_bank[b].u_bank.u_queue.dop_slot_valid_q[i] &&
                  g_slice[s].u_slice.u_dat.g_bank[b].u_bank.u_queue.dop_slot_row_q[i] == row_bits;
            end
            for (int i = 0; i < DRD_SLOTS; i++) begin
              hit |= g_slice[s].u_slice.u_dat.g_bank[b].u_bank.u_queue.drd_slot_valid_q[i] &&
                  g_slice[s].u_slice.u_dat.g_bank[b].u_bank.u_queue.drd_slot_row_q[i] == row_bits;
            end
            return hit;
          endfunction
        endclass

        initial begin
          static dat_port_at port = new();
          dats[s][b] = port;
        end
      end

      // Scrub steps as the tag pipe takes them from the issue register. A step sent again after a retry
      // is not a new step, so only the first send after the timer's step was loaded is recorded.
      bit scrub_loaded = 0;
      always @(posedge clk) begin
        if (|(g_slice[s].u_slice.u_mnt.mnt_req_valid & g_slice[s].u_slice.u_mnt.tag_mreq_ready) === 1'b1 &&
            g_slice[s].u_slice.u_mnt.mnt_req_op == MOP_SCRUB_SET) begin
          if (scrub_loaded) scrub_taken[s].push_back(fl_tb_pkg::cycle);
          scrub_loaded = 0;
        end
        if (g_slice[s].u_slice.u_mnt.mnt_take_scrub === 1'b1) scrub_loaded = 1;
      end
    end
  endgenerate

  class array_injector extends fl_tb_pkg::fl_err_injector;
    bit [TCHK_W-1:0] columns[TENT_W];

    // hsiao columns of the tag code: odd weights from three up, by weight and then by value
    function new();
      int count = 0;
      for (int weight = 3; weight <= TCHK_W; weight += 2) begin
        for (int value = 0; value < (1 << TCHK_W); value++) begin
          if ($countones(value) == weight && count < TENT_W) begin
            columns[count] = TCHK_W'(value);
            count++;
          end
        end
      end
    endfunction

    // corrected payload of one stored entry, or 0 when it is uncorrectable
    function bit entry_payload(logic [TCODE_W-1:0] code, output logic [TENT_W-1:0] payload);
      bit [TCHK_W-1:0] syndrome = code[TCODE_W-1:TENT_W];
      payload = code[TENT_W-1:0];
      if ($isunknown(code)) return 0;
      for (int i = 0; i < TENT_W; i++) begin
        if (payload[i]) syndrome ^= columns[i];
      end
      if ($countones(syndrome) <= 1) return 1;
      for (int i = 0; i < TENT_W; i++) begin
        if (syndrome == columns[i]) begin
          payload[i] = ~payload[i];
          return 1;
        end
      end
      return 0;
    endfunction

    function int set_of(logic [LA_W-1:0] line_addr);
      logic [SET_W-1:0] set = line_addr[SET_W-1:0];
      for (int i = SET_W; i < LA_W; i += SET_W) begin
        set ^= SET_W'(line_addr >> i);
      end
      return int'(set);
    endfunction

    // `bits` distinct positions below `width`
    function void pick(int width, int bits, ref bit chosen[]);
      chosen = new[width];
      for (int n = 0; n < bits; n++) begin
        int position;
        do position = $urandom_range(width - 1); while (chosen[position]);
        chosen[position] = 1;
      end
    endfunction

    function bit tag_error(int slice, int set, int way, int bits);
      flip f;
      bit  chosen[];
      if (slice < 0 || slice >= SLICES || set < 0 || set >= SETS || way < 0 || way >= WAYS)
        return 0;
      if (bits < 1 || bits > TCODE_W) return 0;
      pick(TCODE_W, bits, chosen);
      f = new();
      f.on_tag = 1;
      f.slice = slice;
      f.set = set;
      f.way = way;
      f.bits = bits;
      f.bank = (set >> 1) & 1;
      f.row = set >> 2;
      f.tag_mask = '0;
      foreach (chosen[i]) f.tag_mask[way*TCODE_W+i] = chosen[i];
      pending.push_back(f);
      return 1;
    endfunction

    function bit idle();
      return pending.size() == 0;
    endfunction

    function void take_scrub_steps(int slice, output longint cycles[$]);
      cycles.delete();
      if (slice < 0 || slice >= SLICES) return;
      cycles = scrub_taken[slice];
      scrub_taken[slice].delete();
    endfunction

    // one bit of the set's replacement-state row, so that its parity fails
    function bit rstate_error(int slice, int set);
      flip f;
      if (slice < 0 || slice >= SLICES || set < 0 || set >= SETS) return 0;
      f = new();
      f.on_rstate = 1;
      f.slice = slice;
      f.set = set;
      f.bits = 1;
      f.row = set >> 1;
      f.rs_mask = '0;
      f.rs_mask[$urandom_range(RROW_W-1)] = 1'b1;
      pending.push_back(f);
      return 1;
    endfunction

    // the way holding the line, as the tag pipe would see it next, or -1
    function int way_of(int slice, int set, logic [LA_W-1:0] line);
      tag_row_t tag_row;
      int way = -1;
      if (!tags[slice][set&1].buffered(set, tag_row))
        tag_row = tags[slice][set&1].read((set >> 1) & 1, set >> 2);
      for (int w = 0; w < WAYS; w++) begin
        logic [TENT_W-1:0] payload;
        if (entry_payload(
                tag_row[w*TCODE_W+:TCODE_W], payload
            ) && payload[TENT_W-1] && payload[TAG_W-1:0] == line[LA_W-1:SET_W]) begin
          way = w;
        end
      end
      return way;
    endfunction

    function bit data_error(int slice, bit [47:0] line_addr, int word, int bits);
      flip f;
      bit chosen[];
      int set;
      int way;
      logic [LA_W-1:0] line = line_addr[LA_W-1:0];
      if (slice < 0 || slice >= SLICES || word < 0 || word >= ECC_WORDS) return 0;
      if (bits < 1 || bits > WORD_CODE_W || (line_addr >> LA_W) != 0) return 0;
      set = set_of(line);
      way = way_of(slice, set, line);
      if (way < 0) return 0;

      pick(WORD_CODE_W, bits, chosen);
      f = new();
      f.on_tag = 0;
      f.slice = slice;
      f.set = set;
      f.way = way;
      f.bits = bits;
      f.line_addr = line_addr;
      f.word = word;
      f.bank = set & 3;
      f.row = ((set >> 2) << WAY_W) | way;
      f.dat_mask = '0;
      foreach (chosen[i]) f.dat_mask[word*WORD_CODE_W+i] = chosen[i];
      pending.push_back(f);
      return 1;
    endfunction
  endclass

  array_injector injector;

  // Flips land on a falling edge once nothing in flight will rewrite their row. A data flip
  // also waits for the set to leave the tag pipe and for the way's fill, since a fill rewrites
  // the whole row, and it is given up when its line has left the way by then.
  function automatic void land();
    flip waiting[$];
    foreach (pending[i]) begin
      flip f = pending[i];
      if (f.on_rstate) begin
        tag_port port = tags[f.slice][f.set&1];
        if (port.busy(f.set)) waiting.push_back(f);
        else begin
          port.rs_write(f.row, port.rs_read(f.row) ^ f.rs_mask);
          landed.push_back(f);
        end
      end else if (f.on_tag) begin
        tag_port port = tags[f.slice][f.set&1];
        if (port.busy(f.set)) waiting.push_back(f);
        else begin
          port.write(f.bank, f.row, port.read(f.bank, f.row) ^ f.tag_mask);
          landed.push_back(f);
        end
      end else begin
        dat_port port = dats[f.slice][f.bank];
        tag_port tag = tags[f.slice][f.set&1];
        if (port.busy(f.row) || tag.busy(f.set) || tag.fill_due(f.set, f.way)) waiting.push_back(f);
        else if (injector.way_of(f.slice, f.set, f.line_addr[LA_W-1:0]) != f.way) give_up(f);
        else begin
          port.write(f.row, port.read(f.row) ^ f.dat_mask);
          landed.push_back(f);
        end
      end
    end
    foreach (waiting[i]) begin
      waiting[i].waited++;
      if (waiting[i].waited == LAND_LIMIT) begin
        $error(
            "%m: error injection into slice %0d set %0d still waits for its row after %0d cycles",
            waiting[i].slice, waiting[i].set, LAND_LIMIT);
      end
    end
    pending = waiting;
  endfunction

  // A test that tells the model itself expects every flip to land.
  function automatic void give_up(flip f);
    if (fl_tb_pkg::err_injector != null && !fl_tb_pkg::err_injector.tell_model)
      $error("%m: data error for line 0x%0h in slice %0d given up, the line left way %0d before it landed",
             f.line_addr, f.slice, f.way);
    else
      $display("error injection: data error for line 0x%0h in slice %0d given up, the line left way %0d",
               f.line_addr, f.slice, f.way);
  endfunction

  // A commit reported on the landing edge read the row before the flip, so
  // the model hears of it one falling edge later.
  function automatic void tell(flip f);
    if (fl_tb_pkg::err_injector == null || !fl_tb_pkg::err_injector.tell_model || fl_ref_pkg::active == null) return;
    if (f.on_rstate) fl_ref_pkg::active.rstate_error(f.slice, f.set);
    else if (f.on_tag) fl_ref_pkg::active.tag_error(f.slice, f.set, f.way, f.bits);
    else fl_ref_pkg::active.data_error(f.slice, f.line_addr, f.word, f.bits);
  endfunction

  always @(negedge clk) begin
    while (landed.size() != 0) tell(landed.pop_front());
    if (pending.size() != 0) land();
  end

  initial begin
    injector = new();
    fl_tb_pkg::err_injector = injector;
  end
endmodule

// the injector writes the wrappers' flop arrays, which a macro build does not have, so there
// no injector registers and the tests that need one fail, and a netlist has no arrays at all
`ifndef FL_SYNTH_MACROS
`ifndef FL_NETLIST
bind fl_top fl_err_inject #(.BUILD(BUILD)) u_err_inject (.clk(clk));
`endif
`endif
