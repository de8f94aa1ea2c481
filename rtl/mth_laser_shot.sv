module mth_laser_shot
  import mth_pkg::*;
(
    input  logic                        i_clk,
    input  logic                        i_rst_n,
    input  logic                        i_launch,
    input  shot_t                       i_shot,
    input  logic                        i_chip,
    input  logic                        i_chip_locked,
    input  logic                        i_first,
    input  logic                        i_skip,
    output logic                        o_applied,
    output logic     [LASER_GAIN_W-1:0] o_gain,
    output logic                        o_verdict_valid,
    output logic     [      SHOT_W-1:0] o_verdict_shot,
    output trailer_t                    o_verdict,
    output logic                        o_degraded
);

  localparam int LAST_W = 18;
  localparam logic [LASER_SKIP_W-1:0] SKIP_MAX = '1;

  // last chip of a shot's window, BIN_OFFSET + BINS + N - 2
  function automatic logic [LAST_W-1:0] window_last(
      logic [BIN_W-1:0] bin_offset, logic [BIN_W-1:0] bin_count, logic [CODE_LOG2_W-1:0] code_log2);
    return LAST_W'(bin_offset) + LAST_W'(bin_count) + (LAST_W'(1) << code_log2) - LAST_W'(2);
  endfunction

  // launch record
  logic                        launch_b_r;
  logic     [      SHOT_W-1:0] launch_pair_r;
  logic     [      SHOT_W-1:0] launch_shot_r;
  logic                        launch_enable_r;
  logic     [LASER_GAIN_W-1:0] launch_gain_r;
  logic                        launch_applied_r;
  logic                        launch_has_a_r;
  logic     [      LAST_W-1:0] launch_last_r;
  logic                        has_a;

  // current shot and its window
  logic                        shot_a_r;
  logic                        shot_has_a_r;
  logic                        shot_enable_r;
  logic                        shot_applied_r;
  logic     [LASER_GAIN_W-1:0] shot_gain_r;
  logic     [      SHOT_W-1:0] shot_pair_r;
  logic     [      SHOT_W-1:0] shot_number_r;
  logic                        shot_from_a_r;
  logic     [LASER_SKIP_W-1:0] from_a_skipped;
  logic                        from_a_lost;
  logic                        window_active_r;
  logic     [      LAST_W-1:0] window_left_r;
  logic     [LASER_SKIP_W-1:0] window_skipped_r;
  logic                        window_lost_r;
  logic     [LASER_SKIP_W-1:0] a_skipped_r;
  logic                        a_lost_r;
  logic     [LASER_SKIP_W-1:0] skipped_next;
  logic                        lost_next;
  logic                        close;
  logic     [LASER_SKIP_W-1:0] close_skipped;
  logic                        close_lost;

  // verdict
  trailer_t                    verdict;
  logic                        verdict_valid_r;
  logic     [      SHOT_W-1:0] verdict_shot_r;
  trailer_t                    verdict_r;

  // the record carries fields for every unit
  logic                        unused_shot;

  assign unused_shot = ^i_shot;

  assign has_a = i_shot.after_a;

  // reset leaves a B as the latest launch, so no A becomes current before
  // the first launch
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      launch_b_r <= 1'b1;
      launch_pair_r <= '0;
      launch_shot_r <= '0;
      launch_enable_r <= 1'b0;
      launch_gain_r <= '0;
      launch_applied_r <= 1'b0;
      launch_has_a_r <= 1'b0;
      launch_last_r <= '0;
    end else if (i_launch) begin
      launch_b_r <= i_shot.code_b;
      launch_pair_r <= i_shot.pair;
      launch_shot_r <= i_shot.shot;
      launch_last_r <= window_last(
          i_shot.cfg.bin_offset, i_shot.cfg.bin_count, i_shot.cfg.code_log2
      );
      if (!i_shot.code_b) begin
        launch_enable_r <= i_shot.cfg.laser_enable;
        launch_gain_r <= i_shot.cfg.laser_gain;
        launch_applied_r <= i_shot.laser_apply;
        launch_has_a_r <= 1'b0;
      end else begin
        launch_applied_r <= launch_applied_r && has_a;
        launch_has_a_r   <= has_a;
      end
    end
  end

  // window of the current shot, closed by a chip 0 before it opens its own
  always_comb begin
    skipped_next = window_skipped_r + LASER_SKIP_W'(i_skip && window_skipped_r != SKIP_MAX);
    lost_next = window_lost_r || !i_chip_locked;
    if (i_first) begin
      close = window_active_r;
      close_skipped = window_skipped_r;
      close_lost = window_lost_r;
    end else begin
      close = window_active_r && (window_left_r == '0);
      close_skipped = skipped_next;
      close_lost = lost_next;
    end
  end

  always_comb begin
    verdict.reserved = '0;
    verdict.skipped_b = close_skipped;
    from_a_skipped = shot_from_a_r ? a_skipped_r : '0;
    from_a_lost = shot_from_a_r && a_lost_r;
    verdict.skipped_a = from_a_skipped;
    verdict.lock_lost = from_a_lost || close_lost;
    verdict.applied = shot_applied_r;
    verdict.enabled = shot_enable_r;
    verdict.degraded = shot_enable_r &&
        (!shot_applied_r || verdict.lock_lost || from_a_skipped != '0 || close_skipped != '0);
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      shot_a_r <= 1'b0;
      shot_has_a_r <= 1'b0;
      shot_enable_r <= 1'b0;
      shot_applied_r <= 1'b0;
      shot_gain_r <= '0;
      shot_pair_r <= '0;
      shot_number_r <= '0;
      shot_from_a_r <= 1'b0;
      window_active_r <= 1'b0;
      window_left_r <= '0;
      window_skipped_r <= '0;
      window_lost_r <= 1'b0;
      a_skipped_r <= '0;
      a_lost_r <= 1'b0;
    end else if (i_chip) begin
      if (close && shot_a_r) begin
        a_skipped_r <= close_skipped;
        a_lost_r <= close_lost;
      end
      if (i_first) begin
        shot_a_r <= !launch_b_r;
        shot_has_a_r <= launch_has_a_r;
        shot_enable_r <= launch_enable_r;
        shot_applied_r <= launch_applied_r;
        shot_gain_r <= launch_gain_r;
        shot_pair_r <= launch_pair_r;
        shot_number_r <= launch_shot_r;
        // A launch can be cancelled before its chip 0, so a B takes the
        // window counts of its A only when that A was the shot before it.
        shot_from_a_r <= shot_a_r && (shot_pair_r == launch_pair_r);
        window_active_r <= 1'b1;
        window_left_r <= launch_last_r - 1'b1;
        window_skipped_r <= LASER_SKIP_W'(i_skip);
        window_lost_r <= !i_chip_locked;
      end else if (window_active_r) begin
        window_active_r <= !close;
        window_left_r <= window_left_r - 1'b1;
        window_skipped_r <= skipped_next;
        window_lost_r <= lost_next;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      verdict_valid_r <= 1'b0;
      verdict_shot_r <= '0;
      verdict_r <= '0;
    end else begin
      verdict_valid_r <= i_chip && close && !shot_a_r && shot_has_a_r;
      if (i_chip && close && !shot_a_r && shot_has_a_r) begin
        verdict_shot_r <= shot_number_r;
        verdict_r <= verdict;
      end
    end
  end

  assign o_applied = shot_applied_r;
  // a chip 0 runs its first gain steps before its shot becomes current
  assign o_gain = i_first ? launch_gain_r : shot_gain_r;
  assign o_verdict_valid = verdict_valid_r;
  assign o_verdict_shot = verdict_shot_r;
  assign o_verdict = verdict_r;
  assign o_degraded = verdict_valid_r && verdict_r.degraded;

`ifndef SYNTHESIS
  a_control_known :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !$isunknown(
      {i_launch, i_chip, window_active_r, verdict_valid_r}
  ))
  else $error("mth_laser_shot: unknown control");

  a_launch_known :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_launch |-> !$isunknown(
      {i_shot.code_b, i_shot.shot, i_shot.pair, i_shot.cfg.laser_enable}
  ))
  else $error("mth_laser_shot: unknown launch record");

  a_verdict_one_clock :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_verdict_valid |=> !o_verdict_valid)
  else $error("mth_laser_shot: verdict longer than one clock");

  a_verdict_held :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) $past(
      i_rst_n
  ) && !o_verdict_valid |-> $stable(
      o_verdict_shot
  ) && $stable(
      o_verdict
  ))
  else $error("mth_laser_shot: verdict changed without a verdict");

  // cover points, registered first since the simulator samples input terms late
  logic cover_b_without_a_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      cover_b_without_a_r <= 1'b0;
    end else begin
      cover_b_without_a_r <= i_launch && i_shot.code_b && !has_a;
    end
  end

  cover_laser_verdict_degraded :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) o_verdict_valid && o_degraded);
  cover_laser_b_without_a :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) cover_b_without_a_r);
  cover_laser_window_cut :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) i_chip && i_first && window_active_r);
`endif

endmodule
