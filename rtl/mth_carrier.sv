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
  localparam int CLIP_W = 10;
  localparam int PHASOR_SCALE = 4;
  localparam logic signed [PHASOR_W-1:0] PHASOR_ONE = PHASOR_W'(1 << PHASOR_FRAC);
  // 2**18 / cordic gain of 16 stages, so the phasor leaves with 4 spare bits
  localparam logic signed [XY_W-1:0] PHASOR_SEED = XY_W'(159189);

  // rotation tags
  localparam logic [1:0] TAG_PILOT = 2'd0;
  localparam logic [1:0] TAG_MID = 2'd1;
  localparam logic [1:0] TAG_PHASOR = 2'd2;

  // shot values
  logic        [     SHOT_W-1:0] shot_r;
  logic                          code_b_r;
  logic        [CODE_LOG2_W-1:0] code_log2_r;
  logic        [            3:0] kp_r;
  logic        [            3:0] ki_r;
  logic        [   WINDOW_W-1:0] window_r;
  logic        [    SEGMENT_W:0] segments;
  logic        [ CHIP_INDEX_W:0] chips;

  // segment sums
  logic                          segment_valid;
  logic signed [      SEG_W-1:0] segment_sum_i;
  logic signed [      SEG_W-1:0] segment_sum_q;
  logic signed [      SEG_W-1:0] segment_pilot_i;
  logic signed [      SEG_W-1:0] segment_pilot_q;
  logic signed [      SEG_W-1:0] segment_mid_i;
  logic signed [      SEG_W-1:0] segment_mid_q;

  // vectoring
  logic                          vector_in_valid;
  logic signed [       XY_W-1:0] vector_in_x;
  logic signed [       XY_W-1:0] vector_in_y;
  logic                          vector_in_tag;
  logic                          vector_valid;
  logic signed [       XY_W-1:0] vector_x;
  logic signed [       XY_W-1:0] vector_y;
  logic signed [        Z_W-1:0] vector_z;
  logic                          vector_tag;

  // burst loop and line
  logic                          segment_step;
  logic signed [        Z_W-1:0] segment_angle;
  logic                          fit_done;
  logic        [     FREQ_W-1:0] burst_freq;
  logic        [    ANGLE_W-1:0] fit_phase;
  logic        [    ANGLE_W-1:0] launch_phase_r;
  logic        [  SEGMENT_W-1:0] segment_log2;

  // rotation
  logic                          rotate_in_valid;
  logic signed [       XY_W-1:0] rotate_in_x;
  logic signed [       XY_W-1:0] rotate_in_y;
  logic signed [        Z_W-1:0] rotate_in_z;
  logic        [            1:0] rotate_in_tag;
  logic                          rotate_valid;
  logic signed [       XY_W-1:0] rotate_x;
  logic signed [       XY_W-1:0] rotate_y;
  logic signed [        Z_W-1:0] rotate_z;
  logic        [            1:0] rotate_tag;
  logic                          rotate_mid_pending_r;
  logic                          phasor_request_r;
  logic        [    ANGLE_W-1:0] phase_difference_r;

  // timing error detector
  logic                          ted_request;
  logic signed [       XY_W-1:0] ted_x;
  logic signed [       XY_W-1:0] ted_y;
  logic                          ted_done;
  logic signed [   OFFSET_W-1:0] ted_offset;

  // result and publication
  logic                          phase_done_r;
  logic                          ted_done_r;
  logic                          result_sent_r;
  logic        [   PHASOR_W-1:0] phasor_re_r;
  logic        [   PHASOR_W-1:0] phasor_im_r;
  logic        [    ANGLE_W-1:0] phase_a_r;
  logic        [     FREQ_W-1:0] held_freq_r;
  logic                          burst_valid_r;
  burst_t                        burst_r;
  logic                          clipped;

  // the record carries fields for every unit
  logic                          unused_shot;
  logic                          unused_vector;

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
      window_r <= i_window;
    end
  end

  mth_carrier_clip #(
      .WINDOW_W(WINDOW_W),
      .CLIP_W  (CLIP_W)
  ) u_clip (
      .i_clk(i_clk),
      .i_rst_n(i_rst_n),
      .i_launch(i_launch),
      .i_lane0(i_lane0),
      .i_ref_delay(i_ref_delay),
      .i_window(i_window),
      .i_clip_max(i_shot.cfg.clip_max),
      .i_chips(chips),
      .o_clipped(clipped)
  );

  mth_carrier_segment #(
      .WINDOW_W(WINDOW_W),
      .SEGMENT_LOG2(SEGMENT_LOG2),
      .SEG_W(SEG_W)
  ) u_segment (
      .i_clk(i_clk),
      .i_rst_n(i_rst_n),
      .i_ref_valid(i_ref_valid),
      .i_ref_first(i_ref_first),
      .i_ref_mid(i_ref_mid),
      .i_ref_i(i_ref_i),
      .i_ref_q(i_ref_q),
      .i_window(window_r),
      .i_chips(chips),
      .i_code_b(code_b_r),
      .i_code_log2(code_log2_r),
      .o_valid(segment_valid),
      .o_sum_i(segment_sum_i),
      .o_sum_q(segment_sum_q),
      .o_pilot_i(segment_pilot_i),
      .o_pilot_q(segment_pilot_q),
      .o_mid_i(segment_mid_i),
      .o_mid_q(segment_mid_q)
  );

  // vectoring: segment phases, then the timing error ratio
  always_comb begin
    vector_in_valid = segment_valid || ted_request;
    vector_in_tag   = ted_request;
    if (ted_request) begin
      vector_in_x = XY_W'(ted_x);
      vector_in_y = XY_W'(ted_y);
    end else begin
      vector_in_x = XY_W'(segment_sum_i);
      vector_in_y = XY_W'(segment_sum_q);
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
    rotate_in_x = XY_W'(segment_pilot_i);
    rotate_in_y = XY_W'(segment_pilot_q);
    rotate_in_z = -segment_angle;
    rotate_in_tag = TAG_PILOT;
    if (segment_step) begin
      rotate_in_valid = 1'b1;
    end else if (rotate_mid_pending_r) begin
      rotate_in_valid = 1'b1;
      rotate_in_x = XY_W'(segment_mid_i);
      rotate_in_y = XY_W'(segment_mid_q);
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

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      rotate_mid_pending_r <= 1'b0;
    end else begin
      rotate_mid_pending_r <= segment_step;
    end
  end

  mth_carrier_ted #(
      .XY_W(XY_W),
      .Z_W(Z_W),
      .SEGMENT_W(SEGMENT_W),
      .OFFSET_W(OFFSET_W)
  ) u_ted (
      .i_clk(i_clk),
      .i_rst_n(i_rst_n),
      .i_start(i_ref_first),
      .i_segments(segments),
      .i_pilot_valid(rotate_valid && rotate_tag == TAG_PILOT),
      .i_mid_valid(rotate_valid && rotate_tag == TAG_MID),
      .i_rotated(rotate_x),
      .i_angle_valid(vector_valid && vector_tag),
      .i_angle(vector_z),
      .o_request(ted_request),
      .o_x(ted_x),
      .o_y(ted_y),
      .o_done(ted_done),
      .o_offset(ted_offset)
  );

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
        if (ted_done) begin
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
  assign o_result_offset  = ted_offset;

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
  mth_carrier_average u_average (
      .i_clk(i_clk),
      .i_rst_n(i_rst_n),
      .i_launch(i_launch),
      .i_shift_limit(i_shot.cfg.laser_average),
      .i_verdict_valid(i_verdict_valid),
      .i_verdict_update(i_verdict_update),
      .i_burst_freq(burst_freq),
      .o_freq_average(o_freq_average),
      .o_count(o_average_count)
  );

  assign o_track_freq = held_freq_r;
  assign o_burst_valid = burst_valid_r;
  assign o_burst = burst_r;

`ifndef SYNTHESIS
  a_burst_one_clock :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_burst_valid |=> !o_burst_valid);

  a_result_once :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_result_valid |=> !o_result_valid);

  a_pipelines_apart :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !(segment_valid && ted_request));

  a_rotation_slots :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    !(segment_step && (rotate_mid_pending_r || phasor_request_r)));

  a_freq_held :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) $past(
      i_rst_n
  ) && $changed(
      held_freq_r
  ) |-> $past(
      i_verdict_valid && i_verdict_update
  ));

  // cover points, registered first since the simulator samples input terms late
  logic cover_burst_missing_r;
  logic cover_burst_clipped_r;
  logic cover_frequency_held_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      cover_burst_missing_r  <= 1'b0;
      cover_burst_clipped_r  <= 1'b0;
      cover_frequency_held_r <= 1'b0;
    end else begin
      cover_burst_missing_r  <= i_verdict_valid && i_verdict_missing;
      cover_burst_clipped_r  <= i_verdict_valid && clipped;
      cover_frequency_held_r <= i_verdict_valid && !i_verdict_update;
    end
  end

  cover_burst_missing :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) cover_burst_missing_r);
  cover_burst_clipped :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) cover_burst_clipped_r);
  cover_frequency_held :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) cover_frequency_held_r);
`endif

endmodule
