module mth_pair_norm
  import mth_pkg::*;
#(
    parameter int IN_W = 25,
    parameter int OUT_W = 16,
    parameter int SHIFT_W = 4,
    parameter int TAG_W = 1,
    parameter bit LIFT = 1'b0
) (
    input  logic                      i_clk,
    input  logic                      i_rst_n,
    input  logic                      i_valid,
    input  logic signed [   IN_W-1:0] i_re,
    input  logic signed [   IN_W-1:0] i_im,
    input  logic        [  TAG_W-1:0] i_tag,
    output logic                      o_valid,
    output logic signed [  OUT_W-1:0] o_re,
    output logic signed [  OUT_W-1:0] o_im,
    output logic        [SHIFT_W-1:0] o_shift,
    output logic        [SHIFT_W-1:0] o_lift,
    output logic        [  TAG_W-1:0] o_tag
);

  // the result magnitude stays at or below 2**(OUT_W-2)
  localparam int KEEP_BITS = OUT_W - 2;
  localparam int HALF_W = OUT_W - 1;

  // magnitudes
  logic             valid_abs_r;
  logic [ IN_W-1:0] mag_re_r;
  logic [ IN_W-1:0] mag_im_r;
  logic             neg_re_abs_r;
  logic             neg_im_abs_r;
  logic [TAG_W-1:0] tag_abs_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      valid_abs_r <= 1'b0;
    end else begin
      valid_abs_r <= i_valid;
    end
  end

  always_ff @(posedge i_clk) begin
    if (i_valid) begin
      mag_re_r <= i_re[IN_W-1] ? IN_W'(-i_re) : IN_W'(i_re);
      mag_im_r <= i_im[IN_W-1] ? IN_W'(-i_im) : IN_W'(i_im);
      neg_re_abs_r <= i_re[IN_W-1];
      neg_im_abs_r <= i_im[IN_W-1];
      tag_abs_r <= i_tag;
    end
  end

  // shift, keeping one bit below the result for rounding
  logic [MAGNITUDE_BITS_W-1:0] length;
  logic [         SHIFT_W-1:0] shift_nxt;
  logic [         SHIFT_W-1:0] lift_nxt;
  logic [          HALF_W-1:0] half_re;
  logic [          HALF_W-1:0] half_im;
  logic                        valid_shift_r;
  logic [          HALF_W-1:0] half_re_r;
  logic [          HALF_W-1:0] half_im_r;
  logic                        neg_re_shift_r;
  logic                        neg_im_shift_r;
  logic [         SHIFT_W-1:0] shift_r;
  logic [         SHIFT_W-1:0] lift_r;
  logic [           TAG_W-1:0] tag_shift_r;

  assign length = magnitude_bits(MAGNITUDE_MAX_W'(mag_re_r | mag_im_r));
  assign shift_nxt = SHIFT_W'(shift_to_keep(length, MAGNITUDE_BITS_W'(KEEP_BITS)));

  // with LIFT, small values move up to the same range, exactly
  if (LIFT) begin : g_lift
    assign lift_nxt = (length != '0 && length < MAGNITUDE_BITS_W'(KEEP_BITS))
                    ? SHIFT_W'(MAGNITUDE_BITS_W'(KEEP_BITS) - length) : '0;
  end else begin : g_no_lift
    assign lift_nxt = '0;
  end

  assign half_re = HALF_W'(({mag_re_r, 1'b0} >> shift_nxt) << lift_nxt);
  assign half_im = HALF_W'(({mag_im_r, 1'b0} >> shift_nxt) << lift_nxt);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      valid_shift_r <= 1'b0;
    end else begin
      valid_shift_r <= valid_abs_r;
    end
  end

  always_ff @(posedge i_clk) begin
    if (valid_abs_r) begin
      half_re_r <= half_re;
      half_im_r <= half_im;
      neg_re_shift_r <= neg_re_abs_r;
      neg_im_shift_r <= neg_im_abs_r;
      shift_r <= shift_nxt;
      lift_r <= lift_nxt;
      tag_shift_r <= tag_abs_r;
    end
  end

  // round half away from zero, then restore the sign
  logic        [  OUT_W-1:0] round_re;
  logic        [  OUT_W-1:0] round_im;
  logic                      valid_out_r;
  logic signed [  OUT_W-1:0] re_r;
  logic signed [  OUT_W-1:0] im_r;
  logic        [SHIFT_W-1:0] shift_out_r;
  logic        [SHIFT_W-1:0] lift_out_r;
  logic        [  TAG_W-1:0] tag_out_r;

  assign round_re = OUT_W'(round_half(MAGNITUDE_MAX_W'(half_re_r)));
  assign round_im = OUT_W'(round_half(MAGNITUDE_MAX_W'(half_im_r)));

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      valid_out_r <= 1'b0;
    end else begin
      valid_out_r <= valid_shift_r;
    end
  end

  always_ff @(posedge i_clk) begin
    if (valid_shift_r) begin
      re_r <= neg_re_shift_r ? -round_re : round_re;
      im_r <= neg_im_shift_r ? -round_im : round_im;
      shift_out_r <= shift_r;
      lift_out_r <= lift_r;
      tag_out_r <= tag_shift_r;
    end
  end

  assign o_valid = valid_out_r;
  assign o_re = re_r;
  assign o_im = im_r;
  assign o_shift = shift_out_r;
  assign o_lift = lift_out_r;
  assign o_tag = tag_out_r;

`ifndef SYNTHESIS
  // the widest shift must fit its port
  initial begin
    assert ((IN_W - KEEP_BITS) < (1 << SHIFT_W))
    else $error("mth_pair_norm: shift port too narrow");
    assert (IN_W <= MAGNITUDE_MAX_W)
    else $error("mth_pair_norm: input wider than the rounding functions take");
  end

  assert property (@(posedge i_clk) disable iff (!i_rst_n) valid_out_r |-> (re_r <= $signed(
      OUT_W'(1 << KEEP_BITS)
  )) && (re_r >= -$signed(
      OUT_W'(1 << KEEP_BITS)
  )))
  else $error("mth_pair_norm: result beyond its range");
`endif

endmodule
