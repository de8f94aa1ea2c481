module mth_phase_vector
  import mth_pkg::*;
#(
    parameter int IN_W    = 32,
    parameter int FLAG_W  = 2,
    parameter int LATENCY = 20
) (
    input  logic                      i_clk,
    input  logic                      i_rst_n,
    input  logic                      i_valid,
    input  logic signed [   IN_W-1:0] i_re,
    input  logic signed [   IN_W-1:0] i_im,
    input  logic        [        4:0] i_exp,
    input  logic        [ FLAG_W-1:0] i_flags,
    input  logic        [  MAG_W-1:0] i_fade_threshold,
    output logic                      o_valid,
    output logic        [ FLAG_W-1:0] o_flags,
    output logic        [PHASE_W-1:0] o_phase,
    output logic        [  MAG_W-1:0] o_mag,
    output logic                      o_fade
);

  localparam int SHIFT_W = 5;
  localparam int SCALE_W = 7;
  localparam int XY_W = 18;
  localparam int Z_W = 16;
  localparam int STAGES = 14;
  localparam int TAG_W = SCALE_W + FLAG_W;
  localparam int HALF_W = MAG_W + 1;
  localparam int KEEP_BITS = NORM_W - 2;
  localparam int NORM_HALF_W = NORM_W - 1;
  localparam int WIDENED_W = XY_W + MAG_W + 1 + IN_W - 32;

  // magnitude in units of 2**MAG_SHIFT, x carrying the CORDIC gain and one bit
  localparam int MAG_SHIFT = 26;
  localparam int MAG_BIAS = MAG_SHIFT + 1;
  localparam int MAG_MAX = (1 << MAG_W) - 1;

  // normalize as mth_pair_norm does with lift, on an input wider than its
  // length function takes
  function automatic logic [MAGNITUDE_BITS_W-1:0] length_of(logic [IN_W-1:0] magnitude);
    logic [MAGNITUDE_BITS_W-1:0] bits;
    bits = '0;
    for (int position = 0; position < IN_W; position++) begin
      if (magnitude[position]) begin
        bits = MAGNITUDE_BITS_W'(position + 1);
      end
    end
    return bits;
  endfunction

  // magnitudes
  logic              abs_valid_r;
  logic [  IN_W-1:0] abs_re_r;
  logic [  IN_W-1:0] abs_im_r;
  logic              abs_neg_re_r;
  logic              abs_neg_im_r;
  logic [       4:0] abs_exp_r;
  logic [FLAG_W-1:0] abs_flags_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      abs_valid_r <= 1'b0;
    end else begin
      abs_valid_r <= i_valid;
    end
  end

  always_ff @(posedge i_clk) begin
    if (i_valid) begin
      abs_re_r <= i_re[IN_W-1] ? IN_W'(-i_re) : IN_W'(i_re);
      abs_im_r <= i_im[IN_W-1] ? IN_W'(-i_im) : IN_W'(i_im);
      abs_neg_re_r <= i_re[IN_W-1];
      abs_neg_im_r <= i_im[IN_W-1];
      abs_exp_r <= i_exp;
      abs_flags_r <= i_flags;
    end
  end

  // shift down to 14 bits, or lift a smaller value exactly, with one bit
  // below the result kept for rounding
  logic [MAGNITUDE_BITS_W-1:0] length;
  logic [         SHIFT_W-1:0] shift_nxt;
  logic [         SHIFT_W-1:0] lift_nxt;
  logic [     NORM_HALF_W-1:0] half_re;
  logic [     NORM_HALF_W-1:0] half_im;
  logic                        half_valid_r;
  logic [     NORM_HALF_W-1:0] half_re_r;
  logic [     NORM_HALF_W-1:0] half_im_r;
  logic                        half_neg_re_r;
  logic                        half_neg_im_r;
  logic [         SHIFT_W-1:0] half_shift_r;
  logic [         SHIFT_W-1:0] half_lift_r;
  logic [                 4:0] half_exp_r;
  logic [          FLAG_W-1:0] half_flags_r;

  assign length = length_of(abs_re_r | abs_im_r);
  assign shift_nxt = SHIFT_W'(shift_to_keep(length, MAGNITUDE_BITS_W'(KEEP_BITS)));
  assign lift_nxt = (length != '0 && length < MAGNITUDE_BITS_W'(KEEP_BITS))
                  ? SHIFT_W'(MAGNITUDE_BITS_W'(KEEP_BITS) - length) : '0;
  assign half_re = NORM_HALF_W'(({abs_re_r, 1'b0} >> shift_nxt) << lift_nxt);
  assign half_im = NORM_HALF_W'(({abs_im_r, 1'b0} >> shift_nxt) << lift_nxt);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      half_valid_r <= 1'b0;
    end else begin
      half_valid_r <= abs_valid_r;
    end
  end

  always_ff @(posedge i_clk) begin
    if (abs_valid_r) begin
      half_re_r <= half_re;
      half_im_r <= half_im;
      half_neg_re_r <= abs_neg_re_r;
      half_neg_im_r <= abs_neg_im_r;
      half_shift_r <= shift_nxt;
      half_lift_r <= lift_nxt;
      half_exp_r <= abs_exp_r;
      half_flags_r <= abs_flags_r;
    end
  end

  // round half away from zero, then restore the sign
  logic        [ NORM_W-1:0] round_re;
  logic        [ NORM_W-1:0] round_im;
  logic                      norm_valid_r;
  logic signed [ NORM_W-1:0] norm_re_r;
  logic signed [ NORM_W-1:0] norm_im_r;
  logic        [SHIFT_W-1:0] norm_shift_r;
  logic        [SHIFT_W-1:0] norm_lift_r;
  logic        [        4:0] norm_exp_r;
  logic        [ FLAG_W-1:0] norm_flags_r;

  assign round_re = NORM_W'(round_half(MAGNITUDE_MAX_W'(half_re_r)));
  assign round_im = NORM_W'(round_half(MAGNITUDE_MAX_W'(half_im_r)));

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      norm_valid_r <= 1'b0;
    end else begin
      norm_valid_r <= half_valid_r;
    end
  end

  always_ff @(posedge i_clk) begin
    if (half_valid_r) begin
      norm_re_r <= half_neg_re_r ? -round_re : round_re;
      norm_im_r <= half_neg_im_r ? -round_im : round_im;
      norm_shift_r <= half_shift_r;
      norm_lift_r <= half_lift_r;
      norm_exp_r <= half_exp_r;
      norm_flags_r <= half_flags_r;
    end
  end

  // vectoring, the left half plane turned by half a turn first
  logic signed [ XY_W-1:0] start_x;
  logic signed [ XY_W-1:0] start_y;
  logic        [TAG_W-1:0] start_tag;
  logic                    final_valid;
  logic signed [ XY_W-1:0] final_x;
  logic signed [ XY_W-1:0] final_y;
  logic signed [  Z_W-1:0] final_z;
  logic        [TAG_W-1:0] final_tag;

  assign start_x = XY_W'(norm_re_r) <<< 1;
  assign start_y = XY_W'(norm_im_r) <<< 1;
  assign start_tag = {
    SCALE_W'(norm_exp_r) + SCALE_W'(norm_shift_r) - SCALE_W'(norm_lift_r), norm_flags_r
  };

  mth_cordic #(
      .XY_W(XY_W),
      .Z_W(Z_W),
      .STAGES(STAGES),
      .VECTOR(1'b1),
      .HALF_TURN(1'b1),
      .TAG_W(TAG_W)
  ) u_cordic (
      .i_clk(i_clk),
      .i_rst_n(i_rst_n),
      .i_valid(norm_valid_r),
      .i_x(start_x),
      .i_y(start_y),
      .i_z('0),
      .i_tag(start_tag),
      .o_valid(final_valid),
      .o_x(final_x),
      .o_y(final_y),
      .o_z(final_z),
      .o_tag(final_tag)
  );

  // scale the magnitude and round the phase
  logic signed [  SCALE_W-1:0] final_scale;
  logic        [   FLAG_W-1:0] final_flags;
  logic signed [    SCALE_W:0] mag_shift;
  logic        [WIDENED_W-1:0] widened;
  logic        [   HALF_W-1:0] half_nxt;
  logic signed [      Z_W-1:0] phase_biased;

  assign {final_scale, final_flags} = final_tag;
  assign mag_shift = (SCALE_W + 1)'(final_scale) - (SCALE_W + 1)'(MAG_BIAS);
  assign phase_biased = final_z + Z_W'(2) - Z_W'(final_z[Z_W-1]);

  always_comb begin
    if (mag_shift >= 0) begin
      widened  = WIDENED_W'(final_x) << mag_shift;
      half_nxt = (widened > WIDENED_W'(MAG_MAX)) ? HALF_W'(2 * MAG_MAX) : HALF_W'(widened << 1);
    end else begin
      widened  = '0;
      half_nxt = HALF_W'({final_x, 1'b0} >> (-mag_shift));
    end
  end

  logic               scale_valid_r;
  logic [ HALF_W-1:0] half_r;
  logic [PHASE_W-1:0] phase_r;
  logic [ FLAG_W-1:0] scale_flags_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      scale_valid_r <= 1'b0;
    end else begin
      scale_valid_r <= final_valid;
    end
  end

  always_ff @(posedge i_clk) begin
    if (final_valid) begin
      half_r <= half_nxt;
      phase_r <= phase_biased[Z_W-1:Z_W-PHASE_W];
      scale_flags_r <= final_flags;
    end
  end

  // round the magnitude and compare against the fade level
  logic [ HALF_W-1:0] mag_rounded;
  logic [  MAG_W-1:0] mag_nxt;
  logic               out_valid_r;
  logic [PHASE_W-1:0] out_phase_r;
  logic [  MAG_W-1:0] out_mag_r;
  logic               out_fade_r;
  logic [ FLAG_W-1:0] out_flags_r;

  assign mag_rounded = HALF_W'(({1'b0, half_r} + 1'b1) >> 1);
  assign mag_nxt = (mag_rounded > HALF_W'(MAG_MAX)) ? MAG_W'(MAG_MAX) : MAG_W'(mag_rounded);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      out_valid_r <= 1'b0;
    end else begin
      out_valid_r <= scale_valid_r;
    end
  end

  always_ff @(posedge i_clk) begin
    if (scale_valid_r) begin
      out_phase_r <= phase_r;
      out_mag_r   <= mag_nxt;
      out_fade_r  <= mag_nxt < i_fade_threshold;
      out_flags_r <= scale_flags_r;
    end
  end

  assign o_valid = out_valid_r;
  assign o_flags = out_flags_r;
  assign o_phase = out_phase_r;
  assign o_mag   = out_mag_r;
  assign o_fade  = out_fade_r;

  logic unused_rest;
  assign unused_rest = ^{final_y, phase_biased[Z_W-PHASE_W-1:0]};

`ifndef SYNTHESIS
  initial begin
    assert ((IN_W - KEEP_BITS) < (1 << SHIFT_W))
    else $error("mth_phase_vector: shift too narrow for the input");
  end

  assert property (@(posedge i_clk) disable iff (!i_rst_n) norm_valid_r |-> (norm_re_r <= $signed(
      NORM_W'(1 << KEEP_BITS)
  )) && (norm_re_r >= -$signed(
      NORM_W'(1 << KEEP_BITS)
  )) && (norm_im_r <= $signed(
      NORM_W'(1 << KEEP_BITS)
  )) && (norm_im_r >= -$signed(
      NORM_W'(1 << KEEP_BITS)
  )))
  else $error("mth_phase_vector: normalized value beyond its range");

  assert property (@(posedge i_clk) disable iff (!i_rst_n) final_valid |-> !final_x[XY_W-1])
  else $error("mth_phase_vector: negative magnitude");

  // the unit's latency figures are summed from LATENCY
  logic [LATENCY-1:0] valid_history_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      valid_history_r <= '0;
    end else begin
      valid_history_r <= {valid_history_r[LATENCY-2:0], i_valid};
    end
  end

  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_valid == valid_history_r[LATENCY-1])
  else $error("mth_phase_vector: latency differs from %0d", LATENCY);
`endif

endmodule
