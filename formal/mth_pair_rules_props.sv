module mth_pair_rules_props
  import mth_pkg::*;
#(
    parameter variant_e VARIANT = VARIANT_D,
    parameter int SHOT_GAP_MIN = 3
) (
    input logic                                        i_clk,
    input logic                                        i_rst_n,
    input logic                                        i_shot_start,
    input shot_t                                       i_ctx,
    input logic                                        i_burst_seen,
    input burst_t                                      i_burst,
    input logic    [FIBER_MAX-1:0][SENSOR_COUNT_W-1:0] i_sensor_count,
    input logic                                        i_overflow,
    input logic                                        o_keep,
    input logic                                        o_header_valid,
    input header_t                                     o_header,
    input logic    [ EV_COUNT-1:0]                     o_events
);

  localparam int GAP_W = $clog2(SHOT_GAP_MIN + 1);
  localparam logic [EV_COUNT-1:0] PAIR_EVENTS = EV_COUNT'(10'b11_1111_0000);

  typedef struct packed {
    logic missing;
    logic clipped;
    logic jump;
  } checks_t;

  // lowest event among 4 to 7, else the given one, else none
  function automatic logic [EV_COUNT-1:0] lowest_cause(checks_t checks, logic unlocked,
                                                       logic fallback, int fallback_event);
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
    end else if (fallback) begin
      cause[fallback_event] = 1'b1;
    end
    return cause;
  endfunction

  // the burst result looked up at this shot start
  logic    burst_own;
  checks_t own;

  assign burst_own = i_burst_seen && (i_burst.shot == i_ctx.shot);
  assign own.missing = !burst_own || i_burst.missing;
  assign own.clipped = burst_own && i_burst.clipped;
  assign own.jump = burst_own && i_burst.jump;

  // the previous launch, and whether it is an A still held
  logic                   held_r;
  logic    [  SHOT_W-1:0] held_shot_r;
  logic    [  SHOT_W-1:0] held_pair_r;
  logic    [ EPOCH_W-1:0] held_epoch_r;
  logic                   held_unlocked_r;
  checks_t                held_checks_r;
  time_t                  held_time_r;

  logic                   prev_seen_r;
  logic                   start_a;
  logic                   start_b;
  logic                   held_same_pair;
  logic                   with_a;
  logic                   matching;
  logic                   good_pair;
  logic    [EV_COUNT-1:0] expect_now;
  logic    [EV_COUNT-1:0] expect_later;

  assign start_a = i_shot_start && !i_ctx.code_b;
  assign start_b = i_shot_start && i_ctx.code_b;
  assign held_same_pair = held_r && (held_pair_r == i_ctx.pair);
  // a B right after the A of its pair, in the same origin
  assign with_a = held_same_pair && (held_shot_r + 1'b1 == i_ctx.shot) && !i_ctx.first;
  assign matching = with_a && (held_epoch_r == i_ctx.cfg.epoch);
  assign good_pair = start_b && matching && !held_unlocked_r && (held_checks_r == '0)
                   && (own == '0);

  // counts of the shot start table
  always_comb begin
    expect_now   = '0;
    expect_later = '0;
    if (start_a && held_r) begin
      expect_now = lowest_cause(held_checks_r, held_unlocked_r, 1'b1, EV_A_WITHOUT_B);
    end
    if (start_b) begin
      if (with_a) begin
        expect_later =
            lowest_cause(held_checks_r | own, held_unlocked_r, !matching, EV_B_WITHOUT_A);
      end else begin
        if (held_r) begin
          expect_now = lowest_cause(held_checks_r, held_unlocked_r, 1'b1, EV_A_WITHOUT_B);
        end
        expect_later = lowest_cause(own, 1'b0, 1'b1, EV_B_WITHOUT_A);
      end
    end
  end

  logic                 valid_r;
  logic  [EV_COUNT-1:0] expect_now_r;
  logic  [EV_COUNT-1:0] expect_later_r;
  logic  [EV_COUNT-1:0] expect_later_2_r;
  logic                 expect_header_r;
  logic                 complete_r;
  logic                 complete_2_r;
  logic                 header_prev_r;
  logic                 keep_prev_r;
  logic                 kept_prev_r;
  logic  [  SHOT_W-1:0] pair_r;
  time_t                a_time_r;
  logic  [ EPOCH_W-1:0] epoch_r;
  logic  [   GAP_W-1:0] gap_r;

  always_ff @(posedge i_clk) begin
    valid_r <= i_rst_n;
    if (!i_rst_n) begin
      held_r <= 1'b0;
      prev_seen_r <= 1'b0;
      expect_now_r <= '0;
      expect_later_r <= '0;
      expect_later_2_r <= '0;
      expect_header_r <= 1'b0;
      complete_r <= 1'b0;
      complete_2_r <= 1'b0;
      header_prev_r <= 1'b0;
      keep_prev_r <= 1'b0;
      kept_prev_r <= 1'b0;
      gap_r <= GAP_W'(SHOT_GAP_MIN);
    end else begin
      if (i_shot_start) begin
        held_r <= start_a;
        prev_seen_r <= 1'b1;
      end
      expect_now_r <= expect_now;
      expect_later_r <= expect_later;
      expect_later_2_r <= expect_later_r;
      expect_header_r <= good_pair && i_ctx.period_end;
      complete_r <= start_b && matching;
      complete_2_r <= complete_r;
      header_prev_r <= o_header_valid;
      keep_prev_r <= o_keep;
      kept_prev_r <= o_keep && !keep_prev_r;
      if (i_shot_start) begin
        gap_r <= GAP_W'(1);
      end else if (gap_r != GAP_W'(SHOT_GAP_MIN)) begin
        gap_r <= gap_r + 1'b1;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (start_a) begin
      held_shot_r <= i_ctx.shot;
      held_pair_r <= i_ctx.pair;
      held_epoch_r <= i_ctx.cfg.epoch;
      held_unlocked_r <= i_ctx.unlocked;
      held_checks_r <= own;
      held_time_r <= i_ctx.launch_time;
    end
    if (i_shot_start) begin
      pair_r   <= i_ctx.pair;
      epoch_r  <= i_ctx.cfg.epoch;
      a_time_r <= held_time_r;
    end
  end

  // span of a closing pair: 0 after reset and at the first launch of an
  // origin, else the pair after the previous closing pair
  localparam logic [SPAN_PAIRS_W-1:0] SPAN_PAIRS_LAST = '1;

  logic                    late_origin_r;
  logic [      SHOT_W-1:0] span_first_r;
  logic [      SHOT_W-1:0] span_first;
  logic [      SHOT_W-1:0] span_length;
  logic [SPAN_PAIRS_W-1:0] span_pairs_r;

  assign span_first  = i_ctx.first ? '0 : span_first_r;
  assign span_length = i_ctx.pair + 1'b1 - span_first;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      span_first_r  <= '0;
      late_origin_r <= 1'b0;
    end else if (i_shot_start) begin
      span_first_r <= (good_pair && i_ctx.period_end) ? i_ctx.pair + 1'b1 : span_first;
      if (i_ctx.first) begin
        late_origin_r <= (i_ctx.pair != '0) || i_ctx.code_b;
      end else if (good_pair && i_ctx.period_end) begin
        late_origin_r <= 1'b0;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (start_b) begin
      span_pairs_r <= (span_length > SHOT_W'(SPAN_PAIRS_LAST)) ? SPAN_PAIRS_LAST
          : span_length[SPAN_PAIRS_W-1:0];
    end
  end

  // record and burst result as mth_pair_d keeps them
  shot_t  ctx_prev_r;
  burst_t burst_prev_r;
  logic   burst_seen_prev_r;
  logic   start_prev_r;

  always_ff @(posedge i_clk) begin
    ctx_prev_r <= i_ctx;
    burst_prev_r <= i_burst;
    burst_seen_prev_r <= i_burst_seen;
    start_prev_r <= i_shot_start;
  end

  // S output count: SENSORS[f] summed over the fibers of the B record, at its start
  localparam int SENSOR_SUM_W = SENSOR_COUNT_W + FIBER_W;

  logic [SENSOR_SUM_W-1:0] sensor_sum;
  logic [            15:0] outputs_r;
  logic                    header_variant;

  always_comb begin
    sensor_sum = '0;
    for (int fiber = 0; fiber < FIBER_MAX; fiber++) begin
      if (i_ctx.cfg.fiber_enable[fiber]) begin
        sensor_sum = sensor_sum + SENSOR_SUM_W'(i_sensor_count[fiber]);
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (start_b) begin
      outputs_r <= 16'(sensor_sum);
    end
  end

  // with two trailer words the flag is ORed over the span, so it must at least
  // hold for the frame's own pair
  assign header_variant = ((o_header.flags[5] == ((VARIANT == VARIANT_S) && i_overflow))
                           || (o_header.flags[FLAG_TWO_TRAILERS] && (VARIANT == VARIANT_S)
                               && o_header.flags[5]))
                       && ((VARIANT != VARIANT_S) || (o_header.outputs == outputs_r));

  logic [EV_COUNT-1:0] pair_events;
  logic                one_event;

  assign pair_events = o_events & PAIR_EVENTS;
  assign one_event   = (pair_events != '0) && ((pair_events & (pair_events - 1'b1)) == '0);

  // environment and properties, one term each
  typedef enum int {
    ENV_GAP,
    ENV_RECORD,
    ENV_BURST,
    ENV_WITH_A,
    ENV_COUNT
  } env_e;

  typedef enum int {
    HEADER_PAIR,
    HEADER_FIELDS,
    HEADER_ONE_CLOCK,
    HEADER_OUTPUTS,
    HEADER_SPAN,
    PAIR_ONCE,
    PAIR_COUNTS,
    PAIR_HEADER,
    PAIR_ONE_COUNT,
    CHECK_COUNT
  } check_e;

  logic [  ENV_COUNT-1:0] env;
  logic [CHECK_COUNT-1:0] check;

  assign env[ENV_GAP] = !i_shot_start || (gap_r == GAP_W'(SHOT_GAP_MIN));
  assign env[ENV_RECORD] = !valid_r || i_shot_start || (i_ctx == ctx_prev_r);
  assign env[ENV_BURST] = !valid_r || !start_prev_r
                       || ((i_burst == burst_prev_r) && (i_burst_seen == burst_seen_prev_r));
  // the timebase marks exactly the B launched right after the A of its pair
  // in the same origin, and the first B after reset is free
  assign env[ENV_WITH_A] = !i_shot_start || (start_a && !i_ctx.after_a)
                        || (start_b && (!prev_seen_r || (i_ctx.after_a == with_a)));

  // a header only for a B whose A is the launch just before it
  assign check[HEADER_PAIR] = !o_header_valid || expect_header_r;
  assign check[HEADER_FIELDS] = !o_header_valid || ((o_header.pair == pair_r)
                             && (o_header.epoch == epoch_r) && (o_header.launch_time == a_time_r));
  assign check[HEADER_ONE_CLOCK] = !o_header_valid || !header_prev_r;
  assign check[HEADER_OUTPUTS] = !o_header_valid || header_variant;
  assign check[HEADER_SPAN] = !o_header_valid || (o_header.span_pairs == span_pairs_r);

  // every complete pair is kept or counted once. Only a kept pair that ends
  // its output period gets a header.
  assign check[PAIR_ONCE] = !complete_2_r || (kept_prev_r != one_event);

  // every count as the shot start table gives it
  assign check[PAIR_COUNTS] = !valid_r || (o_events == (expect_now_r | expect_later_2_r));
  assign check[PAIR_HEADER] = !valid_r || (o_header_valid == expect_header_r);
  assign check[PAIR_ONE_COUNT] = (pair_events == '0) || one_event;

`ifdef FORMAL
  assume property (@(posedge i_clk) !i_rst_n || (env == '1));

  header_pair :
  assert property (@(posedge i_clk) !i_rst_n || check[HEADER_PAIR]);
  header_fields :
  assert property (@(posedge i_clk) !i_rst_n || check[HEADER_FIELDS]);
  header_one_clock :
  assert property (@(posedge i_clk) !i_rst_n || check[HEADER_ONE_CLOCK]);
  header_outputs :
  assert property (@(posedge i_clk) !i_rst_n || check[HEADER_OUTPUTS]);
  header_span :
  assert property (@(posedge i_clk) !i_rst_n || check[HEADER_SPAN]);
  pair_once :
  assert property (@(posedge i_clk) !i_rst_n || check[PAIR_ONCE]);
  pair_counts :
  assert property (@(posedge i_clk) !i_rst_n || check[PAIR_COUNTS]);
  pair_header :
  assert property (@(posedge i_clk) !i_rst_n || check[PAIR_HEADER]);
  pair_one_count :
  assert property (@(posedge i_clk) !i_rst_n || check[PAIR_ONE_COUNT]);

  // reachability
  cover_kept :
  cover property (@(posedge i_clk) i_rst_n && o_header_valid);
  cover_missing :
  cover property (@(posedge i_clk) i_rst_n && o_events[EV_MISSING]);
  cover_clipped :
  cover property (@(posedge i_clk) i_rst_n && o_events[EV_CLIPPED]);
  cover_jump :
  cover property (@(posedge i_clk) i_rst_n && o_events[EV_JUMP]);
  cover_unlocked :
  cover property (@(posedge i_clk) i_rst_n && o_events[EV_UNLOCKED]);
  cover_b_without_a :
  cover property (@(posedge i_clk) i_rst_n && o_events[EV_B_WITHOUT_A]);
  cover_a_without_b :
  cover property (@(posedge i_clk) i_rst_n && o_events[EV_A_WITHOUT_B]);
  cover_b_of_new_origin :
  cover property (@(posedge i_clk) i_rst_n && start_b && held_same_pair && i_ctx.first);
  // a span of an origin whose first launch is not the A of pair 0
  cover_span_of_late_origin :
  cover property (@(posedge i_clk) i_rst_n && good_pair && i_ctx.period_end && late_origin_r);
  cover_outputs :
  cover property (@(posedge i_clk) i_rst_n && o_header_valid && ((VARIANT == VARIANT_D)
                  || ((o_header.outputs > 16'd256) && o_header.flags[5])));
`else
  logic [CHECK_COUNT-1:0] check_r;

  mth_props_terms #(
      .NAME("mth_pair_rules_props"),
      .ENV_COUNT(ENV_COUNT),
      .CHECK_COUNT(CHECK_COUNT)
  ) u_terms (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_env  (env),
      .i_check(check),
      .o_check(check_r)
  );

  header_pair :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) check_r[HEADER_PAIR])
  else $error("mth_pair_rules_props: header for a pair that is not kept");
  header_fields :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) check_r[HEADER_FIELDS])
  else $error("mth_pair_rules_props: header fields not those of the pair");
  header_one_clock :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) check_r[HEADER_ONE_CLOCK])
  else $error("mth_pair_rules_props: header longer than one clock");
  header_outputs :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) check_r[HEADER_OUTPUTS])
  else $error("mth_pair_rules_props: header output count or overflow flag wrong");
  header_span :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) check_r[HEADER_SPAN])
  else $error("mth_pair_rules_props: header span differs from the pairs since the span start");
  pair_once :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) check_r[PAIR_ONCE])
  else $error("mth_pair_rules_props: complete pair without exactly one frame or count");
  pair_counts :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) check_r[PAIR_COUNTS])
  else $error("mth_pair_rules_props: count differs from the shot start table");
  pair_header :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) check_r[PAIR_HEADER])
  else $error("mth_pair_rules_props: kept pair without a header");
  pair_one_count :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) check_r[PAIR_ONE_COUNT])
  else $error("mth_pair_rules_props: two counts in one clock");
`endif

endmodule
