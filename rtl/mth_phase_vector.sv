module mth_phase_vector
  import mth_pkg::*;
#(
    parameter int FLAG_W  = 2,
    parameter int LATENCY = 20
) (
    input  logic                      i_clk,
    input  logic                      i_rst_n,
    input  logic                      i_valid,
    input  logic signed [       31:0] i_re,
    input  logic signed [       31:0] i_im,
    input  logic        [        4:0] i_exp,
    input  logic        [ FLAG_W-1:0] i_flags,
    input  logic        [  MAG_W-1:0] i_fade_threshold,
    output logic                      o_valid,
    output logic        [ FLAG_W-1:0] o_flags,
    output logic        [PHASE_W-1:0] o_phase,
    output logic        [  MAG_W-1:0] o_mag,
    output logic                      o_fade
);

  localparam int IN_W = 32;
  localparam int SHIFT_W = 5;
  localparam int SCALE_W = 7;
  localparam int XY_W = 18;
  localparam int Z_W = 16;
  localparam int STAGES = 14;
  localparam int TAG_W = SCALE_W + FLAG_W;
  localparam int NORM_TAG_W = 5 + FLAG_W;
  localparam int HALF_W = MAG_W + 1;

  // magnitude in units of 2**MAG_SHIFT, x carrying the CORDIC gain and one bit
  localparam int MAG_SHIFT = 26;
  localparam int MAG_BIAS = MAG_SHIFT + 1;
  localparam int MAG_MAX = (1 << MAG_W) - 1;

  // normalize
  logic                         norm_valid;
  logic signed [    NORM_W-1:0] norm_re;
  logic signed [    NORM_W-1:0] norm_im;
  logic        [   SHIFT_W-1:0] norm_shift;
  logic        [   SHIFT_W-1:0] norm_lift;
  logic        [NORM_TAG_W-1:0] norm_tag;
  logic        [           4:0] norm_exp;
  logic        [    FLAG_W-1:0] norm_flags;

  mth_pair_norm #(
      .IN_W(IN_W),
      .OUT_W(NORM_W),
      .SHIFT_W(SHIFT_W),
      .TAG_W(NORM_TAG_W),
      .LIFT(1'b1)
  ) u_norm (
      .i_clk(i_clk),
      .i_rst_n(i_rst_n),
      .i_valid(i_valid),
      .i_re(i_re),
      .i_im(i_im),
      .i_tag({i_exp, i_flags}),
      .o_valid(norm_valid),
      .o_re(norm_re),
      .o_im(norm_im),
      .o_shift(norm_shift),
      .o_lift(norm_lift),
      .o_tag(norm_tag)
  );

  assign {norm_exp, norm_flags} = norm_tag;

  // vectoring, the left half plane turned by half a turn first
  logic signed [ XY_W-1:0] start_x;
  logic signed [ XY_W-1:0] start_y;
  logic        [TAG_W-1:0] start_tag;
  logic                    final_valid;
  logic signed [ XY_W-1:0] final_x;
  logic signed [ XY_W-1:0] final_y;
  logic signed [  Z_W-1:0] final_z;
  logic        [TAG_W-1:0] final_tag;

  assign start_x   = XY_W'(norm_re) <<< 1;
  assign start_y   = XY_W'(norm_im) <<< 1;
  assign start_tag = {SCALE_W'(norm_exp) + SCALE_W'(norm_shift) - SCALE_W'(norm_lift), norm_flags};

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
      .i_valid(norm_valid),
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
  logic signed [ SCALE_W-1:0] final_scale;
  logic        [  FLAG_W-1:0] final_flags;
  logic signed [   SCALE_W:0] mag_shift;
  logic        [XY_W+MAG_W:0] widened;
  logic        [  HALF_W-1:0] half_nxt;
  logic signed [     Z_W-1:0] phase_biased;

  assign {final_scale, final_flags} = final_tag;
  assign mag_shift = (SCALE_W + 1)'(final_scale) - (SCALE_W + 1)'(MAG_BIAS);
  assign phase_biased = final_z + Z_W'(2) - Z_W'(final_z[Z_W-1]);

  always_comb begin
    if (mag_shift >= 0) begin
      widened = (XY_W + MAG_W + 1)'(final_x) << mag_shift;
      half_nxt = (widened > (XY_W + MAG_W + 1)'(MAG_MAX)) ? HALF_W'(2 * MAG_MAX)
                                                           : HALF_W'(widened << 1);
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
