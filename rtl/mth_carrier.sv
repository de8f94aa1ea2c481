module mth_carrier
  import mth_pkg::*;
#(
    parameter int OFFSET_W = 12,
    parameter int WINDOW_W = 8
) (
    input  logic                                    i_clk,
    input  logic                                    i_rst_n,
    input  logic                                    i_launch,
    input  shot_t                                   i_shot,
    input  logic        [             SAMPLE_W-1:0] i_lane0,
    input  logic                                    i_ref_valid,
    input  logic                                    i_ref_first,
    input  logic                                    i_ref_mid,
    input  logic        [               CHIP_W-1:0] i_ref_i,
    input  logic        [               CHIP_W-1:0] i_ref_q,
    input  logic        [              DELAY_W-1:0] i_ref_delay,
    input  logic        [             WINDOW_W-1:0] i_window,
    input  logic                                    i_verdict_valid,
    input  logic                                    i_verdict_missing,
    input  logic                                    i_verdict_jump,
    input  logic                                    i_verdict_update,
    output logic                                    o_result_valid,
    output logic                                    o_result_clipped,
    output logic signed [             OFFSET_W-1:0] o_result_offset,
    output logic        [               FREQ_W-1:0] o_track_freq,
    output logic        [               FREQ_W-1:0] o_freq_average,
    output logic        [LASER_AVERAGE_COUNT_W-1:0] o_average_count,
    output logic                                    o_burst_valid,
    output burst_t                                  o_burst
);

  localparam int SEGMENT_LOG2 = 5;
  localparam int SEGMENT_W = 4;
  localparam int SEG_W = CHIP_W + SEGMENT_LOG2 + 1;
  localparam int XY_W = 24;
  localparam int Z_W = 18;
  localparam int TED_W = XY_W + SEGMENT_W;
  localparam int TED_IN_W = 20;
  localparam int DUMP_W = 10;
  localparam int COUNT_W = 16;
  localparam int CLIP_W = 10;
  localparam int PHASOR_SCALE = 4;
  localparam int AVERAGE_W = FREQ_W + LASER_AVERAGE_FRAC;
  localparam int DIFFERENCE_W = AVERAGE_W + 1;
  localparam int LOW_W = DIFFERENCE_W / 2;
  localparam int HIGH_W = DIFFERENCE_W - LOW_W;
  localparam int SHIFT_W = LASER_AVERAGE_W;
  localparam int UPDATES_W = LASER_AVERAGE_COUNT_W;
  localparam int AVERAGE_STAGES = 5;
  localparam logic [DUMP_W-1:0] DUMP_MAX = '1;
  localparam logic [COUNT_W-1:0] COUNT_MAX = '1;
  localparam logic [CLIP_W-1:0] CLIP_MAX = '1;
  localparam logic [UPDATES_W-1:0] AVERAGE_COUNT_MAX = '1;
  localparam logic signed [SAMPLE_W-1:0] FULL_POS = {1'b0, {(SAMPLE_W - 1) {1'b1}}};
  localparam logic signed [SAMPLE_W-1:0] FULL_NEG = {1'b1, {(SAMPLE_W - 1) {1'b0}}};
  localparam logic signed [PHASOR_W-1:0] PHASOR_ONE = PHASOR_W'(1 << PHASOR_FRAC);
  // 2**18 / cordic gain of 16 stages, so the phasor leaves with 4 spare bits
  localparam logic signed [XY_W-1:0] PHASOR_SEED = XY_W'(159189);

  // rotation tags
  localparam logic [1:0] TAG_PILOT = 2'd0;
  localparam logic [1:0] TAG_MID = 2'd1;
  localparam logic [1:0] TAG_PHASOR = 2'd2;

  // shot values
  logic        [      SHOT_W-1:0] shot_r;
  logic                           code_b_r;
  logic        [ CODE_LOG2_W-1:0] code_log2_r;
  logic        [             3:0] kp_r;
  logic        [             3:0] ki_r;
  logic        [      CLIP_W-1:0] clip_max_r;
  logic        [     SHIFT_W-1:0] shift_limit_r;
  logic        [    WINDOW_W-1:0] window_r;
  logic        [     COUNT_W-1:0] clip_start_r;
  logic        [     COUNT_W-1:0] clip_end_r;
  logic        [     SEGMENT_W:0] segments;
  logic        [  CHIP_INDEX_W:0] chips;

  // clip count
  logic        [    SAMPLE_W-1:0] lane_r;
  logic        [    SAMPLE_W-1:0] lane_late_r;
  logic        [     COUNT_W-1:0] sample_r;
  logic        [     COUNT_W-1:0] sample_late_r;
  logic        [      CLIP_W-1:0] clip_count_r;

  // chip stream
  logic                           on_time;
  logic        [      DUMP_W-1:0] dump_r;
  logic        [      DUMP_W-1:0] dump_index;
  logic        [      DUMP_W-1:0] dump_chip;
  logic                           in_valid_r;
  logic                           in_mid_r;
  logic                           in_burst_r;
  logic        [CHIP_INDEX_W-1:0] in_chip_r;
  logic        [      CHIP_W-1:0] in_i_r;
  logic        [      CHIP_W-1:0] in_q_r;
  logic                           code_now;
  logic                           code_next;
  logic                           wipe_valid_r;
  logic                           wipe_mid_r;
  logic                           wipe_transition_r;
  logic                           wipe_after_r;
  logic                           code_previous;
  logic                           wipe_segment_start_r;
  logic                           wipe_segment_end_r;
  logic signed [       SEG_W-1:0] wipe_i_r;
  logic signed [       SEG_W-1:0] wipe_q_r;

  // segment sums
  logic signed [       SEG_W-1:0] sum_i_r;
  logic signed [       SEG_W-1:0] sum_q_r;
  logic signed [       SEG_W-1:0] pilot_i_r;
  logic signed [       SEG_W-1:0] pilot_q_r;
  logic signed [       SEG_W-1:0] mid_i_r;
  logic signed [       SEG_W-1:0] mid_q_r;
  logic signed [       SEG_W-1:0] mid_i_nxt;
  logic signed [       SEG_W-1:0] mid_q_nxt;
  logic signed [       SEG_W-1:0] hold_sum_i_r;
  logic signed [       SEG_W-1:0] hold_sum_q_r;
  logic signed [       SEG_W-1:0] hold_pilot_i_r;
  logic signed [       SEG_W-1:0] hold_pilot_q_r;
  logic signed [       SEG_W-1:0] hold_mid_i_r;
  logic signed [       SEG_W-1:0] hold_mid_q_r;
  logic                           segment_valid_r;

  // vectoring
  logic                           vector_in_valid;
  logic signed [        XY_W-1:0] vector_in_x;
  logic signed [        XY_W-1:0] vector_in_y;
  logic                           vector_in_tag;
  logic                           vector_valid;
  logic signed [        XY_W-1:0] vector_x;
  logic signed [        XY_W-1:0] vector_y;
  logic signed [         Z_W-1:0] vector_z;
  logic                           vector_tag;

  // burst loop and line
  logic                           segment_step;
  logic signed [         Z_W-1:0] segment_angle;
  logic                           fit_done;
  logic        [      FREQ_W-1:0] burst_freq;
  logic        [     ANGLE_W-1:0] fit_phase;
  logic        [     ANGLE_W-1:0] launch_phase_r;
  logic        [   SEGMENT_W-1:0] segment_log2;

  // rotation
  logic                           rotate_in_valid;
  logic signed [        XY_W-1:0] rotate_in_x;
  logic signed [        XY_W-1:0] rotate_in_y;
  logic signed [         Z_W-1:0] rotate_in_z;
  logic        [             1:0] rotate_in_tag;
  logic                           rotate_valid;
  logic signed [        XY_W-1:0] rotate_x;
  logic signed [        XY_W-1:0] rotate_y;
  logic signed [         Z_W-1:0] rotate_z;
  logic        [             1:0] rotate_tag;
  logic                           rotate_mid_pending_r;
  logic                           phasor_request_r;
  logic        [     ANGLE_W-1:0] phase_difference_r;
  logic        [   SEGMENT_W-1:0] ted_segment_r;

  // timing error detector
  logic signed [       TED_W-1:0] ted_pilot_r;
  logic signed [       TED_W-1:0] ted_mid_r;
  logic                           ted_norm_r;
  logic                           ted_shift_r;
  logic        [             4:0] ted_shift_amount_r;
  logic        [             4:0] ted_shift_amount;
  logic signed [        XY_W-1:0] ted_x_r;
  logic signed [        XY_W-1:0] ted_y_r;
  logic                           ted_request_r;
  logic                           ted_positive_r;
  logic        [             1:0] ted_scale_r;
  logic signed [         Z_W-1:0] ted_angle_r;
  logic signed [         Z_W+1:0] ted_coarse_r;
  logic signed [         Z_W+1:0] ted_fine_r;
  logic signed [         Z_W+1:0] ted_samples;

  // result and publication
  logic                           phase_done_r;
  logic                           ted_done_r;
  logic                           result_sent_r;
  logic signed [    OFFSET_W-1:0] offset_r;
  logic        [    PHASOR_W-1:0] phasor_re_r;
  logic        [    PHASOR_W-1:0] phasor_im_r;
  logic        [     ANGLE_W-1:0] phase_a_r;
  logic        [      FREQ_W-1:0] held_freq_r;
  logic                           burst_valid_r;
  burst_t                         burst_r;
  logic                           clipped;

  // frequency average
  logic signed [   AVERAGE_W-1:0] average_r;
  logic        [   UPDATES_W-1:0] average_count_r;
  logic        [      FREQ_W-1:0] freq_average_r;
  logic        [   UPDATES_W-1:0] count_next;
  logic        [     SHIFT_W-1:0] count_log2;
  logic signed [DIFFERENCE_W-1:0] scaled_freq;
  logic signed [DIFFERENCE_W-1:0] average_wide;
  logic        [   UPDATES_W-1:0] count_next_r;
  logic        [     SHIFT_W-1:0] step_shift_r;
  logic                           difference_borrow_r;
  logic        [       LOW_W-1:0] difference_low_r;
  logic        [      HIGH_W-1:0] difference_high_r;
  logic signed [DIFFERENCE_W-1:0] difference;
  logic                           step_half;
  logic                           step_below_half;
  logic signed [DIFFERENCE_W-1:0] step_r;
  logic                           step_carry_r;
  logic                           candidate_carry_r;
  logic        [       LOW_W-1:0] candidate_low_r;
  logic        [      HIGH_W-1:0] candidate_high_r;
  logic signed [DIFFERENCE_W-1:0] candidate_wide;
  logic signed [   AVERAGE_W-1:0] candidate;
  logic                           output_carry;
  logic                           average_update;

  // the record carries fields for every unit
  logic                           unused_shot;
  logic                           unused_vector;

  assign unused_shot   = ^i_shot;
  assign unused_vector = ^{vector_x, vector_y, rotate_z};

  function automatic logic signed [PHASOR_W-1:0] phasor_round(logic signed [XY_W-1:0] value);
    logic signed [XY_W-1:0] biased;
    biased = value + XY_W'((1 << (PHASOR_SCALE - 1)) - (value[XY_W-1] ? 1 : 0));
    return PHASOR_W'(biased >>> PHASOR_SCALE);
  endfunction

  assign segments = (SEGMENT_W + 1)'(1 << (code_log2_r - CODE_LOG2_W'(SEGMENT_LOG2)));
  assign chips = (CHIP_INDEX_W + 1)'(1 << code_log2_r);
  assign segment_log2 = SEGMENT_W'(code_log2_r - CODE_LOG2_W'(SEGMENT_LOG2));

  // shot values, taken in the launch clock
  always_ff @(posedge i_clk) begin
    if (i_launch) begin
      shot_r <= i_shot.shot;
      code_b_r <= i_shot.code_b;
      code_log2_r <= i_shot.cfg.code_log2;
      kp_r <= i_shot.cfg.carrier_kp;
      ki_r <= i_shot.cfg.carrier_ki;
      clip_max_r <= i_shot.cfg.clip_max;
      shift_limit_r <= i_shot.cfg.laser_average;
      window_r <= i_window;
      clip_start_r <= i_ref_delay + (COUNT_W'(i_window) << CHIP_SAMPLES_LOG2);
    end
  end

  // clip window, samples from the launch clock
  always_ff @(posedge i_clk) begin
    lane_r <= i_lane0;
    lane_late_r <= lane_r;
    sample_late_r <= sample_r;
    clip_end_r <= clip_start_r + (COUNT_W'(chips) << CHIP_SAMPLES_LOG2);
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      sample_r <= COUNT_MAX;
      clip_count_r <= '0;
    end else begin
      if (i_launch) begin
        sample_r <= '0;
      end else if (sample_r != COUNT_MAX) begin
        sample_r <= sample_r + 1'b1;
      end
      if (i_launch) begin
        clip_count_r <= '0;
      end else if (sample_late_r >= clip_start_r && sample_late_r < clip_end_r
          && sample_late_r != COUNT_MAX && clip_count_r != CLIP_MAX
          && (lane_late_r == FULL_POS || lane_late_r == FULL_NEG)) begin
        clip_count_r <= clip_count_r + 1'b1;
      end
    end
  end

  assign clipped = clip_count_r > clip_max_r;

  // on-time dump count from chip 0
  assign on_time = i_ref_valid && !i_ref_mid;
  assign dump_index = i_ref_first ? '0 : (dump_r == DUMP_MAX ? dump_r : dump_r + 1'b1);
  assign dump_chip = (on_time ? dump_index : dump_r) - DUMP_W'(window_r);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      dump_r <= DUMP_MAX;
      in_valid_r <= 1'b0;
    end else begin
      if (on_time) begin
        dump_r <= dump_index;
      end
      in_valid_r <= i_ref_valid;
    end
  end

  always_ff @(posedge i_clk) begin
    if (i_ref_valid) begin
      in_mid_r <= i_ref_mid;
      in_burst_r <= (on_time ? dump_index : dump_r) >= DUMP_W'(window_r)
          && (on_time ? dump_index : dump_r) != DUMP_MAX
          && dump_chip < DUMP_W'(chips);
      in_chip_r <= CHIP_INDEX_W'(dump_chip);
      in_i_r <= i_ref_i;
      in_q_r <= i_ref_q;
    end
  end

  // code wipe
  assign code_now = golay_bit(code_b_r, code_log2_r, in_chip_r);
  assign code_next = golay_bit(code_b_r, code_log2_r, in_chip_r + 1'b1);
  assign code_previous = golay_bit(code_b_r, code_log2_r, in_chip_r - 1'b1);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      wipe_valid_r <= 1'b0;
    end else begin
      wipe_valid_r <= in_valid_r && in_burst_r;
    end
  end

  always_ff @(posedge i_clk) begin
    if (in_valid_r) begin
      wipe_mid_r <= in_mid_r;
      wipe_transition_r <= (CHIP_INDEX_W + 1)'(in_chip_r) != chips - 1'b1 && code_now != code_next;
      wipe_after_r <= in_chip_r != '0 && code_now != code_previous;
      wipe_segment_start_r <= in_chip_r[SEGMENT_LOG2-1:0] == '0;
      wipe_segment_end_r <= in_mid_r && (&in_chip_r[SEGMENT_LOG2-1:0]);
      wipe_i_r <= code_now ? -SEG_W'($signed(in_i_r)) : SEG_W'($signed(in_i_r));
      wipe_q_r <= code_now ? -SEG_W'($signed(in_q_r)) : SEG_W'($signed(in_q_r));
    end
  end

  // segment sums: all on-time chips, on-time chips on either side of a sign
  // change, and mid-chip samples at a sign change
  always_comb begin
    mid_i_nxt = wipe_segment_start_r ? '0 : mid_i_r;
    mid_q_nxt = wipe_segment_start_r ? '0 : mid_q_r;
    if (wipe_transition_r) begin
      mid_i_nxt = mid_i_nxt + wipe_i_r;
      mid_q_nxt = mid_q_nxt + wipe_q_r;
    end
  end

  always_ff @(posedge i_clk) begin
    if (wipe_valid_r && !wipe_mid_r) begin
      sum_i_r <= (wipe_segment_start_r ? '0 : sum_i_r) + wipe_i_r;
      sum_q_r <= (wipe_segment_start_r ? '0 : sum_q_r) + wipe_q_r;
      pilot_i_r <= (wipe_segment_start_r ? '0 : pilot_i_r) + (wipe_transition_r ? wipe_i_r : '0)
          + (wipe_after_r ? wipe_i_r : '0);
      pilot_q_r <= (wipe_segment_start_r ? '0 : pilot_q_r) + (wipe_transition_r ? wipe_q_r : '0)
          + (wipe_after_r ? wipe_q_r : '0);
    end
    if (wipe_valid_r && wipe_mid_r) begin
      mid_i_r <= mid_i_nxt;
      mid_q_r <= mid_q_nxt;
    end
    if (wipe_valid_r && wipe_segment_end_r) begin
      hold_sum_i_r   <= sum_i_r;
      hold_sum_q_r   <= sum_q_r;
      hold_pilot_i_r <= pilot_i_r;
      hold_pilot_q_r <= pilot_q_r;
      hold_mid_i_r   <= mid_i_nxt;
      hold_mid_q_r   <= mid_q_nxt;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      segment_valid_r <= 1'b0;
    end else begin
      segment_valid_r <= wipe_valid_r && wipe_segment_end_r;
    end
  end

  // vectoring: segment phases, then the timing error ratio
  always_comb begin
    vector_in_valid = segment_valid_r || ted_request_r;
    vector_in_tag   = ted_request_r;
    if (ted_request_r) begin
      vector_in_x = XY_W'(ted_x_r);
      vector_in_y = XY_W'(ted_y_r);
    end else begin
      vector_in_x = XY_W'(hold_sum_i_r);
      vector_in_y = XY_W'(hold_sum_q_r);
    end
  end

  mth_cordic #(
      .XY_W(XY_W),
      .Z_W(Z_W),
      .STAGES(16),
      .VECTOR(1'b1),
      .TAG_W(1)
  ) u_vector (
      .i_clk(i_clk),
      .i_rst_n(i_rst_n),
      .i_valid(vector_in_valid),
      .i_x(vector_in_x),
      .i_y(vector_in_y),
      .i_z('0),
      .i_tag(vector_in_tag),
      .o_valid(vector_valid),
      .o_x(vector_x),
      .o_y(vector_y),
      .o_z(vector_z),
      .o_tag(vector_tag)
  );

  mth_carrier_fit #(
      .Z_W(Z_W),
      .SEGMENT_W(SEGMENT_W)
  ) u_fit (
      .i_clk(i_clk),
      .i_rst_n(i_rst_n),
      .i_start(i_ref_first),
      .i_segments(segments),
      .i_segment_log2(segment_log2),
      .i_kp(kp_r),
      .i_ki(ki_r),
      .i_angle_valid(vector_valid && !vector_tag),
      .i_angle(vector_z),
      .o_step(segment_step),
      .o_angle(segment_angle),
      .o_done(fit_done),
      .o_freq(burst_freq),
      .o_phase(fit_phase)
  );

  // rotation: segment pilots and mid sums by minus the segment phase, then
  // the pair phasor
  always_comb begin
    rotate_in_valid = 1'b0;
    rotate_in_x = XY_W'(hold_pilot_i_r);
    rotate_in_y = XY_W'(hold_pilot_q_r);
    rotate_in_z = -segment_angle;
    rotate_in_tag = TAG_PILOT;
    if (segment_step) begin
      rotate_in_valid = 1'b1;
    end else if (rotate_mid_pending_r) begin
      rotate_in_valid = 1'b1;
      rotate_in_x = XY_W'(hold_mid_i_r);
      rotate_in_y = XY_W'(hold_mid_q_r);
      rotate_in_tag = TAG_MID;
    end else if (phasor_request_r) begin
      rotate_in_valid = 1'b1;
      rotate_in_x = PHASOR_SEED;
      rotate_in_y = '0;
      rotate_in_z = Z_W'({phase_difference_r, 2'b00});
      rotate_in_tag = TAG_PHASOR;
    end
  end

  mth_cordic #(
      .XY_W(XY_W),
      .Z_W(Z_W),
      .STAGES(16),
      .VECTOR(1'b0),
      .TAG_W(2)
  ) u_rotate (
      .i_clk(i_clk),
      .i_rst_n(i_rst_n),
      .i_valid(rotate_in_valid),
      .i_x(rotate_in_x),
      .i_y(rotate_in_y),
      .i_z(rotate_in_z),
      .i_tag(rotate_in_tag),
      .o_valid(rotate_valid),
      .o_x(rotate_x),
      .o_y(rotate_y),
      .o_z(rotate_z),
      .o_tag(rotate_tag)
  );

  // timing error sums over the burst
  always_comb begin
    ted_shift_amount = '0;
    for (int bit_index = TED_IN_W - 1; bit_index < TED_W - 1; bit_index++) begin
      if ((ted_pilot_r[bit_index] != ted_pilot_r[TED_W-1])
          || (ted_mid_r[bit_index] != ted_mid_r[TED_W-1])) begin
        ted_shift_amount = 5'(bit_index - TED_IN_W + 2);
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      rotate_mid_pending_r <= 1'b0;
      ted_norm_r <= 1'b0;
      ted_shift_r <= 1'b0;
      ted_request_r <= 1'b0;
      ted_segment_r <= '0;
    end else begin
      rotate_mid_pending_r <= segment_step;
      ted_norm_r <= rotate_valid && rotate_tag == TAG_MID
          && (SEGMENT_W + 1)'(ted_segment_r) == segments - 1'b1;
      ted_shift_r <= ted_norm_r;
      ted_request_r <= ted_shift_r;
      if (i_ref_first) begin
        ted_segment_r <= '0;
      end else if (rotate_valid && rotate_tag == TAG_MID) begin
        ted_segment_r <= ted_segment_r + 1'b1;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (rotate_valid && rotate_tag == TAG_PILOT) begin
      ted_pilot_r <= (ted_segment_r == '0 ? '0 : ted_pilot_r) + TED_W'(rotate_x);
    end
    if (rotate_valid && rotate_tag == TAG_MID) begin
      ted_mid_r <= (ted_segment_r == '0 ? '0 : ted_mid_r) + TED_W'(rotate_x);
    end
    if (ted_norm_r) begin
      ted_shift_amount_r <= ted_shift_amount;
      ted_positive_r <= !ted_pilot_r[TED_W-1] && ted_pilot_r != '0;
    end
    if (ted_shift_r) begin
      ted_x_r <= XY_W'(ted_pilot_r >>> ted_shift_amount_r);
      ted_y_r <= XY_W'(ted_mid_r >>> (ted_shift_amount_r + 5'd2));
    end
  end

  // a mid-chip dump at a sign change moves by a third of the chip value per
  // sample of offset against the two chips beside it, so the offset is
  // 24 tan(angle) samples; 48 pi 2**8 / 2**18 is close to
  // 1/8 + 1/64 + 1/128 - 1/1024
  assign ted_samples = ted_coarse_r + ted_fine_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      ted_scale_r <= 2'b00;
    end else begin
      ted_scale_r <= {ted_scale_r[0], vector_valid && vector_tag};
    end
  end

  always_ff @(posedge i_clk) begin
    if (vector_valid && vector_tag) begin
      ted_angle_r <= vector_z;
    end
    if (ted_scale_r[0]) begin
      ted_coarse_r <= (Z_W + 2)'(ted_angle_r >>> 3) + (Z_W + 2)'(ted_angle_r >>> 6);
      ted_fine_r   <= (Z_W + 2)'(ted_angle_r >>> 7) - (Z_W + 2)'(ted_angle_r >>> 10);
    end
    if (ted_scale_r[1]) begin
      if (!ted_positive_r) begin
        offset_r <= '0;
      end else if (ted_samples > (Z_W + 2)'(2 ** (OFFSET_W - 1) - 1)) begin
        offset_r <= OFFSET_W'(2 ** (OFFSET_W - 1) - 1);
      end else if (ted_samples < -(Z_W + 2)'(2 ** (OFFSET_W - 1))) begin
        offset_r <= OFFSET_W'(-(2 ** (OFFSET_W - 1)));
      end else begin
        offset_r <= OFFSET_W'(ted_samples);
      end
    end
  end

  // start phase and phasor
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      phasor_request_r <= 1'b0;
      phase_done_r <= 1'b0;
      ted_done_r <= 1'b0;
      result_sent_r <= 1'b0;
    end else begin
      phasor_request_r <= fit_done && code_b_r && (phase_a_r != fit_phase);
      if (i_ref_first) begin
        phase_done_r <= 1'b0;
        ted_done_r <= 1'b0;
        result_sent_r <= 1'b0;
      end else begin
        if ((fit_done && !(code_b_r && phase_a_r != fit_phase))
            || (rotate_valid && rotate_tag == TAG_PHASOR)) begin
          phase_done_r <= 1'b1;
        end
        if (ted_scale_r[1]) begin
          ted_done_r <= 1'b1;
        end
        if (o_result_valid) begin
          result_sent_r <= 1'b1;
        end
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (fit_done) begin
      launch_phase_r <= fit_phase;
      phase_difference_r <= phase_a_r - fit_phase;
      phasor_re_r <= PHASOR_ONE;
      phasor_im_r <= '0;
    end
    if (rotate_valid && rotate_tag == TAG_PHASOR) begin
      phasor_re_r <= phasor_round(rotate_x);
      phasor_im_r <= phasor_round(rotate_y);
    end
  end

  assign o_result_valid   = phase_done_r && ted_done_r && !result_sent_r;
  assign o_result_clipped = clipped;
  assign o_result_offset  = offset_r;

  // publication at the timing verdict
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      held_freq_r <= '0;
      phase_a_r <= '0;
      burst_valid_r <= 1'b0;
    end else begin
      burst_valid_r <= i_verdict_valid;
      if (i_verdict_valid && i_verdict_update) begin
        held_freq_r <= burst_freq;
      end
      if (i_verdict_valid && !code_b_r) begin
        phase_a_r <= launch_phase_r;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (i_verdict_valid) begin
      burst_r.shot <= shot_r;
      burst_r.missing <= i_verdict_missing;
      burst_r.clipped <= clipped;
      burst_r.jump <= i_verdict_jump;
      burst_r.launch_phase <= launch_phase_r;
      burst_r.freq <= i_verdict_update ? burst_freq : held_freq_r;
      burst_r.phasor_re <= code_b_r ? phasor_re_r : PHASOR_ONE;
      burst_r.phasor_im <= code_b_r ? phasor_im_r : '0;
    end
  end

  // frequency average over the bursts that update the loop
  assign average_update = i_verdict_valid && i_verdict_update;
  assign count_next = average_count_r == AVERAGE_COUNT_MAX ? average_count_r : average_count_r + 1'b1;

  always_comb begin
    count_log2 = '0;
    for (int bit_index = 1; bit_index < UPDATES_W; bit_index++) begin
      if (count_next[bit_index]) begin
        count_log2 = SHIFT_W'(bit_index);
      end
    end
  end

  // the step shifts right and rounds by the half bit and the bits below it,
  // so the add that follows takes the rounding as a carry in
  always_comb begin
    step_half = 1'b0;
    step_below_half = 1'b0;
    for (int bit_index = 0; bit_index < (1 << SHIFT_W) - 1; bit_index++) begin
      if (SHIFT_W'(bit_index + 1) == step_shift_r) begin
        step_half = difference[bit_index];
      end
      if (SHIFT_W'(bit_index + 1) < step_shift_r) begin
        step_below_half = step_below_half || difference[bit_index];
      end
    end
  end

  assign scaled_freq = DIFFERENCE_W'($signed({burst_freq, LASER_AVERAGE_FRAC'(0)}));
  assign average_wide = DIFFERENCE_W'(average_r);
  assign difference = {difference_high_r, difference_low_r};
  assign candidate_wide = {candidate_high_r, candidate_low_r};
  assign candidate = AVERAGE_W'(candidate_wide);
  assign output_carry = candidate[LASER_AVERAGE_FRAC-1]
      && (!candidate[AVERAGE_W-1] || candidate[LASER_AVERAGE_FRAC-2:0] != '0);

  // The update is formed every clock from the average, the count, the burst
  // frequency and the shift limit, and loaded at the verdict. None of them
  // changes in the AVERAGE_STAGES clocks before a verdict, because the fit
  // sets the burst frequency at least 11 clocks ahead of it, so later stages
  // read the average and the frequency directly. Each 40-bit add is split
  // in two halves because a single one misses the clock.
  always_ff @(posedge i_clk) begin
    count_next_r <= count_next;
    step_shift_r <= count_log2 < shift_limit_r ? count_log2 : shift_limit_r;
    {difference_borrow_r, difference_low_r} <= {1'b0, scaled_freq[LOW_W-1:0]}
        - {1'b0, average_wide[LOW_W-1:0]};

    difference_high_r <= scaled_freq[DIFFERENCE_W-1:LOW_W] - average_wide[DIFFERENCE_W-1:LOW_W]
        - HIGH_W'(difference_borrow_r);

    step_r <= difference >>> step_shift_r;
    step_carry_r <= step_half && (!difference[DIFFERENCE_W-1] || step_below_half);

    {candidate_carry_r, candidate_low_r} <= {1'b0, average_wide[LOW_W-1:0]}
        + {1'b0, step_r[LOW_W-1:0]} + (LOW_W + 1)'(step_carry_r);

    candidate_high_r <= average_wide[DIFFERENCE_W-1:LOW_W] + step_r[DIFFERENCE_W-1:LOW_W]
        + HIGH_W'(candidate_carry_r);
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      average_r <= '0;
      average_count_r <= '0;
      freq_average_r <= '0;
    end else if (average_update) begin
      average_r <= candidate;
      average_count_r <= count_next_r;
      freq_average_r <= FREQ_W'(candidate >>> LASER_AVERAGE_FRAC) + FREQ_W'(output_carry);
    end
  end

  assign o_track_freq = held_freq_r;
  assign o_freq_average = freq_average_r;
  assign o_average_count = average_count_r;
  assign o_burst_valid = burst_valid_r;
  assign o_burst = burst_r;

`ifndef SYNTHESIS
  a_burst_one_clock :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_burst_valid |=> !o_burst_valid);

  a_result_once :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_result_valid |=> !o_result_valid);

  a_pipelines_apart :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !(segment_valid_r && ted_request_r));

  a_rotation_slots :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    !(segment_step && (rotate_mid_pending_r || phasor_request_r)));

  a_freq_held :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) $changed(
      held_freq_r
  ) |-> $past(
      i_verdict_valid && i_verdict_update
  ));

  logic [FREQ_W+SHIFT_W+AVERAGE_W+UPDATES_W-1:0] average_source;

  assign average_source = {burst_freq, shift_limit_r, average_r, average_count_r};

  for (genvar back = 1; back <= AVERAGE_STAGES; back++) begin : g_average_source
    a_average_source_stable :
    assert property (@(posedge i_clk) disable iff (!i_rst_n) average_update |-> $past(
        average_source, back
    ) == average_source);
  end

  a_average_in_range :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    average_update |-> candidate_wide[DIFFERENCE_W-1] == candidate_wide[AVERAGE_W-1]);

  a_average_held :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) $changed(
      {average_r, average_count_r, freq_average_r}
  ) |-> $past(
      average_update
  ));

  // cover points, registered first since the simulator samples input terms late
  logic cover_burst_missing_r;
  logic cover_burst_clipped_r;
  logic cover_frequency_held_r;
  logic cover_average_shift_limited_r;
  logic cover_average_tie_positive_r;
  logic cover_average_tie_negative_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      cover_burst_missing_r <= 1'b0;
      cover_burst_clipped_r <= 1'b0;
      cover_frequency_held_r <= 1'b0;
      cover_average_shift_limited_r <= 1'b0;
      cover_average_tie_positive_r <= 1'b0;
      cover_average_tie_negative_r <= 1'b0;
    end else begin
      cover_burst_missing_r <= i_verdict_valid && i_verdict_missing;
      cover_burst_clipped_r <= i_verdict_valid && clipped;
      cover_frequency_held_r <= i_verdict_valid && !i_verdict_update;
      cover_average_shift_limited_r <= average_update && step_shift_r < count_log2;
      cover_average_tie_positive_r <= average_update && step_half && !step_below_half
          && !difference[DIFFERENCE_W-1];
      cover_average_tie_negative_r <= average_update && step_half && !step_below_half
          && difference[DIFFERENCE_W-1];
    end
  end

  cover_burst_missing :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) cover_burst_missing_r);
  cover_burst_clipped :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) cover_burst_clipped_r);
  cover_frequency_held :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) cover_frequency_held_r);
  cover_average_shift_limited :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) cover_average_shift_limited_r);
  cover_average_tie_positive :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) cover_average_tie_positive_r);
  cover_average_tie_negative :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) cover_average_tie_negative_r);
`endif

endmodule
