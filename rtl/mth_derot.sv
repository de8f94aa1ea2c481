module mth_derot
  import mth_pkg::*;
#(
    parameter variant_e VARIANT = VARIANT_D,
    parameter int MAX_CODE_LOG2 = CODE_LOG2_MAX
) (
    input  logic                                         i_clk,
    input  logic                                         i_rst_n,
    input  logic                                         i_launch,
    input  shot_t                                        i_shot,
    input  logic                                         i_valid,
    input  logic                                         i_first,
    input  logic  [sense_lanes(VARIANT)-1:0][CHIP_W-1:0] i_i,
    input  logic  [sense_lanes(VARIANT)-1:0][CHIP_W-1:0] i_q,
    input  logic                                         i_angle_valid,
    input  logic                                         i_angle_first,
    input  logic  [               NCO_W-1:0]             i_angle,
    output logic                                         o_valid,
    output logic                                         o_first,
    output logic  [              LANE_W-1:0]             o_lane,
    output logic  [              CHIP_W-1:0]             o_i,
    output logic  [              CHIP_W-1:0]             o_q,
    output shot_t                                        o_ctx
);

  localparam int LANES = sense_lanes(VARIANT);
  localparam int LANE_INDEX_W = $clog2(LANES);
  localparam int SLOT_STEP = (VARIANT == VARIANT_D) ? 2 : 1;
  localparam int SLOT_W = CHIP_SAMPLES_LOG2;

  // fixed delay: lag 0 of lane 0 reaches mth_pair FIRST_BIN_CLOCKS after
  // the clock of chip N-1 at the input
  localparam int FIRST_BIN_MARGIN = 8;
  localparam int FIRST_BIN_CLOCKS = BURST_LATENCY + FIRST_BIN_MARGIN;
  localparam int ROTATOR_CLOCKS = 22;
  localparam int DELAY_CLOCKS = FIRST_BIN_CLOCKS - 1 - ROTATOR_CLOCKS - golay_latency(
      VARIANT, MAX_CODE_LOG2
  );
  localparam int DELAY_SAMPLES = ceil_div(DELAY_CLOCKS, SLOT_STEP);
  localparam int FILL_W = $clog2(DELAY_SAMPLES + 1);

  // one queued angle per chip between its input and its nco step; the extra
  // entry covers a chip whose later lanes were dropped inside the line
  localparam int QUEUE_DEPTH = ceil_div(DELAY_SAMPLES, LANES) + 1;
  localparam int QUEUE_INDEX_W = $clog2(QUEUE_DEPTH);
  localparam int QUEUE_W = $clog2(QUEUE_DEPTH + 1);

  // rotator widths
  localparam int ITERATIONS = 16;
  localparam int FRACTION_BITS = 4;
  localparam int XY_W = 22;
  localparam int Z_W = 18;
  localparam int ANGLE_LSB = NCO_W - Z_W;
  localparam int QUADRANT_LSB = Z_W - 2;
  localparam logic [NCO_W-1:0] NCO_ROUND = NCO_W'(1 << (ANGLE_LSB - 1));
  localparam int TAG_W = 1 + LANE_INDEX_W;

  // gain 311/512 on the fraction bits
  localparam int GAIN_SHIFT = 9 + FRACTION_BITS;
  localparam int GAIN_W = XY_W + 9;
  localparam int ROUNDED_W = GAIN_W - GAIN_SHIFT;
  localparam logic signed [ROUNDED_W-1:0] OUT_MAX = ROUNDED_W'((1 << (CHIP_W - 1)) - 1);

  typedef struct packed {
    logic                    first;
    logic [LANE_INDEX_W-1:0] lane;
    logic [CHIP_W-1:0]       i;
    logic [CHIP_W-1:0]       q;
  } slot_t;

  typedef struct packed {
    logic             first;
    logic [NCO_W-1:0] angle;
  } correction_t;

  // chip hold and slot sequencer
  logic  [       LANES-1:0][CHIP_W-1:0] hold_i_r;
  logic  [       LANES-1:0][CHIP_W-1:0] hold_q_r;
  logic                                 hold_first_r;
  logic                                 busy_r;
  logic  [      SLOT_W-1:0]             position_r;
  logic                                 slot_valid;
  logic  [LANE_INDEX_W-1:0]             slot_lane;
  slot_t                                slot;

  always_ff @(posedge i_clk) begin
    if (i_valid) begin
      hold_i_r <= i_i;
      hold_q_r <= i_q;
      hold_first_r <= i_first;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      busy_r <= 1'b0;
      position_r <= '0;
    end else if (i_valid) begin
      busy_r <= 1'b1;
      position_r <= '0;
    end else if (busy_r) begin
      busy_r <= (position_r != SLOT_W'(CHIP_SAMPLES - 1));
      position_r <= position_r + 1'b1;
    end
  end

  assign slot_valid = busy_r && ((SLOT_STEP == 1) || !position_r[0]);
  assign slot_lane = LANE_INDEX_W'(position_r >> (SLOT_STEP - 1));
  assign slot.first = hold_first_r;
  assign slot.lane = slot_lane;
  assign slot.i = hold_i_r[slot_lane];
  assign slot.q = hold_q_r[slot_lane];

  // delay line, one entry per issued sample
  slot_t              line_r     [DELAY_SAMPLES];
  logic  [FILL_W-1:0] fill_r;
  logic               late_valid;
  slot_t              late;

  always_ff @(posedge i_clk) begin
    if (slot_valid) begin
      line_r[0] <= slot;
      for (int entry = 1; entry < DELAY_SAMPLES; entry++) begin
        line_r[entry] <= line_r[entry-1];
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      fill_r <= '0;
    end else if (slot_valid && (fill_r != FILL_W'(DELAY_SAMPLES))) begin
      fill_r <= fill_r + 1'b1;
    end
  end

  assign late_valid = slot_valid && (fill_r == FILL_W'(DELAY_SAMPLES));
  assign late = line_r[DELAY_SAMPLES-1];

  // shot records
  shot_t              pending_r;
  shot_t              ctx_r;
  logic  [FREQ_W-1:0] freq_r;
  logic  [ NCO_W-1:0] acc_next_r;
  logic  [   Z_W-1:0] rotation_first_r;
  logic  [   Z_W-1:0] rotation_next_r;
  logic  [   Z_W-1:0] rotation_r;
  logic               nco_step;
  logic               in_flight_r;
  logic               ctx_take;

  always_ff @(posedge i_clk) begin
    if (i_launch) begin
      pending_r <= i_shot;
    end
  end

  always_ff @(posedge i_clk) begin
    if (ctx_take) begin
      ctx_r <= pending_r;
    end
  end

  // correction angles, one per chip in chip order
  // The entries are written and read in place by two pointers, so the wide
  // fanout of the nco step reaches only the read pointer.
  correction_t                     queue_r       [QUEUE_DEPTH];
  logic        [QUEUE_INDEX_W-1:0] write_index_r;
  logic        [QUEUE_INDEX_W-1:0] read_index_r;
  correction_t                     incoming;
  correction_t                     head;

  function automatic logic [QUEUE_INDEX_W-1:0] next_index(logic [QUEUE_INDEX_W-1:0] index);
    return (index == QUEUE_INDEX_W'(QUEUE_DEPTH - 1)) ? '0 : index + 1'b1;
  endfunction

  assign nco_step = late_valid && (late.lane == '0);
  assign incoming.first = i_angle_first;
  assign incoming.angle = i_angle;

  always_comb begin
    head = '0;
    for (int entry = 0; entry < QUEUE_DEPTH; entry++) begin
      if (read_index_r == QUEUE_INDEX_W'(entry)) begin
        head = queue_r[entry];
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (i_angle_valid) begin
      queue_r[write_index_r] <= incoming;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      write_index_r <= '0;
      read_index_r  <= '0;
    end else begin
      if (i_angle_valid) begin
        write_index_r <= next_index(write_index_r);
      end
      if (nco_step) begin
        read_index_r <= next_index(read_index_r);
      end
    end
  end

  // rotation of the chip at the head, for either kind of step
  // Both sums are registered in the clock before the step, so the step only
  // selects one. Two steps must therefore be at least two clocks apart.
  always_ff @(posedge i_clk) begin
    rotation_first_r <= Z_W'((NCO_ROUND + head.angle) >> ANGLE_LSB);
    rotation_next_r  <= Z_W'((acc_next_r + head.angle) >> ANGLE_LSB);
  end

  // nco, stepped on lane 0 of each delayed chip
  // acc_next_r runs one chip ahead (acc - F), so that its sum with the angle
  // is ready at the step.
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      acc_next_r <= NCO_ROUND;
      freq_r <= '0;
      rotation_r <= NCO_ROUND[NCO_W-1:ANGLE_LSB];
    end else if (nco_step) begin
      if (late.first) begin
        acc_next_r <= NCO_ROUND - NCO_W'(pending_r.held_freq);
        freq_r <= pending_r.held_freq;
        rotation_r <= rotation_first_r;
      end else begin
        acc_next_r <= acc_next_r - NCO_W'(freq_r);
        rotation_r <= rotation_next_r;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      in_flight_r <= 1'b0;
    end else if (i_valid && i_first) begin
      in_flight_r <= 1'b1;
    end else if (ctx_take) begin
      in_flight_r <= 1'b0;
    end
  end

  // sample beside its nco value
  logic  sample_valid_r;
  slot_t sample_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      sample_valid_r <= 1'b0;
    end else begin
      sample_valid_r <= late_valid;
    end
  end

  always_ff @(posedge i_clk) begin
    if (late_valid) begin
      sample_r <= late;
    end
  end

  // quadrant step, exact
  logic        [  Z_W-1:0] angle;
  logic        [      1:0] quadrant;
  logic signed [ XY_W-1:0] scaled_i;
  logic signed [ XY_W-1:0] scaled_q;
  logic signed [ XY_W-1:0] turned_i;
  logic signed [ XY_W-1:0] turned_q;
  logic                    quadrant_valid_r;
  logic signed [ XY_W-1:0] quadrant_x_r;
  logic signed [ XY_W-1:0] quadrant_y_r;
  logic signed [  Z_W-1:0] quadrant_z_r;
  logic        [TAG_W-1:0] quadrant_tag_r;

  assign angle = rotation_r;
  assign quadrant = angle[Z_W-1:QUADRANT_LSB] + {1'b0, angle[QUADRANT_LSB-1]};
  assign scaled_i = {
    {(XY_W - CHIP_W - FRACTION_BITS) {sample_r.i[CHIP_W-1]}}, sample_r.i, FRACTION_BITS'(0)
  };
  assign scaled_q = {
    {(XY_W - CHIP_W - FRACTION_BITS) {sample_r.q[CHIP_W-1]}}, sample_r.q, FRACTION_BITS'(0)
  };

  always_comb begin
    unique case (quadrant)
      2'd0: begin
        turned_i = scaled_i;
        turned_q = scaled_q;
      end
      2'd1: begin
        turned_i = -scaled_q;
        turned_q = scaled_i;
      end
      2'd2: begin
        turned_i = -scaled_i;
        turned_q = -scaled_q;
      end
      default: begin
        turned_i = scaled_q;
        turned_q = -scaled_i;
      end
    endcase
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      quadrant_valid_r <= 1'b0;
    end else begin
      quadrant_valid_r <= sample_valid_r;
    end
  end

  always_ff @(posedge i_clk) begin
    if (sample_valid_r) begin
      quadrant_x_r   <= turned_i;
      quadrant_y_r   <= turned_q;
      quadrant_z_r   <= Z_W'($signed(angle[QUADRANT_LSB-1:0]));
      quadrant_tag_r <= {sample_r.first, sample_r.lane};
    end
  end

  // iterations
  logic                    cordic_valid;
  logic signed [ XY_W-1:0] cordic_x;
  logic signed [ XY_W-1:0] cordic_y;
  logic signed [  Z_W-1:0] cordic_z;
  logic        [TAG_W-1:0] cordic_tag;

  mth_cordic #(
      .XY_W(XY_W),
      .Z_W(Z_W),
      .STAGES(ITERATIONS),
      .VECTOR(1'b0),
      .HALF_TURN(1'b0),
      .TAG_W(TAG_W)
  ) u_cordic (
      .i_clk(i_clk),
      .i_rst_n(i_rst_n),
      .i_valid(quadrant_valid_r),
      .i_x(quadrant_x_r),
      .i_y(quadrant_y_r),
      .i_z(quadrant_z_r),
      .i_tag(quadrant_tag_r),
      .o_valid(cordic_valid),
      .o_x(cordic_x),
      .o_y(cordic_y),
      .o_z(cordic_z),
      .o_tag(cordic_tag)
  );

  logic unused_angle;
  assign unused_angle = ^cordic_z;

  // gain, partial sums
  logic signed [GAIN_W-1:0] rotated_x;
  logic signed [GAIN_W-1:0] rotated_y;
  logic                     partial_valid_r;
  logic signed [GAIN_W-1:0] partial_x_high_r;
  logic signed [GAIN_W-1:0] partial_x_low_r;
  logic signed [GAIN_W-1:0] partial_y_high_r;
  logic signed [GAIN_W-1:0] partial_y_low_r;
  logic        [ TAG_W-1:0] partial_tag_r;

  assign rotated_x = GAIN_W'(cordic_x);
  assign rotated_y = GAIN_W'(cordic_y);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      partial_valid_r <= 1'b0;
    end else begin
      partial_valid_r <= cordic_valid;
    end
  end

  always_ff @(posedge i_clk) begin
    if (cordic_valid) begin
      partial_x_high_r <= (rotated_x <<< 8) + (rotated_x <<< 6);
      partial_x_low_r <= (rotated_x <<< 3) + rotated_x;
      partial_y_high_r <= (rotated_y <<< 8) + (rotated_y <<< 6);
      partial_y_low_r <= (rotated_y <<< 3) + rotated_y;
      partial_tag_r <= cordic_tag;
    end
  end

  // gain, final sum
  logic                     scaled_valid_r;
  logic signed [GAIN_W-1:0] scaled_x_r;
  logic signed [GAIN_W-1:0] scaled_y_r;
  logic        [ TAG_W-1:0] scaled_tag_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      scaled_valid_r <= 1'b0;
    end else begin
      scaled_valid_r <= partial_valid_r;
    end
  end

  always_ff @(posedge i_clk) begin
    if (partial_valid_r) begin
      scaled_x_r   <= partial_x_high_r - partial_x_low_r;
      scaled_y_r   <= partial_y_high_r - partial_y_low_r;
      scaled_tag_r <= partial_tag_r;
    end
  end

  // rounding half away from zero
  function automatic logic signed [ROUNDED_W-1:0] round_gain(logic signed [GAIN_W-1:0] value);
    logic signed [GAIN_W-1:0] biased;
    biased = value + GAIN_W'((1 << (GAIN_SHIFT - 1)) - (value[GAIN_W-1] ? 1 : 0));
    return ROUNDED_W'(biased >>> GAIN_SHIFT);
  endfunction

  logic                        rounded_valid_r;
  logic signed [ROUNDED_W-1:0] rounded_x_r;
  logic signed [ROUNDED_W-1:0] rounded_y_r;
  logic        [    TAG_W-1:0] rounded_tag_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      rounded_valid_r <= 1'b0;
    end else begin
      rounded_valid_r <= scaled_valid_r;
    end
  end

  always_ff @(posedge i_clk) begin
    if (scaled_valid_r) begin
      rounded_x_r   <= round_gain(scaled_x_r);
      rounded_y_r   <= round_gain(scaled_y_r);
      rounded_tag_r <= scaled_tag_r;
    end
  end

  // symmetric limit and output
  function automatic logic [CHIP_W-1:0] limit(logic signed [ROUNDED_W-1:0] value);
    if (value > OUT_MAX) begin
      return CHIP_W'(OUT_MAX);
    end else if (value < -OUT_MAX) begin
      return CHIP_W'(-OUT_MAX);
    end
    return CHIP_W'(value);
  endfunction

  logic                    out_valid_r;
  logic                    out_first_r;
  logic [LANE_INDEX_W-1:0] out_lane_r;
  logic [      CHIP_W-1:0] out_i_r;
  logic [      CHIP_W-1:0] out_q_r;
  logic                    rounded_first;
  logic [LANE_INDEX_W-1:0] rounded_lane;

  assign {rounded_first, rounded_lane} = rounded_tag_r;
  assign ctx_take = rounded_valid_r && rounded_first && (rounded_lane == '0);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      out_valid_r <= 1'b0;
      out_first_r <= 1'b0;
    end else begin
      out_valid_r <= rounded_valid_r;
      out_first_r <= rounded_valid_r && rounded_first;
    end
  end

  always_ff @(posedge i_clk) begin
    if (rounded_valid_r) begin
      out_lane_r <= rounded_lane;
      out_i_r <= limit(rounded_x_r);
      out_q_r <= limit(rounded_y_r);
    end
  end

  assign o_valid = out_valid_r;
  assign o_first = out_first_r;
  assign o_lane = LANE_W'(out_lane_r);
  assign o_i = out_i_r;
  assign o_q = out_q_r;
  assign o_ctx = ctx_r;

`ifndef SYNTHESIS
  if (SLOT_STEP * DELAY_SAMPLES - 1 < LASER_LATENCY_MAX) begin : g_short_line
    $error("mth_derot: delay line shorter than the latency of the correction angles");
  end

  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_first |-> i_valid)
  else $error("mth_derot: first without valid");
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !(i_launch && in_flight_r && !ctx_take))
  else $error("mth_derot: launch before the previous chip 0 has left");
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_first |-> o_valid)
  else $error("mth_derot: first without valid");
  // angles held in the queue
  logic [QUEUE_W-1:0] queue_count_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      queue_count_r <= '0;
    end else if (i_angle_valid && !nco_step) begin
      queue_count_r <= queue_count_r + 1'b1;
    end else if (nco_step && !i_angle_valid) begin
      queue_count_r <= queue_count_r - 1'b1;
    end
  end

  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_angle_first |-> i_angle_valid)
  else $error("mth_derot: angle first without angle valid");
  assert property (@(posedge i_clk) disable iff (!i_rst_n) nco_step |-> $past(queue_count_r) != '0)
  else $error("mth_derot: correction angle not queued a clock before its step");
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
                   i_angle_valid && !nco_step |-> queue_count_r != QUEUE_W'(QUEUE_DEPTH))
  else $error("mth_derot: correction queue overflow");
  assert property (@(posedge i_clk) disable iff (!i_rst_n) nco_step |-> head.first == late.first)
  else $error("mth_derot: correction angle of another chip");
  assert property (@(posedge i_clk) disable iff (!i_rst_n) nco_step |=> !nco_step)
  else $error("mth_derot: nco steps in consecutive clocks");
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_valid |-> (o_lane < LANE_W'(LANES)))
  else $error("mth_derot: lane out of range");
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !$isunknown({o_valid, o_first}))
  else $error("mth_derot: unknown control");
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_valid |-> ($signed(
      o_i
  ) != -(2 ** (CHIP_W - 1))) && ($signed(
      o_q
  ) != -(2 ** (CHIP_W - 1))))
  else $error("mth_derot: output outside the symmetric range");

  // cover points
  cover_output_limited :
  cover property (@(posedge i_clk) disable iff (!i_rst_n)
    rounded_valid_r && (rounded_x_r > OUT_MAX || rounded_x_r < -OUT_MAX
                        || rounded_y_r > OUT_MAX || rounded_y_r < -OUT_MAX));
`endif

endmodule
