module fl_thr (
    clk,
    rst_n,
    csr_part_pf,
    csr_part_pf_reuse,
    csr_part_pf_acc,
    tag_ev_valid,
    tag_ev_part,
    tag_ev_hit,
    tag_ev_pf_issue,
    tag_ev_pf_used,
    tag_ev_alloc,
    tag_ev_evict,
    tag_ev_vpart,
    tag_ev_vtouched,
    thr_level,
    thr_stat_level,
    thr_stat_avg,
    thr_stat_raw,
    thr_stat_cnt0,
    thr_stat_cnt1,
    thr_stat_cnt2,
    thr_mon_valid,
    thr_mon_part,
    thr_mon_level,
    thr_mon_reuse,
    thr_mon_avg,
    thr_mon_max,
    thr_mon_phase
);
  parameter integer BUILD = 0;

  `include "fl_params.vh"
  `include "fl_defs.vh"

  input wire clk;
  input wire rst_n;

  // partition registers
  input wire [PARTS*REG_W-1:0] csr_part_pf;
  input wire [PARTS*REG_W-1:0] csr_part_pf_reuse;
  input wire [PARTS*REG_W-1:0] csr_part_pf_acc;

  // commit events
  input wire [PIPES-1:0] tag_ev_valid;
  input wire [PIPES*PART_W-1:0] tag_ev_part;
  input wire [PIPES-1:0] tag_ev_hit;
  input wire [PIPES-1:0] tag_ev_pf_issue;
  input wire [PIPES-1:0] tag_ev_pf_used;
  input wire [PIPES-1:0] tag_ev_alloc;
  input wire [PIPES-1:0] tag_ev_evict;
  input wire [PIPES*PART_W-1:0] tag_ev_vpart;
  input wire [PIPES-1:0] tag_ev_vtouched;

  // levels
  output wire [PARTS*LEVEL_W-1:0] thr_level;
  output wire [PARTS*REG_W-1:0] thr_stat_level;
  output wire [PARTS*REG_W-1:0] thr_stat_avg;
  output wire [PARTS*REG_W-1:0] thr_stat_raw;
  output wire [PARTS*REG_W-1:0] thr_stat_cnt0;
  output wire [PARTS*REG_W-1:0] thr_stat_cnt1;
  output wire [PARTS*REG_W-1:0] thr_stat_cnt2;

  // interval monitor
  output wire thr_mon_valid;
  output wire [PART_W-1:0] thr_mon_part;
  output wire [LEVEL_W-1:0] thr_mon_level;
  output wire [CNT16_W-1:0] thr_mon_reuse;
  output wire [CNT16_W-1:0] thr_mon_avg;
  output wire [CNT16_W-1:0] thr_mon_max;
  output wire thr_mon_phase;

  // partition register fields
  localparam integer POLICY_LSB = 0;
  localparam integer LEVEL_LSB = 4;
  localparam integer INTERVAL_LSB = 0;
  localparam integer DROP_LSB = 16;
  localparam integer PHASE_LSB = 24;
  localparam integer THRESHOLD_LSB = 0;
  localparam integer PCT_W = 7;
  localparam integer CFG_W = 2 + LEVEL_W;

  localparam [1:0] POLICY_REUSE = 2'd0;
  localparam [1:0] POLICY_ACCURACY = 2'd2;
  localparam [CFG_W-1:0] CFG_RESET = {3'd3, 2'd0};
  localparam [LEVEL_W-1:0] LEVEL_RESET = 3'd3;
  localparam [LEVEL_W-1:0] LEVEL_TOP = LEVEL_MAX[LEVEL_W-1:0];
  localparam [PCT_W-1:0] PCT_FULL = 7'd100;
  localparam integer FLOOR_LINES = 64 * PARTS;
  localparam [CNT16_W-1:0] INTERVAL_FLOOR = FLOOR_LINES[CNT16_W-1:0];
  localparam [CNT16_W-1:0] CNT_FULL = {CNT16_W{1'b1}};

  // policy classes of a computation
  localparam [1:0] CLS_REUSE = 2'd0;
  localparam [1:0] CLS_FIXED = 2'd1;
  localparam [1:0] CLS_ACCURACY = 2'd2;

  // divider states
  localparam [2:0] ST_IDLE = 3'd0;
  localparam [2:0] ST_DIV = 3'd1;
  localparam [2:0] ST_AVG = 3'd2;
  localparam [2:0] ST_SCALE = 3'd3;
  localparam [2:0] ST_DECIDE = 3'd4;

  localparam integer QUOT_STEPS = 16;
  localparam integer STEP_W = 4;
  localparam integer PROD_W = CNT16_W + PCT_W;
  localparam integer PEND_W = 4 * CNT16_W + 2 * PCT_W + 2;

  genvar p;
  integer k;

  // per-partition state seen by the shared divider
  wire [PARTS-1:0] restart_vec;
  /* verilator lint_off UNUSEDSIGNAL */
  wire [PARTS-1:0] close_vec;
  /* verilator lint_on UNUSEDSIGNAL */
  wire [PARTS-1:0] pend_vec;
  wire [PARTS*PEND_W-1:0] pend_flat;
  wire [PARTS*CNT16_W-1:0] prev_flat;
  wire [PARTS*CNT16_W-1:0] max_flat;

  // divider outputs toward the partitions
  reg [2:0] div_state_q;
  reg [PART_W-1:0] div_part_q;
  reg div_discard_q;
  reg [PARTS-1:0] div_take;
  wire div_write;
  reg [LEVEL_W-1:0] div_level_new;
  reg [CNT16_W-1:0] div_prev_new;
  reg [CNT16_W-1:0] div_max_new;
  reg [CNT16_W-1:0] div_raw_q;

  generate
    for (p = 0; p < PARTS; p = p + 1) begin : g_part
      wire [REG_W-1:0] pf_reg = csr_part_pf[p*REG_W+:REG_W];
      wire [REG_W-1:0] reuse_reg = csr_part_pf_reuse[p*REG_W+:REG_W];
      wire [REG_W-1:0] acc_reg = csr_part_pf_acc[p*REG_W+:REG_W];

      // policy and start level; a change of either restarts the throttle
      wire [CFG_W-1:0] cfg_now = {pf_reg[LEVEL_LSB+:LEVEL_W], pf_reg[POLICY_LSB+:2]};
      wire [1:0] policy = pf_reg[POLICY_LSB+:2];
      wire [LEVEL_W-1:0] level_field = pf_reg[LEVEL_LSB+:LEVEL_W];
      wire [LEVEL_W-1:0] level_start = (level_field > LEVEL_TOP) ? LEVEL_TOP : level_field;
      wire [1:0] cls = (policy == POLICY_REUSE) ? CLS_REUSE : (policy == POLICY_ACCURACY) ? CLS_ACCURACY : CLS_FIXED;
      reg [CFG_W-1:0] cfg_seen_q;
      wire restart = cfg_now != cfg_seen_q;

      always @(posedge clk or negedge rst_n) begin
        if (!rst_n) cfg_seen_q <= CFG_RESET;
        else cfg_seen_q <= cfg_now;
      end

      assign restart_vec[p] = restart;

      // parameters, percentages above 100 taken as 100
      wire [CNT16_W-1:0] interval_field = reuse_reg[INTERVAL_LSB+:CNT16_W];
      wire [CNT16_W-1:0] interval = (interval_field < INTERVAL_FLOOR) ? INTERVAL_FLOOR : interval_field;
      wire [PCT_W-1:0] drop_field = reuse_reg[DROP_LSB+:PCT_W];
      wire [PCT_W-1:0] phase_field = reuse_reg[PHASE_LSB+:PCT_W];
      wire [PCT_W-1:0] thr_field = acc_reg[THRESHOLD_LSB+:PCT_W];
      wire [PCT_W-1:0] drop_pct = (drop_field > PCT_FULL) ? PCT_FULL : drop_field;
      wire [PCT_W-1:0] phase_pct = (phase_field > PCT_FULL) ? PCT_FULL : phase_field;
      wire [PCT_W-1:0] thr_pct = (thr_field > PCT_FULL) ? PCT_FULL : thr_field;
      wire [PCT_W-1:0] keep_pct = PCT_FULL - drop_pct;
      wire [PCT_W-1:0] param_a = (cls == CLS_ACCURACY) ? thr_pct : phase_pct;

      // events of this partition from both pipes
      reg [1:0] repl_inc;
      reg [1:0] hit_inc;
      reg [1:0] touch_inc;
      reg [1:0] issue_inc;
      reg [1:0] used_inc;
      integer pipe;

      always @(*) begin
        repl_inc  = 2'd0;
        hit_inc   = 2'd0;
        touch_inc = 2'd0;
        issue_inc = 2'd0;
        used_inc  = 2'd0;
        for (pipe = 0; pipe < PIPES; pipe = pipe + 1) begin
          if (tag_ev_valid[pipe]) begin
            if (tag_ev_part[pipe*PART_W+:PART_W] == p[PART_W-1:0]) begin
              if (tag_ev_alloc[pipe] && tag_ev_evict[pipe]) repl_inc = repl_inc + 2'd1;
              if (tag_ev_hit[pipe]) hit_inc = hit_inc + 2'd1;
              if (tag_ev_pf_issue[pipe]) issue_inc = issue_inc + 2'd1;
            end
            if (tag_ev_vpart[pipe*PART_W+:PART_W] == p[PART_W-1:0]) begin
              if (tag_ev_alloc[pipe] && tag_ev_evict[pipe] && tag_ev_vtouched[pipe])
                touch_inc = touch_inc + 2'd1;
              if (tag_ev_pf_used[pipe]) used_inc = used_inc + 2'd1;
            end
          end
        end
      end

      // interval counters, the closing cycle's events included
      reg [CNT16_W-1:0] repl_q;
      reg [CNT16_W-1:0] hit_q;
      reg [CNT16_W-1:0] touch_q;
      reg [CNT16_W-1:0] issue_q;
      reg [CNT16_W-1:0] used_q;
      wire [CNT16_W:0] repl_sum = {1'b0, repl_q} + {{(CNT16_W - 1) {1'b0}}, repl_inc};
      wire [CNT16_W:0] hit_sum = {1'b0, hit_q} + {{(CNT16_W - 1) {1'b0}}, hit_inc};
      wire [CNT16_W:0] touch_sum = {1'b0, touch_q} + {{(CNT16_W - 1) {1'b0}}, touch_inc};
      wire [CNT16_W:0] issue_sum = {1'b0, issue_q} + {{(CNT16_W - 1) {1'b0}}, issue_inc};
      wire [CNT16_W:0] used_sum = {1'b0, used_q} + {{(CNT16_W - 1) {1'b0}}, used_inc};
      wire [CNT16_W-1:0] repl_sat = repl_sum[CNT16_W] ? CNT_FULL : repl_sum[CNT16_W-1:0];
      wire [CNT16_W-1:0] hit_sat = hit_sum[CNT16_W] ? CNT_FULL : hit_sum[CNT16_W-1:0];
      wire [CNT16_W-1:0] touch_sat = touch_sum[CNT16_W] ? CNT_FULL : touch_sum[CNT16_W-1:0];
      wire [CNT16_W-1:0] issue_sat = issue_sum[CNT16_W] ? CNT_FULL : issue_sum[CNT16_W-1:0];
      wire [CNT16_W-1:0] used_sat = used_sum[CNT16_W] ? CNT_FULL : used_sum[CNT16_W-1:0];
      wire close = ~restart & (repl_sum >= {1'b0, interval});

      always @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          repl_q  <= {CNT16_W{1'b0}};
          hit_q   <= {CNT16_W{1'b0}};
          touch_q <= {CNT16_W{1'b0}};
          issue_q <= {CNT16_W{1'b0}};
          used_q  <= {CNT16_W{1'b0}};
        end else if (restart || close) begin
          repl_q  <= {CNT16_W{1'b0}};
          hit_q   <= {CNT16_W{1'b0}};
          touch_q <= {CNT16_W{1'b0}};
          issue_q <= {CNT16_W{1'b0}};
          used_q  <= {CNT16_W{1'b0}};
        end else begin
          repl_q  <= repl_sat;
          hit_q   <= hit_sat;
          touch_q <= touch_sat;
          issue_q <= issue_sat;
          used_q  <= used_sat;
        end
      end

      // closed interval waiting for the divider
      reg pend_q;
      reg [PEND_W-1:0] pend_data_q;
      reg [CNT16_W-1:0] closes_q;

      always @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          pend_q <= 1'b0;
          pend_data_q <= {PEND_W{1'b0}};
          closes_q <= {CNT16_W{1'b0}};
        end else begin
          if (restart) pend_q <= 1'b0;
          else if (close) pend_q <= 1'b1;
          else if (div_take[p]) pend_q <= 1'b0;
          if (close) begin
            pend_data_q <= {cls, keep_pct, param_a, used_sat, issue_sat, touch_sat, hit_sat};
            closes_q <= closes_q + {{(CNT16_W - 1) {1'b0}}, 1'b1};
          end
        end
      end

      assign close_vec[p] = close;
      assign pend_vec[p] = pend_q;
      assign pend_flat[p*PEND_W+:PEND_W] = pend_data_q;

      // level, average and maximum
      reg [LEVEL_W-1:0] level_q;
      reg [CNT16_W-1:0] prev_q;
      reg [CNT16_W-1:0] max_q;
      reg [CNT16_W-1:0] raw_q;
      wire write_here = div_write && div_part_q == p[PART_W-1:0];

      always @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          level_q <= LEVEL_RESET;
          prev_q  <= {CNT16_W{1'b0}};
          max_q   <= {CNT16_W{1'b0}};
          raw_q   <= {CNT16_W{1'b0}};
        end else if (restart) begin
          level_q <= level_start;
          prev_q  <= {CNT16_W{1'b0}};
          max_q   <= {CNT16_W{1'b0}};
        end else if (write_here) begin
          level_q <= div_level_new;
          prev_q  <= div_prev_new;
          max_q   <= div_max_new;
          raw_q   <= div_raw_q;
        end
      end

      assign prev_flat[p*CNT16_W+:CNT16_W]  = prev_q;
      assign max_flat[p*CNT16_W+:CNT16_W]   = max_q;

      // register images
      assign thr_level[p*LEVEL_W+:LEVEL_W]  = level_q;
      assign thr_stat_level[p*REG_W+:REG_W] = {closes_q, {(CNT16_W - LEVEL_W) {1'b0}}, level_q};
      assign thr_stat_avg[p*REG_W+:REG_W]   = {max_q, prev_q};
      assign thr_stat_raw[p*REG_W+:REG_W]   = {{CNT16_W{1'b0}}, raw_q};
      assign thr_stat_cnt0[p*REG_W+:REG_W]  = {hit_q, repl_q};
      assign thr_stat_cnt1[p*REG_W+:REG_W]  = {{CNT16_W{1'b0}}, touch_q};
      assign thr_stat_cnt2[p*REG_W+:REG_W]  = {used_q, issue_q};

      /* verilator lint_off UNUSEDSIGNAL */
      wire unused_fields = &{1'b0, pf_reg, reuse_reg[REG_W-1:PHASE_LSB+PCT_W], reuse_reg[PHASE_LSB-1:DROP_LSB+PCT_W],
                             acc_reg[REG_W-1:PCT_W]};
      /* verilator lint_on UNUSEDSIGNAL */
    end
  endgenerate

  // closes are served lowest partition first
  reg [PART_W-1:0] sel_part;
  reg sel_any;

  always @(*) begin
    sel_part = {PART_W{1'b0}};
    sel_any  = 1'b0;
    for (k = PARTS - 1; k >= 0; k = k - 1) begin
      if (pend_vec[k]) begin
        sel_part = k[PART_W-1:0];
        sel_any  = 1'b1;
      end
    end
  end

  wire div_load = (div_state_q == ST_IDLE) && sel_any;
  wire [PEND_W-1:0] sel_data = pend_flat[sel_part*PEND_W+:PEND_W];
  wire [CNT16_W-1:0] sel_hits = sel_data[0+:CNT16_W];
  wire [CNT16_W-1:0] sel_touched = sel_data[CNT16_W+:CNT16_W];
  wire [CNT16_W-1:0] sel_issued = sel_data[2*CNT16_W+:CNT16_W];
  wire [CNT16_W-1:0] sel_used = sel_data[3*CNT16_W+:CNT16_W];
  wire [PCT_W-1:0] sel_param_a = sel_data[4*CNT16_W+:PCT_W];
  wire [PCT_W-1:0] sel_keep = sel_data[4*CNT16_W+PCT_W+:PCT_W];
  wire [1:0] sel_cls = sel_data[4*CNT16_W+2*PCT_W+:2];
  wire [CNT16_W-1:0] sel_prev = prev_flat[sel_part*CNT16_W+:CNT16_W];
  wire [CNT16_W-1:0] sel_max = max_flat[sel_part*CNT16_W+:CNT16_W];

  always @(*) begin
    div_take = {PARTS{1'b0}};
    div_take[sel_part] = div_load;
  end

  // quotient hits*256/touched, 16 bits after the saturation tests
  reg [STEP_W-1:0] div_step_q;
  reg [1:0] div_cls_q;
  reg div_sat_q;
  reg [CNT16_W-1:0] div_sat_val_q;
  reg [CNT16_W-1:0] div_den_q;
  reg [CNT16_W-1:0] div_rem_q;
  reg [CNT16_W-1:0] div_shift_q;
  reg [CNT16_W-1:0] div_quot_q;
  reg [CNT16_W-1:0] div_used_q;
  reg [CNT16_W-1:0] div_prev_q;
  reg [CNT16_W-1:0] div_max_q;
  reg [CNT16_W-1:0] div_avg_q;
  reg [PCT_W-1:0] mul_a_bits_q;
  reg [PCT_W-1:0] mul_b_bits_q;
  reg [CNT16_W-1:0] mul_a_cand_q;
  reg [PROD_W-1:0] mul_a_q;
  reg [PROD_W-1:0] mul_b_q;
  reg [PROD_W-1:0] scaled_q;

  wire [CNT16_W:0] rem_shift = {div_rem_q, div_shift_q[CNT16_W-1]};
  wire [CNT16_W:0] rem_diff = rem_shift - {1'b0, div_den_q};
  wire rem_fits = ~rem_diff[CNT16_W];
  wire [CNT16_W-1:0] rem_next = rem_fits ? rem_diff[CNT16_W-1:0] : rem_shift[CNT16_W-1:0];
  wire load_zero_den = sel_touched == {CNT16_W{1'b0}};
  wire load_over = ~load_zero_den && ({8'd0, sel_hits[15:8]} >= sel_touched);
  wire div_last = div_step_q == QUOT_STEPS[STEP_W-1:0] - 1'b1;
  wire [CNT16_W-1:0] raw_value = div_sat_q ? div_sat_val_q : div_quot_q;
  wire [CNT16_W-1:0] avg_value = {1'b0, raw_value[CNT16_W-1:1]} + {1'b0, div_prev_q[CNT16_W-1:1]} +
      {{(CNT16_W - 1) {1'b0}}, raw_value[0] & div_prev_q[0]};
  wire [CNT16_W-1:0] scale_in = (div_cls_q == CLS_ACCURACY) ? div_used_q : div_avg_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      div_state_q <= ST_IDLE;
      div_step_q <= {STEP_W{1'b0}};
      div_part_q <= {PART_W{1'b0}};
      div_discard_q <= 1'b0;
    end else begin
      case (div_state_q)
        ST_IDLE: begin
          if (sel_any) begin
            div_state_q <= ST_DIV;
            div_step_q <= {STEP_W{1'b0}};
            div_part_q <= sel_part;
            div_discard_q <= restart_vec[sel_part];
          end
        end
        ST_DIV: begin
          div_step_q <= div_step_q + 1'b1;
          if (div_last) div_state_q <= ST_AVG;
        end
        ST_AVG:   div_state_q <= ST_SCALE;
        ST_SCALE: div_state_q <= ST_DECIDE;
        default:  div_state_q <= ST_IDLE;
      endcase
      if (div_state_q != ST_IDLE && restart_vec[div_part_q]) div_discard_q <= 1'b1;
    end
  end

  always @(posedge clk) begin
    if (div_load) begin
      div_cls_q <= sel_cls;
      div_sat_q <= load_zero_den | load_over;
      div_sat_val_q <= (load_zero_den && sel_hits == {CNT16_W{1'b0}}) ? {CNT16_W{1'b0}} : CNT_FULL;
      div_den_q <= sel_touched;
      div_rem_q <= {8'd0, sel_hits[15:8]};
      div_shift_q <= {sel_hits[7:0], 8'd0};
      div_quot_q <= {CNT16_W{1'b0}};
      div_used_q <= sel_used;
      div_prev_q <= sel_prev;
      div_max_q <= sel_max;
      mul_a_cand_q <= (sel_cls == CLS_ACCURACY) ? sel_issued : sel_max;
      mul_a_bits_q <= sel_param_a;
      mul_b_bits_q <= sel_keep;
      mul_a_q <= {PROD_W{1'b0}};
      mul_b_q <= {PROD_W{1'b0}};
    end
    if (div_state_q == ST_DIV) begin
      div_rem_q   <= rem_next;
      div_shift_q <= {div_shift_q[CNT16_W-2:0], 1'b0};
      div_quot_q  <= {div_quot_q[CNT16_W-2:0], rem_fits};
      // percentage products, one multiplier bit per step, msb first
      if (div_step_q < PCT_W[STEP_W-1:0]) begin
        mul_a_q <= {mul_a_q[PROD_W-2:0], 1'b0} + (mul_a_bits_q[PCT_W-1] ? {{PCT_W{1'b0}}, mul_a_cand_q} : {PROD_W{1'b0}});
        mul_b_q <= {mul_b_q[PROD_W-2:0], 1'b0} + (mul_b_bits_q[PCT_W-1] ? {{PCT_W{1'b0}}, div_prev_q} : {PROD_W{1'b0}});
        mul_a_bits_q <= {mul_a_bits_q[PCT_W-2:0], 1'b0};
        mul_b_bits_q <= {mul_b_bits_q[PCT_W-2:0], 1'b0};
      end
    end
    if (div_state_q == ST_AVG) begin
      div_raw_q <= raw_value;
      div_avg_q <= avg_value;
    end
    if (div_state_q == ST_SCALE) begin
      scaled_q <= {1'b0, scale_in, 6'd0} + {2'b0, scale_in, 5'd0} + {5'b0, scale_in, 2'd0};
    end
  end

  // level rules
  wire [LEVEL_W-1:0] cur_level = thr_level[div_part_q*LEVEL_W+:LEVEL_W];
  wire [LEVEL_W-1:0] level_up = (cur_level >= LEVEL_TOP) ? LEVEL_TOP : cur_level + 1'b1;
  wire [LEVEL_W-1:0] level_down = (cur_level == {LEVEL_W{1'b0}}) ? {LEVEL_W{1'b0}} : cur_level - 1'b1;
  wire phase_change = scaled_q <= mul_a_q;
  wire dropped = scaled_q < mul_b_q;
  wire accurate = scaled_q >= mul_a_q;
  reg div_phase;

  always @(*) begin
    div_level_new = cur_level;
    div_prev_new = div_prev_q;
    div_max_new = div_max_q;
    div_phase = 1'b0;
    case (div_cls_q)
      CLS_REUSE: begin
        if (phase_change) begin
          div_phase = 1'b1;
          div_level_new = level_up;
          div_prev_new = div_raw_q;
          div_max_new = div_raw_q;
        end else begin
          div_level_new = dropped ? level_down : level_up;
          div_prev_new  = div_avg_q;
          div_max_new   = (div_avg_q > div_max_q) ? div_avg_q : div_max_q;
        end
      end
      CLS_ACCURACY: div_level_new = accurate ? level_up : level_down;
      default: div_level_new = cur_level;
    endcase
  end

  assign div_write = (div_state_q == ST_DECIDE) && !div_discard_q && !restart_vec[div_part_q];

  // interval monitor
  reg mon_valid_q;
  reg [PART_W-1:0] mon_part_q;
  reg [LEVEL_W-1:0] mon_level_q;
  reg [CNT16_W-1:0] mon_raw_q;
  reg [CNT16_W-1:0] mon_avg_q;
  reg [CNT16_W-1:0] mon_max_q;
  reg mon_phase_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) mon_valid_q <= 1'b0;
    else mon_valid_q <= div_write;
  end

  always @(posedge clk) begin
    if (div_write) begin
      mon_part_q  <= div_part_q;
      mon_level_q <= div_level_new;
      mon_raw_q   <= div_raw_q;
      mon_avg_q   <= (div_cls_q == CLS_REUSE) ? div_avg_q : div_prev_q;
      mon_max_q   <= div_max_new;
      mon_phase_q <= div_phase;
    end
  end

  assign thr_mon_valid = mon_valid_q;
  assign thr_mon_part  = mon_part_q;
  assign thr_mon_level = mon_level_q;
  assign thr_mon_reuse = mon_raw_q;
  assign thr_mon_avg   = mon_avg_q;
  assign thr_mon_max   = mon_max_q;
  assign thr_mon_phase = mon_phase_q;

endmodule
