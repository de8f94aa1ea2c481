module mth_laser
  import mth_pkg::*;
(
    input  logic                         i_clk,
    input  logic                         i_rst_n,
    input  logic                         i_launch,
    input  shot_t                        i_shot,
    input  cfg_t                         i_cfg,
    input  logic                         i_valid,
    input  logic                         i_first,
    input  logic                         i_clip,
    input  logic     [       CHIP_W-1:0] i_i,
    input  logic     [       CHIP_W-1:0] i_q,
    output logic                         o_valid,
    output logic                         o_first,
    output logic     [        NCO_W-1:0] o_angle,
    output logic                         o_locked,
    output logic     [LASER_STAGE_W-1:0] o_stage,
    output logic     [             31:0] o_freq,
    output logic     [        MAG_W-1:0] o_mag,
    output logic                         o_verdict_valid,
    output logic     [       SHOT_W-1:0] o_verdict_shot,
    output trailer_t                     o_verdict,
    output logic                         o_degraded
);

  localparam int LASER_LATENCY = 15;

  // clocks after the i_valid of a chip
  localparam int FOLD_STEPS = CHIP_SAMPLES;
  localparam int PREDICT_TERMS = 4;
  localparam int PREDICT_LOW_FIRST = 3;
  localparam int PREDICT_LOW_LAST = PREDICT_LOW_FIRST + PREDICT_TERMS - 1;
  localparam int PREDICT_HIGH_FIRST = 4;
  localparam int PREDICT_HIGH_LAST = PREDICT_HIGH_FIRST + PREDICT_TERMS - 1;
  localparam int PHASE_STEP = 8;
  localparam int TRACK_LOW = 9;
  localparam int TRACK_HIGH = 10;
  localparam int SHOT_STEP = 11;
  localparam int GAIN_FIRST = 9;
  localparam int GAIN_STEPS = LASER_GAIN_W / 2;
  localparam int STEP_W = 3;

  // prediction, p in the upper 40 bits of a 64-bit sum
  localparam int PREDICT_W = 64;
  localparam int HALF_W = PREDICT_W / 2;
  localparam int FRACTION_W = PREDICT_W - LASER_TRACK_W;
  localparam int PHASE_LOW_W = HALF_W - FRACTION_W;
  localparam int GAP_W = 4;

  // loop
  localparam int FREQ_LOW_W = 27;
  localparam int FREQ_HIGH_W = LASER_FREQ_W - FREQ_LOW_W;
  localparam int FREQ_STEP_W = LASER_FREQ_W + 1;
  localparam int PHASE_SHIFT_BASE = 24;
  localparam int FREQ_SHIFT_BASE = 45;
  localparam int SHIFT_AMOUNT_W = 6;
  localparam int LOOP_SHIFT_W = 5;
  localparam int AID_FREQ_SHIFT = 31;
  localparam int AID_SUM_LIMIT_W = LASER_FREQ_W - AID_FREQ_SHIFT;
  localparam int FREQ_OUT_SHIFT = 29;
  localparam logic [LASER_FREQ_W-1:0] FREQ_MAX = {1'b0, {(LASER_FREQ_W - 1) {1'b1}}};
  localparam logic [LASER_FREQ_W-1:0] FREQ_MIN = {1'b1, {(LASER_FREQ_W - 1) {1'b0}}};

  // aid, lock window and dwell
  localparam int TALLY_W = 30;
  localparam int COUNT_W = 14;
  localparam int STAGE_COUNT_W = 25;
  localparam int DWELL_CONSTANTS = 3;
  localparam logic [COUNT_W-1:0] AID_LAST = COUNT_W'((1 << 14) - 1);
  localparam logic [COUNT_W-1:0] WINDOW_LAST = COUNT_W'((1 << 10) - 1);
  localparam logic [TALLY_W-1:0] SKIP_WEIGHT = TALLY_W'(1 << 14);
  localparam logic [TALLY_W-1:0] UNLOCK_SUM = TALLY_W'(1 << 23);
  localparam logic [TALLY_W-1:0] LOCK_SUM = TALLY_W'(1 << 22);

  localparam logic [LASER_STAGE_W-1:0] STAGE_AID = 2'd0;
  localparam logic [LASER_STAGE_W-1:0] STAGE_WIDE = 2'd1;
  localparam logic [LASER_STAGE_W-1:0] STAGE_NARROW = 2'd2;

  // chip tokens
  logic [LASER_LATENCY:1] pipe_r;
  logic [STEP_W-1:0] fold_step;

  // chip front, held for 8 clocks
  logic [GAP_W-1:0] gap_r;
  logic [GAP_W-1:0] chip_gap;
  logic clip_r;
  logic first_r;
  logic regular_r;
  logic [2:0] extra_r;
  logic [AUX_MIN_W-1:0] aux_min_r;
  logic [LASER_BANDWIDTH_W-1:0] bandwidth_r;
  logic enable_r;
  logic change_r;

  // phase step
  logic folding;
  logic [MAG_W-1:0] mag;
  logic skip;
  logic [LASER_PHASE_W-1:0] phase;
  logic [LASER_PHASE_W-1:0] reference;
  logic [LASER_PHASE_W-1:0] difference;
  logic counted;

  // chip back, held for 8 clocks
  logic [MAG_W-1:0] mag_r;
  logic [LASER_PHASE_W-1:0] a_prev_r;
  logic [LASER_PHASE_W-1:0] residual_r;
  logic aid_r;
  logic skip_r;
  logic counted_r;
  logic first_out_r;
  logic [SHIFT_AMOUNT_W-1:0] phase_shift_r;
  logic [SHIFT_AMOUNT_W-1:0] freq_shift_r;
  logic [LOOP_SHIFT_W-1:0] wide_shift_r;
  logic [STAGE_COUNT_W-1:0] dwell_limit_r;
  logic change_back_r;
  logic prev_skip_r;
  logic prev_seen_r;

  // prediction sum
  logic [HALF_W-1:0] acc_low_r;
  logic [HALF_W-1:0] acc_high_r;
  logic carry_r;
  logic [PREDICT_W-1:0] freq_wide;
  logic [PREDICT_TERMS-1:0][PREDICT_W-1:0] predict_terms;
  logic [HALF_W-1:0] term_low;
  logic [HALF_W-1:0] term_high;
  logic [PHASE_LOW_W:0] phase_low;
  logic [HALF_W-1:0] high_operand;
  logic [HALF_W:0] low_sum;
  logic [HALF_W-1:0] high_sum;
  logic low_busy;
  logic high_busy;

  // loop
  logic [LASER_STAGE_W-1:0] stage_r;
  logic [LASER_STAGE_W-1:0] stage_nxt;
  logic locked_r;
  logic locked_nxt;
  logic locked_shown_r;
  logic [LASER_FREQ_W-1:0] f_r;
  logic freq_carry_r;
  logic [LASER_PHASE_W-1:0] used;
  logic [LOOP_SHIFT_W-1:0] loop_shift;
  logic [SHIFT_AMOUNT_W-1:0] phase_shift;
  logic [SHIFT_AMOUNT_W-1:0] freq_shift;
  logic [LASER_TRACK_W-1:0] phase_step;
  logic [FREQ_STEP_W-1:0] freq_step;
  logic [FREQ_LOW_W:0] freq_low;
  logic [FREQ_HIGH_W:0] freq_high;
  logic freq_over;
  logic [LASER_FREQ_W-1:0] aid_freq;
  logic aid_clamped;
  logic [TALLY_W-1:0] tally_r;
  logic [TALLY_W-1:0] tally_add;
  logic [LASER_PHASE_W:0] residual_wide;
  logic [LASER_PHASE_W:0] residual_abs;
  logic [COUNT_W-1:0] count_r;
  logic [STAGE_COUNT_W-1:0] stage_count_r;
  logic wide_done;
  logic dwell_full;
  logic dwell_restart;
  logic window_failed;
  logic aid_done;
  logic aid_end_r;
  logic window_end_r;

  // correction sum
  logic shot_applied;
  logic [LASER_GAIN_W-1:0] shot_gain;
  logic [LASER_SUM_W-1:0] phi_r;
  logic [LASER_SUM_W-1:0] phi_base;
  logic [LASER_SUM_W-1:0] multiplicand;
  logic [1:0] digit;

  // the bank carries fields for every unit
  logic unused_inputs;

  assign unused_inputs = ^i_cfg;

  // chip tokens
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      pipe_r <= '0;
    end else begin
      pipe_r <= {pipe_r[LASER_LATENCY-1:1], i_valid};
    end
  end

  always_comb begin
    fold_step = '0;
    for (int step = 1; step < FOLD_STEPS; step++) begin
      if (pipe_r[step]) begin
        fold_step = STEP_W'(step);
      end
    end
  end

  // clocks since the previous chip, 0 until the first chip
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      gap_r <= '0;
    end else if (i_valid) begin
      gap_r <= GAP_W'(1);
    end else if (gap_r != '0 && gap_r != '1) begin
      gap_r <= gap_r + 1'b1;
    end
  end

  assign chip_gap = (gap_r == '0) ? GAP_W'(CHIP_SAMPLES) : gap_r;

  // chip front
  always_ff @(posedge i_clk) begin
    if (i_valid) begin
      clip_r <= i_clip;
      first_r <= i_first;
      regular_r <= (chip_gap == GAP_W'(CHIP_SAMPLES));
      extra_r <= chip_gap[2:0];
      aux_min_r <= i_cfg.aux_min;
    end
  end

  // a new bandwidth or a set enable restarts the dwell
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      bandwidth_r <= '0;
      enable_r <= 1'b0;
      change_r <= 1'b0;
    end else if (i_valid) begin
      bandwidth_r <= i_cfg.laser_bandwidth;
      enable_r <= i_cfg.laser_enable;
      change_r <= (i_cfg.laser_bandwidth != bandwidth_r) || (i_cfg.laser_enable && !enable_r);
    end
  end

  // phase and magnitude of the chip, two CORDIC stages per clock
  assign folding = |pipe_r[FOLD_STEPS-1:1];

  mth_laser_vector #(
      .STEP_W(STEP_W)
  ) u_vector (
      .i_clk(i_clk),
      .i_rst_n(i_rst_n),
      .i_valid(i_valid),
      .i_folding(folding),
      .i_step(fold_step),
      .i_i(i_i),
      .i_q(i_q),
      .o_phase(phase),
      .o_mag(mag)
  );

  // skip and residual
  always_comb begin
    skip = clip_r || (mag < {aux_min_r, 4'b0});
    reference = (stage_r == STAGE_AID) ? a_prev_r : acc_high_r[HALF_W-1-:LASER_PHASE_W];
    difference = phase - reference;
    counted = (stage_r == STAGE_AID) && !skip && !prev_skip_r && prev_seen_r && regular_r;
    loop_shift = LOOP_SHIFT_W'(LASER_SHIFT_BASE) + LOOP_SHIFT_W'(bandwidth_r);
    if (stage_r == STAGE_WIDE) begin
      phase_shift = SHIFT_AMOUNT_W'(PHASE_SHIFT_BASE + 4) - SHIFT_AMOUNT_W'(loop_shift);
      freq_shift  = SHIFT_AMOUNT_W'(FREQ_SHIFT_BASE + 7) - SHIFT_AMOUNT_W'({loop_shift, 1'b0});
    end else begin
      phase_shift = SHIFT_AMOUNT_W'(PHASE_SHIFT_BASE) - SHIFT_AMOUNT_W'(loop_shift);
      freq_shift  = SHIFT_AMOUNT_W'(FREQ_SHIFT_BASE - 1) - SHIFT_AMOUNT_W'({loop_shift, 1'b0});
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      mag_r <= '0;
    end else if (pipe_r[PHASE_STEP]) begin
      mag_r <= mag;
    end
  end

  always_ff @(posedge i_clk) begin
    if (pipe_r[PHASE_STEP]) begin
      a_prev_r <= phase;
      residual_r <= (stage_r != STAGE_AID && skip) ? '0 : difference;
      aid_r <= (stage_r == STAGE_AID);
      skip_r <= skip;
      counted_r <= counted;
      first_out_r <= first_r;
      phase_shift_r <= phase_shift;
      freq_shift_r <= freq_shift;
      wide_shift_r <= loop_shift + 1'b1;
      dwell_limit_r <= STAGE_COUNT_W'(DWELL_CONSTANTS) << (loop_shift + 1'b1);
      change_back_r <= change_r;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      prev_skip_r <= 1'b0;
      prev_seen_r <= 1'b0;
    end else if (pipe_r[TRACK_HIGH] && stage_nxt == STAGE_AID && stage_r != STAGE_AID) begin
      prev_seen_r <= 1'b0;
    end else if (pipe_r[PHASE_STEP]) begin
      prev_skip_r <= skip;
      prev_seen_r <= prev_seen_r || (stage_r == STAGE_AID);
    end
  end

  // loop steps
  always_comb begin
    used = aid_r ? '0 : residual_r;
    phase_step = LASER_TRACK_W'($signed(used)) << phase_shift_r;
    freq_step = FREQ_STEP_W'($signed(used)) << freq_shift_r;
  end

  // prediction sum and phase update, low half one clock ahead
  always_comb begin
    freq_wide = PREDICT_W'($signed(f_r));
    predict_terms[0] = freq_wide << 3;
    for (int bit_index = 0; bit_index < 3; bit_index++) begin
      predict_terms[bit_index+1] = extra_r[bit_index] ? freq_wide << bit_index : '0;
    end
    term_low  = '0;
    term_high = '0;
    for (int term = 0; term < PREDICT_TERMS; term++) begin
      if (pipe_r[PREDICT_LOW_FIRST+term]) begin
        term_low = term_low | predict_terms[term][HALF_W-1:0];
      end
      if (pipe_r[PREDICT_HIGH_FIRST+term]) begin
        term_high = term_high | predict_terms[term][PREDICT_W-1:HALF_W];
      end
    end
    low_busy  = |pipe_r[PREDICT_LOW_LAST:PREDICT_LOW_FIRST];
    high_busy = (|pipe_r[PREDICT_HIGH_LAST:PREDICT_HIGH_FIRST]) || pipe_r[TRACK_HIGH];
    if (pipe_r[TRACK_HIGH]) begin
      high_operand = phase_step[LASER_TRACK_W-1:PHASE_LOW_W];
    end else begin
      high_operand = term_high;
    end
    low_sum   = {1'b0, acc_low_r} + {1'b0, term_low};
    phase_low = {1'b0, acc_low_r[HALF_W-1:FRACTION_W]} + {1'b0, phase_step[PHASE_LOW_W-1:0]};
    high_sum  = acc_high_r + high_operand + HALF_W'(carry_r);
    aid_done  = counted_r && (count_r == AID_LAST);
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      acc_low_r <= '0;
      acc_high_r <= '0;
      carry_r <= 1'b0;
    end else begin
      if (pipe_r[TRACK_LOW]) begin
        carry_r   <= phase_low[PHASE_LOW_W];
        acc_low_r <= aid_done ? '0 : {phase_low[PHASE_LOW_W-1:0], FRACTION_W'(0)};
      end else if (low_busy) begin
        carry_r   <= low_sum[HALF_W];
        acc_low_r <= low_sum[HALF_W-1:0];
      end
      if (high_busy) begin
        if (pipe_r[TRACK_HIGH] && aid_end_r) begin
          acc_high_r <= {a_prev_r, (HALF_W - LASER_PHASE_W)'(0)};
        end else begin
          acc_high_r <= high_sum;
        end
      end
    end
  end

  // frequency update
  always_comb begin
    freq_low = {1'b0, f_r[FREQ_LOW_W-1:0]} + {1'b0, freq_step[FREQ_LOW_W-1:0]};
    freq_high = {f_r[LASER_FREQ_W-1], f_r[LASER_FREQ_W-1:FREQ_LOW_W]} +
        freq_step[FREQ_STEP_W-1:FREQ_LOW_W] + (FREQ_HIGH_W + 1)'(freq_carry_r);
    freq_over = freq_high[FREQ_HIGH_W] != freq_high[FREQ_HIGH_W-1];
    aid_clamped = 1'b1;
    if ($signed(tally_r) >= $signed(TALLY_W'(1 << (AID_SUM_LIMIT_W - 1)))) begin
      aid_freq = FREQ_MAX;
    end else if ($signed(tally_r) < -$signed(TALLY_W'(1 << (AID_SUM_LIMIT_W - 1)))) begin
      aid_freq = FREQ_MIN;
    end else begin
      aid_freq = {tally_r[AID_SUM_LIMIT_W-1:0], AID_FREQ_SHIFT'(0)};
      aid_clamped = 1'b0;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      f_r <= '0;
      freq_carry_r <= 1'b0;
    end else if (pipe_r[TRACK_LOW]) begin
      f_r[FREQ_LOW_W-1:0] <= freq_low[FREQ_LOW_W-1:0];
      freq_carry_r <= freq_low[FREQ_LOW_W];
    end else if (pipe_r[TRACK_HIGH]) begin
      if (aid_end_r) begin
        f_r <= aid_freq;
      end else if (freq_over) begin
        f_r <= freq_high[FREQ_HIGH_W] ? FREQ_MIN : FREQ_MAX;
      end else begin
        f_r[LASER_FREQ_W-1:FREQ_LOW_W] <= freq_high[FREQ_HIGH_W-1:0];
      end
    end
  end

  // The aid sum D and count K share their registers with the lock window's
  // W and chip count, because stage 0 holds the window at 0.
  always_comb begin
    residual_wide = (LASER_PHASE_W + 1)'($signed(residual_r));
    residual_abs  = residual_r[LASER_PHASE_W-1] ? -residual_wide : residual_wide;
    if (aid_r) begin
      tally_add = counted_r ? TALLY_W'($signed(residual_r)) : '0;
    end else if (skip_r) begin
      tally_add = SKIP_WEIGHT;
    end else begin
      tally_add = TALLY_W'(residual_abs);
    end
    wide_done = (stage_count_r >> wide_shift_r) != '0;
    dwell_full = (stage_count_r >= dwell_limit_r);
    window_failed = window_end_r && (tally_r >= LOCK_SUM);
    dwell_restart = (stage_r == STAGE_NARROW) && (change_back_r || window_failed);
  end

  // T of the wide stage and the dwell count C of the narrow stage share a
  // register, because each stage uses only its own
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      tally_r <= '0;
      count_r <= '0;
      stage_count_r <= '0;
      aid_end_r <= 1'b0;
      window_end_r <= 1'b0;
    end else if (pipe_r[TRACK_LOW]) begin
      tally_r <= tally_r + tally_add;
      count_r <= count_r + COUNT_W'(!aid_r || counted_r);
      if (stage_r == STAGE_WIDE || (stage_r == STAGE_NARROW && !dwell_full)) begin
        stage_count_r <= stage_count_r + 1'b1;
      end
      aid_end_r <= aid_done;
      window_end_r <= !aid_r && (count_r == WINDOW_LAST);
    end else if (pipe_r[TRACK_HIGH]) begin
      if (aid_end_r || window_end_r) begin
        tally_r <= '0;
        count_r <= '0;
      end
      if (aid_end_r || dwell_restart || (stage_r == STAGE_WIDE && stage_nxt == STAGE_NARROW)) begin
        stage_count_r <= '0;
      end
    end
  end

  // stage and lock
  always_comb begin
    stage_nxt  = stage_r;
    locked_nxt = locked_r;
    if (aid_end_r) begin
      stage_nxt = STAGE_WIDE;
    end else if (stage_r == STAGE_WIDE && wide_done) begin
      stage_nxt = STAGE_NARROW;
    end
    if (window_end_r) begin
      if (tally_r >= UNLOCK_SUM) begin
        stage_nxt  = STAGE_AID;
        locked_nxt = 1'b0;
      end else begin
        locked_nxt = (tally_r < LOCK_SUM) && (stage_r == STAGE_NARROW) && dwell_full;
      end
    end
    if (change_back_r) begin
      locked_nxt = 1'b0;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      stage_r  <= STAGE_AID;
      locked_r <= 1'b0;
    end else if (pipe_r[TRACK_HIGH]) begin
      stage_r  <= stage_nxt;
      locked_r <= locked_nxt;
    end
  end

  // o_locked changes with the o_valid of its chip
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      locked_shown_r <= 1'b0;
    end else if (pipe_r[LASER_LATENCY-1]) begin
      locked_shown_r <= locked_r;
    end
  end

  // correction sum, G * e two gain bits per clock
  always_comb begin
    phi_base = (pipe_r[GAIN_FIRST] && first_out_r) ? '0 : phi_r;
    multiplicand = '0;
    digit = '0;
    for (int step = 0; step < GAIN_STEPS; step++) begin
      if (pipe_r[GAIN_FIRST+step]) begin
        multiplicand = multiplicand | (LASER_SUM_W'($signed(used)) << (2 * step));
        digit = digit | shot_gain[2*step+:2];
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      phi_r <= '0;
    end else if (|pipe_r[GAIN_FIRST+GAIN_STEPS-1:GAIN_FIRST]) begin
      phi_r <= phi_base + (digit[0] ? multiplicand : '0) + (digit[1] ? multiplicand << 1 : '0);
    end
  end

  // shot record, window and verdict, once the chip's lock is known
  mth_laser_shot u_shot (
      .i_clk(i_clk),
      .i_rst_n(i_rst_n),
      .i_launch(i_launch),
      .i_shot(i_shot),
      .i_chip(pipe_r[SHOT_STEP]),
      .i_chip_locked(locked_r),
      .i_first(first_out_r),
      .i_skip(skip_r),
      .o_applied(shot_applied),
      .o_gain(shot_gain),
      .o_verdict_valid(o_verdict_valid),
      .o_verdict_shot(o_verdict_shot),
      .o_verdict(o_verdict),
      .o_degraded(o_degraded)
  );

  assign o_valid = pipe_r[LASER_LATENCY];
  assign o_first = pipe_r[LASER_LATENCY] && first_out_r;
  assign o_angle = shot_applied ? phi_r[LASER_SUM_W-1-:NCO_W] : '0;
  assign o_locked = locked_shown_r;
  assign o_stage = stage_r;
  assign o_freq = 32'($signed(f_r[LASER_FREQ_W-1:FREQ_OUT_SHIFT]));
  assign o_mag = mag_r;

`ifndef SYNTHESIS
  a_control_known :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !$isunknown(
      {i_valid, i_launch, o_valid, stage_r, locked_r}
  ))
  else $error("mth_laser: unknown control");

  a_chip_fields_known :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_valid |-> !$isunknown(
      {i_first, i_clip, i_i, i_q, i_cfg.aux_min, i_cfg.laser_bandwidth}
  ))
  else $error("mth_laser: unknown chip");

  a_output_latency :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_valid |-> ##LASER_LATENCY o_valid)
  else $error("mth_laser: chip output missing");

  a_output_from_chip :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !i_valid |-> ##LASER_LATENCY !o_valid)
  else $error("mth_laser: output without a chip");

  a_chip_spacing :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_valid |=> !i_valid [* FOLD_STEPS - 1])
  else $error("mth_laser: aux chips closer than 8 clocks");

  a_launch_clear_of_first :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_valid && i_first |=> !i_launch [* SHOT_STEP - 1])
  else $error("mth_laser: launch within 10 clocks after a chip 0");

  a_bandwidth_legal :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_valid |-> i_cfg.laser_bandwidth >= LASER_BANDWIDTH_W'(LASER_BANDWIDTH_MIN) &&
      i_cfg.laser_bandwidth <= LASER_BANDWIDTH_W'(LASER_BANDWIDTH_MAX))
  else $error("mth_laser: bandwidth out of range");

  a_stage_legal :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) stage_r != 2'd3)
  else $error("mth_laser: illegal stage");

  a_freq_clamped_low :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    pipe_r[TRACK_HIGH] && !aid_end_r && freq_over && freq_high[FREQ_HIGH_W] |=> f_r == FREQ_MIN)
  else $error("mth_laser: frequency not clamped at its minimum");

  a_freq_clamped_high :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    pipe_r[TRACK_HIGH] && !aid_end_r && freq_over && !freq_high[FREQ_HIGH_W] |=> f_r == FREQ_MAX)
  else $error("mth_laser: frequency not clamped at its maximum");

  a_locked_in_narrow :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) locked_r |-> stage_r == STAGE_NARROW)
  else $error("mth_laser: locked outside the narrow stage");

  // The dwell is counted again here, apart from the register that it shares
  // with T, and the shown lock of an applied A must carry a full one.
  localparam int CHECK_RUN_W = STAGE_COUNT_W + 1;

  function automatic logic [CHECK_RUN_W-1:0] check_dwell(logic [LASER_BANDWIDTH_W-1:0] bandwidth);
    return CHECK_RUN_W'(DWELL_CONSTANTS) << (LASER_SHIFT_BASE + 1 + int'(bandwidth));
  endfunction

  logic [      CHECK_RUN_W-1:0] check_run_r;
  logic [      CHECK_RUN_W-1:0] check_shown_run_r;
  logic [LASER_BANDWIDTH_W-1:0] check_bandwidth_r;
  logic [LASER_BANDWIDTH_W-1:0] check_shown_bandwidth_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      check_run_r <= '0;
      check_shown_run_r <= '0;
      check_bandwidth_r <= '0;
      check_shown_bandwidth_r <= '0;
    end else begin
      if (pipe_r[PHASE_STEP]) begin
        check_bandwidth_r <= bandwidth_r;
      end
      if (pipe_r[TRACK_HIGH]) begin
        if (stage_r != STAGE_NARROW || change_back_r || window_failed) begin
          check_run_r <= '0;
        end else if (check_run_r != '1) begin
          check_run_r <= check_run_r + 1'b1;
        end
      end
      if (pipe_r[LASER_LATENCY-1]) begin
        check_shown_run_r <= check_run_r;
        check_shown_bandwidth_r <= check_bandwidth_r;
      end
    end
  end

  a_lock_after_dwell :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    pipe_r[TRACK_HIGH] && locked_nxt |->
      (CHECK_RUN_W + 1)'(check_run_r) + 1'b1 >= (CHECK_RUN_W + 1)'(check_dwell(
      check_bandwidth_r
  )) && !change_back_r)
  else $error("mth_laser: locked before a full dwell in the narrow stage");

  a_applied_after_dwell :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_launch && !i_shot.code_b && i_shot.laser_apply && $past(
      o_locked && i_rst_n
  ) |-> $past(
      check_shown_run_r
  ) >= check_dwell(
      i_shot.cfg.laser_bandwidth
  ) && $past(
      check_shown_bandwidth_r
  ) == i_shot.cfg.laser_bandwidth)
  else $error("mth_laser: applied A without a full dwell at the bandwidth of its record");

  // The verdict's APPLIED is traced to the record of the launch before its B,
  // which is the pair's A. The launches after that B up to its verdict are
  // few, because the next chip 0 closes its window.
  localparam int HISTORY = 4;

  logic [HISTORY-1:0][SHOT_W-1:0] history_shot_r;
  logic [HISTORY-1:0] history_a_r;
  logic [HISTORY-1:0] history_apply_r;
  logic [HISTORY-1:0] history_valid_r;
  logic record_found;
  logic record_apply;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      history_shot_r <= '0;
      history_a_r <= '0;
      history_apply_r <= '0;
      history_valid_r <= '0;
    end else if (i_launch) begin
      history_shot_r <= {history_shot_r[HISTORY-2:0], i_shot.shot};
      history_a_r <= {history_a_r[HISTORY-2:0], !i_shot.code_b};
      history_apply_r <= {history_apply_r[HISTORY-2:0], i_shot.laser_apply};
      history_valid_r <= {history_valid_r[HISTORY-2:0], 1'b1};
    end
  end

  always_comb begin
    record_found = 1'b0;
    record_apply = 1'b0;
    for (int entry = 0; entry < HISTORY - 1; entry++) begin
      if (history_valid_r[entry+1] && !history_a_r[entry] && history_a_r[entry+1] &&
          history_shot_r[entry] == o_verdict_shot) begin
        record_found = 1'b1;
        record_apply = history_apply_r[entry+1];
      end
    end
  end

  a_applied_from_record :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    o_verdict_valid |-> record_found && (o_verdict.applied == record_apply))
  else $error("mth_laser: trailer APPLIED differs from laser_apply of the pair's A record");

  cover_laser_aid_to_wide :
  cover property (@(posedge i_clk) disable iff (!i_rst_n)
    pipe_r[TRACK_HIGH] && stage_r == STAGE_AID && stage_nxt == STAGE_WIDE);
  cover_laser_wide_to_narrow :
  cover property (@(posedge i_clk) disable iff (!i_rst_n)
    pipe_r[TRACK_HIGH] && stage_r == STAGE_WIDE && stage_nxt == STAGE_NARROW);
  cover_laser_relock :
  cover property (@(posedge i_clk) disable iff (!i_rst_n)
    pipe_r[TRACK_HIGH] && stage_r == STAGE_NARROW && stage_nxt == STAGE_AID);
  cover_laser_skipped_chip :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) pipe_r[TRACK_LOW] && !aid_r && skip_r);
  cover_laser_aid_realigned :
  cover property (@(posedge i_clk) disable iff (!i_rst_n)
    pipe_r[PHASE_STEP] && stage_r == STAGE_AID && prev_seen_r && !regular_r);
  cover_laser_loop_realigned :
  cover property (@(posedge i_clk) disable iff (!i_rst_n)
    pipe_r[PHASE_STEP] && stage_r != STAGE_AID && !skip && !regular_r);
  cover_laser_freq_clamp :
  cover property (@(posedge i_clk) disable iff (!i_rst_n)
    pipe_r[TRACK_HIGH] && (aid_end_r ? aid_clamped : freq_over));
  cover_laser_dwell_changed :
  cover property (@(posedge i_clk) disable iff (!i_rst_n)
    pipe_r[TRACK_HIGH] && stage_r == STAGE_NARROW && change_back_r);
  cover_laser_dwell_failed :
  cover property (@(posedge i_clk) disable iff (!i_rst_n)
    pipe_r[TRACK_HIGH] && stage_r == STAGE_NARROW && window_failed && tally_r < UNLOCK_SUM);
  cover_laser_locked_after_dwell :
  cover property (@(posedge i_clk) disable iff (!i_rst_n)
    pipe_r[TRACK_HIGH] && locked_nxt && !locked_r);
`endif

endmodule
