module mth_ddc
  import mth_pkg::*;
  import mth_ddc_pkg::*;
#(
    parameter bit     REFERENCE = 1'b0,
    parameter mixer_e MIXER     = MIXER_FS6
) (
    input  logic                i_clk,
    input  logic                i_rst_n,
    input  logic [SAMPLE_W-1:0] i_sample,
    input  logic                i_launch,
    input  logic [ DELAY_W-1:0] i_delay,
    output logic                o_valid,
    output logic                o_first,
    output logic                o_mid,
    output logic                o_clip,
    output logic [  CHIP_W-1:0] o_i,
    output logic [  CHIP_W-1:0] o_q
);

  localparam int LO_PHASES = MIXER_LO_PHASES[MIXER];
  localparam bit Q_SQRT3 = MIXER_Q_SQRT3[MIXER];
  localparam int HALF_BAND_I_W = MIXER_HALF_BAND_I_W[MIXER];
  localparam int HALF_BAND_Q_W = MIXER_HALF_BAND_Q_W[MIXER];
  localparam int DUMP_I_W = MIXER_DUMP_I_W[MIXER];
  localparam int DUMP_Q_W = MIXER_DUMP_Q_W[MIXER];
  localparam bit OFFSET_REMOVAL = (MIXER == MIXER_FS4);
  localparam int TAP_W = OFFSET_REMOVAL ? SAMPLE_W + 1 : SAMPLE_W;

  localparam int POSITION_W = CHIP_SAMPLES_LOG2;
  localparam logic [POSITION_W-1:0] WINDOW_LAST = POSITION_W'(CHIP_SAMPLES - 1);
  localparam logic [POSITION_W-1:0] MID_OFFSET = POSITION_W'(CHIP_SAMPLES / 2);
  localparam int TERM_W = HALF_BAND_I_W;
  localparam int PRODUCT_W = Q_SQRT3 ? DUMP_Q_W + $clog2(SQRT3) + 1 : DUMP_Q_W;
  localparam int Q_SHIFT = Q_SQRT3 ? SQRT3_FRAC + OUT_SHIFT : OUT_SHIFT;
  localparam int MIN_SPACING = REFERENCE ? CHIP_SAMPLES / 2 : CHIP_SAMPLES;
  localparam logic signed [SAMPLE_W-1:0] FULL_SCALE_HIGH = SAMPLE_W'((1 << (SAMPLE_W - 1)) - 1);
  localparam logic signed [SAMPLE_W-1:0] FULL_SCALE_LOW = SAMPLE_W'(1 << (SAMPLE_W - 1));

  typedef logic [POSITION_W-1:0] position_t;
  typedef logic signed [DUMP_I_W-1:0] dump_i_t;
  typedef logic signed [DUMP_Q_W-1:0] dump_q_t;

  // sample taps, newest first
  logic signed [TAP_W-1:0] tap_r[HALF_BAND_TAPS];
  logic signed [TAP_W-1:0] mixer_in;
  logic [LO_PHASES-1:0] lo_phase_r;

  // start request and marks
  logic [DELAY_W-1:0] delay_count_r;
  logic [DELAY_W-1:0] delay_count_nxt;
  logic request_r;
  logic request_nxt;
  logic sample_mark_r;
  logic sample_mark_nxt;
  logic center_mark_r;
  logic half_band_mark_r;

  // half-band
  tap_weight_t weight_i[HALF_BAND_TAPS];
  tap_weight_t weight_q[HALF_BAND_TAPS];
  logic [TERM_W-1:0] term_i[HALF_BAND_TAPS];
  logic [HALF_BAND_Q_W-1:0] term_q[HALF_BAND_TAPS];
  logic [1:0] carry_i;
  logic [1:0] carry_q;
  logic signed [HALF_BAND_I_W-1:0] half_band_i_r;
  logic signed [HALF_BAND_Q_W-1:0] half_band_q_r;
  logic [TERM_W-1:0] half_band_i_sum;
  logic [HALF_BAND_Q_W-1:0] half_band_q_sum;

  // window schedule
  position_t position_r;
  position_t position;
  position_t mid_position;
  logic running_r;
  logic first_r;
  logic mid_armed_r;
  logic on_time_dump;
  logic mid_dump;

  // full-scale flag of the on-time window
  logic full_scale;
  logic clip_seen;
  logic clip_r;

  // accumulators
  dump_i_t on_time_i_r;
  dump_q_t on_time_q_r;
  dump_i_t mid_i_r;
  dump_q_t mid_q_r;

  // output scaling
  logic scale_valid_r;
  logic scale_first_r;
  logic scale_mid_r;
  logic scale_clip_r;
  dump_q_t held_q;
  dump_i_t held_i;
  logic signed [PRODUCT_W-1:0] product_q;
  logic product_q_negative;
  logic signed [PRODUCT_W-1:0] rounded_q;
  logic signed [DUMP_I_W-1:0] rounded_i;
  logic valid_r;
  logic first_out_r;
  logic mid_out_r;
  logic clip_out_r;
  logic [CHIP_W-1:0] i_r;
  logic [CHIP_W-1:0] q_r;

  // sample taps and LO index
  // The LO index is one-hot, so the tap weights decode in one gate level
  // ahead of the half-band sum.
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      lo_phase_r <= LO_PHASES'(1) << (LO_PHASES - 1);
    end else begin
      lo_phase_r <= {lo_phase_r[LO_PHASES-2:0], lo_phase_r[LO_PHASES-1]};
    end
  end

  // converter offset, removed ahead of the fs/4 mixer
  // The estimate moves once per LO period of four samples, whose sum holds
  // no fs/4 tone, so the beat does not dither it.
  if (OFFSET_REMOVAL) begin : g_offset
    localparam int ESTIMATE_W = 29;
    localparam int ESTIMATE_FRAC = 14;
    localparam int OFFSET_W = 16;
    localparam int BLOCK_W = OFFSET_W + 2;
    localparam int CLAMP_W = 12;
    localparam logic signed [OFFSET_W-1:0] CLAMP_HIGH = OFFSET_W'((1 << (CLAMP_W - 1)) - 1);
    localparam logic signed [OFFSET_W-1:0] CLAMP_LOW = -CLAMP_HIGH;

    // LO index of the sample at the port, from the index of the newest tap
    logic sample_first;
    logic sample_last;
    logic held_first;

    logic signed [ESTIMATE_W-1:0] estimate_r;
    logic signed [OFFSET_W-1:0] offset_r;
    logic signed [CLAMP_W-1:0] clamped_r;
    logic signed [OFFSET_W-1:0] error_r;
    logic signed [BLOCK_W-1:0] partial_r;
    logic signed [BLOCK_W-1:0] block_r;
    logic offset_round;
    logic signed [OFFSET_W-1:0] offset_nxt;
    logic signed [CLAMP_W-1:0] clamped_nxt;

    assign sample_first = lo_phase_r[LO_PHASES-1];
    assign sample_last = lo_phase_r[LO_PHASES-2];
    assign held_first = lo_phase_r[0];

    // E rounded half away from zero, taken as a carry into the shifted value
    assign offset_round = estimate_r[ESTIMATE_FRAC-1]
        && (!estimate_r[ESTIMATE_W-1] || estimate_r[ESTIMATE_FRAC-2:0] != '0);
    assign offset_nxt = OFFSET_W'(estimate_r >>> ESTIMATE_FRAC) + OFFSET_W'(offset_round);

    always_comb begin
      if (offset_nxt > CLAMP_HIGH) begin
        clamped_nxt = CLAMP_W'(CLAMP_HIGH);
      end else if (offset_nxt < CLAMP_LOW) begin
        clamped_nxt = CLAMP_W'(CLAMP_LOW);
      end else begin
        clamped_nxt = CLAMP_W'(offset_nxt);
      end
    end

    // error_r holds x - e of the previous sample, so a period's sum is
    // complete in the clock of the next period's first sample
    always_ff @(posedge i_clk) begin
      if (!i_rst_n) begin
        estimate_r <= '0;
        offset_r <= '0;
        clamped_r <= '0;
        error_r <= '0;
        partial_r <= '0;
        block_r <= '0;
      end else begin
        error_r <= OFFSET_W'($signed(i_sample)) - offset_r;
        if (sample_first) begin
          block_r <= partial_r + BLOCK_W'(error_r);
        end else if (held_first) begin
          partial_r <= BLOCK_W'(error_r);
        end else begin
          partial_r <= partial_r + BLOCK_W'(error_r);
        end
        if (held_first) begin
          estimate_r <= estimate_r + ESTIMATE_W'(block_r);
        end
        if (sample_last) begin
          offset_r  <= offset_nxt;
          clamped_r <= clamped_nxt;
        end
      end
    end

    assign mixer_in = TAP_W'($signed(i_sample)) - TAP_W'(clamped_r);

`ifndef SYNTHESIS
    localparam logic signed [TAP_W-1:0] MIXER_IN_HIGH = TAP_W'(FULL_SCALE_HIGH) + TAP_W'(CLAMP_HIGH) + 1'b1;

    a_estimate_in_range :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
      estimate_r[ESTIMATE_W-1] == estimate_r[ESTIMATE_W-2])
    else $error("mth_ddc: offset estimate beyond its range");

    a_mixer_in_range :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
      mixer_in >= -MIXER_IN_HIGH && mixer_in <= MIXER_IN_HIGH)
    else $error("mth_ddc: sample less offset beyond +-10239");

    a_clamp_symmetric :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
      OFFSET_W'(clamped_r) >= CLAMP_LOW && OFFSET_W'(clamped_r) <= CLAMP_HIGH)
    else $error("mth_ddc: offset clamp beyond +-2047");

    a_offset_per_period :
    assert property (@(posedge i_clk) disable iff (!i_rst_n) $past(
        i_rst_n
    ) && !$past(
        sample_last
    ) |-> $stable(
        offset_r
    ) && $stable(
        clamped_r
    ))
    else $error("mth_ddc: offset estimate changed inside an LO period");

    // registered first since the simulator samples input terms late
    logic cover_offset_clamped_r;

    always_ff @(posedge i_clk) begin
      if (!i_rst_n) begin
        cover_offset_clamped_r <= 1'b0;
      end else begin
        cover_offset_clamped_r <= OFFSET_W'(clamped_r) != offset_r;
      end
    end

    cover_offset_clamped :
    cover property (@(posedge i_clk) disable iff (!i_rst_n) cover_offset_clamped_r);
`endif
  end else begin : g_no_offset
    assign mixer_in = i_sample;
  end

  always_ff @(posedge i_clk) begin
    tap_r[0] <= mixer_in;
    for (int tap = 1; tap < HALF_BAND_TAPS; tap++) begin
      tap_r[tap] <= tap_r[tap-1];
    end
  end

  // start request
  always_comb begin
    delay_count_nxt = delay_count_r;
    request_nxt = request_r;
    sample_mark_nxt = 1'b0;
    if (i_launch) begin
      delay_count_nxt = i_delay;
      request_nxt = (i_delay != '0);
      sample_mark_nxt = (i_delay == '0);
    end else if (request_r) begin
      delay_count_nxt = delay_count_r - 1'b1;
      if (delay_count_r == DELAY_W'(1)) begin
        request_nxt = 1'b0;
        sample_mark_nxt = 1'b1;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      delay_count_r <= '0;
      request_r <= 1'b0;
      sample_mark_r <= 1'b0;
      center_mark_r <= 1'b0;
      half_band_mark_r <= 1'b0;
    end else begin
      delay_count_r <= delay_count_nxt;
      request_r <= request_nxt;
      sample_mark_r <= sample_mark_nxt;
      center_mark_r <= sample_mark_r;
      half_band_mark_r <= center_mark_r;
    end
  end

  // half-band with the LO folded into its taps
  // A negative term is inverted here and its +1 goes in as a carry, so the
  // three terms and the carries form one sum.
  function automatic logic [TERM_W-1:0] weigh(logic signed [TAP_W-1:0] sample, tap_weight_t weight);
    logic signed [TERM_W-1:0] shifted;
    shifted = TERM_W'(sample) <<< weight.shift;
    if (weight.zero) begin
      return '0;
    end
    return weight.negative ? ~shifted : shifted;
  endfunction

  always_comb begin
    carry_i = '0;
    carry_q = '0;
    for (int tap = 0; tap < HALF_BAND_TAPS; tap++) begin
      weight_i[tap] = '0;
      weight_q[tap] = '0;
      for (int phase = 0; phase < LO_PHASES; phase++) begin
        if (lo_phase_r[phase]) begin
          weight_i[tap] = weight_i[tap] | MIXER_TAP_I[MIXER][phase][tap];
          weight_q[tap] = weight_q[tap] | MIXER_TAP_Q[MIXER][phase][tap];
        end
      end
      term_i[tap] = weigh(tap_r[tap], weight_i[tap]);
      term_q[tap] = HALF_BAND_Q_W'(weigh(tap_r[tap], weight_q[tap]));
      carry_i = carry_i + 2'(weight_i[tap].negative && !weight_i[tap].zero);
      carry_q = carry_q + 2'(weight_q[tap].negative && !weight_q[tap].zero);
    end
  end

  assign half_band_i_sum = term_i[0] + term_i[1] + term_i[2] + TERM_W'(carry_i);
  assign half_band_q_sum = term_q[0] + term_q[1] + term_q[2] + HALF_BAND_Q_W'(carry_q);

  always_ff @(posedge i_clk) begin
    half_band_i_r <= half_band_i_sum;
    half_band_q_r <= half_band_q_sum;
  end

  // window position of the half-band output
  assign position = half_band_mark_r ? '0 : position_r;
  assign mid_position = position + MID_OFFSET;
  assign on_time_dump = running_r && (position == WINDOW_LAST);
  assign mid_dump = REFERENCE && mid_armed_r && (mid_position == WINDOW_LAST);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      position_r <= '0;
      running_r <= 1'b0;
      first_r <= 1'b0;
      mid_armed_r <= 1'b0;
    end else begin
      position_r <= position + 1'b1;
      if (half_band_mark_r) begin
        running_r <= 1'b1;
        first_r   <= 1'b1;
      end else if (on_time_dump) begin
        first_r <= 1'b0;
      end
      if (half_band_mark_r) begin
        mid_armed_r <= 1'b0;
      end else if (running_r && (mid_position == '0)) begin
        mid_armed_r <= REFERENCE;
      end
    end
  end

  // full-scale samples s to s+7
  // The oldest tap holds x(s+p) at window position p, so the flag follows
  // the converter samples of the window and not the half-band output. The
  // fs/4 taps hold the sample less its offset, so there the flag of the
  // converter sample travels beside them.
  if (OFFSET_REMOVAL) begin : g_full_scale_flags
    logic [HALF_BAND_TAPS-1:0] full_scale_r;

    always_ff @(posedge i_clk) begin
      full_scale_r <= {
        full_scale_r[HALF_BAND_TAPS-2:0],
        ($signed(i_sample) == FULL_SCALE_HIGH) || ($signed(i_sample) == FULL_SCALE_LOW)
      };
    end

    assign full_scale = full_scale_r[HALF_BAND_TAPS-1];
  end else begin : g_full_scale_taps
    assign full_scale = (tap_r[HALF_BAND_TAPS-1] == FULL_SCALE_HIGH)
        || (tap_r[HALF_BAND_TAPS-1] == FULL_SCALE_LOW);
  end
  assign clip_seen = full_scale || ((position != '0) && clip_r);

  always_ff @(posedge i_clk) begin
    clip_r <= clip_seen;
  end

  // dump accumulators
  always_ff @(posedge i_clk) begin
    if (position == POSITION_W'(DUMP_FIRST)) begin
      on_time_i_r <= DUMP_I_W'(half_band_i_r);
      on_time_q_r <= DUMP_Q_W'(half_band_q_r);
    end else if ((position > POSITION_W'(DUMP_FIRST)) && (position <= POSITION_W'(DUMP_LAST))) begin
      on_time_i_r <= on_time_i_r + DUMP_I_W'(half_band_i_r);
      on_time_q_r <= on_time_q_r + DUMP_Q_W'(half_band_q_r);
    end
  end

  if (REFERENCE) begin : g_mid
    always_ff @(posedge i_clk) begin
      if (mid_position == POSITION_W'(DUMP_FIRST)) begin
        mid_i_r <= DUMP_I_W'(half_band_i_r);
        mid_q_r <= DUMP_Q_W'(half_band_q_r);
      end else if ((mid_position > POSITION_W'(DUMP_FIRST))
                   && (mid_position <= POSITION_W'(DUMP_LAST))) begin
        mid_i_r <= mid_i_r + DUMP_I_W'(half_band_i_r);
        mid_q_r <= mid_q_r + DUMP_Q_W'(half_band_q_r);
      end
    end
  end else begin : g_no_mid
    assign mid_i_r = '0;
    assign mid_q_r = '0;
  end

  // output stage flags
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      scale_valid_r <= 1'b0;
      scale_first_r <= 1'b0;
      scale_mid_r   <= 1'b0;
      scale_clip_r  <= 1'b0;
    end else begin
      scale_valid_r <= on_time_dump || mid_dump;
      scale_first_r <= on_time_dump && first_r;
      scale_mid_r   <= mid_dump;
      scale_clip_r  <= on_time_dump && clip_seen;
    end
  end

  // A sum holds for three clocks after its window, so the output stages read
  // the accumulator in place.
  assign held_i = scale_mid_r ? mid_i_r : on_time_i_r;
  assign held_q = scale_mid_r ? mid_q_r : on_time_q_r;

  // sqrt(3) on the fs/6 quadrature rail, over two stages
  if (Q_SQRT3) begin : g_sqrt3
    localparam int HIGH_W = DUMP_Q_W + SQRT3_HIGH_SHIFT + 1;
    localparam int LOW_W = DUMP_Q_W + SQRT3_LOW_SHIFT + 1;

    dump_q_t scale_source_q;
    logic signed [HIGH_W-1:0] high_r;
    logic signed [LOW_W-1:0] low_q;

    assign scale_source_q = mid_dump ? mid_q_r : on_time_q_r;

    always_ff @(posedge i_clk) begin
      high_r <= (HIGH_W'(scale_source_q) <<< SQRT3_HIGH_SHIFT)
          + (SQRT3_HIGH_NEGATIVE ? -HIGH_W'(scale_source_q) : HIGH_W'(scale_source_q));
    end

    assign low_q = (SQRT3_LOW_NEGATIVE ? -(LOW_W'(held_q) <<< SQRT3_LOW_SHIFT)
                                       : (LOW_W'(held_q) <<< SQRT3_LOW_SHIFT))
        + (SQRT3_LOW_ONE_NEGATIVE ? -LOW_W'(held_q) : LOW_W'(held_q));
    assign product_q = (PRODUCT_W'(high_r) <<< SQRT3_HIGH_POS) + (PRODUCT_W'(low_q) <<< SQRT3_LOW_POS);
    assign product_q_negative = high_r[HIGH_W-1];
  end else begin : g_q_direct
    assign product_q = held_q;
    assign product_q_negative = held_q[DUMP_Q_W-1];
  end

  // rounding, half away from zero
  assign rounded_q = product_q + PRODUCT_W'((1 << (Q_SHIFT - 1)) - 1) + PRODUCT_W'(!product_q_negative);
  assign rounded_i = held_i + DUMP_I_W'((1 << (OUT_SHIFT - 1)) - 1)
      + DUMP_I_W'(!held_i[DUMP_I_W-1]);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      valid_r <= 1'b0;
      first_out_r <= 1'b0;
      mid_out_r <= 1'b0;
      clip_out_r <= 1'b0;
    end else begin
      valid_r <= scale_valid_r;
      first_out_r <= scale_first_r;
      mid_out_r <= scale_mid_r;
      clip_out_r <= scale_clip_r;
    end
  end

  always_ff @(posedge i_clk) begin
    i_r <= CHIP_W'(rounded_i >>> OUT_SHIFT);
    q_r <= CHIP_W'(rounded_q >>> Q_SHIFT);
  end

  assign o_valid = valid_r;
  assign o_first = first_out_r;
  assign o_mid = mid_out_r;
  assign o_clip = clip_out_r;
  assign o_i = i_r;
  assign o_q = q_r;

`ifndef SYNTHESIS
  logic [3:0] gap_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      gap_r <= '1;
    end else if (o_valid) begin
      gap_r <= '0;
    end else if (gap_r != '1) begin
      gap_r <= gap_r + 1'b1;
    end
  end

  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_first |-> o_valid)
  else $error("mth_ddc: o_first without o_valid");
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_mid |-> o_valid && !o_first)
  else $error("mth_ddc: o_mid without o_valid or with o_first");
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_clip |-> o_valid && !o_mid)
  else $error("mth_ddc: o_clip without an on-time dump");
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_valid |-> 32'(gap_r) >= MIN_SPACING - 1)
  else $error("mth_ddc: chip samples closer than %0d clocks", MIN_SPACING);
  assert property (@(posedge i_clk) disable iff (!i_rst_n) $onehot(lo_phase_r))
  else $error("mth_ddc: LO index not one-hot");
  assert property (@(posedge i_clk) disable iff (!i_rst_n) scale_valid_r |->
      (rounded_q[PRODUCT_W-1:Q_SHIFT+CHIP_W-1] == '0) || (rounded_q[PRODUCT_W-1:Q_SHIFT+CHIP_W-1] == '1))
  else $error("mth_ddc: quadrature sample beyond CHIP_W");
  assert property (@(posedge i_clk) disable iff (!i_rst_n) scale_valid_r |-> held_q == $past(
      mid_dump ? mid_q_r : on_time_q_r
  ) && held_i == $past(
      mid_dump ? mid_i_r : on_time_i_r
  ))
  else $error("mth_ddc: accumulator changed under the output stages");
  assert property (@(posedge i_clk) disable iff (!i_rst_n) request_r |-> delay_count_r != '0)
  else $error("mth_ddc: start request with an empty count");
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_mid |-> $past(o_valid && !o_mid, 4))
  else $error("mth_ddc: mid-chip dump without its on-time dump");

  if (!REFERENCE) begin : g_sense_checks
    assert property (@(posedge i_clk) disable iff (!i_rst_n) !o_mid)
    else $error("mth_ddc: mid-chip dump on a sensing lane");
  end

  // cover points, registered first since the simulator samples input terms late
  logic cover_realign_in_dump_r;
  logic cover_launch_without_delay_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      cover_realign_in_dump_r <= 1'b0;
      cover_launch_without_delay_r <= 1'b0;
    end else begin
      cover_realign_in_dump_r <= half_band_mark_r && running_r && (position_r != '0);
      cover_launch_without_delay_r <= i_launch && (i_delay == '0);
    end
  end

  cover_realign_in_dump :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) cover_realign_in_dump_r);
  cover_launch_without_delay :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) cover_launch_without_delay_r);
`endif

endmodule
