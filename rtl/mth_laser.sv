module mth_laser
  import mth_pkg::*;
  import mth_cordic_pkg::*;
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
    output logic     [       SHOT_W-1:0] o_verdict_pair,
    output trailer_t                     o_verdict,
    output logic                         o_degraded
);

  localparam int LASER_LATENCY = 15;

  // clocks after the i_valid of a chip
  localparam int FOLD_STEPS = CHIP_SAMPLES;
  localparam int PREDICT_LOW_FIRST = 3;
  localparam int PREDICT_LOW_LAST = 6;
  localparam int PREDICT_HIGH_FIRST = 4;
  localparam int PREDICT_HIGH_LAST = 7;
  localparam int PHASE_STEP = 8;
  localparam int TRACK_LOW = 9;
  localparam int TRACK_HIGH = 10;
  localparam int GAIN_FIRST = 9;
  localparam int GAIN_STEPS = LASER_GAIN_W / 2;
  localparam int STEP_W = 3;

  // vectoring
  localparam int XY_W = 18;
  localparam int TURN_W = 18;
  localparam int CORDIC_STAGES = 2 * FOLD_STEPS;
  localparam int SHIFT_W = 4;
  localparam logic [TURN_W-1:0] HALF_TURN = TURN_W'(1 << (TURN_W - 1));
  localparam logic [MAG_W-1:0] MAG_MAX = '1;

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

  // aid and lock window
  localparam int TALLY_W = 30;
  localparam int COUNT_W = 14;
  localparam int WIDE_W = 24;
  localparam logic [COUNT_W-1:0] AID_LAST = COUNT_W'((1 << 14) - 1);
  localparam logic [COUNT_W-1:0] WINDOW_LAST = COUNT_W'((1 << 10) - 1);
  localparam logic [TALLY_W-1:0] SKIP_WEIGHT = TALLY_W'(1 << 14);
  localparam logic [TALLY_W-1:0] UNLOCK_SUM = TALLY_W'(1 << 23);
  localparam logic [TALLY_W-1:0] LOCK_SUM = TALLY_W'(1 << 22);

  localparam logic [LASER_STAGE_W-1:0] STAGE_AID = 2'd0;
  localparam logic [LASER_STAGE_W-1:0] STAGE_WIDE = 2'd1;
  localparam logic [LASER_STAGE_W-1:0] STAGE_NARROW = 2'd2;

  // shot window
  localparam int LAST_W = 18;
  localparam logic [LASER_SKIP_W-1:0] SKIP_MAX = '1;

  typedef struct packed {
    logic [XY_W-1:0]   x;
    logic [XY_W-1:0]   y;
    logic [TURN_W-1:0] w;
  } vector_t;

  // atan(2^-k) rounded to 18 bits
  function automatic logic [CORDIC_STAGES-1:0][TURN_W-1:0] atan_angles();
    logic [CORDIC_STAGES-1:0][TURN_W-1:0] angles;
    for (int stage = 0; stage < CORDIC_STAGES; stage++) begin
      angles[stage] = TURN_W'((ATAN_TURNS[stage] + ATAN_W'(1 << (ATAN_W - TURN_W - 1)))
                              >> (ATAN_W - TURN_W));
    end
    return angles;
  endfunction

  localparam logic [CORDIC_STAGES-1:0][TURN_W-1:0] ATAN_ANGLE = atan_angles();

  function automatic logic round_up(logic [XY_W-1:0] value, logic [SHIFT_W-1:0] shift);
    logic [XY_W-1:0] below;
    if (shift == '0) begin
      return 1'b0;
    end
    below = (XY_W'(1) << (shift - 1'b1)) - 1'b1;
    return ((value & (below + 1'b1)) != '0) && (!value[XY_W-1] || ((value & below) != '0));
  endfunction

  // A chip with negative I is rotated by half a turn. Its x and y are not
  // negated but run negated through the stages, which the odd symmetry of the
  // rounding allows, and y = 0 then takes the y < 0 side's mirror.
  function automatic vector_t rotate(vector_t value, logic [SHIFT_W-1:0] shift, logic flip);
    logic    [XY_W-1:0] x_shifted;
    logic    [XY_W-1:0] y_shifted;
    logic               x_round;
    logic               y_round;
    logic               turn_up;
    vector_t            result;
    x_shifted = XY_W'($signed(value.x) >>> shift);
    y_shifted = XY_W'($signed(value.y) >>> shift);
    x_round   = round_up(value.x, shift);
    y_round   = round_up(value.y, shift);
    turn_up   = flip ? ($signed(value.y) > 0) : value.y[XY_W-1];
    if (turn_up) begin
      result.x = value.x + ~y_shifted + XY_W'(!y_round);
      result.y = value.y + x_shifted + XY_W'(x_round);
      result.w = value.w - ATAN_ANGLE[shift];
    end else begin
      result.x = value.x + y_shifted + XY_W'(y_round);
      result.y = value.y + ~x_shifted + XY_W'(!x_round);
      result.w = value.w + ATAN_ANGLE[shift];
    end
    return result;
  endfunction

  // one half of a term of f * n, n = 8 + j, in units of 2^-24 of p
  function automatic logic [HALF_W-1:0] predict_term(
      logic [LASER_FREQ_W-1:0] freq, logic [2:0] extra, logic [1:0] term, logic high);
    logic [PREDICT_W-1:0] wide;
    wide = PREDICT_W'($signed(freq));
    if (term == 2'd0) begin
      wide = wide << 3;
    end else if (extra[term-1'b1]) begin
      wide = wide << (term - 1'b1);
    end else begin
      wide = '0;
    end
    return high ? wide[PREDICT_W-1:HALF_W] : wide[HALF_W-1:0];
  endfunction

  // last chip of a shot's window, BIN_OFFSET + BINS + N - 2
  function automatic logic [LAST_W-1:0] window_last(
      logic [BIN_W-1:0] bin_offset, logic [BIN_W-1:0] bin_count, logic [CODE_LOG2_W-1:0] code_log2);
    return LAST_W'(bin_offset) + LAST_W'(bin_count) + (LAST_W'(1) << code_log2) - LAST_W'(2);
  endfunction

  // chip tokens
  logic [LASER_LATENCY:1] pipe_r;
  logic [STEP_W-1:0] fold_step;
  logic [STEP_W-1:0] gain_step;

  // chip front, held for 8 clocks
  logic [GAP_W-1:0] gap_r;
  logic [GAP_W-1:0] chip_gap;
  logic flip_r;
  logic clip_r;
  logic first_r;
  logic regular_r;
  logic [2:0] extra_r;
  logic [AUX_MIN_W-1:0] aux_min_r;
  logic [LASER_BANDWIDTH_W-1:0] bandwidth_r;

  // vectoring
  vector_t fold_in;
  logic fold_flip;
  vector_t fold_half;
  vector_t fold_full;
  vector_t cordic_r;

  // phase step
  logic [XY_W-1:0] x_abs;
  logic [MAG_W-1:0] mag;
  logic skip;
  logic turn_round;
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
  logic [LASER_BANDWIDTH_W-1:0] loop_bandwidth_r;
  logic prev_skip_r;
  logic prev_seen_r;

  // prediction sum
  logic [HALF_W-1:0] acc_low_r;
  logic [HALF_W-1:0] acc_high_r;
  logic carry_r;
  logic [HALF_W-1:0] term_low;
  logic [HALF_W-1:0] term_high;
  logic [HALF_W-1:0] low_operand;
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
  logic [TALLY_W-1:0] tally_r;
  logic [TALLY_W-1:0] tally_add;
  logic [LASER_PHASE_W:0] residual_wide;
  logic [LASER_PHASE_W:0] residual_abs;
  logic [COUNT_W-1:0] count_r;
  logic [WIDE_W-1:0] wide_r;
  logic wide_done;
  logic aid_done;
  logic aid_end_r;
  logic window_end_r;

  // correction sum
  logic [LASER_SUM_W-1:0] phi_r;
  logic [LASER_SUM_W-1:0] phi_base;
  logic [LASER_SUM_W-1:0] multiplicand;
  logic [1:0] digit;

  // launch record
  logic launch_b_r;
  logic [SHOT_W-1:0] launch_pair_r;
  logic launch_enable_r;
  logic [LASER_GAIN_W-1:0] launch_gain_r;
  logic launch_applied_r;
  logic launch_has_a_r;
  logic [LAST_W-1:0] launch_last_r;
  logic has_a;

  // current shot and its window
  logic shot_a_r;
  logic shot_has_a_r;
  logic shot_enable_r;
  logic shot_applied_r;
  logic [LASER_GAIN_W-1:0] shot_gain_r;
  logic [SHOT_W-1:0] shot_pair_r;
  logic window_active_r;
  logic [LAST_W-1:0] window_left_r;
  logic [LASER_SKIP_W-1:0] window_skipped_r;
  logic window_lost_r;
  logic [LASER_SKIP_W-1:0] a_skipped_r;
  logic a_lost_r;
  logic [LASER_SKIP_W-1:0] skipped_next;
  logic lost_next;
  logic close;
  logic [LASER_SKIP_W-1:0] close_skipped;
  logic close_lost;
  trailer_t verdict;
  logic verdict_valid_r;
  logic [SHOT_W-1:0] verdict_pair_r;
  trailer_t verdict_r;

  // the record and the bank carry fields for every unit
  logic unused_inputs;

  assign unused_inputs = ^{i_shot, i_cfg};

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
    gain_step = '0;
    for (int step = 0; step < GAIN_STEPS; step++) begin
      if (pipe_r[GAIN_FIRST+step]) begin
        gain_step = STEP_W'(step);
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
      flip_r <= i_i[CHIP_W-1];
      clip_r <= i_clip;
      first_r <= i_first;
      regular_r <= (chip_gap == GAP_W'(CHIP_SAMPLES));
      extra_r <= chip_gap[2:0];
      aux_min_r <= i_cfg.aux_min;
      bandwidth_r <= i_cfg.laser_bandwidth;
    end
  end

  // vectoring, two stages per clock
  always_comb begin
    if (i_valid) begin
      fold_in.x = XY_W'($signed(i_i));
      fold_in.y = XY_W'($signed(i_q));
      fold_in.w = i_i[CHIP_W-1] ? HALF_TURN : '0;
      fold_flip = i_i[CHIP_W-1];
    end else begin
      fold_in   = cordic_r;
      fold_flip = flip_r;
    end
    fold_half = rotate(fold_in, {fold_step, 1'b0}, fold_flip);
    fold_full = rotate(fold_half, {fold_step, 1'b1}, fold_flip);
  end

  always_ff @(posedge i_clk) begin
    if (i_valid || (|pipe_r[FOLD_STEPS-1:1])) begin
      cordic_r <= fold_full;
    end
  end

  // phase, magnitude and residual
  always_comb begin
    x_abs = flip_r ? -cordic_r.x : cordic_r.x;
    mag = (x_abs > XY_W'(MAG_MAX)) ? MAG_MAX : x_abs[MAG_W-1:0];
    skip = clip_r || (mag < {aux_min_r, 4'b0});
    turn_round = cordic_r.w[TURN_W-1] ? (&cordic_r.w[1:0]) : cordic_r.w[1];
    phase = cordic_r.w[TURN_W-1:2] + LASER_PHASE_W'(turn_round);
    reference = (stage_r == STAGE_AID) ? a_prev_r : acc_high_r[HALF_W-1-:LASER_PHASE_W];
    difference = cordic_r.w[TURN_W-1:2] + LASER_PHASE_W'(turn_round) - reference;
    counted = (stage_r == STAGE_AID) && !skip && !prev_skip_r && prev_seen_r && regular_r;
  end

  always_ff @(posedge i_clk) begin
    if (pipe_r[PHASE_STEP]) begin
      mag_r <= mag;
      a_prev_r <= phase;
      residual_r <= (stage_r != STAGE_AID && skip) ? '0 : difference;
      aid_r <= (stage_r == STAGE_AID);
      skip_r <= skip;
      counted_r <= counted;
      first_out_r <= first_r;
      loop_bandwidth_r <= bandwidth_r;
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

  // loop shifts
  always_comb begin
    used = aid_r ? '0 : residual_r;
    loop_shift = LOOP_SHIFT_W'(LASER_SHIFT_BASE) + LOOP_SHIFT_W'(loop_bandwidth_r);
    if (stage_r == STAGE_WIDE) begin
      phase_shift = SHIFT_AMOUNT_W'(PHASE_SHIFT_BASE + 4) - SHIFT_AMOUNT_W'(loop_shift);
      freq_shift  = SHIFT_AMOUNT_W'(FREQ_SHIFT_BASE + 7) - SHIFT_AMOUNT_W'({loop_shift, 1'b0});
    end else begin
      phase_shift = SHIFT_AMOUNT_W'(PHASE_SHIFT_BASE) - SHIFT_AMOUNT_W'(loop_shift);
      freq_shift  = SHIFT_AMOUNT_W'(FREQ_SHIFT_BASE - 1) - SHIFT_AMOUNT_W'({loop_shift, 1'b0});
    end
    phase_step = LASER_TRACK_W'($signed(used)) << phase_shift;
    freq_step  = FREQ_STEP_W'($signed(used)) << freq_shift;
  end

  // prediction sum and phase update; the low half runs one clock ahead
  always_comb begin
    term_low  = predict_term(f_r, extra_r, 2'(fold_step - STEP_W'(PREDICT_LOW_FIRST)), 1'b0);
    term_high = predict_term(f_r, extra_r, 2'(fold_step - STEP_W'(PREDICT_HIGH_FIRST)), 1'b1);
    low_busy  = (|pipe_r[PREDICT_LOW_LAST:PREDICT_LOW_FIRST]) || pipe_r[TRACK_LOW];
    high_busy = (|pipe_r[PREDICT_HIGH_LAST:PREDICT_HIGH_FIRST]) || pipe_r[TRACK_HIGH];
    if (pipe_r[TRACK_LOW]) begin
      low_operand = {phase_step[PHASE_LOW_W-1:0], FRACTION_W'(0)};
    end else begin
      low_operand = term_low;
    end
    if (pipe_r[TRACK_HIGH]) begin
      high_operand = phase_step[LASER_TRACK_W-1:PHASE_LOW_W];
    end else begin
      high_operand = term_high;
    end
    low_sum  = {1'b0, acc_low_r} + {1'b0, low_operand};
    high_sum = acc_high_r + high_operand + HALF_W'(carry_r);
    aid_done = counted_r && (count_r == AID_LAST);
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      acc_low_r <= '0;
      acc_high_r <= '0;
      carry_r <= 1'b0;
    end else begin
      if (low_busy) begin
        carry_r <= low_sum[HALF_W];
        if (!pipe_r[TRACK_LOW]) begin
          acc_low_r <= low_sum[HALF_W-1:0];
        end else if (aid_done) begin
          acc_low_r <= '0;
        end else begin
          acc_low_r <= {low_sum[HALF_W-1:FRACTION_W], FRACTION_W'(0)};
        end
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
    if ($signed(tally_r) >= $signed(TALLY_W'(1 << (AID_SUM_LIMIT_W - 1)))) begin
      aid_freq = FREQ_MAX;
    end else if ($signed(tally_r) < -$signed(TALLY_W'(1 << (AID_SUM_LIMIT_W - 1)))) begin
      aid_freq = FREQ_MIN;
    end else begin
      aid_freq = {tally_r[AID_SUM_LIMIT_W-1:0], AID_FREQ_SHIFT'(0)};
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
    wide_done = (wide_r >> (loop_shift + 1'b1)) != '0;
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      tally_r <= '0;
      count_r <= '0;
      wide_r <= '0;
      aid_end_r <= 1'b0;
      window_end_r <= 1'b0;
    end else if (pipe_r[TRACK_LOW]) begin
      tally_r <= tally_r + tally_add;
      count_r <= count_r + COUNT_W'(!aid_r || counted_r);
      if (stage_r == STAGE_WIDE) begin
        wide_r <= wide_r + 1'b1;
      end
      aid_end_r <= aid_done;
      window_end_r <= !aid_r && (count_r == WINDOW_LAST);
    end else if (pipe_r[TRACK_HIGH]) begin
      if (aid_end_r || window_end_r) begin
        tally_r <= '0;
        count_r <= '0;
      end
      if (aid_end_r) begin
        wide_r <= '0;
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
        locked_nxt = (tally_r < LOCK_SUM) && (stage_r == STAGE_NARROW);
      end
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

  // correction sum, G * e two gain bits per clock
  always_comb begin
    phi_base = (pipe_r[GAIN_FIRST] && first_out_r) ? '0 : phi_r;
    multiplicand = LASER_SUM_W'($signed(used)) << {gain_step, 1'b0};
    digit = shot_gain_r[{gain_step, 1'b0}+:2];
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      phi_r <= '0;
    end else if (|pipe_r[GAIN_FIRST+GAIN_STEPS-1:GAIN_FIRST]) begin
      phi_r <= phi_base + (digit[0] ? multiplicand : '0) + (digit[1] ? multiplicand << 1 : '0);
    end
  end

  // launch record
  assign has_a = !launch_b_r && (launch_pair_r == i_shot.pair);

  // reset leaves a B as the latest launch, so the first B finds no A
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      launch_b_r <= 1'b1;
      launch_pair_r <= '0;
      launch_enable_r <= 1'b0;
      launch_gain_r <= '0;
      launch_applied_r <= 1'b0;
      launch_has_a_r <= 1'b0;
      launch_last_r <= '0;
    end else if (i_launch) begin
      launch_b_r <= i_shot.code_b;
      launch_pair_r <= i_shot.pair;
      launch_last_r <= window_last(
          i_shot.cfg.bin_offset, i_shot.cfg.bin_count, i_shot.cfg.code_log2
      );
      if (!i_shot.code_b) begin
        launch_enable_r <= i_shot.cfg.laser_enable;
        launch_gain_r <= i_shot.cfg.laser_gain;
        launch_applied_r <= i_shot.cfg.laser_enable && locked_r;
        launch_has_a_r <= 1'b0;
      end else begin
        launch_applied_r <= launch_applied_r && has_a;
        launch_has_a_r   <= has_a;
      end
    end
  end

  // window of the current shot
  always_comb begin
    skipped_next = window_skipped_r + LASER_SKIP_W'(skip && window_skipped_r != SKIP_MAX);
    lost_next = window_lost_r || !locked_r;
    if (first_r) begin
      close = window_active_r;
      close_skipped = window_skipped_r;
      close_lost = window_lost_r;
    end else begin
      close = window_active_r && (window_left_r == '0);
      close_skipped = skipped_next;
      close_lost = lost_next;
    end
    verdict.reserved = '0;
    verdict.skipped_b = close_skipped;
    verdict.skipped_a = a_skipped_r;
    verdict.lock_lost = a_lost_r || close_lost;
    verdict.applied = shot_applied_r;
    verdict.enabled = shot_enable_r;
    verdict.degraded = shot_enable_r &&
        (!shot_applied_r || verdict.lock_lost || a_skipped_r != '0 || close_skipped != '0);
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      shot_a_r <= 1'b0;
      shot_has_a_r <= 1'b0;
      shot_enable_r <= 1'b0;
      shot_applied_r <= 1'b0;
      shot_gain_r <= '0;
      shot_pair_r <= '0;
      window_active_r <= 1'b0;
      window_left_r <= '0;
      window_skipped_r <= '0;
      window_lost_r <= 1'b0;
      a_skipped_r <= '0;
      a_lost_r <= 1'b0;
      verdict_valid_r <= 1'b0;
      verdict_pair_r <= '0;
      verdict_r <= '0;
    end else begin
      verdict_valid_r <= 1'b0;
      if (pipe_r[PHASE_STEP]) begin
        if (close && shot_a_r) begin
          a_skipped_r <= close_skipped;
          a_lost_r <= close_lost;
        end
        if (close && !shot_a_r && shot_has_a_r) begin
          verdict_valid_r <= 1'b1;
          verdict_pair_r <= shot_pair_r;
          verdict_r <= verdict;
        end
        if (first_r) begin
          shot_a_r <= !launch_b_r;
          shot_has_a_r <= launch_has_a_r;
          shot_enable_r <= launch_enable_r;
          shot_applied_r <= launch_applied_r;
          shot_gain_r <= launch_gain_r;
          shot_pair_r <= launch_pair_r;
          window_active_r <= 1'b1;
          window_left_r <= launch_last_r - 1'b1;
          window_skipped_r <= LASER_SKIP_W'(skip);
          window_lost_r <= !locked_r;
        end else if (window_active_r) begin
          window_active_r <= !close;
          window_left_r <= window_left_r - 1'b1;
          window_skipped_r <= skipped_next;
          window_lost_r <= lost_next;
        end
      end
    end
  end

  assign o_valid = pipe_r[LASER_LATENCY];
  assign o_first = pipe_r[LASER_LATENCY] && first_out_r;
  assign o_angle = shot_applied_r ? phi_r[LASER_SUM_W-1-:NCO_W] : '0;
  assign o_locked = locked_r;
  assign o_stage = stage_r;
  assign o_freq = 32'($signed(f_r[LASER_FREQ_W-1:FREQ_OUT_SHIFT]));
  assign o_mag = mag_r;
  assign o_verdict_valid = verdict_valid_r;
  assign o_verdict_pair = verdict_pair_r;
  assign o_verdict = verdict_r;
  assign o_degraded = verdict_valid_r && verdict_r.degraded;

`ifndef SYNTHESIS
  a_control_known :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !$isunknown(
      {i_valid, i_launch, o_valid, o_verdict_valid, stage_r, locked_r}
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
    i_valid && i_first |-> !i_launch [* PHASE_STEP + 1])
  else $error("mth_laser: launch within 8 clocks of a chip 0");

  a_bandwidth_legal :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_valid |-> i_cfg.laser_bandwidth >= LASER_BANDWIDTH_W'(LASER_BANDWIDTH_MIN) &&
      i_cfg.laser_bandwidth <= LASER_BANDWIDTH_W'(LASER_BANDWIDTH_MAX))
  else $error("mth_laser: bandwidth out of range");

  a_stage_legal :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) stage_r != 2'd3)
  else $error("mth_laser: illegal stage");

  a_freq_clamped :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    pipe_r[TRACK_HIGH] && !aid_end_r && freq_over |=>
      f_r == ($past(
      freq_high[FREQ_HIGH_W]
  ) ? FREQ_MIN : FREQ_MAX))
  else $error("mth_laser: frequency not clamped");

  a_locked_in_narrow :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) locked_r |-> stage_r == STAGE_NARROW)
  else $error("mth_laser: locked outside the narrow stage");

  a_verdict_one_clock :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_verdict_valid |=> !o_verdict_valid)
  else $error("mth_laser: verdict longer than one clock");

  // cover points, registered first since the simulator samples input terms late
  logic cover_b_without_a_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      cover_b_without_a_r <= 1'b0;
    end else begin
      cover_b_without_a_r <= i_launch && i_shot.code_b && !has_a;
    end
  end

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
    pipe_r[TRACK_HIGH] && !aid_end_r && freq_over);
  cover_laser_verdict_degraded :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) o_verdict_valid && o_degraded);
  cover_laser_b_without_a :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) cover_b_without_a_r);
`endif

endmodule
