module mth_pair_quant
  import mth_pkg::*;
#(
    parameter int TAG_W = 1,
    parameter bit FULL_RATE = 1'b0
) (
    input  logic                       i_clk,
    input  logic                       i_rst_n,
    input  logic                       i_valid,
    input  logic signed [  CORR_W-1:0] i_re,
    input  logic signed [  CORR_W-1:0] i_im,
    input  logic signed [PHASOR_W-1:0] i_phasor_re,
    input  logic signed [PHASOR_W-1:0] i_phasor_im,
    input  logic        [   TAG_W-1:0] i_tag,
    output logic                       o_ahead_valid,
    output logic        [   TAG_W-1:0] o_ahead_tag,
    output logic                       o_valid,
    output logic        [   BFP_W-1:0] o_sample,
    output logic        [   TAG_W-1:0] o_tag
);

  localparam int SHIFT_W = 4;
  localparam int PRODUCT_W = NORM_W + PHASOR_W;
  localparam int ROTATED_W = PRODUCT_W;
  localparam int MAG_W_ROT = ROTATED_W - 1;
  localparam int K_W = 6;
  localparam int HALF_W = MANT_W + 4;
  localparam int MANT_MAX = (1 << (MANT_W - 1)) - 1;
  localparam int EXP_MAX = (1 << EXP_W) - 1;
  localparam int INNER_TAG_W = TAG_W + SHIFT_W;

  // normalize
  logic                      norm_valid;
  logic signed [ NORM_W-1:0] norm_re;
  logic signed [ NORM_W-1:0] norm_im;
  logic        [SHIFT_W-1:0] norm_shift;
  logic        [SHIFT_W-1:0] norm_lift;
  logic        [  TAG_W-1:0] norm_tag;

  mth_pair_norm #(
      .IN_W(CORR_W),
      .OUT_W(NORM_W),
      .SHIFT_W(SHIFT_W),
      .TAG_W(TAG_W)
  ) u_norm (
      .i_clk(i_clk),
      .i_rst_n(i_rst_n),
      .i_valid(i_valid),
      .i_re(i_re),
      .i_im(i_im),
      .i_tag(i_tag),
      .o_valid(norm_valid),
      .o_re(norm_re),
      .o_im(norm_im),
      .o_shift(norm_shift),
      .o_lift(norm_lift),
      .o_tag(norm_tag)
  );

  // rotated sample, exact
  logic                          rotated_valid_r;
  logic signed [  ROTATED_W-1:0] rotated_re_r;
  logic signed [  ROTATED_W-1:0] rotated_im_r;
  logic        [INNER_TAG_W-1:0] rotated_tag_r;

  if (!FULL_RATE) begin : g_shared
    // two multipliers over two clocks: real part, then imaginary part
    logic                          second_r;
    logic signed [   PHASOR_W-1:0] factor_re;
    logic signed [   PHASOR_W-1:0] factor_im;
    logic                          imag_valid_r;
    logic signed [  PRODUCT_W-1:0] product_re_r;
    logic signed [  PRODUCT_W-1:0] product_im_r;
    logic        [INNER_TAG_W-1:0] product_tag_r;

    assign factor_re = second_r ? i_phasor_im : i_phasor_re;
    assign factor_im = second_r ? i_phasor_re : i_phasor_im;

    always_ff @(posedge i_clk) begin
      if (!i_rst_n) begin
        second_r <= 1'b0;
        imag_valid_r <= 1'b0;
      end else begin
        second_r <= norm_valid;
        imag_valid_r <= second_r;
      end
    end

    // the normalized sample holds for two clocks, since samples come every second clock
    always_ff @(posedge i_clk) begin
      if (norm_valid || second_r) begin
        product_re_r <= norm_re * factor_re;
        product_im_r <= norm_im * factor_im;
      end
    end

    always_ff @(posedge i_clk) begin
      if (norm_valid) begin
        product_tag_r <= {norm_shift, norm_tag};
      end
    end

    always_ff @(posedge i_clk) begin
      if (!i_rst_n) begin
        rotated_valid_r <= 1'b0;
      end else begin
        rotated_valid_r <= imag_valid_r;
      end
    end

    always_ff @(posedge i_clk) begin
      if (second_r) begin
        rotated_re_r <= product_re_r - product_im_r;
      end
    end

    always_ff @(posedge i_clk) begin
      if (imag_valid_r) begin
        rotated_im_r  <= product_re_r + product_im_r;
        rotated_tag_r <= product_tag_r;
      end
    end

`ifndef SYNTHESIS
    assert property (@(posedge i_clk) disable iff (!i_rst_n) i_valid |=> !i_valid)
    else $error("mth_pair_quant: samples in two consecutive clocks");
`endif
  end else begin : g_full
    // three multipliers, one sample per clock:
    // re = c(a + b) - b(c + d), im = c(a + b) + a(d - c)
    localparam int WIDE_W = PHASOR_W + 1;

    logic signed [     WIDE_W-1:0] phasor_sum_r;
    logic signed [     WIDE_W-1:0] phasor_diff_r;
    logic                          factor_valid_r;
    logic signed [     WIDE_W-1:0] factor_sum_r;
    logic signed [     NORM_W-1:0] factor_re_r;
    logic signed [     NORM_W-1:0] factor_im_r;
    logic        [INNER_TAG_W-1:0] factor_tag_r;
    logic                          product_valid_r;
    logic signed [  PRODUCT_W-1:0] product_common_r;
    logic signed [  PRODUCT_W-1:0] product_re_r;
    logic signed [  PRODUCT_W-1:0] product_im_r;
    logic        [INNER_TAG_W-1:0] product_tag_r;

    // the phasor holds for a shot, so its sums are formed once
    always_ff @(posedge i_clk) begin
      phasor_sum_r  <= WIDE_W'(i_phasor_re) + WIDE_W'(i_phasor_im);
      phasor_diff_r <= WIDE_W'(i_phasor_im) - WIDE_W'(i_phasor_re);
    end

    always_ff @(posedge i_clk) begin
      if (!i_rst_n) begin
        factor_valid_r  <= 1'b0;
        product_valid_r <= 1'b0;
        rotated_valid_r <= 1'b0;
      end else begin
        factor_valid_r  <= norm_valid;
        product_valid_r <= factor_valid_r;
        rotated_valid_r <= product_valid_r;
      end
    end

    always_ff @(posedge i_clk) begin
      if (norm_valid) begin
        factor_sum_r <= WIDE_W'(norm_re) + WIDE_W'(norm_im);
        factor_re_r  <= norm_re;
        factor_im_r  <= norm_im;
        factor_tag_r <= {norm_shift, norm_tag};
      end
    end

    // every product stays within 2**30, so it fits its register
    always_ff @(posedge i_clk) begin
      if (factor_valid_r) begin
        product_common_r <= PRODUCT_W'(factor_sum_r * i_phasor_re);
        product_re_r <= PRODUCT_W'(factor_im_r * phasor_sum_r);
        product_im_r <= PRODUCT_W'(factor_re_r * phasor_diff_r);
        product_tag_r <= factor_tag_r;
      end
    end

    always_ff @(posedge i_clk) begin
      if (product_valid_r) begin
        rotated_re_r  <= product_common_r - product_re_r;
        rotated_im_r  <= product_common_r + product_im_r;
        rotated_tag_r <= product_tag_r;
      end
    end
  end

  // requantize: magnitudes
  logic                   abs_valid_r;
  logic [  MAG_W_ROT-1:0] abs_re_r;
  logic [  MAG_W_ROT-1:0] abs_im_r;
  logic                   abs_neg_re_r;
  logic                   abs_neg_im_r;
  logic [INNER_TAG_W-1:0] abs_tag_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      abs_valid_r <= 1'b0;
    end else begin
      abs_valid_r <= rotated_valid_r;
    end
  end

  always_ff @(posedge i_clk) begin
    if (rotated_valid_r) begin
      abs_re_r <= MAG_W_ROT'(rotated_re_r[ROTATED_W-1] ? -rotated_re_r : rotated_re_r);
      abs_im_r <= MAG_W_ROT'(rotated_im_r[ROTATED_W-1] ? -rotated_im_r : rotated_im_r);
      abs_neg_re_r <= rotated_re_r[ROTATED_W-1];
      abs_neg_im_r <= rotated_im_r[ROTATED_W-1];
      abs_tag_r <= rotated_tag_r;
    end
  end

  // requantize: exponent
  logic [         SHIFT_W-1:0] abs_shift;
  logic [           TAG_W-1:0] abs_tag;
  logic [MAGNITUDE_BITS_W-1:0] length;
  logic [             K_W-1:0] k_floor;
  logic [             K_W-1:0] k_length;
  logic [             K_W-1:0] k_free;
  logic [             K_W-1:0] k_value;
  logic [             K_W-1:0] exp_free;
  logic [           EXP_W-1:0] exp_value;
  logic                        exp_valid_r;
  logic [       MAG_W_ROT-1:0] exp_re_r;
  logic [       MAG_W_ROT-1:0] exp_im_r;
  logic                        exp_neg_re_r;
  logic                        exp_neg_im_r;
  logic [             K_W-1:0] exp_k_r;
  logic [           EXP_W-1:0] exp_exp_r;
  logic [           TAG_W-1:0] exp_tag_r;
  logic [         MAG_W_ROT:0] half_re_full;
  logic [         MAG_W_ROT:0] half_im_full;
  logic                        scale_valid_r;
  logic [          HALF_W-1:0] half_re_r;
  logic [          HALF_W-1:0] half_im_r;
  logic                        scale_neg_re_r;
  logic                        scale_neg_im_r;
  logic [           EXP_W-1:0] scale_exp_r;
  logic [           TAG_W-1:0] scale_tag_r;

  assign {abs_shift, abs_tag} = abs_tag_r;
  assign length = magnitude_bits(MAGNITUDE_MAX_W'(abs_re_r | abs_im_r));
  assign k_floor = K_W'(PHASOR_FRAC) - K_W'(abs_shift);
  assign k_length = K_W'(shift_to_keep(length, MAGNITUDE_BITS_W'(MANT_W - 1)));
  assign k_free = (k_length > k_floor) ? k_length : k_floor;
  assign exp_free = k_free + K_W'(abs_shift) - K_W'(PHASOR_FRAC);

  // past the top exponent the mantissa saturates below
  always_comb begin
    if (exp_free > K_W'(EXP_MAX)) begin
      exp_value = EXP_W'(EXP_MAX);
      k_value   = K_W'(EXP_MAX + PHASOR_FRAC) - K_W'(abs_shift);
    end else begin
      exp_value = EXP_W'(exp_free);
      k_value   = k_free;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      exp_valid_r <= 1'b0;
    end else begin
      exp_valid_r <= abs_valid_r;
    end
  end

  always_ff @(posedge i_clk) begin
    if (abs_valid_r) begin
      exp_re_r <= abs_re_r;
      exp_im_r <= abs_im_r;
      exp_neg_re_r <= abs_neg_re_r;
      exp_neg_im_r <= abs_neg_im_r;
      exp_k_r <= k_value;
      exp_exp_r <= exp_value;
      exp_tag_r <= abs_tag;
    end
  end

  // requantize: shift
  assign half_re_full = {exp_re_r, 1'b0} >> exp_k_r;
  assign half_im_full = {exp_im_r, 1'b0} >> exp_k_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      scale_valid_r <= 1'b0;
    end else begin
      scale_valid_r <= exp_valid_r;
    end
  end

  always_ff @(posedge i_clk) begin
    if (exp_valid_r) begin
      half_re_r <= HALF_W'(half_re_full);
      half_im_r <= HALF_W'(half_im_full);
      scale_neg_re_r <= exp_neg_re_r;
      scale_neg_im_r <= exp_neg_im_r;
      scale_exp_r <= exp_exp_r;
      scale_tag_r <= exp_tag_r;
    end
  end

  // requantize: round, saturate, sign
  function automatic logic [MANT_W-1:0] mantissa(logic [HALF_W-1:0] half, logic negative);
    logic [HALF_W-1:0] rounded;
    logic [MANT_W-1:0] limited;
    rounded = HALF_W'(round_half(MAGNITUDE_MAX_W'(half)));
    limited = (rounded > HALF_W'(MANT_MAX)) ? MANT_W'(MANT_MAX) : MANT_W'(rounded);
    return negative ? -limited : limited;
  endfunction

  logic             out_valid_r;
  logic [BFP_W-1:0] out_sample_r;
  logic [TAG_W-1:0] out_tag_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      out_valid_r <= 1'b0;
    end else begin
      out_valid_r <= scale_valid_r;
    end
  end

  always_ff @(posedge i_clk) begin
    if (scale_valid_r) begin
      out_sample_r <= {
        scale_exp_r, mantissa(half_im_r, scale_neg_im_r), mantissa(half_re_r, scale_neg_re_r)
      };
      out_tag_r <= scale_tag_r;
    end
  end

  // the tag one clock ahead of its sample
  assign o_ahead_valid = scale_valid_r;
  assign o_ahead_tag = scale_tag_r;
  assign o_valid = out_valid_r;
  assign o_sample = out_sample_r;
  assign o_tag = out_tag_r;

  // normalized without lift, so the lift is always zero
  logic unused_lift;
  assign unused_lift = ^norm_lift;

`ifndef SYNTHESIS
  // the scaled magnitudes fit their register
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
                   exp_valid_r |-> (half_re_full < (MAG_W_ROT + 1)'(1 << HALF_W))
                                && (half_im_full < (MAG_W_ROT + 1)'(1 << HALF_W)))
  else $error("mth_pair_quant: scaled value beyond its register");
`endif

endmodule
