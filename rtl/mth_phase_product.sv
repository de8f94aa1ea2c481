module mth_phase_product
  import mth_pkg::*;
#(
    parameter int SHIFT_W   = 4,
    parameter int EXP_W_SUM = 5,
    parameter int QUAD_W    = 32
) (
    input  logic                        i_clk,
    input  logic                        i_rst_n,
    input  logic                        i_real,
    input  logic                        i_imag,
    input  logic                        i_close,
    input  logic signed [   NORM_W-1:0] i_first_re,
    input  logic signed [   NORM_W-1:0] i_first_im,
    input  logic        [  SHIFT_W-1:0] i_first_shift,
    input  logic signed [   NORM_W-1:0] i_second_re,
    input  logic signed [   NORM_W-1:0] i_second_im,
    input  logic        [  SHIFT_W-1:0] i_second_shift,
    output logic signed [   QUAD_W-1:0] o_re,
    output logic signed [   QUAD_W-1:0] o_im,
    output logic        [EXP_W_SUM-1:0] o_exp
);

  localparam int PRODUCT_W = 2 * NORM_W;

  // conj(first) * second on two multipliers, the real part in the clock of
  // i_real and the imaginary part in the next, so both operands hold for two
  // clocks
  logic signed [   NORM_W-1:0] factor_re;
  logic signed [   NORM_W-1:0] factor_im;
  logic signed [PRODUCT_W-1:0] product_re_r;
  logic signed [PRODUCT_W-1:0] product_im_r;
  logic        [EXP_W_SUM-1:0] product_exp_r;

  assign factor_re = i_imag ? i_second_im : i_second_re;
  assign factor_im = i_imag ? i_second_re : i_second_im;

  always_ff @(posedge i_clk) begin
    if (i_real || i_imag) begin
      product_re_r <= i_first_re * factor_re;
      product_im_r <= i_first_im * factor_im;
    end
  end

  // sum and difference of the products
  logic signed [   QUAD_W-1:0] quad_re_r;
  logic signed [   QUAD_W-1:0] quad_im_r;
  logic        [EXP_W_SUM-1:0] quad_exp_r;

  always_ff @(posedge i_clk) begin
    if (i_imag) begin
      quad_re_r <= QUAD_W'(product_re_r) + QUAD_W'(product_im_r);
    end
  end

  always_ff @(posedge i_clk) begin
    if (i_close) begin
      quad_im_r <= QUAD_W'(product_re_r) - QUAD_W'(product_im_r);
    end
  end

  // exponent of the product
  always_ff @(posedge i_clk) begin
    if (i_real) begin
      product_exp_r <= EXP_W_SUM'(i_first_shift) + EXP_W_SUM'(i_second_shift);
    end
    if (i_close) begin
      quad_exp_r <= product_exp_r;
    end
  end

  assign o_re  = quad_re_r;
  assign o_im  = quad_im_r;
  assign o_exp = quad_exp_r;

`ifndef SYNTHESIS
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_real |=> i_imag && !i_real)
  else $error("mth_phase_product: real part without the imaginary part next");
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_imag |=> i_close)
  else $error("mth_phase_product: imaginary part without its close next");
`endif

endmodule
