module mth_carrier_average
  import mth_pkg::*;
(
    input  logic                             i_clk,
    input  logic                             i_rst_n,
    input  logic                             i_launch,
    input  logic [      LASER_AVERAGE_W-1:0] i_shift_limit,
    input  logic                             i_verdict_valid,
    input  logic                             i_verdict_update,
    input  logic [               FREQ_W-1:0] i_burst_freq,
    output logic [               FREQ_W-1:0] o_freq_average,
    output logic [LASER_AVERAGE_COUNT_W-1:0] o_count
);

  localparam int AVERAGE_W = FREQ_W + LASER_AVERAGE_FRAC;
  localparam int DIFFERENCE_W = AVERAGE_W + 1;
  localparam int LOW_W = DIFFERENCE_W / 2;
  localparam int HIGH_W = DIFFERENCE_W - LOW_W;
  localparam int SHIFT_W = LASER_AVERAGE_W;
  localparam int UPDATES_W = LASER_AVERAGE_COUNT_W;
  localparam int AVERAGE_STAGES = 5;
  localparam logic [UPDATES_W-1:0] AVERAGE_COUNT_MAX = '1;

  logic        [     SHIFT_W-1:0] shift_limit_r;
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
  logic                           restart;
  logic        [     SHIFT_W-1:0] restart_shift;
  logic        [   UPDATES_W-1:0] restart_limit;
  logic        [   UPDATES_W-1:0] count_kept;

  // shift limit of the shot, taken in the launch clock
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      shift_limit_r <= '0;
    end else if (i_launch) begin
      shift_limit_r <= i_shift_limit;
    end
  end

  // A new shift restarts the count at 2^min(old, new), after an update in the
  // same clock, and never raises it.
  assign restart = i_launch && (i_shift_limit != shift_limit_r);
  assign restart_shift = (i_shift_limit < shift_limit_r) ? i_shift_limit : shift_limit_r;
  assign restart_limit = UPDATES_W'(1) << restart_shift;
  assign count_kept = average_update ? count_next_r : average_count_r;

  // update count and step shift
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

  assign scaled_freq = DIFFERENCE_W'($signed({i_burst_freq, LASER_AVERAGE_FRAC'(0)}));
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
      freq_average_r <= '0;
    end else if (average_update) begin
      average_r <= candidate;
      freq_average_r <= FREQ_W'(candidate >>> LASER_AVERAGE_FRAC) + FREQ_W'(output_carry);
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      average_count_r <= '0;
    end else if (restart && count_kept > restart_limit) begin
      average_count_r <= restart_limit;
    end else if (average_update) begin
      average_count_r <= count_next_r;
    end
  end

  assign o_freq_average = freq_average_r;
  assign o_count = average_count_r;

`ifndef SYNTHESIS
  logic [FREQ_W+SHIFT_W+AVERAGE_W+UPDATES_W-1:0] average_source;

  assign average_source = {i_burst_freq, shift_limit_r, average_r, average_count_r};

  // Each check starts back clocks ahead of the update, so a reset in any of
  // those clocks disables it and no value from before the reset is compared.
  for (genvar back = 1; back <= AVERAGE_STAGES; back++) begin : g_average_source
    a_average_source_stable :
    assert property (@(posedge i_clk) disable iff (!i_rst_n) ##back average_update |-> $past(
        average_source, back
    ) == average_source);
  end

  a_average_in_range :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    average_update |-> candidate_wide[DIFFERENCE_W-1] == candidate_wide[AVERAGE_W-1]);

  a_average_held :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) $past(
      i_rst_n
  ) && $changed(
      {average_r, freq_average_r}
  ) |-> $past(
      average_update
  ));

  a_count_held :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) $past(
      i_rst_n
  ) && $changed(
      average_count_r
  ) |-> $past(
      average_update || restart
  ));

  a_count_restarted :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) restart |=> average_count_r <= $past(
      restart_limit
  ) && average_count_r <= $past(
      count_kept
  ))
  else $error("mth_carrier_average: count above 2^min(old, new) after a new shift, or raised");

  // cover points, registered first since the simulator samples input terms late
  logic cover_average_shift_limited_r;
  logic cover_average_tie_positive_r;
  logic cover_average_tie_negative_r;
  logic cover_average_restart_lowered_r;
  logic cover_average_restart_with_update_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      cover_average_shift_limited_r <= 1'b0;
      cover_average_tie_positive_r <= 1'b0;
      cover_average_tie_negative_r <= 1'b0;
      cover_average_restart_lowered_r <= 1'b0;
      cover_average_restart_with_update_r <= 1'b0;
    end else begin
      cover_average_restart_lowered_r <= restart && count_kept > restart_limit;
      cover_average_restart_with_update_r <= restart && average_update;
      cover_average_shift_limited_r <= average_update && step_shift_r < count_log2;
      cover_average_tie_positive_r <= average_update && step_half && !step_below_half
          && !difference[DIFFERENCE_W-1];
      cover_average_tie_negative_r <= average_update && step_half && !step_below_half
          && difference[DIFFERENCE_W-1];
    end
  end

  cover_average_shift_limited :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) cover_average_shift_limited_r);
  cover_average_tie_positive :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) cover_average_tie_positive_r);
  cover_average_tie_negative :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) cover_average_tie_negative_r);
  cover_average_restart_lowered :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) cover_average_restart_lowered_r);
  cover_average_restart_with_update :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) cover_average_restart_with_update_r);
`endif

endmodule
