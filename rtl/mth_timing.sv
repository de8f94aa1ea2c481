module mth_timing
  import mth_pkg::*;
#(
    parameter int FRAC_W   = 8,
    parameter int OFFSET_W = 12,
    parameter int WINDOW_W = 8
) (
    input  logic                       i_clk,
    input  logic                       i_rst_n,
    input  logic                       i_launch,
    input  shot_t                      i_shot,
    input  logic                       i_ref_valid,
    input  logic                       i_ref_first,
    input  logic                       i_ref_mid,
    input  logic        [  CHIP_W-1:0] i_ref_i,
    input  logic        [  CHIP_W-1:0] i_ref_q,
    input  logic                       i_result_valid,
    input  logic                       i_result_clipped,
    input  logic signed [OFFSET_W-1:0] i_result_offset,
    output logic        [ DELAY_W-1:0] o_ref_delay,
    output logic        [WINDOW_W-1:0] o_window,
    output logic                       o_verdict_valid,
    output logic                       o_verdict_missing,
    output logic                       o_verdict_jump,
    output logic                       o_verdict_update,
    output logic        [ DELAY_W-1:0] o_track_delay,
    output logic                       o_locked
);

  localparam int LATTICE_STAGES = CODE_LOG2_MIN;
  localparam int SEARCH_CHIPS = 1 << LATTICE_STAGES;
  // the correlator only places the peak, so it works on the top 12 bits
  localparam int LATTICE_IN_W = 12;
  localparam int INPUT_SHIFT = CHIP_W - LATTICE_IN_W;
  localparam int PEAK_SHIFT = LATTICE_STAGES - INPUT_SHIFT;
  localparam int ENERGY_SHIFT = LATTICE_STAGES - INPUT_SHIFT;
  localparam int CORR_OUT_W = LATTICE_IN_W + LATTICE_STAGES;
  localparam int MAG_OUT_W = CORR_OUT_W + 1;
  localparam int DUMP_W = 10;
  localparam int POS_W = DELAY_W + FRAC_W + 2;
  localparam int GUARD_CHIPS = 56;
  // a start and the repeat of its first 64 chips 128 chips later never share
  // a search
  localparam int SEARCH_MAX = 63;
  localparam logic [DUMP_W-1:0] DUMP_MAX = '1;
  // timing locks only once the fractional offset is within one sample
  localparam int CLOSE_OFFSET = 1 << FRAC_W;
  localparam int DECIDE_STAGES = 5;
  localparam int RESET_MOD_DELAY = 64;
  localparam int RESET_SEARCH_WINDOW = 16;
  localparam int RESET_LOCK_WINDOW = 8;
  localparam int RESET_HYSTERESIS = 2;
  localparam int HALF_CHIP = (CHIP_SAMPLES / 2) << FRAC_W;
  // the detector overstates offsets beyond about two samples, so one burst
  // moves the start by three samples at most
  localparam int OFFSET_LIMIT = 3 << FRAC_W;
  // a burst published when its reference lane runs more than this behind
  // the sensing lanes misses the first bin of its shot
  localparam int LATE_LIMIT = 2 * CHIP_SAMPLES;
  // the magnitude of a full-scale half still fits in HALF_W bits
  localparam int HALF_W = CORR_OUT_W - 1;
  localparam int SAMPLE_MAG_W = LATTICE_IN_W;
  localparam int BLOCK_DUMPS_LOG2 = 3;
  localparam int BLOCKS = SEARCH_CHIPS >> BLOCK_DUMPS_LOG2;
  localparam int BLOCK_W = SAMPLE_MAG_W + BLOCK_DUMPS_LOG2;
  localparam int SPREAD_W = SAMPLE_MAG_W + LATTICE_STAGES;
  localparam int SPREAD5_W = SPREAD_W + 3;
  localparam int FOUND_W = MAG_OUT_W + 3;
  localparam int SEGMENT_W = CORR_OUT_W + 1;
  localparam int SEGMENT_LOG2_MIN = CODE_LOG2_MIN + 2;
  localparam int CHECK_STAGES = 4;
  localparam logic [DUMP_W-1:0] SEGMENT1_END = DUMP_W'(2 * SEARCH_CHIPS - 1);
  localparam logic [DUMP_W-1:0] SEGMENT2_END = DUMP_W'(3 * SEARCH_CHIPS - 1);

  // per-shot values, taken in the launch clock
  logic                                            shot_code_b_r;
  logic        [  CODE_LOG2_W-1:0]                 shot_code_log2_r;
  logic        [      DELAY_W-1:0]                 shot_mod_delay_r;
  logic        [     WINDOW_W-1:0]                 shot_search_window_r;
  logic        [     WINDOW_W-1:0]                 shot_lock_window_r;
  logic        [              2:0]                 shot_hysteresis_r;
  logic        [              7:0]                 shot_tolerance_r;
  logic        [              3:0]                 shot_miss_limit_r;
  logic        [             15:0]                 shot_energy_min_r;
  logic        [             15:0]                 shot_peak_min_r;
  logic        [              3:0]                 shot_gain_r;
  logic        [      DELAY_W-1:0]                 shot_delay_r;
  logic        [     WINDOW_W-1:0]                 shot_window_r;
  logic        [      DELAY_W-1:0]                 shot_held_r;
  logic                                            shot_moved_r;

  // loop state
  logic signed [        POS_W-1:0]                 drift_r;
  logic signed [        POS_W-1:0]                 drift_nxt;
  logic                                            locked_r;
  logic                                            locked_nxt;
  logic        [              3:0]                 miss_count_r;
  logic        [              3:0]                 miss_count_nxt;
  logic        [      DELAY_W-1:0]                 held_r;

  // prediction for the next launch
  logic signed [        POS_W-1:0]                 pred_r;
  logic        [      DELAY_W-1:0]                 pred_round_r;
  logic        [     WINDOW_W-1:0]                 window_wide_r;
  logic        [      DELAY_W-1:0]                 next_delay_r;
  logic        [     WINDOW_W-1:0]                 next_window_r;
  logic        [      DELAY_W-1:0]                 ref_delay_r;
  logic        [     WINDOW_W-1:0]                 window_r;
  logic signed [          POS_W:0]                 pred_rounding;
  logic        [     WINDOW_W-1:0]                 window_cfg;
  logic        [      DELAY_W-1:0]                 window_limit;
  logic        [      DELAY_W-1:0]                 whole_chips;
  logic        [     WINDOW_W-1:0]                 window_next;

  // B after its A
  logic        [      DELAY_W-1:0]                 held_last_r;
  logic signed [        DELAY_W:0]                 late_diff;
  logic                                            late_next_r;
  logic                                            late_r;
  logic                                            take_a;
  logic        [      DELAY_W-1:0]                 launch_delay;
  logic        [     WINDOW_W-1:0]                 launch_window;

  // hysteresis
  logic signed [        POS_W-1:0]                 held_diff_r;
  logic signed [        POS_W-1:0]                 hysteresis_pos;

  // on-time dump stream
  logic                                            on_time;
  logic        [       DUMP_W-1:0]                 dump_r;
  logic        [       DUMP_W-1:0]                 dump_index;

  // correlator lattice
  logic        [ LATTICE_STAGES:0]                 lattice_valid;
  logic        [ LATTICE_STAGES:0]                 lattice_first;
  logic        [ LATTICE_STAGES:0][CORR_OUT_W-1:0] lattice_a_i;
  logic        [ LATTICE_STAGES:0][CORR_OUT_W-1:0] lattice_a_q;
  logic        [ LATTICE_STAGES:0][CORR_OUT_W-1:0] lattice_b_i;
  logic        [ LATTICE_STAGES:0][CORR_OUT_W-1:0] lattice_b_q;
  logic signed [       HALF_W-1:0]                 lattice_delayed_i;
  logic signed [       HALF_W-1:0]                 lattice_delayed_q;

  // peak search
  logic                                            use_b;
  logic                                            abs_valid_r;
  logic                                            abs_first_r;
  logic        [   CORR_OUT_W-1:0]                 abs_i_r;
  logic        [   CORR_OUT_W-1:0]                 abs_q_r;
  logic                                            mag_valid_r;
  logic        [    MAG_OUT_W-1:0]                 mag_r;
  logic        [       DUMP_W-1:0]                 out_dump_r;
  logic        [       DUMP_W-1:0]                 out_dump;
  logic        [       DUMP_W-1:0]                 lag_pos;
  logic                                            in_search;
  logic        [    MAG_OUT_W-1:0]                 best_r;
  logic        [       DUMP_W-1:0]                 best_pos_r;
  logic        [    MAG_OUT_W-1:0]                 predicted_r;
  logic                                            half_step;
  logic                                            search_done_r;
  logic                                            best_update;

  // half correlations
  logic        [       HALF_W-1:0]                 half1_abs_i_r;
  logic        [       HALF_W-1:0]                 half1_abs_q_r;
  logic        [       HALF_W-1:0]                 half2_abs_i_r;
  logic        [       HALF_W-1:0]                 half2_abs_q_r;
  logic        [       HALF_W-1:0]                 best_half1_r;
  logic        [       HALF_W-1:0]                 best_half2_r;

  // spread sum over the window of each start
  logic signed [ LATTICE_IN_W-1:0]                 sample_i;
  logic signed [ LATTICE_IN_W-1:0]                 sample_q;
  logic        [ LATTICE_IN_W-1:0]                 sample_abs_i_r;
  logic        [ LATTICE_IN_W-1:0]                 sample_abs_q_r;
  logic                                            sample_abs_valid_r;
  logic        [ SAMPLE_MAG_W-1:0]                 sample_mag_r;
  logic                                            sample_mag_valid_r;
  logic                                            block_start;
  logic        [      BLOCK_W-1:0]                 block_sum_r;
  logic        [       DUMP_W-1:0]                 block_dump_r;
  logic        [       BLOCKS-1:0][   BLOCK_W-1:0] block_history_r;
  logic        [     SPREAD_W-1:0]                 history_sum_r;
  logic        [     SPREAD_W-1:0]                 spread_r;
  logic        [       DUMP_W-1:0]                 spread_dump_r;
  logic        [    SPREAD5_W-1:0]                 best_spread5_r;
  logic                                            best_energy_ok_r;

  // segments of 256 and 512 chips
  logic                                            segment_on;
  logic                                            segment1_hit;
  logic                                            segment2_hit;
  logic        [   CORR_OUT_W-1:0]                 segment_prev_i_r;
  logic        [   CORR_OUT_W-1:0]                 segment_prev_q_r;
  logic        [   CORR_OUT_W-1:0]                 segment_i_r;
  logic        [   CORR_OUT_W-1:0]                 segment_q_r;
  logic        [    SEGMENT_W-1:0]                 segment_plus_i_r;
  logic        [    SEGMENT_W-1:0]                 segment_plus_q_r;
  logic        [    SEGMENT_W-1:0]                 segment_minus_i_r;
  logic        [    SEGMENT_W-1:0]                 segment_minus_q_r;
  logic        [ CHECK_STAGES-1:0]                 segment_stage_r;
  logic                                            segment_last_r;
  logic                                            segment_size_fail_r;
  logic                                            segment_sign_fail_r;
  logic                                            segment_done_r;
  logic                                            segment_wait;

  // carrier result
  logic                                            result_pending_r;
  logic signed [     OFFSET_W-1:0]                 offset_clamped;
  logic                                            result_clipped_r;
  logic signed [     OFFSET_W-1:0]                 result_offset_r;

  // decision pipeline
  logic                                            decide;
  logic        [DECIDE_STAGES-1:0]                 stage_r;
  logic                                            apply;
  logic        [      DELAY_W-1:0]                 grid_r;
  logic signed [        POS_W-1:0]                 adjust_r;
  logic signed [        POS_W-1:0]                 adjust_nxt;
  logic signed [        POS_W-1:0]                 track_step_r;
  logic                                            energy_ok_r;
  logic                                            peak_ok_r;
  logic                                            spread_ok_r;
  logic                                            halves_ok_r;
  logic                                            segments_ok_r;
  logic                                            whole_code;
  logic                                            aligned_r;
  logic                                            close_r;
  logic                                            clipped_r;
  logic signed [        POS_W-1:0]                 measured_r;
  logic                                            good_r;
  logic                                            found_r;
  logic                                            no_peak_r;
  logic                                            jump_r;
  logic                                            off_grid_r;
  logic signed [        POS_W-1:0]                 error_r;
  logic signed [        POS_W-1:0]                 measured_drift_r;
  logic signed [        POS_W-1:0]                 tolerance_pos;
  logic                                            verdict_valid_r;
  logic                                            verdict_missing_r;
  logic                                            verdict_jump_r;
  logic                                            verdict_update_r;

  // the record carries fields for every unit
  logic                                            unused_shot;

  assign unused_shot = ^i_shot;

  function automatic logic [CORR_OUT_W-1:0] magnitude_abs(logic [CORR_OUT_W-1:0] value);
    return value[CORR_OUT_W-1] ? -value : value;
  endfunction

  function automatic logic [HALF_W-1:0] half_abs(logic [HALF_W-1:0] value);
    return value[HALF_W-1] ? -value : value;
  endfunction

  function automatic logic [SEGMENT_W-1:0] segment_abs(logic [SEGMENT_W-1:0] value);
    return value[SEGMENT_W-1] ? -value : value;
  endfunction

  // max plus half min, for the narrower values of the whole-code checks
  function automatic logic [SEGMENT_W-1:0] magnitude(logic [SEGMENT_W-1:0] abs_i,
                                                     logic [SEGMENT_W-1:0] abs_q);
    if (abs_i > abs_q) begin
      return abs_i + (abs_q >> 1);
    end
    return abs_q + (abs_i >> 1);
  endfunction

  // prediction pipeline
  always_comb begin
    pred_rounding = POS_W'(pred_r) + (POS_W + 1)'(1 << (FRAC_W - 1));
    window_cfg = locked_r ? shot_lock_window_r : shot_search_window_r;
    window_limit = DELAY_W'((1 << shot_code_log2_r) - GUARD_CHIPS);
    if (window_limit > DELAY_W'(SEARCH_MAX)) begin
      window_limit = DELAY_W'(SEARCH_MAX);
    end
    whole_chips = pred_round_r >> CHIP_SAMPLES_LOG2;
    window_next = window_wide_r;
    if (DELAY_W'(window_next) > whole_chips) begin
      window_next = WINDOW_W'(whole_chips);
    end
  end

  always_ff @(posedge i_clk) begin
    pred_r <= POS_W'({shot_mod_delay_r, FRAC_W'(0)}) + drift_r;
    if (pred_rounding[POS_W]) begin
      pred_round_r <= '0;
    end else if (|pred_rounding[POS_W-1:FRAC_W+DELAY_W]) begin
      pred_round_r <= '1;
    end else begin
      pred_round_r <= pred_rounding[FRAC_W+:DELAY_W];
    end
    window_wide_r <= (DELAY_W'(window_cfg) > window_limit) ? WINDOW_W'(window_limit) : window_cfg;
    next_window_r <= window_next;
    next_delay_r  <= pred_round_r - (DELAY_W'(window_next) << CHIP_SAMPLES_LOG2);
  end

  // the reference ddc takes the delay in the launch clock, so the delay is
  // held across that clock and follows the prediction at every other
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      ref_delay_r <= '0;
      window_r <= '0;
      late_next_r <= 1'b0;
      late_r <= 1'b0;
    end else begin
      late_next_r <= late_diff > (DELAY_W + 1)'(LATE_LIMIT);
      if (!i_launch) begin
        ref_delay_r <= next_delay_r;
        window_r <= next_window_r;
        late_r <= late_next_r;
      end
    end
  end

  // own prediction against the held delay of the latest launch
  assign late_diff = (DELAY_W + 1)'(pred_round_r) - (DELAY_W + 1)'(shot_held_r);

  // the timebase copies the held delay in the clock before the launch
  always_ff @(posedge i_clk) begin
    held_last_r <= held_r;
  end

  // a B launched right after its A falls back to the A's delay and window
  // when its own prediction is late
  assign take_a = i_launch && i_shot.after_a && late_r;
  assign launch_delay = take_a ? shot_delay_r : ref_delay_r;
  assign launch_window = take_a ? shot_window_r : window_r;

  // shot values; the ones the prediction reads start from the reset values
  // of the bank, because the record is undefined before the first launch
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      shot_code_log2_r <= CODE_LOG2_W'(CODE_LOG2_MIN);
      shot_mod_delay_r <= DELAY_W'(RESET_MOD_DELAY);
      shot_search_window_r <= WINDOW_W'(RESET_SEARCH_WINDOW);
      shot_lock_window_r <= WINDOW_W'(RESET_LOCK_WINDOW);
      shot_hysteresis_r <= 3'(RESET_HYSTERESIS);
    end else if (i_launch) begin
      shot_code_log2_r <= i_shot.cfg.code_log2;
      shot_mod_delay_r <= i_shot.cfg.mod_delay;
      shot_search_window_r <= i_shot.cfg.search_window;
      shot_lock_window_r <= i_shot.cfg.lock_window;
      shot_hysteresis_r <= i_shot.cfg.timing_hysteresis;
    end
  end

  always_ff @(posedge i_clk) begin
    if (i_launch) begin
      shot_code_b_r <= i_shot.code_b;
      shot_tolerance_r <= i_shot.cfg.jump_tolerance;
      shot_miss_limit_r <= i_shot.cfg.miss_limit;
      shot_energy_min_r <= i_shot.cfg.energy_min;
      shot_peak_min_r <= i_shot.cfg.peak_min;
      shot_gain_r <= i_shot.cfg.timing_gain;
      shot_delay_r <= launch_delay;
      shot_window_r <= launch_window;
      shot_held_r <= held_last_r;
      shot_moved_r <= take_a;
    end
  end

  // on-time dump count from chip 0
  assign on_time = i_ref_valid && !i_ref_mid;
  assign dump_index = i_ref_first ? '0 : (dump_r == DUMP_MAX ? dump_r : dump_r + 1'b1);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      dump_r <= DUMP_MAX;
    end else if (on_time) begin
      dump_r <= dump_index;
    end
  end

  // lattice input
  assign lattice_valid[0] = on_time;
  assign lattice_first[0] = i_ref_first;
  assign lattice_a_i[0]   = CORR_OUT_W'($signed(i_ref_i) >>> INPUT_SHIFT);
  assign lattice_a_q[0]   = CORR_OUT_W'($signed(i_ref_q) >>> INPUT_SHIFT);
  assign lattice_b_i[0]   = lattice_a_i[0];
  assign lattice_b_q[0]   = lattice_a_q[0];

  // golay lattice, stage n delays the a branch by 2**n chips
  for (genvar stage = 0; stage < LATTICE_STAGES; stage++) begin : g_lattice
    localparam int DEPTH = 1 << stage;
    localparam int IN_W = LATTICE_IN_W + stage;

    logic        [DEPTH-1:0][IN_W-1:0] line_i;
    logic        [DEPTH-1:0][IN_W-1:0] line_q;
    logic                              valid_r;
    logic                              first_r;
    logic signed [   IN_W:0]           a_i_r;
    logic signed [   IN_W:0]           a_q_r;
    logic signed [   IN_W:0]           b_i_r;
    logic signed [   IN_W:0]           b_q_r;
    logic signed [ IN_W-1:0]           delayed_i;
    logic signed [ IN_W-1:0]           delayed_q;
    logic signed [ IN_W-1:0]           b_in_i;
    logic signed [ IN_W-1:0]           b_in_q;

    assign delayed_i = line_i[DEPTH-1];
    assign delayed_q = line_q[DEPTH-1];
    assign b_in_i = IN_W'(lattice_b_i[stage]);
    assign b_in_q = IN_W'(lattice_b_q[stage]);

    always_ff @(posedge i_clk) begin
      if (!i_rst_n) begin
        valid_r <= 1'b0;
      end else begin
        valid_r <= lattice_valid[stage];
      end
    end

    always_ff @(posedge i_clk) begin
      if (lattice_valid[stage]) begin
        first_r <= lattice_first[stage];
        a_i_r <= (IN_W + 1)'(delayed_i) + (IN_W + 1)'(b_in_i);
        a_q_r <= (IN_W + 1)'(delayed_q) + (IN_W + 1)'(b_in_q);
        b_i_r <= (IN_W + 1)'(delayed_i) - (IN_W + 1)'(b_in_i);
        b_q_r <= (IN_W + 1)'(delayed_q) - (IN_W + 1)'(b_in_q);
        line_i[0] <= IN_W'(lattice_a_i[stage]);
        line_q[0] <= IN_W'(lattice_a_q[stage]);
        for (int tap = 1; tap < DEPTH; tap++) begin
          line_i[tap] <= line_i[tap-1];
          line_q[tap] <= line_q[tap-1];
        end
      end
    end

    // the two terms of the last stage are the half correlations
    if (stage == LATTICE_STAGES - 1) begin : g_halves
      assign lattice_delayed_i = delayed_i;
      assign lattice_delayed_q = delayed_q;
    end

    assign lattice_valid[stage+1] = valid_r;
    assign lattice_first[stage+1] = first_r;
    assign lattice_a_i[stage+1]   = CORR_OUT_W'(a_i_r);
    assign lattice_a_q[stage+1]   = CORR_OUT_W'(a_q_r);
    assign lattice_b_i[stage+1]   = CORR_OUT_W'(b_i_r);
    assign lattice_b_q[stage+1]   = CORR_OUT_W'(b_q_r);
  end

  // correlation magnitude, max plus half min
  assign use_b = shot_code_b_r && (shot_code_log2_r == CODE_LOG2_W'(CODE_LOG2_MIN));
  assign out_dump = abs_first_r ? '0 : (out_dump_r == DUMP_MAX ? out_dump_r : out_dump_r + 1'b1);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      abs_valid_r <= 1'b0;
      mag_valid_r <= 1'b0;
      out_dump_r  <= DUMP_MAX;
    end else begin
      abs_valid_r <= lattice_valid[LATTICE_STAGES];
      mag_valid_r <= abs_valid_r;
      if (abs_valid_r) begin
        out_dump_r <= out_dump;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (lattice_valid[LATTICE_STAGES]) begin
      abs_first_r <= lattice_first[LATTICE_STAGES];
      abs_i_r <= magnitude_abs(use_b ? lattice_b_i[LATTICE_STAGES] : lattice_a_i[LATTICE_STAGES]);
      abs_q_r <= magnitude_abs(use_b ? lattice_b_q[LATTICE_STAGES] : lattice_a_q[LATTICE_STAGES]);
    end
    if (abs_valid_r) begin
      if (abs_i_r > abs_q_r) begin
        mag_r <= MAG_OUT_W'(abs_i_r) + MAG_OUT_W'(abs_q_r >> 1);
      end else begin
        mag_r <= MAG_OUT_W'(abs_q_r) + MAG_OUT_W'(abs_i_r >> 1);
      end
    end
  end

  // half correlations of the same start
  always_ff @(posedge i_clk) begin
    if (lattice_valid[LATTICE_STAGES-1]) begin
      half1_abs_i_r <= half_abs(lattice_delayed_i);
      half1_abs_q_r <= half_abs(lattice_delayed_q);
      half2_abs_i_r <= half_abs(HALF_W'(lattice_b_i[LATTICE_STAGES-1]));
      half2_abs_q_r <= half_abs(HALF_W'(lattice_b_q[LATTICE_STAGES-1]));
    end
  end

  // peak search over start positions 0 to twice the window
  logic [DUMP_W-1:0] mag_dump_r;

  always_ff @(posedge i_clk) begin
    if (abs_valid_r) begin
      mag_dump_r <= out_dump;
    end
  end

  assign lag_pos = mag_dump_r - DUMP_W'(SEARCH_CHIPS - 1);
  assign in_search = (mag_dump_r >= DUMP_W'(SEARCH_CHIPS - 1)) && (mag_dump_r != DUMP_MAX)
      && (lag_pos <= (DUMP_W'(shot_window_r) << 1));

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      search_done_r <= 1'b0;
    end else if (decide || (on_time && i_ref_first)) begin
      search_done_r <= 1'b0;
    end else if (mag_valid_r && in_search && lag_pos == (DUMP_W'(shot_window_r) << 1)) begin
      search_done_r <= 1'b1;
    end
  end

  assign best_update = mag_valid_r && in_search && (lag_pos == '0 || mag_r > best_r);

  // winning start, its halves, five times its spread sum and its energy
  // check. The half magnitudes are formed here from absolute values that
  // hold until the next dump.
  always_ff @(posedge i_clk) begin
    if (mag_valid_r && in_search && lag_pos == DUMP_W'(shot_window_r)) begin
      predicted_r <= mag_r;
    end
    if (best_update) begin
      best_r <= mag_r;
      best_pos_r <= lag_pos;
      best_half1_r <= HALF_W'(magnitude(SEGMENT_W'(half1_abs_i_r), SEGMENT_W'(half1_abs_q_r)));
      best_half2_r <= HALF_W'(magnitude(SEGMENT_W'(half2_abs_i_r), SEGMENT_W'(half2_abs_q_r)));
      best_spread5_r <= (SPREAD5_W'(spread_r) << 2) + SPREAD5_W'(spread_r);
      best_energy_ok_r <= spread_r[SPREAD_W-1:ENERGY_SHIFT]
          >= (SPREAD_W - ENERGY_SHIFT)'(shot_energy_min_r);
    end
  end

  // spread sum over dumps 8 floor((s - 1) / 8) to s + 63, from the eight
  // whole blocks of 8 dumps before the block under way and that block. The
  // dump count is read two clocks after its dump, before the next one.
  assign sample_i = LATTICE_IN_W'($signed(i_ref_i) >>> INPUT_SHIFT);
  assign sample_q = LATTICE_IN_W'($signed(i_ref_q) >>> INPUT_SHIFT);
  assign block_start = dump_r[BLOCK_DUMPS_LOG2-1:0] == '0;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      sample_abs_valid_r <= 1'b0;
      sample_mag_valid_r <= 1'b0;
    end else begin
      sample_abs_valid_r <= on_time;
      sample_mag_valid_r <= sample_abs_valid_r;
    end
  end

  always_ff @(posedge i_clk) begin
    if (on_time) begin
      sample_abs_i_r <= sample_i[LATTICE_IN_W-1] ? -sample_i : sample_i;
      sample_abs_q_r <= sample_q[LATTICE_IN_W-1] ? -sample_q : sample_q;
    end
    if (sample_abs_valid_r) begin
      sample_mag_r <=
          SAMPLE_MAG_W'(magnitude(SEGMENT_W'(sample_abs_i_r), SEGMENT_W'(sample_abs_q_r)));
    end
    if (sample_mag_valid_r) begin
      block_dump_r <= dump_r;
      if (block_start) begin
        block_sum_r <= BLOCK_W'(sample_mag_r);
      end else begin
        block_sum_r <= block_sum_r + BLOCK_W'(sample_mag_r);
      end
    end

    // spread_r still holds the sum up to the last dump of the block before,
    // which is the history with that block added
    if (sample_mag_valid_r && dump_r == '0) begin
      block_history_r <= '0;
      history_sum_r   <= '0;
    end else if (sample_mag_valid_r && block_start) begin
      block_history_r <= {block_history_r[BLOCKS-2:0], block_sum_r};
      history_sum_r   <= spread_r - SPREAD_W'(block_history_r[BLOCKS-1]);
    end
    spread_r <= history_sum_r + SPREAD_W'(block_sum_r);
    spread_dump_r <= block_dump_r;
  end

  // segments G1 of B at dump s + 127 and G2 of A at dump s + 191, taken
  // again for every later winner
  assign segment_on = shot_code_log2_r >= CODE_LOG2_W'(SEGMENT_LOG2_MIN);
  assign segment1_hit = abs_valid_r && segment_on && out_dump == best_pos_r + SEGMENT1_END;
  assign segment2_hit = abs_valid_r && shot_code_log2_r == CODE_LOG2_W'(CODE_LOG2_MAX)
      && out_dump == best_pos_r + SEGMENT2_END;
  assign segment_wait = segment_on && !segment_done_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      segment_stage_r <= '0;
      segment_size_fail_r <= 1'b0;
      segment_sign_fail_r <= 1'b0;
      segment_done_r <= 1'b0;
    end else if (best_update || decide || (on_time && i_ref_first)) begin
      segment_stage_r <= '0;
      segment_size_fail_r <= 1'b0;
      segment_sign_fail_r <= 1'b0;
      segment_done_r <= 1'b0;
    end else begin
      segment_stage_r <= {segment_stage_r[CHECK_STAGES-2:0], segment1_hit || segment2_hit};
      if (segment_stage_r[2] && (MAG_OUT_W'(segment_prev_i_r) << 1) < best_r) begin
        segment_size_fail_r <= 1'b1;
      end
      if (segment_stage_r[3] && segment_plus_i_r <= segment_minus_i_r) begin
        segment_sign_fail_r <= 1'b1;
      end
      if (segment_stage_r[3] && segment_last_r) begin
        segment_done_r <= 1'b1;
      end
    end
  end

  // G0 is read from the lattice output, which holds until the next dump.
  // The previous segment then takes |G(m)| and its magnitude in place.
  always_ff @(posedge i_clk) begin
    if (best_update) begin
      segment_prev_i_r <= lattice_a_i[LATTICE_STAGES];
      segment_prev_q_r <= lattice_a_q[LATTICE_STAGES];
    end else if (segment2_hit) begin
      segment_prev_i_r <= segment_i_r;
      segment_prev_q_r <= segment_q_r;
    end else if (segment_stage_r[0]) begin
      segment_prev_i_r <= magnitude_abs(segment_i_r);
      segment_prev_q_r <= magnitude_abs(segment_q_r);
    end else if (segment_stage_r[1]) begin
      segment_prev_i_r <=
          CORR_OUT_W'(magnitude(SEGMENT_W'(segment_prev_i_r), SEGMENT_W'(segment_prev_q_r)));
    end

    if (segment1_hit) begin
      segment_i_r <= lattice_b_i[LATTICE_STAGES];
      segment_q_r <= lattice_b_q[LATTICE_STAGES];
      segment_last_r <= shot_code_log2_r == CODE_LOG2_W'(SEGMENT_LOG2_MIN);
    end else if (segment2_hit) begin
      segment_i_r <= lattice_a_i[LATTICE_STAGES];
      segment_q_r <= lattice_a_q[LATTICE_STAGES];
      segment_last_r <= 1'b1;
    end

    if (segment_stage_r[0]) begin
      segment_plus_i_r <= SEGMENT_W'($signed(segment_prev_i_r)) + SEGMENT_W'($signed(segment_i_r));
      segment_plus_q_r <= SEGMENT_W'($signed(segment_prev_q_r)) + SEGMENT_W'($signed(segment_q_r));
      segment_minus_i_r <= SEGMENT_W'($signed(segment_prev_i_r)) - SEGMENT_W'($signed(segment_i_r));
      segment_minus_q_r <= SEGMENT_W'($signed(segment_prev_q_r)) - SEGMENT_W'($signed(segment_q_r));
    end else if (segment_stage_r[1]) begin
      segment_plus_i_r  <= segment_abs(segment_plus_i_r);
      segment_plus_q_r  <= segment_abs(segment_plus_q_r);
      segment_minus_i_r <= segment_abs(segment_minus_i_r);
      segment_minus_q_r <= segment_abs(segment_minus_q_r);
    end else if (segment_stage_r[2]) begin
      segment_plus_i_r  <= magnitude(segment_plus_i_r, segment_plus_q_r);
      segment_minus_i_r <= magnitude(segment_minus_i_r, segment_minus_q_r);
    end
  end

  // carrier result of the burst
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      result_pending_r <= 1'b0;
    end else if (i_result_valid) begin
      result_pending_r <= 1'b1;
    end else if (decide || (on_time && i_ref_first)) begin
      result_pending_r <= 1'b0;
    end
  end

  always_ff @(posedge i_clk) begin
    if (i_result_valid) begin
      result_clipped_r <= i_result_clipped;
      result_offset_r  <= i_result_offset;
    end
  end

  always_comb begin
    offset_clamped = result_offset_r;
    if (result_offset_r > OFFSET_W'(OFFSET_LIMIT)) begin
      offset_clamped = OFFSET_W'(OFFSET_LIMIT);
    end else if (result_offset_r < -OFFSET_W'(OFFSET_LIMIT)) begin
      offset_clamped = -OFFSET_W'(OFFSET_LIMIT);
    end
  end

  assign decide = search_done_r && result_pending_r && !segment_wait && stage_r == '0;

  // decision: burst checks and measured start
  // a peak one chip off with the predicted lag at least half as strong lies
  // near the middle of the two, so the start moves by half a chip to avoid
  // stepping back and forth between them
  assign half_step = (best_pos_r == DUMP_W'(shot_window_r) + 1'b1
      || best_pos_r + 1'b1 == DUMP_W'(shot_window_r)) && (predicted_r >= (best_r >> 1));

  always_comb begin
    adjust_nxt = '0;
    if (best_pos_r == DUMP_W'(shot_window_r)) begin
      adjust_nxt = POS_W'(offset_clamped);
    end else if (half_step && best_pos_r > DUMP_W'(shot_window_r)) begin
      adjust_nxt = -POS_W'(HALF_CHIP);
    end else if (half_step) begin
      adjust_nxt = POS_W'(HALF_CHIP);
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      stage_r <= '0;
    end else begin
      stage_r <= {stage_r[DECIDE_STAGES-2:0], decide};
    end
  end

  always_ff @(posedge i_clk) begin
    if (decide) begin
      energy_ok_r <= best_energy_ok_r;
      peak_ok_r <= (best_r >> PEAK_SHIFT) >= MAG_OUT_W'(shot_peak_min_r);
      spread_ok_r <= (FOUND_W'(best_r) << 3) > FOUND_W'(best_spread5_r);
      halves_ok_r <= (MAG_OUT_W'(best_half1_r) << 2) >= best_r
          && (MAG_OUT_W'(best_half2_r) << 2) >= best_r;
      segments_ok_r <= !segment_size_fail_r && !segment_sign_fail_r;
      aligned_r <= best_pos_r == DUMP_W'(shot_window_r);
      close_r <= best_pos_r == DUMP_W'(shot_window_r)
          && result_offset_r <= OFFSET_W'(CLOSE_OFFSET) && result_offset_r >= -OFFSET_W'(CLOSE_OFFSET);
      clipped_r <= result_clipped_r;
      grid_r <= shot_delay_r + (DELAY_W'(best_pos_r) << CHIP_SAMPLES_LOG2);
      adjust_r <= adjust_nxt;
    end
    if (stage_r[0]) begin
      measured_r <= POS_W'({grid_r, FRAC_W'(0)}) + adjust_r;
      good_r <= energy_ok_r && whole_code && !clipped_r;
      found_r <= energy_ok_r && whole_code;
      no_peak_r <= energy_ok_r && !whole_code;
    end
    if (stage_r[1]) begin
      measured_drift_r <= measured_r - POS_W'({shot_mod_delay_r, FRAC_W'(0)});
    end

    // the error is taken against the loop state, not against the
    // prediction the shot was searched with, which may be older
    if (stage_r[2]) begin
      error_r <= measured_drift_r - drift_r;
    end
    // a locked B on its A's grid takes the jump update, and every locked
    // burst off its predicted chip was wiped on a grid off its code, so its
    // launch phase is unusable and it is published as a jump
    if (stage_r[3]) begin
      jump_r <= good_r && locked_r
          && (error_r > tolerance_pos || error_r < -tolerance_pos || shot_moved_r);
      off_grid_r <= good_r && locked_r && !aligned_r;
      track_step_r <= error_r >>> shot_gain_r;
    end
  end

  assign whole_code = peak_ok_r && spread_ok_r && halves_ok_r && segments_ok_r;
  assign tolerance_pos = POS_W'({shot_tolerance_r, FRAC_W'(0)});
  assign apply = stage_r[DECIDE_STAGES-1];

  // loop update, one per burst
  always_comb begin
    drift_nxt = drift_r;
    locked_nxt = locked_r;
    miss_count_nxt = miss_count_r;
    if (apply) begin
      if (no_peak_r) begin
        miss_count_nxt = miss_count_r + 1'b1;
        if (shot_miss_limit_r != '0 && miss_count_nxt >= shot_miss_limit_r) begin
          locked_nxt = 1'b0;
          miss_count_nxt = '0;
        end
      end else if (good_r) begin
        miss_count_nxt = '0;
        if (jump_r) begin
          locked_nxt = 1'b0;
          drift_nxt  = measured_drift_r;
        end else if (!locked_r) begin
          drift_nxt  = measured_drift_r;
          locked_nxt = close_r;
        end else if (aligned_r) begin
          drift_nxt = drift_r + track_step_r;
        end else begin
          drift_nxt = drift_r + error_r;
        end
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      drift_r <= '0;
      locked_r <= 1'b0;
      miss_count_r <= '0;
    end else begin
      drift_r <= drift_nxt;
      locked_r <= locked_nxt;
      miss_count_r <= miss_count_nxt;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      verdict_valid_r <= 1'b0;
      verdict_missing_r <= 1'b0;
      verdict_jump_r <= 1'b0;
      verdict_update_r <= 1'b0;
    end else begin
      verdict_valid_r <= apply;
      if (apply) begin
        verdict_missing_r <= !found_r;
        verdict_jump_r <= jump_r || off_grid_r;
        verdict_update_r <= good_r && !jump_r && (locked_r ? aligned_r : close_r);
      end
    end
  end

  // held delay, hysteresis on the whole value in samples
  assign hysteresis_pos = POS_W'({shot_hysteresis_r, FRAC_W'(0)});

  always_ff @(posedge i_clk) begin
    held_diff_r <= pred_r - POS_W'({held_r, FRAC_W'(0)});
  end

  // pred_round_r rounds the prediction that held_diff_r was formed from, so
  // a launch never copies the rounding of an older prediction
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      held_r <= '0;
    end else if (held_diff_r > hysteresis_pos || held_diff_r < -hysteresis_pos) begin
      held_r <= pred_round_r;
    end
  end

  assign o_ref_delay = launch_delay;
  assign o_window = launch_window;
  assign o_verdict_valid = verdict_valid_r;
  assign o_verdict_missing = verdict_missing_r;
  assign o_verdict_jump = verdict_jump_r;
  assign o_verdict_update = verdict_update_r;
  assign o_track_delay = held_r;
  assign o_locked = locked_r;

`ifndef SYNTHESIS
  a_delay_held_at_launch :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_launch |=> $stable(
      ref_delay_r
  ) && $stable(
      window_r
  ));

  a_after_a_is_b :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_launch && i_shot.after_a |-> i_shot.code_b);

  a_b_reference_in_time :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_launch && i_shot.after_a
    |-> (DELAY_W + 1)'(launch_delay) + ((DELAY_W + 1)'(launch_window) << CHIP_SAMPLES_LOG2)
        <= (DELAY_W + 1)'(shot_held_r) + (DELAY_W + 1)'(LATE_LIMIT));

  a_verdict_one_clock :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_verdict_valid |=> !o_verdict_valid);

  a_verdict_flags :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    o_verdict_valid |-> !(o_verdict_update && (o_verdict_missing || o_verdict_jump)));

  a_off_grid_published_as_jump :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    apply && good_r && locked_r && !aligned_r |=> o_verdict_valid && o_verdict_jump);

  a_verdict_after_result :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    decide |-> result_pending_r && search_done_r && !segment_wait);

  // the halves, G0 and the spread sum are read from registers that hold
  // until the next dump
  a_on_time_spacing :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) on_time |=> !on_time [* 3]);

  a_spread_same_start :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    mag_valid_r && in_search |-> spread_dump_r == mag_dump_r);

  a_segment2_after_search :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) segment2_hit |-> search_done_r);

  a_missing_by_half :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    stage_r[0] && !halves_ok_r |-> ##5 o_verdict_valid && o_verdict_missing);

  a_missing_by_segment :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    stage_r[0] && !segments_ok_r |-> ##5 o_verdict_valid && o_verdict_missing);

  a_missing_by_spread :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    stage_r[0] && !spread_ok_r |-> ##5 o_verdict_valid && o_verdict_missing);

  a_window_limit :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_launch |-> launch_window <= WINDOW_W'(SEARCH_MAX));

  a_held_outside_hysteresis :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) $past(
      i_rst_n
  ) && $changed(
      held_r
  ) |-> $past(
      held_diff_r > hysteresis_pos || held_diff_r < -hysteresis_pos
  ));

  // cover points
  cover_timing_jump :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) apply && good_r && jump_r);
  cover_miss_limit_unlock :
  cover property (@(posedge i_clk) disable iff (!i_rst_n)
    apply && no_peak_r && locked_r && !locked_nxt);
  cover_reacquire_after_miss_limit :
  cover property (@(posedge i_clk) disable iff (!i_rst_n)
    (apply && no_peak_r && locked_r && !locked_nxt) ##1 !locked_r [* 1: $] ##1 locked_r);
  cover_reacquire_after_jump :
  cover property (@(posedge i_clk) disable iff (!i_rst_n)
    (apply && good_r && jump_r) ##1 !locked_r [* 1: $] ##1 locked_r);
  cover_step_not_aligned :
  cover property (@(posedge i_clk) disable iff (!i_rst_n)
    apply && good_r && locked_r && !jump_r && !aligned_r);
  cover_missing_by_found_energy :
  cover property (@(posedge i_clk) disable iff (!i_rst_n)
    apply && energy_ok_r && peak_ok_r && !spread_ok_r);
  cover_missing_by_half :
  cover property (@(posedge i_clk) disable iff (!i_rst_n)
    apply && energy_ok_r && peak_ok_r && !halves_ok_r);
  cover_missing_by_segment_sign :
  cover property (@(posedge i_clk) disable iff (!i_rst_n)
    decide && best_energy_ok_r && segment_sign_fail_r);
  cover_missing_by_segment_size :
  cover property (@(posedge i_clk) disable iff (!i_rst_n)
    decide && best_energy_ok_r && segment_size_fail_r);
  cover_window_limit_63 :
  cover property (@(posedge i_clk) disable iff (!i_rst_n)
    i_launch && !take_a && launch_window == WINDOW_W'(SEARCH_MAX)
    && DELAY_W'(window_cfg) > DELAY_W'(SEARCH_MAX));
  cover_off_grid_jump_within_tolerance :
  cover property (@(posedge i_clk) disable iff (!i_rst_n)
    (apply && good_r && locked_r && !aligned_r && !jump_r) ##1 (o_verdict_valid && o_verdict_jump));
  cover_b_takes_a_unlocked :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) take_a && !locked_r);
  cover_b_takes_a_locked :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) take_a && locked_r);
  cover_half_chip_step :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) decide && half_step);
  cover_held_delay_moves :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) $past(
      i_rst_n
  ) && ($past(
      held_r
  ) != '0) && $changed(
      held_r
  ));
`endif

endmodule
