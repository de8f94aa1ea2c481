module mth_timebase
  import mth_pkg::*;
#(
    parameter int CLOCKS_PER_SECOND = 480_000_000
) (
    input  logic                              i_clk,
    input  logic                              i_rst_n,
    input  logic                              i_ref_tick,
    input  logic                              i_pps,
    input  logic                              i_enable,
    input  logic                              i_resync,
    input  grid_t                             i_grid,
    input  cfg_t                              i_cfg,
    input  logic                              i_seconds_set,
    input  logic  [            SECONDS_W-1:0] i_seconds_value,
    input  logic  [              DELAY_W-1:0] i_track_delay,
    input  logic  [               FREQ_W-1:0] i_track_freq,
    input  logic  [               FREQ_W-1:0] i_freq_average,
    input  logic  [LASER_AVERAGE_COUNT_W-1:0] i_average_count,
    input  logic                              i_timing_locked,
    input  logic                              i_laser_locked,
    output logic                              o_code_bit,
    output logic                              o_ao_gate,
    output logic                              o_launch,
    output shot_t                             o_shot,
    output logic                              o_pair_boundary,
    output logic                              o_running,
    output time_t                             o_time,
    output logic                              o_lost_lock,
    output logic                              o_ref_fault,
    output logic  [             EV_COUNT-1:0] o_events,
    output logic                              o_laser_settled
);

  localparam int REF_COUNT_W = $clog2(REF_CLOCKS + 2);
  localparam logic [TICKS_W-1:0] LAST_TICK = TICKS_W'(CLOCKS_PER_SECOND - 1);
  localparam logic [TICKS_W-1:0] HALF_TICK = TICKS_W'(CLOCKS_PER_SECOND / 2);
  localparam int SPAN_W = BIN_W + 1;
  localparam int SINCE_W = SPAN_W + CHIP_SAMPLES_LOG2;
  localparam int DECIDE_CLOCKS = 3;
  localparam int CODE_N_W = CHIP_INDEX_W + 1;

  // reference tick check
  logic                   ref_tick_r;
  logic                   ref_armed_r;
  logic [REF_COUNT_W-1:0] ref_count_r;
  logic                   ref_fault_r;
  logic                   ref_edge;
  logic                   ref_bad_spacing;
  logic                   ref_missing;
  logic                   ref_fault_event;

  assign ref_edge = i_ref_tick && !ref_tick_r;
  assign ref_bad_spacing = ref_edge && ref_armed_r && (ref_count_r != REF_COUNT_W'(REF_CLOCKS));
  assign ref_missing = !ref_edge && ref_armed_r && (ref_count_r == REF_COUNT_W'(REF_CLOCKS + 1));
  assign ref_fault_event = ref_bad_spacing || ref_missing;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      ref_tick_r  <= 1'b1;
      ref_armed_r <= 1'b0;
      ref_count_r <= '0;
      ref_fault_r <= 1'b0;
    end else begin
      ref_tick_r <= i_ref_tick;
      if (ref_edge) begin
        ref_armed_r <= 1'b1;
        ref_count_r <= REF_COUNT_W'(1);
      end else if (ref_missing) begin
        ref_armed_r <= 1'b0;
      end else if (ref_armed_r) begin
        ref_count_r <= ref_count_r + 1'b1;
      end
      if (ref_fault_event) begin
        ref_fault_r <= 1'b1;
      end else if (ref_edge && ref_armed_r) begin
        ref_fault_r <= 1'b0;
      end
    end
  end

  // origin and run state
  logic enable_r;
  logic pps_r;
  logic origin_armed_r;
  logic running_r;
  logic pps_edge;
  logic origin;
  logic cancel;

  // a level already high as reset ends is not an edge
  assign pps_edge = i_pps && !pps_r;
  assign origin   = pps_edge && origin_armed_r && i_enable;
  assign cancel   = !i_enable || i_resync;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      enable_r <= 1'b0;
      pps_r <= 1'b1;
      origin_armed_r <= 1'b0;
      running_r <= 1'b0;
    end else begin
      enable_r <= i_enable;
      pps_r <= i_pps;
      if (!i_enable) begin
        origin_armed_r <= 1'b0;
      end else if (!enable_r || i_resync) begin
        origin_armed_r <= 1'b1;
      end else if (origin) begin
        origin_armed_r <= 1'b0;
      end
      if (!i_enable) begin
        running_r <= 1'b0;
      end else if (origin) begin
        running_r <= 1'b1;
      end
    end
  end

  // time of day
  logic [  TICKS_W-1:0] ticks_r;
  logic [SECONDS_W-1:0] seconds_r;
  logic [SECONDS_W-1:0] seconds_inc_r;
  logic                 seconds_load_r;
  logic                 seconds_load;
  logic                 tick_last;
  logic [  TICKS_W-1:0] ticks_now;
  logic [SECONDS_W-1:0] seconds_now;
  logic [  TICKS_W-1:0] ticks_nxt;
  logic [SECONDS_W-1:0] seconds_nxt;
  logic [SECONDS_W-1:0] seconds_wrapped;

  assign seconds_load = seconds_load_r || i_seconds_set;
  assign tick_last = (ticks_r == LAST_TICK);
  assign seconds_wrapped = seconds_load ? i_seconds_value : seconds_inc_r;

  // the origin clock itself reads tick 0, so the time port is muxed after the registers
  assign ticks_now = origin ? '0 : ticks_r;
  assign seconds_now = origin ? seconds_wrapped : seconds_r;

  always_comb begin
    seconds_nxt = seconds_now;
    if (origin) begin
      ticks_nxt = TICKS_W'(1);
    end else if (tick_last) begin
      ticks_nxt   = '0;
      seconds_nxt = seconds_wrapped;
    end else begin
      ticks_nxt = ticks_r + 1'b1;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      ticks_r <= '0;
      seconds_r <= '0;
      seconds_inc_r <= SECONDS_W'(1);
      seconds_load_r <= 1'b0;
    end else begin
      ticks_r <= ticks_nxt;
      seconds_r <= seconds_nxt;
      seconds_inc_r <= seconds_nxt + 1'b1;
      if (origin || tick_last) begin
        seconds_load_r <= 1'b0;
      end else if (i_seconds_set) begin
        seconds_load_r <= 1'b1;
      end
    end
  end

  assign o_time.seconds = seconds_now;
  assign o_time.ticks   = ticks_now;

  // pps check, one result per window from half a second before each wrap
  logic lock_seen_r;
  logic lock_failed_r;
  logic lost_lock_r;
  logic lock_seen;
  logic lock_failed;
  logic lock_check;
  logic lock_pass;
  logic lock_fail;

  assign lock_seen = (ticks_r == HALF_TICK) ? 1'b0 : lock_seen_r;
  assign lock_failed = (ticks_r == HALF_TICK) ? 1'b0 : lock_failed_r;
  assign lock_check = running_r && !origin;
  assign lock_pass = lock_check && pps_edge && (ticks_r == '0) && !lock_failed;
  assign lock_fail = lock_check && !lock_failed && ((pps_edge && (ticks_r != '0))
      || (!pps_edge && !lock_seen && (ticks_r == HALF_TICK - 1'b1)));

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      lock_seen_r   <= 1'b0;
      lock_failed_r <= 1'b0;
      lost_lock_r   <= 1'b0;
    end else if (origin) begin
      lock_seen_r   <= 1'b1;
      lock_failed_r <= 1'b0;
      lost_lock_r   <= 1'b0;
    end else begin
      lock_seen_r   <= lock_seen || pps_edge;
      lock_failed_r <= lock_failed || lock_fail;
      if (lock_fail) begin
        lost_lock_r <= 1'b1;
      end else if (lock_pass) begin
        lost_lock_r <= 1'b0;
      end
    end
  end

  // grid points
  logic               grid_on_r;
  logic [TICKS_W-1:0] grid_left_r;
  logic [TICKS_W-1:0] period_less_r;
  logic [       15:0] delay_less_r;
  logic [ SHOT_W-1:0] point_index_r;
  logic               offset_zero;
  logic               point;
  logic [ SHOT_W-1:0] point_index;

  assign offset_zero = (i_grid.offset == '0);
  assign point = (grid_on_r && (grid_left_r == '0)) || (origin && offset_zero);
  assign point_index = origin ? '0 : point_index_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      grid_on_r <= 1'b0;
      grid_left_r <= '0;
      point_index_r <= '0;
    end else if (origin) begin
      grid_on_r <= 1'b1;
      grid_left_r <= offset_zero ? i_grid.period - 1'b1 : i_grid.offset - 1'b1;
      point_index_r <= offset_zero ? SHOT_W'(1) : '0;
    end else if (cancel) begin
      grid_on_r <= 1'b0;
    end else if (point) begin
      grid_left_r   <= period_less_r;
      point_index_r <= point_index_r + 1'b1;
    end else begin
      grid_left_r <= grid_left_r - 1'b1;
    end
  end

  // grid fields are taken at the origin only
  always_ff @(posedge i_clk) begin
    if (origin) begin
      period_less_r <= i_grid.period - 1'b1;
      delay_less_r  <= i_grid.launch_delay - 16'(DECIDE_CLOCKS);
    end
  end

  assign o_pair_boundary = point && !point_index[0];

  // output period of the pair, p mod M by shift and subtract from the top bit of p
  localparam int PAIR_W = SHOT_W - 1;
  localparam int PERIOD_STEP_W = $clog2(PAIR_W + 1);

  typedef enum logic [1:0] {
    PERIOD_IDLE,
    PERIOD_LOAD,
    PERIOD_SHIFT,
    PERIOD_END
  } period_state_e;

  period_state_e                        period_state_r;
  logic          [   PERIOD_STEP_W-1:0] period_steps_r;
  logic                                 period_ready_r;
  logic          [          PAIR_W-1:0] period_pair_r;
  logic          [DECIMATE_PAIRS_W-1:0] period_divisor_r;
  logic          [DECIMATE_PAIRS_W-1:0] period_last_r;
  logic          [  PERIOD_INDEX_W-1:0] period_rest_r;
  logic                                 period_end;
  logic          [DECIMATE_PAIRS_W-1:0] period_trial;
  logic          [  DECIMATE_PAIRS_W:0] period_difference;
  logic          [  PERIOD_INDEX_W-1:0] period_rest_nxt;

  // the rest stays below M, so a trial of 2 * rest + 1 fits the width of M
  assign period_trial = {period_rest_r, period_pair_r[PAIR_W-1]};
  assign period_end = {1'b0, period_rest_r} == period_last_r;
  assign period_difference = {1'b0, period_trial} - {1'b0, period_divisor_r};
  assign period_rest_nxt = period_difference[DECIMATE_PAIRS_W] ? period_trial[PERIOD_INDEX_W-1:0]
      : period_difference[PERIOD_INDEX_W-1:0];

  // every boundary restarts, and the bank applied there is read one clock later
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      period_state_r <= PERIOD_IDLE;
      period_steps_r <= '0;
      period_ready_r <= 1'b0;
    end else if (o_pair_boundary) begin
      period_state_r <= PERIOD_LOAD;
      period_ready_r <= 1'b0;
    end else begin
      case (period_state_r)
        PERIOD_LOAD: begin
          period_state_r <= PERIOD_SHIFT;
          period_steps_r <= PERIOD_STEP_W'(PAIR_W - 1);
        end
        PERIOD_SHIFT: begin
          period_steps_r <= period_steps_r - 1'b1;
          if (period_steps_r == '0) begin
            period_state_r <= PERIOD_END;
          end
        end
        PERIOD_END: begin
          period_state_r <= PERIOD_IDLE;
          period_ready_r <= 1'b1;
        end
        default: begin
          period_state_r <= PERIOD_IDLE;
        end
      endcase
    end
  end

  always_ff @(posedge i_clk) begin
    if (o_pair_boundary) begin
      period_pair_r <= point_index[SHOT_W-1:1];
    end else if (period_state_r == PERIOD_SHIFT) begin
      period_pair_r <= period_pair_r << 1;
    end
    if (period_state_r == PERIOD_LOAD) begin
      period_divisor_r <= i_cfg.decimate_pairs;
      period_last_r <= i_cfg.decimate_pairs - 1'b1;
      period_rest_r <= '0;
    end else if (period_state_r == PERIOD_SHIFT) begin
      period_rest_r <= period_rest_nxt;
    end
  end

  // launch decision, two clocks after the point so that a bank applied there is used
  localparam int REACH_W = SINCE_W + 1;

  logic                      decide_valid_r        [2];
  logic [        SHOT_W-1:0] decide_index_r        [2];
  logic [        SPAN_W-1:0] span_r;
  logic [        SPAN_W-1:0] span_armed_r;
  logic [        SPAN_W-1:0] span_fired_r;
  logic [       SINCE_W-1:0] since_r;
  logic [       REACH_W-1:0] reach_r;
  logic                      launch_armed_r;
  logic [              15:0] launch_left_r;
  logic [        SHOT_W-1:0] launch_index_r;
  logic [PERIOD_INDEX_W-1:0] launch_period_index_r;
  logic                      launch_period_end_r;
  logic                      launch_r;
  logic                      skip_event_r;
  logic [       SINCE_W-1:0] since_nxt;
  logic [       SINCE_W-1:0] span_limit;
  logic [       SINCE_W-1:0] fired_limit;
  logic                      skip;
  logic                      go;
  logic                      fire;

  // since_r counts from the clock before the latest launch, so since_r plus
  // delay_less_r is the distance from that launch to the one decided now. The
  // sum is registered from the next count to keep the adder off the decision
  // path, which is exact because the delay changes only in the clock after an
  // origin, where no decision falls.
  assign since_nxt = fire ? SINCE_W'(1) : since_r + SINCE_W'(since_r != '1);
  // the span of the launch that fired counts as well, because a commit
  // applied while the grid is stopped may shorten the span
  assign span_limit = {span_r, CHIP_SAMPLES_LOG2'(0)};
  assign fired_limit = {span_fired_r, CHIP_SAMPLES_LOG2'(0)};
  assign skip = decide_valid_r[1] && (launch_armed_r || (reach_r < REACH_W'(span_limit))
      || (reach_r < REACH_W'(fired_limit)));
  assign go = decide_valid_r[1] && !skip && !cancel;
  assign fire = launch_armed_r && (launch_left_r == 16'd1) && !cancel;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      decide_valid_r[0] <= 1'b0;
      decide_valid_r[1] <= 1'b0;
      since_r <= '1;
      reach_r <= '1;
      launch_armed_r <= 1'b0;
      launch_r <= 1'b0;
      skip_event_r <= 1'b0;
      span_fired_r <= '0;
    end else begin
      decide_valid_r[0] <= point && !cancel;
      decide_valid_r[1] <= decide_valid_r[0] && !cancel;
      skip_event_r <= skip && !cancel;
      launch_r <= fire;
      if (fire) begin
        span_fired_r <= span_armed_r;
      end
      since_r <= since_nxt;
      reach_r <= REACH_W'(since_nxt) + REACH_W'(delay_less_r);
      if (go) begin
        launch_armed_r <= 1'b1;
      end else if (fire || cancel) begin
        launch_armed_r <= 1'b0;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    decide_index_r[0] <= point_index;
    decide_index_r[1] <= decide_index_r[0];
    span_r <= SPAN_W'(i_cfg.round_trip) + (SPAN_W'(1) << i_cfg.code_log2) + SPAN_W'(i_cfg.guard);
    if (go) begin
      span_armed_r <= span_r;
      launch_left_r <= delay_less_r;
      launch_index_r <= decide_index_r[1];
      launch_period_index_r <= decide_index_r[1][0] ? period_rest_r : '0;
      launch_period_end_r <= decide_index_r[1][0] && period_ready_r && period_end;
    end else begin
      launch_left_r <= launch_left_r - 1'b1;
    end
  end

  assign o_launch  = launch_r;
  assign o_running = running_r || origin;

  // events and the shot record
  logic ref_event_r;
  logic lock_event_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      ref_event_r  <= 1'b0;
      lock_event_r <= 1'b0;
    end else begin
      ref_event_r  <= ref_fault_event;
      lock_event_r <= lock_fail;
    end
  end

  // failed checks from the pair boundary to the clock before a launch, for
  // the frame flags
  logic pps_failed_r;
  logic ref_failed_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      pps_failed_r <= 1'b0;
      ref_failed_r <= 1'b0;
    end else if (o_pair_boundary) begin
      pps_failed_r <= lock_fail;
      ref_failed_r <= ref_fault_event;
    end else begin
      pps_failed_r <= pps_failed_r || lock_fail;
      ref_failed_r <= ref_failed_r || ref_fault_event;
    end
  end

  logic  [           SHOT_W-1:0] shot_count_r;
  shot_t                         shot_r;
  logic  [LASER_BANDWIDTH_W-1:0] launch_bandwidth_r;
  logic                          launch_enable_r;
  logic  [  LASER_AVERAGE_W-1:0] launch_average_r;
  logic                          settled;
  logic                          average_settled;
  logic                          laser_change;
  logic                          apply;
  logic                          origin_new_r;
  logic                          take_loops;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      shot_count_r <= '0;
    end else if (fire) begin
      shot_count_r <= shot_count_r + 1'b1;
    end
  end

  // laser correction of the pair
  // A raised shift reads unsettled from its commit until mth_carrier
  // restarts the count in the launch clock, when the latest shift follows.
  // A new bandwidth or a set enable is not applied at its own A, whatever
  // the lock reads by then.
  assign settled = (i_average_count >> i_cfg.laser_average) != '0;
  assign average_settled = settled && (i_cfg.laser_average <= launch_average_r);
  assign laser_change = (i_cfg.laser_bandwidth != launch_bandwidth_r)
      || (i_cfg.laser_enable && !launch_enable_r);
  assign apply = !launch_index_r[0] && i_cfg.laser_enable && i_laser_locked && average_settled
      && !laser_change;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      launch_bandwidth_r <= '0;
      launch_enable_r <= 1'b0;
      launch_average_r <= '0;
    end else begin
      if (fire) begin
        launch_bandwidth_r <= i_cfg.laser_bandwidth;
        launch_enable_r <= i_cfg.laser_enable;
      end
      if (launch_r) begin
        launch_average_r <= shot_r.cfg.laser_average;
      end
    end
  end

  // an origin since the latest launch makes the next launch the first of its origin
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      origin_new_r <= 1'b0;
    end else if (origin) begin
      origin_new_r <= 1'b1;
    end else if (fire) begin
      origin_new_r <= 1'b0;
    end
  end

  // A B takes the loop values itself unless the launch before it was its own
  // A in the same origin. The record still holds that launch when the next
  // one fires, and the first launch after reset follows an origin, so the
  // record's value before it is never read.
  assign take_loops = !launch_index_r[0] || origin_new_r || shot_r.code_b
      || shot_r.pair != {1'b0, launch_index_r[SHOT_W-1:1]};

  always_ff @(posedge i_clk) begin
    if (fire) begin
      shot_r.first <= origin_new_r;
      shot_r.after_a <= !take_loops;
      shot_r.shot <= shot_count_r;
      shot_r.pair <= {1'b0, launch_index_r[SHOT_W-1:1]};
      shot_r.code_b <= launch_index_r[0];
      shot_r.launch_time.seconds <= seconds_nxt;
      shot_r.launch_time.ticks <= ticks_nxt;
      shot_r.cfg <= i_cfg;
      shot_r.pps_failed <= pps_failed_r || lock_fail;
      shot_r.ref_failed <= ref_failed_r || ref_fault_event;
      shot_r.period_index <= launch_period_index_r;
      shot_r.period_end <= launch_period_end_r;
      if (take_loops) begin
        shot_r.held_delay  <= i_track_delay;
        shot_r.held_freq   <= apply ? i_freq_average : i_track_freq;
        shot_r.unlocked    <= !i_timing_locked;
        shot_r.laser_apply <= apply;
      end
    end
  end

  assign o_shot = shot_r;
  assign o_laser_settled = average_settled;

  // code generator, one chip per 8 clocks from the launch clock
  logic                         code_on_r;
  logic                         code_b_r;
  logic [      CODE_LOG2_W-1:0] code_log2_r;
  logic [     CHIP_INDEX_W-1:0] chip_r;
  logic [CHIP_SAMPLES_LOG2-1:0] chip_clock_r;
  logic                         bit_r;
  logic                         next_bit_r;
  logic [     CHIP_INDEX_W-1:0] chip_last;
  logic                         chip_end;

  assign chip_last = CHIP_INDEX_W'((CODE_N_W'(1) << code_log2_r) - 1'b1);
  assign chip_end  = (chip_clock_r == '1);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      code_on_r <= 1'b0;
      bit_r <= 1'b0;
    end else if (fire) begin
      code_on_r <= 1'b1;
      bit_r <= 1'b0;
    end else if (code_on_r && chip_end) begin
      code_on_r <= (chip_r != chip_last);
      bit_r <= (chip_r != chip_last) && next_bit_r;
    end
  end

  always_ff @(posedge i_clk) begin
    if (fire) begin
      code_b_r <= launch_index_r[0];
      code_log2_r <= i_cfg.code_log2;
      chip_r <= '0;
      chip_clock_r <= '0;
    end else begin
      chip_clock_r <= chip_clock_r + 1'b1;
      if (chip_end) begin
        chip_r <= chip_r + 1'b1;
      end
    end
    next_bit_r <= golay_bit(code_b_r, code_log2_r, chip_r + 1'b1);
  end

  assign o_code_bit = bit_r && code_on_r && i_rst_n;
  assign o_ao_gate  = code_on_r && i_rst_n;

  always_comb begin
    o_events = '0;
    o_events[EV_REF_FAULT] = ref_event_r;
    o_events[EV_LOST_LOCK] = lock_event_r;
    o_events[EV_LAUNCH_SKIP] = skip_event_r;
  end

  assign o_lost_lock = lost_lock_r;
  assign o_ref_fault = ref_fault_r;

`ifndef SYNTHESIS
  initial begin
    assert (CLOCKS_PER_SECOND >= 4)
    else $error("mth_timebase: CLOCKS_PER_SECOND below 4");
  end

  assert property (@(posedge i_clk) disable iff (!i_rst_n) origin |-> i_grid.launch_delay >= 16'(LAUNCH_DELAY_MIN))
  else $error("mth_timebase: launch delay below the minimum at the origin");
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !(o_launch && origin))
  else $error("mth_timebase: launch in an origin clock");
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_launch |=> !o_launch)
  else $error("mth_timebase: launch longer than one clock");
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_pair_boundary |-> o_running)
  else $error("mth_timebase: pair boundary while not running");
  assert property (@(posedge i_clk) disable iff (!i_rst_n) launch_armed_r |-> launch_left_r != '0)
  else $error("mth_timebase: armed launch counter at zero");
  assert property (@(posedge i_clk) disable iff (!i_rst_n) ticks_r <= LAST_TICK)
  else $error("mth_timebase: tick count beyond the second");
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_launch |-> o_shot.shot == $past(
      shot_count_r
  ))
  else $error("mth_timebase: shot number out of order");

  // launch spacing, against the span of the launch's own decision and that of
  // the previous launch
  logic [SINCE_W-1:0] check_since_r;
  logic [ SPAN_W-1:0] check_span_r;
  logic [ SPAN_W-1:0] check_previous_span_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      check_since_r <= '1;
      check_previous_span_r <= '0;
    end else if (o_launch) begin
      check_since_r <= SINCE_W'(1);
      check_previous_span_r <= check_span_r;
    end else if (check_since_r != '1) begin
      check_since_r <= check_since_r + 1'b1;
    end
    if (go) begin
      check_span_r <= span_r;
    end
  end

  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    o_launch |-> check_since_r >= {check_span_r, CHIP_SAMPLES_LOG2'(0)})
  else $error("mth_timebase: launch closer than 8 * (ROUND_TRIP + N + GUARD) to the previous one");
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    o_launch |-> check_since_r >= {check_previous_span_r, CHIP_SAMPLES_LOG2'(0)})
  else $error("mth_timebase: launch within the span of the previous launch");
  assert property (@(posedge i_clk) disable iff (!i_rst_n) decide_valid_r[1] |-> !$past(origin))
  else $error("mth_timebase: launch decision in the clock after an origin");

  // the pairing of a B with its A, followed from the records alone
  localparam int HELD_W = 1 + FREQ_W + DELAY_W + 1;

  logic              check_previous_a_r;
  logic [SHOT_W-1:0] check_previous_pair_r;
  logic [HELD_W-1:0] check_previous_held_r;
  logic              check_origin_r;
  logic [HELD_W-1:0] check_held;
  logic              check_with_a;

  assign check_held = {o_shot.laser_apply, o_shot.held_freq, o_shot.held_delay, o_shot.unlocked};
  assign check_with_a = check_previous_a_r && !check_origin_r
      && check_previous_pair_r == o_shot.pair;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      check_previous_a_r <= 1'b0;
      check_origin_r <= 1'b0;
    end else begin
      if (o_launch) begin
        check_previous_a_r <= !o_shot.code_b;
      end
      if (origin) begin
        check_origin_r <= 1'b1;
      end else if (o_launch) begin
        check_origin_r <= 1'b0;
      end
    end
    if (o_launch) begin
      check_previous_pair_r <= o_shot.pair;
      check_previous_held_r <= check_held;
    end
  end

  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    o_launch |-> o_shot.first == check_origin_r)
  else $error("mth_timebase: first-launch bit differs from the origins seen");
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    o_launch && o_shot.after_a |-> o_shot.code_b)
  else $error("mth_timebase: B-with-its-A bit set for an A");
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    o_launch && o_shot.code_b |-> o_shot.after_a == check_with_a)
  else $error("mth_timebase: B-with-its-A bit differs from the previous record");

  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    o_launch && !o_shot.code_b |-> o_shot.laser_apply == $past(
      i_cfg.laser_enable && i_laser_locked && average_settled && !laser_change
  ))
  else $error("mth_timebase: APPLIED of an A not taken in the clock before its launch");

  // the laser fields of an applied A equal those of the launch before it
  logic                         check_launched_r;
  logic [LASER_BANDWIDTH_W-1:0] check_bandwidth_r;
  logic                         check_enable_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      check_launched_r <= 1'b0;
    end else if (o_launch) begin
      check_launched_r <= 1'b1;
    end
    if (o_launch) begin
      check_bandwidth_r <= o_shot.cfg.laser_bandwidth;
      check_enable_r <= o_shot.cfg.laser_enable;
    end
  end

  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    o_launch && !o_shot.code_b && o_shot.laser_apply |-> check_launched_r && check_enable_r
      && check_bandwidth_r == o_shot.cfg.laser_bandwidth)
  else $error("mth_timebase: APPLIED at an A that changes LASER");
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    o_launch && !o_shot.code_b && o_shot.laser_apply |-> $past(
      (i_average_count >> i_cfg.laser_average) != '0
  ))
  else $error("mth_timebase: APPLIED with fewer than 2^k updates of the average");
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    o_launch && !o_shot.code_b && o_shot.laser_apply |-> o_shot.held_freq == $past(
      i_freq_average
  ))
  else $error("mth_timebase: corrected A without the frequency average");
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    o_launch && !o_shot.laser_apply && !(o_shot.code_b && check_with_a) |-> o_shot.held_freq
      == $past(
      i_track_freq
  ))
  else $error("mth_timebase: uncorrected launch without the latest estimate");
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    o_launch && o_shot.code_b && check_with_a |-> check_held == check_previous_held_r)
  else $error("mth_timebase: B without the held values of its A");
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    o_launch && o_shot.code_b && !check_with_a |-> !o_shot.laser_apply)
  else $error("mth_timebase: APPLIED set for a B without its A");

  // period fields, against the divisor and readiness seen when the launch was decided
  logic                        check_period_ready_r;
  logic [DECIMATE_PAIRS_W-1:0] check_period_divisor_r;
  logic [          SHOT_W-1:0] check_period_index;

  always_ff @(posedge i_clk) begin
    if (go) begin
      check_period_ready_r   <= period_ready_r;
      check_period_divisor_r <= period_divisor_r;
    end
  end

  assign check_period_index = o_shot.pair % SHOT_W'(check_period_divisor_r);

  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    o_launch && !o_shot.code_b |-> o_shot.period_index == '0 && !o_shot.period_end)
  else $error("mth_timebase: period fields set in the record of an A");
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    o_launch && o_shot.code_b && check_with_a |-> check_period_ready_r)
  else $error("mth_timebase: period of the pair not ready at its B launch");
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    o_launch && o_shot.code_b && check_period_ready_r && check_period_divisor_r != '0
      && check_period_divisor_r <= DECIMATE_PAIRS_W'(DECIMATE_PAIRS_MAX)
      |-> SHOT_W'(o_shot.period_index) == check_period_index
      && o_shot.period_end == (check_period_index == SHOT_W'(check_period_divisor_r - 1'b1)))
  else $error("mth_timebase: period fields of a B differ from its pair number modulo M");

  // cover points, registered first since the simulator samples input terms late
  logic cover_pps_one_early_r;
  logic cover_pps_one_late_r;
  logic cover_pps_missing_r;
  logic cover_lock_regained_r;
  logic cover_ref_bad_spacing_r;
  logic cover_ref_missing_r;
  logic cover_launch_skipped_spacing_r;
  logic cover_launch_skipped_pending_r;
  logic cover_launch_cancelled_r;
  logic cover_seconds_set_at_wrap_r;
  logic cover_b_without_a_r;
  logic cover_first_point_skipped_r;
  logic cover_skipped_by_fired_span_r;
  logic cover_first_launch_b_r;
  logic cover_laser_applied_r;
  logic cover_laser_change_at_a_r;
  logic cover_period_end_decimated_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      cover_pps_one_early_r <= 1'b0;
      cover_pps_one_late_r <= 1'b0;
      cover_pps_missing_r <= 1'b0;
      cover_lock_regained_r <= 1'b0;
      cover_ref_bad_spacing_r <= 1'b0;
      cover_ref_missing_r <= 1'b0;
      cover_launch_skipped_spacing_r <= 1'b0;
      cover_launch_skipped_pending_r <= 1'b0;
      cover_launch_cancelled_r <= 1'b0;
      cover_seconds_set_at_wrap_r <= 1'b0;
      cover_b_without_a_r <= 1'b0;
      cover_first_point_skipped_r <= 1'b0;
      cover_skipped_by_fired_span_r <= 1'b0;
      cover_first_launch_b_r <= 1'b0;
      cover_laser_applied_r <= 1'b0;
      cover_laser_change_at_a_r <= 1'b0;
      cover_period_end_decimated_r <= 1'b0;
    end else begin
      cover_pps_one_early_r <= lock_fail && pps_edge && tick_last;
      cover_pps_one_late_r <= lock_fail && pps_edge && (ticks_r == TICKS_W'(1));
      cover_pps_missing_r <= lock_fail && !pps_edge;
      cover_lock_regained_r <= lock_pass && lost_lock_r;
      cover_ref_bad_spacing_r <= ref_bad_spacing;
      cover_ref_missing_r <= ref_missing;
      cover_launch_skipped_spacing_r <= skip && !cancel && !launch_armed_r;
      cover_launch_skipped_pending_r <= skip && !cancel && launch_armed_r;
      cover_launch_cancelled_r <= launch_armed_r && cancel;
      cover_seconds_set_at_wrap_r <= tick_last && seconds_load && !origin;
      cover_b_without_a_r <= fire && launch_index_r[0] && take_loops;
      cover_first_point_skipped_r <= skip && !cancel && !launch_armed_r && decide_index_r[1] == '0;
      cover_skipped_by_fired_span_r <= skip && !cancel && !launch_armed_r
          && (reach_r >= REACH_W'(span_limit));
      cover_first_launch_b_r <= fire && origin_new_r && launch_index_r[0];
      cover_laser_applied_r <= fire && apply;
      cover_laser_change_at_a_r <= fire && !launch_index_r[0] && i_cfg.laser_enable && i_laser_locked
          && average_settled && laser_change;
      cover_period_end_decimated_r <= fire && launch_period_end_r
          && (period_divisor_r > DECIMATE_PAIRS_W'(1));
    end
  end

  cover_pps_one_early :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) cover_pps_one_early_r);
  cover_pps_one_late :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) cover_pps_one_late_r);
  cover_pps_missing :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) cover_pps_missing_r);
  cover_lock_regained :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) cover_lock_regained_r);
  cover_ref_bad_spacing :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) cover_ref_bad_spacing_r);
  cover_ref_missing :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) cover_ref_missing_r);
  cover_launch_skipped_spacing :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) cover_launch_skipped_spacing_r);
  cover_launch_skipped_pending :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) cover_launch_skipped_pending_r);
  cover_launch_cancelled :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) cover_launch_cancelled_r);
  cover_seconds_set_at_wrap :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) cover_seconds_set_at_wrap_r);
  cover_b_without_a :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) cover_b_without_a_r);
  cover_skipped_by_fired_span :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) cover_skipped_by_fired_span_r);
  cover_first_point_skipped :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) cover_first_point_skipped_r);
  cover_first_launch_b :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) cover_first_launch_b_r);
  cover_laser_applied :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) cover_laser_applied_r);
  cover_laser_change_at_a :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) cover_laser_change_at_a_r);
  cover_period_end_decimated :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) cover_period_end_decimated_r);
`endif

endmodule
