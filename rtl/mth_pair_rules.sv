module mth_pair_rules
  import mth_pkg::*;
#(
    parameter variant_e VARIANT = VARIANT_D
) (
    input  logic                                        i_clk,
    input  logic                                        i_rst_n,
    input  logic                                        i_shot_start,
    input  shot_t                                       i_ctx,
    input  logic                                        i_burst_seen,
    input  burst_t                                      i_burst,
    input  logic    [FIBER_MAX-1:0][SENSOR_COUNT_W-1:0] i_sensor_count,
    input  logic                                        i_overflow,
    output logic                                        o_keep,
    output logic                                        o_header_valid,
    output header_t                                     o_header,
    output logic    [   SHOT_W-1:0]                     o_header_shot,
    output logic    [ EV_COUNT-1:0]                     o_events
);

  localparam int FIBERS = fiber_count(VARIANT);
  localparam int FIBER_COUNT_W = $clog2(FIBERS + 1);

  // burst checks, in event order
  typedef struct packed {
    logic jump;
    logic clipped;
    logic missing;
  } checks_t;

  function automatic logic [EV_COUNT-1:0] first_cause(checks_t checks, logic unlocked, logic other,
                                                      logic [EV_COUNT-1:0] other_event);
    logic [EV_COUNT-1:0] cause;
    cause = '0;
    if (checks.missing) begin
      cause[EV_MISSING] = 1'b1;
    end else if (checks.clipped) begin
      cause[EV_CLIPPED] = 1'b1;
    end else if (checks.jump) begin
      cause[EV_JUMP] = 1'b1;
    end else if (unlocked) begin
      cause[EV_UNLOCKED] = 1'b1;
    end else if (other) begin
      cause = other_event;
    end
    return cause;
  endfunction

  // this shot's own burst
  logic    burst_own;
  checks_t own;

  assign burst_own = i_burst_seen && (i_burst.shot == i_ctx.shot);
  assign own.missing = !burst_own || i_burst.missing;
  assign own.clipped = burst_own && i_burst.clipped;
  assign own.jump = burst_own && i_burst.jump;

  // held A
  logic                   held_r;
  logic    [ EPOCH_W-1:0] held_epoch_r;
  logic                   held_unlocked_r;
  checks_t                held_checks_r;
  time_t                  held_time_r;
  logic    [ ANGLE_W-1:0] held_phase_r;

  logic                   start_a;
  logic                   start_b;
  logic                   formed;
  logic                   with_a;
  checks_t                both;
  logic    [EV_COUNT-1:0] held_cause;
  logic    [EV_COUNT-1:0] pair_cause;
  logic    [EV_COUNT-1:0] b_cause;
  logic    [EV_COUNT-1:0] events_now;
  logic    [EV_COUNT-1:0] events_later;
  logic                   keep_now;

  assign start_a = i_shot_start && !i_ctx.code_b;
  assign start_b = i_shot_start && i_ctx.code_b;
  // the record tells a B launched right after its own A in the same origin,
  // which is then the A held unless a reset came between them
  assign with_a = held_r && i_ctx.after_a;
  assign formed = with_a && (held_epoch_r == i_ctx.cfg.epoch);
  assign both = held_checks_r | own;

  assign held_cause = first_cause(
      held_checks_r, held_unlocked_r, 1'b1, EV_COUNT'(1 << EV_A_WITHOUT_B)
  );
  assign pair_cause = first_cause(both, held_unlocked_r, !formed, EV_COUNT'(1 << EV_B_WITHOUT_A));
  assign b_cause = first_cause(own, 1'b0, 1'b1, EV_COUNT'(1 << EV_B_WITHOUT_A));
  assign keep_now = formed && (pair_cause == '0);

  // an old A is counted at once, a B one clock later
  always_comb begin
    events_now   = '0;
    events_later = '0;
    if (start_a && held_r) begin
      events_now = held_cause;
    end
    if (start_b) begin
      if (with_a) begin
        events_later = pair_cause;
      end else begin
        if (held_r) begin
          events_now = held_cause;
        end
        events_later = b_cause;
      end
    end
  end

  logic closing;

  // a kept pair closes its span when its B ends the output period
  assign closing = keep_now && i_ctx.period_end;

  logic [EV_COUNT-1:0] events_r;
  logic [EV_COUNT-1:0] events_later_r;
  logic                keep_r;
  logic                kept_r;
  logic                header_valid_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      held_r <= 1'b0;
      keep_r <= 1'b0;
      kept_r <= 1'b0;
      header_valid_r <= 1'b0;
      events_r <= '0;
      events_later_r <= '0;
    end else begin
      if (start_a) begin
        held_r <= 1'b1;
      end else if (start_b) begin
        held_r <= 1'b0;
      end
      if (i_shot_start) begin
        keep_r <= start_b && keep_now;
      end
      kept_r <= start_b && keep_now;
      header_valid_r <= start_b && closing;
      events_r <= events_now | events_later_r;
      events_later_r <= events_later;
    end
  end

  always_ff @(posedge i_clk) begin
    if (start_a) begin
      held_epoch_r <= i_ctx.cfg.epoch;
      held_unlocked_r <= i_ctx.unlocked;
      held_checks_r <= own;
      held_time_r <= i_ctx.launch_time;
      held_phase_r <= i_burst.launch_phase;
    end
  end

  // first kept pair, or first of a new layout
  logic               layout_seen_r;
  logic [EPOCH_W-1:0] layout_r;
  logic               initial_pair;

  assign initial_pair = !layout_seen_r || (layout_r != i_ctx.cfg.layout_epoch);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      layout_seen_r <= 1'b0;
    end else if (kept_r) begin
      layout_seen_r <= 1'b1;
    end
  end

  always_ff @(posedge i_clk) begin
    if (kept_r) begin
      layout_r <= i_ctx.cfg.layout_epoch;
    end
  end

  // span of the frame, from the pair after the previous closing pair or from
  // pair 0 of an origin, whose first launch may come at any pair
  localparam logic [SPAN_PAIRS_W-1:0] SPAN_PAIRS_LAST = '1;

  logic                    origin_shot;
  logic [      SHOT_W-1:0] span_start_r;
  logic [SPAN_PAIRS_W-1:0] span_pairs_r;
  logic [      SHOT_W-1:0] span_length;

  assign origin_shot = i_shot_start && i_ctx.first;
  assign span_length = i_ctx.pair + 1'b1 - span_start_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      span_start_r <= '0;
    end else if (origin_shot) begin
      span_start_r <= '0;
    end else if (start_b && closing) begin
      span_start_r <= i_ctx.pair + 1'b1;
    end
  end

  always_ff @(posedge i_clk) begin
    if (start_b) begin
      span_pairs_r <= (span_length > SHOT_W'(SPAN_PAIRS_LAST)) ? SPAN_PAIRS_LAST
          : span_length[SPAN_PAIRS_W-1:0];
    end
  end

  // flags 0, 1, 2 and 5 of the kept pairs of the span before its closing pair
  localparam int SPAN_FLAGS = 4;

  logic [SPAN_FLAGS-1:0] pair_flags;
  logic [SPAN_FLAGS-1:0] span_flags_r;
  logic [SPAN_FLAGS-1:0] frame_flags;
  logic                  two_trailers;

  assign pair_flags = {
    (VARIANT == VARIANT_S) && i_overflow, i_ctx.ref_failed, i_ctx.pps_failed, initial_pair
  };
  assign two_trailers = i_ctx.cfg.decimate_pairs > DECIMATE_PAIRS_W'(1);
  assign frame_flags = two_trailers ? (pair_flags | span_flags_r) : pair_flags;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      span_flags_r <= '0;
    end else if (origin_shot || header_valid_r) begin
      span_flags_r <= '0;
    end else if (kept_r) begin
      span_flags_r <= span_flags_r | pair_flags;
    end
  end

  // header of the kept pair
  logic [15:0] outputs;

  if (VARIANT == VARIANT_D) begin : g_bins
    logic [FIBER_COUNT_W-1:0] fibers_enabled;
    logic [             15:0] outputs_per_fiber;

    always_comb begin
      fibers_enabled = '0;
      for (int fiber = 0; fiber < FIBERS; fiber++) begin
        fibers_enabled = fibers_enabled + FIBER_COUNT_W'(i_ctx.cfg.fiber_enable[fiber]);
      end
    end

    logic [                    15:0] products_per_fiber;
    logic [DECIMATE_BINS_LOG2_W-1:0] bins_log2;
    logic [                    15:0] outputs_sum;
    logic [                    15:0] outputs_r;

    // K is a power of two, so its highest set bit is log2 K
    always_comb begin
      bins_log2 = '0;
      for (int position = 0; position < DECIMATE_BINS_W; position++) begin
        if (i_ctx.cfg.decimate_bins[position]) begin
          bins_log2 = DECIMATE_BINS_LOG2_W'(position);
        end
      end
    end

    assign products_per_fiber = i_ctx.cfg.bin_count - 16'(i_ctx.cfg.gauge);
    assign outputs_per_fiber  = products_per_fiber >> bins_log2;

    always_comb begin
      outputs_sum = '0;
      for (int fiber = 1; fiber <= FIBERS; fiber++) begin
        if (fibers_enabled >= FIBER_COUNT_W'(fiber)) begin
          outputs_sum = outputs_sum + outputs_per_fiber;
        end
      end
    end

    // the count is taken at the B start, a clock ahead of the header
    always_ff @(posedge i_clk) begin
      if (start_b) begin
        outputs_r <= outputs_sum;
      end
    end

    assign outputs = outputs_r;

    logic unused_s_inputs;
    assign unused_s_inputs = ^i_sensor_count;
  end else begin : g_sensors
    // the sum is taken at the B start, a clock ahead of the header
    localparam int SENSOR_SUM_W = SENSOR_COUNT_W + $clog2(FIBERS);

    logic [SENSOR_SUM_W-1:0] sensor_sum;
    logic [SENSOR_SUM_W-1:0] sensor_sum_r;

    always_comb begin
      sensor_sum = '0;
      for (int fiber = 0; fiber < FIBERS; fiber++) begin
        if (i_ctx.cfg.fiber_enable[fiber]) begin
          sensor_sum = sensor_sum + SENSOR_SUM_W'(i_sensor_count[fiber]);
        end
      end
    end

    always_ff @(posedge i_clk) begin
      if (start_b) begin
        sensor_sum_r <= sensor_sum;
      end
    end

    assign outputs = 16'(sensor_sum_r);
  end

  always_comb begin
    o_header = '0;
    o_header.pair = i_ctx.pair;
    o_header.flags[0] = frame_flags[0];
    o_header.flags[1] = frame_flags[1];
    o_header.flags[2] = frame_flags[2];
    o_header.flags[3] = i_ctx.cfg.accumulate;
    o_header.flags[4] = i_ctx.cfg.highpass;
    o_header.flags[5] = frame_flags[3];
    o_header.flags[FLAG_TWO_TRAILERS] = two_trailers;
    o_header.outputs = outputs;
    o_header.launch_time = held_time_r;
    o_header.epoch = i_ctx.cfg.epoch;
    o_header.layout_epoch = i_ctx.cfg.layout_epoch;
    o_header.held_delay = i_ctx.held_delay;
    o_header.freq = 32'($signed(i_ctx.held_freq));
    o_header.phase_a = held_phase_r;
    o_header.phase_b = i_burst.launch_phase;
    o_header.phasor_re = i_burst.phasor_re;
    o_header.phasor_im = i_burst.phasor_im;
    o_header.span_pairs = span_pairs_r;
  end

  logic unused_ctx;
  assign unused_ctx = ^{i_burst.freq, i_ctx.laser_apply, i_ctx.period_index, i_ctx.cfg};

  assign o_keep = keep_r;
  assign o_header_valid = header_valid_r;
  assign o_header_shot = i_ctx.shot;
  assign o_events = events_r;

`ifndef SYNTHESIS
  assert property (@(posedge i_clk) disable iff (!i_rst_n) $onehot0(
      o_events & EV_COUNT'(10'b11_1111_0000)
  ))
  else $error("mth_pair_rules: more than one count in one clock");
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_header_valid |=> !o_header_valid)
  else $error("mth_pair_rules: header longer than one clock");
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    o_header_valid |-> kept_r && i_ctx.period_end)
  else $error("mth_pair_rules: header of a pair that is not kept or does not end its period");
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    kept_r && i_ctx.period_end |-> o_header_valid)
  else $error("mth_pair_rules: closing pair without a header");
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    o_header_valid |-> o_header.span_pairs != '0)
  else $error("mth_pair_rules: header with an empty span");
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    o_header_valid && !o_header.flags[FLAG_TWO_TRAILERS] |-> frame_flags == pair_flags)
  else $error("mth_pair_rules: flags of other pairs in a frame with one trailer word");
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_header_valid |=> span_flags_r == '0)
  else $error("mth_pair_rules: span flags kept past the closing pair");

  // cover points, registered first since the simulator samples input terms late
  logic cover_drop_missing_r;
  logic cover_drop_clipped_r;
  logic cover_drop_jump_r;
  logic cover_drop_unlocked_r;
  logic cover_drop_b_without_a_r;
  logic cover_drop_a_without_b_r;
  logic cover_b_with_nothing_held_r;
  logic cover_b_after_epoch_change_r;
  logic cover_several_causes_r;
  logic cover_initial_pair_r;
  logic cover_kept_not_closing_r;
  logic cover_span_of_several_pairs_r;
  logic cover_flags_from_span_r;
  logic cover_origin_in_span_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      cover_drop_missing_r <= 1'b0;
      cover_drop_clipped_r <= 1'b0;
      cover_drop_jump_r <= 1'b0;
      cover_drop_unlocked_r <= 1'b0;
      cover_drop_b_without_a_r <= 1'b0;
      cover_drop_a_without_b_r <= 1'b0;
      cover_b_with_nothing_held_r <= 1'b0;
      cover_b_after_epoch_change_r <= 1'b0;
      cover_several_causes_r <= 1'b0;
      cover_initial_pair_r <= 1'b0;
      cover_kept_not_closing_r <= 1'b0;
      cover_span_of_several_pairs_r <= 1'b0;
      cover_flags_from_span_r <= 1'b0;
      cover_origin_in_span_r <= 1'b0;
    end else begin
      cover_drop_missing_r <= o_events[EV_MISSING];
      cover_drop_clipped_r <= o_events[EV_CLIPPED];
      cover_drop_jump_r <= o_events[EV_JUMP];
      cover_drop_unlocked_r <= o_events[EV_UNLOCKED];
      cover_drop_b_without_a_r <= o_events[EV_B_WITHOUT_A];
      cover_drop_a_without_b_r <= o_events[EV_A_WITHOUT_B];
      cover_b_with_nothing_held_r <= start_b && !held_r;
      cover_b_after_epoch_change_r <= start_b && with_a && (held_epoch_r != i_ctx.cfg.epoch);
      cover_several_causes_r <= start_b && with_a && both.missing && (both.clipped || both.jump || held_unlocked_r);
      cover_initial_pair_r <= header_valid_r && initial_pair;
      cover_kept_not_closing_r <= kept_r && !header_valid_r;
      cover_span_of_several_pairs_r <= header_valid_r && (span_pairs_r > SPAN_PAIRS_W'(1));
      cover_flags_from_span_r <= header_valid_r && two_trailers && ((span_flags_r & ~pair_flags) != '0);
      cover_origin_in_span_r <= origin_shot && (span_start_r != '0);
    end
  end

  cover_drop_missing :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) cover_drop_missing_r);
  cover_drop_clipped :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) cover_drop_clipped_r);
  cover_drop_jump :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) cover_drop_jump_r);
  cover_drop_unlocked :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) cover_drop_unlocked_r);
  cover_drop_b_without_a :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) cover_drop_b_without_a_r);
  cover_drop_a_without_b :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) cover_drop_a_without_b_r);
  cover_b_with_nothing_held :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) cover_b_with_nothing_held_r);
  cover_b_after_epoch_change :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) cover_b_after_epoch_change_r);
  cover_several_causes :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) cover_several_causes_r);
  cover_initial_pair :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) cover_initial_pair_r);
  cover_kept_not_closing :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) cover_kept_not_closing_r);
  cover_span_of_several_pairs :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) cover_span_of_several_pairs_r);
  cover_flags_from_span :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) cover_flags_from_span_r);
  cover_origin_in_span :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) cover_origin_in_span_r);
`endif

endmodule
