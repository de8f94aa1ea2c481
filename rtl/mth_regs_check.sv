module mth_regs_check
  import mth_pkg::*;
#(
    parameter variant_e VARIANT = VARIANT_D,
    parameter int MAX_BINS = 32768,
    parameter int MAX_CODE_LOG2 = CODE_LOG2_MAX
) (
    input  logic                                     i_clk,
    input  cfg_t                                     i_staged,
    input  logic [  TICKS_W-1:0]                     i_grid_period,
    input  logic [         15:0]                     i_slot_pages,
    input  logic [FIBER_MAX-1:0][SENSOR_COUNT_W-1:0] i_sensor_count,
    output logic                                     o_fail,
    output logic [          7:0]                     o_cause
);

  localparam int FIBERS = fiber_count(VARIANT);
  localparam logic [FIBER_MAX-1:0] FIBER_MASK = FIBER_MAX'((1 << FIBERS) - 1);
  localparam int SPAN_W = BIN_W + 1;
  localparam int FRAME_W = 20;
  localparam int CAUSE_W = 8;
  localparam int CHECKS = 15;
  localparam int WORD_BYTES = WORD_W / 8;
  localparam int HEADER_BYTES = HEADER_BEATS * MEM_STRB_W;
  localparam int HEADER_WORDS = HEADER_BYTES / WORD_BYTES;
  localparam int PAGE_WORDS_LOG2 = 10;
  localparam int ROOM_W = 16 + PAGE_WORDS_LOG2;
  localparam int LIMIT_W = BIN_W + 1;
  localparam int PRODUCT_W = LIMIT_W + DECIMATE_BINS_W;
  localparam int AUX_FIBER = aux_lane(VARIANT) - 1;
  localparam int QUARTER_W = SENSOR_COUNT_W + 2;
  localparam int HALF_FIBERS = FIBER_MAX / 2;
  localparam int BURST_W = DELAY_W + 2;
  localparam int GAP_W = SPAN_W + 3;

  // three registered stages, the first from the staging bank
  logic               two_trailers;
  logic               check_code_r;
  logic               check_bins_r;
  logic               check_gauge_r;
  logic               check_fibers_r;
  logic               check_shift_r;
  logic               check_aux_r;
  logic               check_bandwidth_r;
  logic               check_pairs_r;
  logic               check_group_r;
  logic               check_limit_r;
  logic [ SPAN_W-1:0] window_r;
  logic [ SPAN_W-1:0] span_r;
  logic [        9:0] early_r;
  logic               check_window_r;
  logic               check_period_r;
  logic               check_delay_r;
  logic [        7:0] search_widest;
  logic [BURST_W-1:0] burst_end_r;
  logic [  GAP_W-1:0] gap_r;
  logic               check_frame;
  logic               check_walk;
  logic [ CHECKS-1:0] checks_ok;
  logic [CAUSE_W-1:0] check_cause;

  assign two_trailers = i_staged.decimate_pairs > DECIMATE_PAIRS_W'(1);

  // Check 8 in D tests floor(x / K) <= Q as x < K * (Q + 1), x being BINS -
  // GAUGE and Q the body words of one fiber. The product is exact for every K
  // from 1 to 31, so a K that check 14 refuses cannot fail check 8 wrongly and
  // take the cause. A K of 0 counts no outputs.
  if (VARIANT == VARIANT_D) begin : g_bins_outputs
    logic [                1:0] fiber_total;
    logic [         ROOM_W-1:0] room;
    logic [         ROOM_W-1:0] fiber_room;
    logic [        LIMIT_W-1:0] limit;
    logic [          BIN_W-1:0] spare_r;
    logic [                1:0] fiber_total_r;
    logic [        LIMIT_W-1:0] limit_r;
    logic [DECIMATE_BINS_W-1:0] group_r;
    logic [      PRODUCT_W-1:0] group_span;
    logic                       check_frame_r;

    // two fibers at most in D, so the room of one fiber is a select
    always_comb begin
      fiber_total = '0;
      for (int fiber = 0; fiber < FIBER_MAX; fiber++) begin
        fiber_total = fiber_total + 2'(i_staged.fiber_enable[fiber] && (fiber < FIBERS));
      end
    end

    // body words of one fiber, saturated past the widest window
    assign room = {i_slot_pages, PAGE_WORDS_LOG2'(0)} - ROOM_W'(HEADER_WORDS + 1)
        - ROOM_W'(two_trailers);
    assign fiber_room = fiber_total[1] ? (room >> 1) : room;
    assign limit = (fiber_room >= ROOM_W'((1 << BIN_W) - 1)) ? LIMIT_W'(1 << BIN_W)
        : LIMIT_W'(fiber_room) + 1'b1;

    always_ff @(posedge i_clk) begin
      spare_r <= i_staged.bin_count - BIN_W'(i_staged.gauge);
      fiber_total_r <= fiber_total;
      limit_r <= limit;
      group_r <= i_staged.decimate_bins;
    end

    assign group_span = PRODUCT_W'(group_r) * PRODUCT_W'(limit_r);

    always_ff @(posedge i_clk) begin
      check_frame_r <= (fiber_total_r == '0) || (group_r == '0)
          || (PRODUCT_W'(spare_r) < group_span);
    end

    assign check_frame = check_frame_r;
    assign check_walk  = 1'b1;

    logic unused_counts;
    assign unused_counts = ^i_sensor_count;

`ifndef SYNTHESIS
    // the frame size of the interface for a power-of-two K, by shifting
    logic [     15:0] pages_r;
    logic             trailers_r;
    logic [BIN_W-1:0] group_outputs;
    logic [     31:0] frame_bytes;
    logic             shift_fits_r;
    logic             shift_valid_r;

    always_ff @(posedge i_clk) begin
      pages_r <= i_slot_pages;
      trailers_r <= two_trailers;
    end

    always_comb begin
      group_outputs = spare_r;
      for (int step = 0; step < DECIMATE_BINS_W; step++) begin
        if (group_r == DECIMATE_BINS_W'(1 << step)) begin
          group_outputs = spare_r >> step;
        end
      end
    end

    assign frame_bytes = 32'(HEADER_BYTES) + 32'(fiber_total_r) * 32'(group_outputs) * 32'(WORD_BYTES)
        + (trailers_r ? 32'(2 * WORD_BYTES) : 32'(WORD_BYTES));

    always_ff @(posedge i_clk) begin
      shift_fits_r  <= frame_bytes <= {4'b0000, pages_r, 12'h000};
      shift_valid_r <= $onehot(group_r);
    end

    assert property (@(posedge i_clk) ##3 shift_valid_r |-> (check_frame_r == shift_fits_r))
    else $error("mth_regs_check: frame check disagrees with the shifted output count");
`endif
  end else begin : g_sensor_outputs
    logic [QUARTER_W-1:0] low_sum;
    logic [QUARTER_W-1:0] high_sum;
    logic [QUARTER_W-1:0] low_sum_r;
    logic [QUARTER_W-1:0] high_sum_r;
    logic [  FRAME_W-1:0] outputs;
    logic [  FRAME_W-1:0] frame_bytes_r;
    logic                 two_trailers_r;
    logic                 walk_ok_r;

    // sensor counts of the staged fibers, summed in two halves
    always_comb begin
      low_sum  = '0;
      high_sum = '0;
      for (int fiber = 0; fiber < HALF_FIBERS; fiber++) begin
        if (i_staged.fiber_enable[fiber]) begin
          low_sum = low_sum + QUARTER_W'(i_sensor_count[fiber]);
        end
        if (i_staged.fiber_enable[fiber+HALF_FIBERS]) begin
          high_sum = high_sum + QUARTER_W'(i_sensor_count[fiber+HALF_FIBERS]);
        end
      end
    end

    always_ff @(posedge i_clk) begin
      low_sum_r <= low_sum;
      high_sum_r <= high_sum;
      two_trailers_r <= two_trailers;
      walk_ok_r <= i_grid_period >= TICKS_W'(WALK_CLOCKS);
    end

    assign outputs = FRAME_W'(low_sum_r) + FRAME_W'(high_sum_r);

    always_ff @(posedge i_clk) begin
      frame_bytes_r <= (outputs << 2) + (two_trailers_r
          ? FRAME_W'(HEADER_BYTES + 2 * WORD_BYTES) : FRAME_W'(HEADER_BYTES + WORD_BYTES));
    end

    assign check_frame = 32'(frame_bytes_r) <= {4'b0000, i_slot_pages, 12'h000};
    assign check_walk  = walk_ok_r;
  end

  // the reference burst, its search and its estimate must end before the
  // next launch, so they must fit the round trip and the guard
  assign search_widest = (i_staged.search_window > i_staged.lock_window)
      ? i_staged.search_window : i_staged.lock_window;

  always_comb begin
    check_cause = '0;
    for (int check = CHECKS - 1; check >= 0; check--) begin
      if (!checks_ok[check]) begin
        check_cause = CAUSE_W'(check + 1);
      end
    end
  end

  always_ff @(posedge i_clk) begin
    check_code_r <= (i_staged.code_log2 >= CODE_LOG2_W'(CODE_LOG2_MIN))
        && (i_staged.code_log2 <= CODE_LOG2_W'(MAX_CODE_LOG2));
    check_bins_r <= (i_staged.bin_count != '0) && (32'(i_staged.bin_count) <= 32'(MAX_BINS));
    check_gauge_r <= (i_staged.gauge != '0) && (i_staged.gauge <= GAUGE_W'(GAUGE_MAX))
        && ((VARIANT != VARIANT_D) || (i_staged.bin_count > BIN_W'(i_staged.gauge)));
    check_fibers_r <= (i_staged.fiber_enable != '0) && ((i_staged.fiber_enable & ~FIBER_MASK) == '0);
    check_shift_r <= !i_staged.highpass || (i_staged.highpass_shift != '0);
    check_aux_r <= (VARIANT != VARIANT_S) || !i_staged.laser_enable
        || !i_staged.fiber_enable[AUX_FIBER];
    check_bandwidth_r <= (i_staged.laser_bandwidth >= LASER_BANDWIDTH_W'(LASER_BANDWIDTH_MIN))
        && (i_staged.laser_bandwidth <= LASER_BANDWIDTH_W'(LASER_BANDWIDTH_MAX));
    check_pairs_r <= (i_staged.decimate_pairs != '0)
        && (i_staged.decimate_pairs <= DECIMATE_PAIRS_W'(DECIMATE_PAIRS_MAX));
    check_group_r <= (VARIANT == VARIANT_D) ? ($onehot(
        i_staged.decimate_bins
    ) && ({1'b0, i_staged.bin_count} >= SPAN_W'(i_staged.gauge) + SPAN_W'(i_staged.decimate_bins)))
        : (i_staged.decimate_bins == DECIMATE_BINS_W'(1));
    check_limit_r <= (i_staged.event_limit != '0)
        && (i_staged.event_limit <= EVENT_LIMIT_W'(EVENT_LIMIT_MAX));
    window_r <= SPAN_W'(i_staged.bin_offset) + SPAN_W'(i_staged.bin_count);
    span_r <= SPAN_W'(i_staged.round_trip) + (SPAN_W'(1) << i_staged.code_log2) + SPAN_W'(i_staged.guard);

    early_r <= {
      check_limit_r,
      check_group_r,
      check_pairs_r,
      check_bandwidth_r,
      check_aux_r,
      check_shift_r,
      check_fibers_r,
      check_gauge_r,
      check_bins_r,
      check_code_r
    };
    check_window_r <= SPAN_W'(i_staged.round_trip) >= window_r;
    check_period_r <= TICKS_W'({span_r, 3'b000}) <= i_grid_period;
    burst_end_r <= BURST_W'(i_staged.mod_delay) + BURST_W'({search_widest, 3'b000})
        + BURST_W'(BURST_LATENCY);
    gap_r <= {SPAN_W'(i_staged.round_trip) + SPAN_W'(i_staged.guard), 3'b000};
    check_delay_r <= GAP_W'(burst_end_r) <= gap_r;

    o_fail <= (checks_ok != '1);
    o_cause <= check_cause;
  end

  assign checks_ok = {
    early_r[9],
    early_r[8],
    early_r[7],
    early_r[6],
    early_r[5],
    check_walk,
    check_delay_r,
    check_frame,
    early_r[4],
    early_r[3],
    check_period_r,
    check_window_r,
    early_r[2:0]
  };

  // fields without a commit check
  logic unused_bits;
  assign unused_bits = ^{i_staged.epoch, i_staged.layout_epoch, i_staged.fade_threshold,
                         i_staged.accumulate, i_staged.search_window, i_staged.lock_window,
                         i_staged.jump_tolerance, i_staged.miss_limit, i_staged.energy_min,
                         i_staged.peak_min, i_staged.clip_max, i_staged.carrier_kp,
                         i_staged.carrier_ki, i_staged.timing_gain, i_staged.timing_hysteresis,
                         i_staged.laser_gain, i_staged.aux_min, i_staged.laser_average,
                         i_staged.event_enable, i_staged.event_zone};

`ifndef SYNTHESIS
  assert property (@(posedge i_clk) ##1 ((o_cause == '0) == !o_fail))
  else $error("mth_regs_check: cause and failure disagree");
`endif

endmodule
