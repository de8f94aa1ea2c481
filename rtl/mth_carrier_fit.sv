module mth_carrier_fit
  import mth_pkg::*;
#(
    parameter int Z_W = 18,
    parameter int SEGMENT_W = 4
) (
    input  logic                        i_clk,
    input  logic                        i_rst_n,
    input  logic                        i_start,
    input  logic        [  SEGMENT_W:0] i_segments,
    input  logic        [SEGMENT_W-1:0] i_segment_log2,
    input  logic        [          3:0] i_kp,
    input  logic        [          3:0] i_ki,
    input  logic                        i_angle_valid,
    input  logic signed [      Z_W-1:0] i_angle,
    output logic                        o_step,
    output logic signed [      Z_W-1:0] o_angle,
    output logic                        o_done,
    output logic        [   FREQ_W-1:0] o_freq,
    output logic        [  ANGLE_W-1:0] o_phase
);

  localparam int UNWRAP_W = 24;
  localparam int LOOP_FREQ_W = 20;
  localparam int SUM_U_W = UNWRAP_W + SEGMENT_W;
  localparam int SUM_C_W = SUM_U_W + SEGMENT_W;
  localparam int NUM_W = SUM_C_W + 2;
  localparam int RECIP_W = 18;
  localparam int PRODUCT_W = NUM_W + RECIP_W;
  localparam int SHIFTED_W = NUM_W + 2;
  localparam int PHASE_FINE_W = FREQ_W;
  localparam int MEAN_W = SUM_U_W + PHASE_FINE_W - Z_W;
  localparam int SLOPE_SHIFT = 4;
  localparam int ROUND_SHIFT = PHASE_FINE_W - ANGLE_W;
  localparam int STEPS = 5;
  localparam int FIT_STEPS = 9;

  // burst loop
  logic        [   SEGMENT_W-1:0] segment_r;
  logic        [       STEPS-1:0] step_r;
  logic        [       STEPS-1:0] first_r;
  logic        [       STEPS-1:0] second_r;
  logic        [       STEPS-1:0] last_r;
  logic signed [         Z_W-1:0] angle_r;
  logic signed [         Z_W-1:0] base_r;
  logic signed [         Z_W-1:0] relative_r;
  logic signed [         Z_W-1:0] error_r;
  logic signed [    UNWRAP_W-1:0] predict_r;
  logic signed [    UNWRAP_W-1:0] unwrapped_r;
  logic signed [    UNWRAP_W-1:0] phase_r;
  logic signed [ LOOP_FREQ_W-1:0] loop_freq_r;
  logic signed [     SUM_U_W-1:0] sum_u_r;
  logic signed [     SUM_U_W-1:0] running_r;
  logic signed [     SUM_C_W-1:0] sum_c_r;

  // least-squares line
  logic        [   FIT_STEPS-1:0] fit_r;
  logic        [     RECIP_W-1:0] recip;
  logic        [             5:0] recip_shift;
  logic        [     RECIP_W-1:0] recip_r;
  logic        [             5:0] recip_shift_r;
  logic signed [       NUM_W-1:0] scaled_r;
  logic signed [       NUM_W-1:0] doubled_r;
  logic signed [       NUM_W-1:0] numerator_r;
  logic signed [       NUM_W-1:0] mult_a_r;
  logic signed [       RECIP_W:0] mult_b_r;
  logic signed [   PRODUCT_W-1:0] product_r;
  logic signed [   SHIFTED_W-1:0] shifted_r;
  logic signed [      FREQ_W-1:0] burst_freq_r;
  logic        [PHASE_FINE_W-1:0] mean_wide;
  logic        [PHASE_FINE_W-1:0] start_term_r;
  logic        [PHASE_FINE_W-1:0] mean_term_r;
  logic        [PHASE_FINE_W-1:0] slope_term_r;
  logic        [PHASE_FINE_W-1:0] partial_r;
  logic        [PHASE_FINE_W-1:0] fine_r;
  logic        [     ANGLE_W-1:0] launch_phase_r;
  logic                           done_r;

  // burst loop, one step per segment
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      step_r <= '0;
      segment_r <= '0;
    end else begin
      step_r <= {step_r[STEPS-2:0], i_angle_valid};
      if (i_start) begin
        segment_r <= '0;
      end else if (step_r[0]) begin
        segment_r <= segment_r + 1'b1;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (i_angle_valid) begin
      angle_r <= i_angle;
    end

    // prediction
    if (step_r[0]) begin
      first_r[0]  <= segment_r == '0;
      second_r[0] <= segment_r == SEGMENT_W'(1);
      last_r[0]   <= (SEGMENT_W + 1)'(segment_r) == i_segments - 1'b1;
      relative_r  <= angle_r - base_r;
      predict_r   <= phase_r + UNWRAP_W'(loop_freq_r);
      if (segment_r == '0) begin
        base_r <= angle_r;
      end
    end

    // phase error within half a turn
    if (step_r[1]) begin
      error_r <= first_r[0] ? '0 : relative_r - predict_r[Z_W-1:0];
    end

    // unwrapped phase and loop update
    if (step_r[2]) begin
      unwrapped_r <= first_r[1] ? '0 : predict_r + UNWRAP_W'(error_r);
      if (first_r[1]) begin
        phase_r <= '0;
        loop_freq_r <= '0;
      end else if (second_r[1]) begin
        phase_r <= predict_r + UNWRAP_W'(error_r);
        loop_freq_r <= LOOP_FREQ_W'(error_r);
      end else begin
        phase_r <= predict_r + UNWRAP_W'(error_r >>> i_kp);
        loop_freq_r <= loop_freq_r + LOOP_FREQ_W'(error_r >>> i_ki);
      end
    end

    // sums of the line fit
    if (step_r[3]) begin
      sum_u_r   <= first_r[2] ? '0 : sum_u_r + SUM_U_W'(unwrapped_r);
      running_r <= first_r[2] ? '0 : running_r + SUM_U_W'(unwrapped_r);
    end
    if (step_r[4]) begin
      sum_c_r <= first_r[3] ? '0 : sum_c_r + SUM_C_W'(running_r);
    end

    for (int step = 1; step < STEPS; step++) begin
      if (step_r[step]) begin
        first_r[step]  <= first_r[step-1];
        second_r[step] <= second_r[step-1];
        last_r[step]   <= last_r[step-1];
      end
    end
  end

  // least-squares slope and start phase over the segment phases
  always_comb begin
    case (i_segment_log2)
      SEGMENT_W'(1): begin
        recip = RECIP_W'(2);
        recip_shift = 6'd0;
      end
      SEGMENT_W'(2): begin
        recip = RECIP_W'(209715);
        recip_shift = 6'd20;
      end
      SEGMENT_W'(3): begin
        recip = RECIP_W'(99864);
        recip_shift = 6'd22;
      end
      default: begin
        recip = RECIP_W'(49345);
        recip_shift = 6'd24;
      end
    endcase
  end

  // the mean is taken modulo one turn
  assign mean_wide = PHASE_FINE_W'((MEAN_W'(sum_u_r) <<< (PHASE_FINE_W - Z_W)) >>> i_segment_log2);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      fit_r <= '0;
    end else begin
      fit_r <= {fit_r[FIT_STEPS-2:0], step_r[STEPS-1] && last_r[STEPS-2]};
    end
  end

  always_ff @(posedge i_clk) begin
    if (fit_r[0]) begin
      scaled_r <= (NUM_W'(sum_u_r) <<< i_segment_log2) + NUM_W'(sum_u_r);
      doubled_r <= NUM_W'(sum_c_r) <<< 1;
      recip_r <= recip;
      recip_shift_r <= recip_shift;
    end
    if (fit_r[1]) begin
      numerator_r <= scaled_r - doubled_r;
    end
    if (fit_r[2]) begin
      mult_a_r <= numerator_r;
      mult_b_r <= $signed({1'b0, recip_r});
    end
    if (fit_r[3]) begin
      product_r <= mult_a_r * mult_b_r;
    end

    // rounding: one bit is kept below the result and added in
    if (fit_r[4]) begin
      if (recip_shift_r == '0) begin
        shifted_r <= SHIFTED_W'(product_r <<< 1);
      end else begin
        shifted_r <= SHIFTED_W'(product_r >>> (recip_shift_r - 1'b1));
      end
    end
    if (fit_r[5]) begin
      burst_freq_r <= FREQ_W'((shifted_r + 1'b1) >>> 1);
      start_term_r <= PHASE_FINE_W'({base_r, (PHASE_FINE_W - Z_W)'(0)});
      mean_term_r  <= PHASE_FINE_W'(mean_wide);
    end
    if (fit_r[6]) begin
      slope_term_r <= PHASE_FINE_W'(burst_freq_r <<< (SLOPE_SHIFT + 32'(i_segment_log2)))
          - PHASE_FINE_W'(burst_freq_r >>> 1);
      partial_r <= start_term_r + mean_term_r;
    end
    if (fit_r[7]) begin
      fine_r <= partial_r - slope_term_r;
    end
    if (fit_r[8]) begin
      launch_phase_r <= ANGLE_W'((fine_r + PHASE_FINE_W'(1 << (ROUND_SHIFT - 1))) >> ROUND_SHIFT);
    end
  end

  assign o_step  = step_r[0];
  assign o_angle = angle_r;
  assign o_freq  = burst_freq_r;
  assign o_phase = launch_phase_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      done_r <= 1'b0;
    end else begin
      done_r <= fit_r[FIT_STEPS-1];
    end
  end

  assign o_done = done_r;

`ifndef SYNTHESIS
  a_one_step_at_a_time :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_angle_valid |-> step_r == '0);

  a_one_fit_at_a_time :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) fit_r[0] |-> fit_r[FIT_STEPS-1:1] == '0);
`endif

endmodule
