module mth_cordic_stage
  import mth_cordic_pkg::*;
#(
    parameter int XY_W = 18,
    parameter int Z_W = 18,
    parameter int SHIFT = 0,
    parameter bit VECTOR = 1'b0,
    parameter int TAG_W = 1
) (
    input  logic                    i_clk,
    input  logic                    i_rst_n,
    input  logic                    i_valid,
    input  logic signed [ XY_W-1:0] i_x,
    input  logic signed [ XY_W-1:0] i_y,
    input  logic signed [  Z_W-1:0] i_z,
    input  logic        [TAG_W-1:0] i_tag,
    output logic                    o_valid,
    output logic signed [ XY_W-1:0] o_x,
    output logic signed [ XY_W-1:0] o_y,
    output logic signed [  Z_W-1:0] o_z,
    output logic        [TAG_W-1:0] o_tag
);

  localparam logic [ATAN_W:0] ATAN_ROUNDED =
      ({1'b0, ATAN_TURNS[SHIFT]} + (ATAN_W + 1)'(1 << (ATAN_W - Z_W - 1))) >> (ATAN_W - Z_W);
  localparam logic signed [Z_W-1:0] ATAN = Z_W'(ATAN_ROUNDED);

  localparam int ROUND_BIT = (SHIFT > 0) ? SHIFT - 1 : 0;
  localparam logic [XY_W-1:0] BELOW_HALF = (SHIFT > 1) ? XY_W'((1 << (SHIFT - 1)) - 1) : '0;

  // shifted terms are rounded half away from zero, so the stage is
  // odd-symmetric; the rounding increment rides on the adder's carry input
  function automatic logic round_up(logic signed [XY_W-1:0] value);
    if (SHIFT == 0) begin
      return 1'b0;
    end
    return value[ROUND_BIT] && (!value[XY_W-1] || ((value & BELOW_HALF) != '0));
  endfunction

  logic                    turn_up;
  logic signed [ XY_W-1:0] x_shifted;
  logic signed [ XY_W-1:0] y_shifted;
  logic                    x_round;
  logic                    y_round;
  logic signed [ XY_W-1:0] x_nxt;
  logic signed [ XY_W-1:0] y_nxt;
  logic signed [  Z_W-1:0] z_nxt;
  logic                    valid_r;
  logic signed [ XY_W-1:0] x_r;
  logic signed [ XY_W-1:0] y_r;
  logic signed [  Z_W-1:0] z_r;
  logic        [TAG_W-1:0] tag_r;

  assign turn_up   = VECTOR ? i_y[XY_W-1] : !i_z[Z_W-1];
  assign x_shifted = i_x >>> SHIFT;
  assign y_shifted = i_y >>> SHIFT;
  assign x_round   = round_up(i_x);
  assign y_round   = round_up(i_y);

  always_comb begin
    if (turn_up) begin
      x_nxt = i_x + ~y_shifted + XY_W'(!y_round);
      y_nxt = i_y + x_shifted + XY_W'(x_round);
      z_nxt = i_z - ATAN;
    end else begin
      x_nxt = i_x + y_shifted + XY_W'(y_round);
      y_nxt = i_y + ~x_shifted + XY_W'(!x_round);
      z_nxt = i_z + ATAN;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      valid_r <= 1'b0;
    end else begin
      valid_r <= i_valid;
    end
  end

  always_ff @(posedge i_clk) begin
    if (i_valid) begin
      x_r   <= x_nxt;
      y_r   <= y_nxt;
      z_r   <= z_nxt;
      tag_r <= i_tag;
    end
  end

  assign o_valid = valid_r;
  assign o_x = x_r;
  assign o_y = y_r;
  assign o_z = z_r;
  assign o_tag = tag_r;

endmodule
