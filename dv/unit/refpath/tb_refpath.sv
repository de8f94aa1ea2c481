module tb_refpath
  import mth_pkg::*;
(
    input  logic                                 i_clk,
    input  logic                                 i_rst_n,
    input  logic                                 i_launch,
    input  logic [                   SHOT_W-1:0] i_shot_num,
    input  logic                                 i_code_b,
    input  logic [                   SHOT_W-1:0] i_pair,
    input  logic                                 i_after_a,
    input  logic [              CODE_LOG2_W-1:0] i_code_log2,
    input  logic [                  DELAY_W-1:0] i_mod_delay,
    input  logic [                         27:0] i_search,
    input  logic [                         15:0] i_energy_min,
    input  logic [                         15:0] i_peak_min,
    input  logic [                          9:0] i_clip_max,
    input  logic [                         14:0] i_loop,
    input  logic [          LASER_AVERAGE_W-1:0] i_laser_average,
    input  logic [                 SAMPLE_W-1:0] i_lane0,
    output logic                                 o_ref_valid,
    output logic                                 o_ref_first,
    output logic [                   CHIP_W-1:0] o_ref_i,
    output logic [                   CHIP_W-1:0] o_ref_q,
    output logic                                 o_fit_done,
    output logic [FREQ_W+LASER_AVERAGE_FRAC-1:0] o_average,
    output logic [                  DELAY_W-1:0] o_ref_delay,
    output logic [                          7:0] o_window,
    output logic [                  DELAY_W-1:0] o_track_delay,
    output logic                                 o_locked,
    output logic [                   FREQ_W-1:0] o_track_freq,
    output logic [                   FREQ_W-1:0] o_freq_average,
    output logic [    LASER_AVERAGE_COUNT_W-1:0] o_average_count,
    output logic                                 o_verdict_valid,
    output logic                                 o_verdict_update,
    output logic                                 o_result_valid,
    output logic [                         11:0] o_result_offset,
    output logic                                 o_burst_valid,
    output logic [                   SHOT_W-1:0] o_burst_shot,
    output logic                                 o_burst_missing,
    output logic                                 o_burst_clipped,
    output logic                                 o_burst_jump,
    output logic [                  ANGLE_W-1:0] o_burst_phase,
    output logic [                   FREQ_W-1:0] o_burst_freq,
    output logic [                 PHASOR_W-1:0] o_burst_re,
    output logic [                 PHASOR_W-1:0] o_burst_im
);

  shot_t shot;
  logic ref_valid;
  logic ref_first;
  logic ref_mid;
  logic [CHIP_W-1:0] ref_i;
  logic [CHIP_W-1:0] ref_q;
  burst_t burst;
  logic verdict_valid;
  logic verdict_missing;
  logic verdict_jump;
  logic verdict_update;
  logic result_clipped;

  always_comb begin
    shot = '0;
    shot.shot = i_shot_num;
    shot.code_b = i_code_b;
    shot.pair = i_pair;
    shot.after_a = i_after_a;
    shot.cfg.code_log2 = i_code_log2;
    shot.cfg.mod_delay = i_mod_delay;
    shot.cfg.search_window = i_search[7:0];
    shot.cfg.lock_window = i_search[15:8];
    shot.cfg.jump_tolerance = i_search[23:16];
    shot.cfg.miss_limit = i_search[27:24];
    shot.cfg.energy_min = i_energy_min;
    shot.cfg.peak_min = i_peak_min;
    shot.cfg.clip_max = i_clip_max;
    shot.cfg.carrier_kp = i_loop[3:0];
    shot.cfg.carrier_ki = i_loop[7:4];
    shot.cfg.timing_gain = i_loop[11:8];
    shot.cfg.timing_hysteresis = i_loop[14:12];
    shot.cfg.laser_average = i_laser_average;
  end

  mth_ddc #(
      .REFERENCE(1'b1)
  ) u_ddc_ref (
      .i_clk(i_clk),
      .i_rst_n(i_rst_n),
      .i_sample(i_lane0),
      .i_launch(i_launch),
      .i_delay(o_ref_delay),
      .o_valid(ref_valid),
      .o_first(ref_first),
      .o_mid(ref_mid),
      .o_i(ref_i),
      .o_q(ref_q)
  );

  mth_timing u_timing (
      .i_clk(i_clk),
      .i_rst_n(i_rst_n),
      .i_launch(i_launch),
      .i_shot(shot),
      .i_ref_valid(ref_valid),
      .i_ref_first(ref_first),
      .i_ref_mid(ref_mid),
      .i_ref_i(ref_i),
      .i_ref_q(ref_q),
      .i_result_valid(o_result_valid),
      .i_result_clipped(result_clipped),
      .i_result_offset(o_result_offset),
      .o_ref_delay(o_ref_delay),
      .o_window(o_window),
      .o_verdict_valid(verdict_valid),
      .o_verdict_missing(verdict_missing),
      .o_verdict_jump(verdict_jump),
      .o_verdict_update(verdict_update),
      .o_track_delay(o_track_delay),
      .o_locked(o_locked)
  );

  mth_carrier u_carrier (
      .i_clk(i_clk),
      .i_rst_n(i_rst_n),
      .i_launch(i_launch),
      .i_shot(shot),
      .i_lane0(i_lane0),
      .i_ref_valid(ref_valid),
      .i_ref_first(ref_first),
      .i_ref_mid(ref_mid),
      .i_ref_i(ref_i),
      .i_ref_q(ref_q),
      .i_ref_delay(o_ref_delay),
      .i_window(o_window),
      .i_verdict_valid(verdict_valid),
      .i_verdict_missing(verdict_missing),
      .i_verdict_jump(verdict_jump),
      .i_verdict_update(verdict_update),
      .o_result_valid(o_result_valid),
      .o_result_clipped(result_clipped),
      .o_result_offset(o_result_offset),
      .o_track_freq(o_track_freq),
      .o_freq_average(o_freq_average),
      .o_average_count(o_average_count),
      .o_burst_valid(o_burst_valid),
      .o_burst(burst)
  );

  assign o_ref_valid = ref_valid && !ref_mid;
  assign o_ref_first = ref_first;
  assign o_ref_i = ref_i;
  assign o_ref_q = ref_q;
  assign o_verdict_valid = verdict_valid;
  assign o_verdict_update = verdict_update;
  assign o_burst_shot = burst.shot;
  assign o_burst_missing = burst.missing;
  assign o_burst_clipped = burst.clipped;
  assign o_burst_jump = burst.jump;
  assign o_burst_phase = burst.launch_phase;
  assign o_burst_freq = burst.freq;
  assign o_burst_re = burst.phasor_re;
  assign o_burst_im = burst.phasor_im;

  // white-box probes, so the harness can count line fits per burst and check
  // the average below the rounding of its output
  assign o_fit_done = u_carrier.fit_done;
  assign o_average = u_carrier.u_average.average_r;

endmodule
