module mth_pair_marks_props
  import mth_pkg::*;
(
    input logic                                  i_clk,
    input logic                                  i_rst_n,
    input logic                                  i_valid,
    input logic                                  i_first,
    input logic  [       LANE_W-1:0]             i_lane,
    input shot_t                                 i_ctx,
    input logic                                  i_burst_valid,
    input logic                                  o_bitmap_read,
    input logic  [BITMAP_ADDR_W-1:0]             o_bitmap_addr,
    input logic                                  o_valid,
    input logic  [       LANE_W-1:0]             o_lane,
    input logic  [  REFLECTOR_W-1:0]             o_index,
    input logic                                  o_walk,
    input logic  [    FIBER_MAX-1:0][MARK_W-1:0] o_marks,
    input logic                                  o_header_valid,
    input logic                                  o_shot_end
);

  localparam int LANES = sense_lanes(VARIANT_S);
  localparam int POS_W = clog2_min1(LANES);
  localparam int LAG_W = BIN_W + 1;
  localparam int WORD_BIT_W = $clog2(BITMAP_WORD_BINS);
  localparam int WORD_INDEX_W = BITMAP_ADDR_W - FIBER_W;
  localparam int END_DELAY = 14;

  logic shot_start;

  assign shot_start = i_valid && i_first && (i_lane == '0);

  // stream position: lanes ascending within a chip, lag counted from the shot start
  logic              started_r;
  logic  [POS_W-1:0] lane_r;
  logic  [LAG_W-1:0] lag_r;
  logic  [LAG_W-1:0] lag_now;
  logic  [LAG_W-1:0] lag_last;
  logic              window_last;
  shot_t             ctx_r;

  assign lag_now = shot_start ? '0 : lag_r;
  assign lag_last = LAG_W'(i_ctx.cfg.bin_offset) + LAG_W'(i_ctx.cfg.bin_count) - 1'b1;
  assign window_last = i_valid && (started_r || shot_start) && (lane_r == POS_W'(LANES - 1))
                    && (lag_now == lag_last);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      started_r <= 1'b0;
      lane_r <= '0;
      lag_r <= '0;
    end else if (i_valid) begin
      started_r <= started_r || shot_start;
      lane_r <= lane_r + 1'b1;
      if (lane_r == POS_W'(LANES - 1)) begin
        lag_r <= (lag_now == '1) ? lag_now : lag_now + 1'b1;
      end else begin
        lag_r <= lag_now;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (shot_start) begin
      ctx_r <= i_ctx;
    end
  end

  // the shot from its start to its end, and what it gave
  logic                             busy_r;
  logic                             shot_b_r;
  logic                             kept_r;
  logic                             walked_r;
  logic                             after_a_r;
  logic [FIBER_MAX-1:0][MARK_W-1:0] a_marks_r;
  logic [FIBER_MAX-1:0][MARK_W-1:0] sums_r;
  logic [END_DELAY-1:0]             end_due_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      busy_r <= 1'b0;
      shot_b_r <= 1'b0;
      kept_r <= 1'b0;
      walked_r <= 1'b0;
      after_a_r <= 1'b0;
      sums_r <= '0;
      end_due_r <= '0;
    end else begin
      end_due_r <= {end_due_r[END_DELAY-2:0], window_last};
      if (shot_start) begin
        busy_r <= 1'b1;
        shot_b_r <= i_ctx.code_b;
        kept_r <= 1'b0;
        walked_r <= 1'b0;
        after_a_r <= started_r && !shot_b_r;
        sums_r <= '0;
      end else begin
        if (o_shot_end) begin
          busy_r <= 1'b0;
        end
        if (o_header_valid) begin
          kept_r <= 1'b1;
        end
        if (o_walk) begin
          walked_r <= 1'b1;
        end
        if (o_valid) begin
          sums_r[o_lane[FIBER_W-1:0]] <= sums_r[o_lane[FIBER_W-1:0]] + 1'b1;
        end
      end
    end
  end

  // an A's counts hold until the next shot starts
  always_ff @(posedge i_clk) begin
    if (shot_start) begin
      a_marks_r <= o_marks;
    end
  end

  logic marks_limited;
  logic sum_expected;
  logic bitmap_expected;

  always_comb begin
    marks_limited = 1'b1;
    for (int fiber = 0; fiber < FIBER_MAX; fiber++) begin
      if (o_marks[fiber] > MARK_W'(REFLECTOR_MAX)) begin
        marks_limited = 1'b0;
      end
    end
  end

  assign sum_expected = busy_r && shot_b_r && kept_r && after_a_r && !walked_r
                     && (o_lane < LANE_W'(FIBER_MAX))
                     && (MARK_W'(o_index) == sums_r[o_lane[FIBER_W-1:0]])
                     && (sums_r[o_lane[FIBER_W-1:0]] < a_marks_r[o_lane[FIBER_W-1:0]]);

  assign bitmap_expected = busy_r && ctx_r.cfg.fiber_enable[o_bitmap_addr[BITMAP_ADDR_W-1-:FIBER_W]]
                        && (o_bitmap_addr[WORD_INDEX_W-1:0]
                            <= WORD_INDEX_W'((ctx_r.cfg.bin_count - 1'b1) >> WORD_BIT_W));

  // environment and properties, one term each
  typedef enum int {
    ENV_LANE,
    ENV_SPACING,
    ENV_RECORD,
    ENV_BURST,
    ENV_COUNT
  } env_e;

  typedef enum int {
    MARKS_LIMIT,
    MARKS_BITMAP,
    MARKS_SUM,
    MARKS_SHOT_END,
    MARKS_WALK,
    MARKS_WALK_COUNTS,
    CHECK_COUNT
  } check_e;

  logic [  ENV_COUNT-1:0] env;
  logic [CHECK_COUNT-1:0] check;

  assign env[ENV_LANE] = !i_valid || (i_lane == LANE_W'(lane_r));
  assign env[ENV_SPACING] = !shot_start || !busy_r;
  assign env[ENV_RECORD] = !started_r || shot_start || (i_ctx == ctx_r);
  assign env[ENV_BURST] = !i_burst_valid || !(busy_r && shot_b_r);

  assign check[MARKS_LIMIT] = marks_limited;
  assign check[MARKS_BITMAP] = !o_bitmap_read || bitmap_expected;
  assign check[MARKS_SUM] = !o_valid || sum_expected;
  assign check[MARKS_SHOT_END] = o_shot_end == end_due_r[END_DELAY-1];
  assign check[MARKS_WALK] = o_walk == (o_shot_end && busy_r && shot_b_r && kept_r);
  assign check[MARKS_WALK_COUNTS] = !o_walk
                                 || (!o_valid && (sums_r == a_marks_r) && (o_marks == a_marks_r));

`ifdef FORMAL
  assume property (@(posedge i_clk) !i_rst_n || (env == '1));

  // marks, sums and the walk of a kept B
  marks_limit :
  assert property (@(posedge i_clk) !i_rst_n || check[MARKS_LIMIT]);
  marks_bitmap :
  assert property (@(posedge i_clk) !i_rst_n || check[MARKS_BITMAP]);
  marks_sum :
  assert property (@(posedge i_clk) !i_rst_n || check[MARKS_SUM]);
  marks_shot_end :
  assert property (@(posedge i_clk) !i_rst_n || check[MARKS_SHOT_END]);
  marks_walk :
  assert property (@(posedge i_clk) !i_rst_n || check[MARKS_WALK]);
  marks_walk_counts :
  assert property (@(posedge i_clk) !i_rst_n || check[MARKS_WALK_COUNTS]);

  // reachability
  logic [FIBER_MAX-1:0] marked_fibers;

  always_comb begin
    for (int fiber = 0; fiber < FIBER_MAX; fiber++) begin
      marked_fibers[fiber] = a_marks_r[fiber] != '0;
    end
  end

  cover_walk :
  cover property (@(posedge i_clk) i_rst_n && o_walk
                  && ((marked_fibers & (marked_fibers - 1'b1)) != '0));
  cover_empty_walk :
  cover property (@(posedge i_clk) i_rst_n && o_walk && (a_marks_r == '0));
  cover_dropped_b :
  cover property (@(posedge i_clk) i_rst_n && o_shot_end && shot_b_r && !kept_r && (o_marks != '0));
`else
  logic [CHECK_COUNT-1:0] check_r;

  mth_props_terms #(
      .NAME("mth_pair_marks_props"),
      .ENV_COUNT(ENV_COUNT),
      .CHECK_COUNT(CHECK_COUNT)
  ) u_terms (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_env  (env),
      .i_check(check),
      .o_check(check_r)
  );

  marks_limit :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) check_r[MARKS_LIMIT])
  else $error("mth_pair_marks_props: mark count above %0d", REFLECTOR_MAX);
  marks_bitmap :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) check_r[MARKS_BITMAP])
  else $error("mth_pair_marks_props: bitmap read of a disabled fiber or beyond the window");
  marks_sum :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) check_r[MARKS_SUM])
  else $error("mth_pair_marks_props: sum out of reflector order or outside a kept B");
  marks_shot_end :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) check_r[MARKS_SHOT_END])
  else $error("mth_pair_marks_props: shot end not %0d clocks after the window", END_DELAY);
  marks_walk :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) check_r[MARKS_WALK])
  else $error("mth_pair_marks_props: walk not exactly at the end of a kept B");
  marks_walk_counts :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) check_r[MARKS_WALK_COUNTS])
  else $error("mth_pair_marks_props: sums or marks of the B differ from the marks of its A");
`endif

endmodule
