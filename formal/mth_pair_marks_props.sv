module mth_pair_marks_props
  import mth_pkg::*;
#(
    parameter int MAX_BINS = 4096
) (
    input logic                                     i_clk,
    input logic                                     i_rst_n,
    input logic                                     i_valid,
    input logic                                     i_first,
    input logic  [          LANE_W-1:0]             i_lane,
    input shot_t                                    i_ctx,
    input logic                                     i_burst_valid,
    input logic                                     o_bitmap_read,
    input logic  [   BITMAP_ADDR_W-1:0]             o_bitmap_addr,
    input logic  [BITMAP_WORD_BINS-1:0]             i_bitmap_data,
    input logic                                     o_valid,
    input logic  [          LANE_W-1:0]             o_lane,
    input logic  [     REFLECTOR_W-1:0]             o_index,
    input logic                                     o_walk,
    input logic  [       FIBER_MAX-1:0][MARK_W-1:0] o_marks,
    input logic                                     o_header_valid,
    input logic                                     i_keep,
    input logic                                     o_shot_end,
    input logic  [          SHOT_W-1:0]             o_shot_end_num
);

  localparam int LANES = sense_lanes(VARIANT_S);
  localparam int POS_W = clog2_min1(LANES);
  localparam int LAG_W = BIN_W + 1;
  localparam int WORD_BIT_W = $clog2(BITMAP_WORD_BINS);
  localparam int WORD_INDEX_W = BITMAP_ADDR_W - FIBER_W;
  localparam int END_DELAY = 14;
  localparam int CHUNK_BINS = 8;
  localparam int CHUNK_BIT_W = $clog2(CHUNK_BINS);
  localparam int CHUNK_W = WORD_BIT_W - CHUNK_BIT_W;
  localparam int CHUNKS_W = $clog2((MAX_BINS + CHUNK_BINS - 1) / CHUNK_BINS + 1);
  localparam int SEEN_W = $clog2(MAX_BINS + 1);

  // the correlator stream and the shot in progress
  logic              shot_start;
  logic              started_r;
  logic  [POS_W-1:0] lane_r;
  logic  [LAG_W-1:0] lag_r;
  logic  [LAG_W-1:0] lag_now;
  logic  [LAG_W-1:0] lag_last;
  shot_t             ctx_r;
  logic              busy_r;
  logic              shot_b_r;
  logic              env_lane;
  logic              env_spacing;
  logic              env_record;
  logic              env_burst;

  mth_pair_stream_props #(
      .VARIANT(VARIANT_S)
  ) u_stream (
      .i_clk(i_clk),
      .i_rst_n(i_rst_n),
      .i_valid(i_valid),
      .i_first(i_first),
      .i_lane(i_lane),
      .i_ctx(i_ctx),
      .i_burst_valid(i_burst_valid),
      .i_shot_end(o_shot_end),
      .o_shot_start(shot_start),
      .o_started(started_r),
      .o_lane(lane_r),
      .o_lag(lag_r),
      .o_lag_now(lag_now),
      .o_lag_last(lag_last),
      .o_ctx(ctx_r),
      .o_busy(busy_r),
      .o_shot_b(shot_b_r),
      .o_env_lane(env_lane),
      .o_env_first(),
      .o_env_gap(),
      .o_env_spacing(env_spacing),
      .o_env_record(env_record),
      .o_env_burst(env_burst)
  );

  logic window_last;

  assign window_last = i_valid && (started_r || shot_start) && (lane_r == POS_W'(LANES - 1))
                    && (lag_now == lag_last);

  // what the shot gave
  logic                             kept_r;
  logic                             walked_r;
  logic                             after_a_r;
  logic [FIBER_MAX-1:0][MARK_W-1:0] a_marks_r;
  logic [FIBER_MAX-1:0][MARK_W-1:0] sums_r;
  logic [END_DELAY-1:0]             end_due_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      kept_r <= 1'b0;
      walked_r <= 1'b0;
      after_a_r <= 1'b0;
      sums_r <= '0;
      end_due_r <= '0;
    end else begin
      end_due_r <= {end_due_r[END_DELAY-2:0], window_last};
      if (shot_start) begin
        kept_r <= 1'b0;
        walked_r <= 1'b0;
        after_a_r <= started_r && !shot_b_r;
        sums_r <= '0;
      end else begin
        if (i_keep) begin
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

  // the window's marks as the bitmap port gives them: the k-th word back for a
  // fiber in a shot holds its chunk k, the 8 window bins from bin 8k
  logic [TABLE_READ_LATENCY-1:0]                    asked_r;
  logic [TABLE_READ_LATENCY-1:0][BITMAP_ADDR_W-1:0] asked_addr_r;
  logic                                             answer;
  logic [           FIBER_W-1:0]                    answer_fiber;
  logic [      WORD_INDEX_W-1:0]                    answer_word;
  logic [          CHUNKS_W-1:0]                    answer_chunk;
  logic [        CHUNK_BINS-1:0]                    chunk_bits;
  logic [            SEEN_W-1:0]                    chunk_marks;
  logic [         FIBER_MAX-1:0][     CHUNKS_W-1:0] chunks_r;
  logic [         FIBER_MAX-1:0][       SEEN_W-1:0] seen_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      asked_r <= '0;
    end else begin
      asked_r <= {asked_r[TABLE_READ_LATENCY-2:0], o_bitmap_read};
    end
  end

  always_ff @(posedge i_clk) begin
    asked_addr_r <= {asked_addr_r[TABLE_READ_LATENCY-2:0], o_bitmap_addr};
  end

  assign answer = asked_r[TABLE_READ_LATENCY-1];
  assign answer_fiber = asked_addr_r[TABLE_READ_LATENCY-1][BITMAP_ADDR_W-1-:FIBER_W];
  assign answer_word = asked_addr_r[TABLE_READ_LATENCY-1][WORD_INDEX_W-1:0];
  assign answer_chunk = chunks_r[answer_fiber];
  assign chunk_bits = i_bitmap_data[CHUNK_W'(answer_chunk)*CHUNK_BINS+:CHUNK_BINS];

  always_comb begin
    chunk_marks = '0;
    for (int bin = 0; bin < CHUNK_BINS; bin++) begin
      if (chunk_bits[bin]
          && ((32'(answer_chunk) << CHUNK_BIT_W) + bin < 32'(ctx_r.cfg.bin_count))) begin
        chunk_marks = chunk_marks + 1'b1;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || shot_start) begin
      chunks_r <= '0;
      seen_r   <= '0;
    end else if (answer) begin
      chunks_r[answer_fiber] <= answer_chunk + 1'b1;
      seen_r[answer_fiber]   <= seen_r[answer_fiber] + chunk_marks;
    end
  end

  logic read_right;

  always_comb begin
    read_right = 1'b1;
    for (int fiber = 0; fiber < FIBER_MAX; fiber++) begin
      if (!ctx_r.cfg.fiber_enable[fiber]) begin
        if (o_marks[fiber] != '0) begin
          read_right = 1'b0;
        end
      end else if ((32'(chunks_r[fiber]) << CHUNK_BIT_W < 32'(ctx_r.cfg.bin_count))
                   || ((32'(seen_r[fiber]) > REFLECTOR_MAX) ? (o_marks[fiber] != MARK_W'(REFLECTOR_MAX))
                       : (32'(o_marks[fiber]) != 32'(seen_r[fiber])))) begin
        read_right = 1'b0;
      end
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
    MARKS_CHUNK,
    MARKS_READ,
    MARKS_END_SHOT,
    CHECK_COUNT
  } check_e;

  logic [  ENV_COUNT-1:0] env;
  logic [CHECK_COUNT-1:0] check;

  assign env[ENV_LANE] = env_lane;
  assign env[ENV_SPACING] = env_spacing;
  assign env[ENV_RECORD] = env_record;
  assign env[ENV_BURST] = env_burst;

  assign check[MARKS_LIMIT] = marks_limited;
  assign check[MARKS_BITMAP] = !o_bitmap_read || bitmap_expected;
  assign check[MARKS_SUM] = (!o_valid || sum_expected) && (!o_header_valid || i_keep);
  assign check[MARKS_SHOT_END] = o_shot_end == end_due_r[END_DELAY-1];
  assign check[MARKS_WALK] = o_walk == (o_shot_end && busy_r && shot_b_r && kept_r);
  assign check[MARKS_END_SHOT] = !o_shot_end || (o_shot_end_num == ctx_r.shot);
  assign check[MARKS_WALK_COUNTS] = !o_walk
                                 || (!o_valid && (sums_r == a_marks_r) && (o_marks == a_marks_r));

  // every window chunk read once and in order, and the walk's counts are its marks
  assign check[MARKS_CHUNK] = !answer || (answer_word == WORD_INDEX_W'(answer_chunk >> CHUNK_W));
  assign check[MARKS_READ] = !o_walk || read_right;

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
  marks_chunk :
  assert property (@(posedge i_clk) !i_rst_n || check[MARKS_CHUNK]);
  marks_read :
  assert property (@(posedge i_clk) !i_rst_n || check[MARKS_READ]);
  marks_end_shot :
  assert property (@(posedge i_clk) !i_rst_n || check[MARKS_END_SHOT]);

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
  marks_chunk :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) check_r[MARKS_CHUNK])
  else $error("mth_pair_marks_props: bitmap word out of window order");
  marks_read :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) check_r[MARKS_READ])
  else $error("mth_pair_marks_props: walk's mark counts differ from the bitmap words read");
  marks_end_shot :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) check_r[MARKS_END_SHOT])
  else $error("mth_pair_marks_props: shot end with another shot number");
`endif

endmodule
