module mth_laser_vector
  import mth_pkg::*;
  import mth_cordic_pkg::*;
#(
    parameter int STEP_W = 3
) (
    input  logic                     i_clk,
    input  logic                     i_rst_n,
    input  logic                     i_valid,
    input  logic                     i_folding,
    input  logic [       STEP_W-1:0] i_step,
    input  logic [       CHIP_W-1:0] i_i,
    input  logic [       CHIP_W-1:0] i_q,
    output logic [LASER_PHASE_W-1:0] o_phase,
    output logic [        MAG_W-1:0] o_mag
);

  localparam int XY_W = 18;
  localparam int TURN_W = 18;
  localparam int CORDIC_STAGES = 2 * CHIP_SAMPLES;
  localparam int SHIFT_W = 4;
  localparam logic [TURN_W-1:0] HALF_TURN = TURN_W'(1 << (TURN_W - 1));
  localparam logic [MAG_W-1:0] MAG_MAX = '1;

  typedef struct packed {
    logic [XY_W-1:0]   x;
    logic [XY_W-1:0]   y;
    logic [TURN_W-1:0] w;
  } vector_t;

  // atan(2^-k) rounded to 18 bits
  function automatic logic [CORDIC_STAGES-1:0][TURN_W-1:0] atan_angles();
    logic [CORDIC_STAGES-1:0][TURN_W-1:0] angles;
    for (int stage = 0; stage < CORDIC_STAGES; stage++) begin
      angles[stage] = TURN_W'((ATAN_TURNS[stage] + ATAN_W'(1 << (ATAN_W - TURN_W - 1)))
                              >> (ATAN_W - TURN_W));
    end
    return angles;
  endfunction

  localparam logic [CORDIC_STAGES-1:0][TURN_W-1:0] ATAN_ANGLE = atan_angles();

  function automatic logic round_up(logic [XY_W-1:0] value, logic [SHIFT_W-1:0] shift);
    logic [XY_W-1:0] below;
    if (shift == '0) begin
      return 1'b0;
    end
    below = (XY_W'(1) << (shift - 1'b1)) - 1'b1;
    return ((value & (below + 1'b1)) != '0) && (!value[XY_W-1] || ((value & below) != '0));
  endfunction

  // A chip with negative I is turned by half a turn without negating x and y.
  // They run negated through the stages, which the odd symmetry of the
  // rounding allows, so the decision becomes y > 0 instead of y < 0.
  function automatic vector_t rotate(vector_t value, logic [SHIFT_W-1:0] shift, logic flip);
    logic    [XY_W-1:0] x_shifted;
    logic    [XY_W-1:0] y_shifted;
    logic               x_round;
    logic               y_round;
    logic               turn_up;
    vector_t            result;
    x_shifted = XY_W'($signed(value.x) >>> shift);
    y_shifted = XY_W'($signed(value.y) >>> shift);
    x_round   = round_up(value.x, shift);
    y_round   = round_up(value.y, shift);
    turn_up   = flip ? ($signed(value.y) > 0) : value.y[XY_W-1];
    if (turn_up) begin
      result.x = value.x + ~y_shifted + XY_W'(!y_round);
      result.y = value.y + x_shifted + XY_W'(x_round);
      result.w = value.w - ATAN_ANGLE[shift];
    end else begin
      result.x = value.x + y_shifted + XY_W'(y_round);
      result.y = value.y + ~x_shifted + XY_W'(!x_round);
      result.w = value.w + ATAN_ANGLE[shift];
    end
    return result;
  endfunction

  logic flip_r;
  vector_t fold_in;
  logic fold_flip;
  vector_t fold_half;
  vector_t fold_full;
  vector_t cordic_r;
  logic [XY_W-1:0] x_abs;
  logic turn_round;
  logic [LASER_PHASE_W-1:0] phase;

  always_ff @(posedge i_clk) begin
    if (i_valid) begin
      flip_r <= i_i[CHIP_W-1];
    end
  end

  // two stages per clock
  // The ports feed the stages whenever no chip is folding, so i_valid only
  // enables the registers. i_i and i_q pass two stages in their own clock and
  // must come straight from registers.
  always_comb begin
    if (i_folding) begin
      fold_in   = cordic_r;
      fold_flip = flip_r;
    end else begin
      fold_in.x = XY_W'($signed(i_i));
      fold_in.y = XY_W'($signed(i_q));
      fold_in.w = i_i[CHIP_W-1] ? HALF_TURN : '0;
      fold_flip = i_i[CHIP_W-1];
    end
    fold_half = rotate(fold_in, {i_step, 1'b0}, fold_flip);
    fold_full = rotate(fold_half, {i_step, 1'b1}, fold_flip);
  end

  always_ff @(posedge i_clk) begin
    if (i_valid || i_folding) begin
      cordic_r <= fold_full;
    end
  end

  // phase and magnitude, valid in the clock after the last fold step
  always_comb begin
    x_abs = flip_r ? -cordic_r.x : cordic_r.x;
    turn_round = cordic_r.w[TURN_W-1] ? (&cordic_r.w[1:0]) : cordic_r.w[1];
    phase = cordic_r.w[TURN_W-1:2] + LASER_PHASE_W'(turn_round);
  end

  assign o_phase = phase;
  assign o_mag   = (x_abs > XY_W'(MAG_MAX)) ? MAG_MAX : x_abs[MAG_W-1:0];

`ifndef SYNTHESIS
  localparam logic [STEP_W-1:0] STEP_LAST = STEP_W'(CHIP_SAMPLES - 1);

  a_chip_after_fold :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_valid |-> !i_folding)
  else $error("mth_laser_vector: chip while the previous one folds");

  a_fold_in_order :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_folding |-> i_step != '0 && (i_step == STEP_W'(1) ? $past(
      i_valid
  ) : $past(
      i_step
  ) == i_step - 1'b1))
  else $error("mth_laser_vector: fold steps out of order");

  a_magnitude_positive :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) $past(
      i_folding
  ) && $past(
      i_step
  ) == STEP_LAST && $past(
      i_rst_n
  ) |-> !x_abs[XY_W-1])
  else $error("mth_laser_vector: negative magnitude after the last stage");
`endif

endmodule
