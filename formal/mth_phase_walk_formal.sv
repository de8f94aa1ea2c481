module mth_phase_walk_formal
  import mth_pkg::*;
#(
    parameter int SENSOR_LIMIT = 2,
    parameter int FIBER_LIMIT  = 2
) (
    input logic                                             i_clk,
    input logic                                             i_rst_n,
    input logic                                             i_valid,
    input logic       [     LANE_W-1:0]                     i_lane,
    input logic       [      SUM_W-1:0]                     i_i,
    input logic       [      SUM_W-1:0]                     i_q,
    input frame_ctx_t                                       i_ctx,
    input logic                                             i_shot_end,
    input logic       [     SHOT_W-1:0]                     i_shot_end_num,
    input logic       [REFLECTOR_W-1:0]                     i_index,
    input logic                                             i_walk,
    input logic       [  FIBER_MAX-1:0][        MARK_W-1:0] i_marks,
    input logic       [  FIBER_MAX-1:0][SENSOR_COUNT_W-1:0] i_sensor_count,
    input sensor_t                                          i_sensor_data
);

  // phase, magnitude and context stay unread, so the datapath drops out of the proof
  logic                            o_sensor_read;
  logic       [ SENSOR_ADDR_W-1:0] o_sensor_addr;
  logic                            o_valid;
  logic                            o_first;
  logic                            o_last;
  logic       [       PHASE_W-1:0] o_phase;
  logic       [         MAG_W-1:0] o_mag;
  logic                            o_fade;
  frame_ctx_t                      o_ctx;
  logic       [SENSOR_INDEX_W-1:0] o_index;
  logic                            o_invalid;
  logic                            o_shot_done;
  logic       [        SHOT_W-1:0] o_shot_done_num;

  mth_formal_start u_start (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n)
  );

  // a few fibers' worth of sensors in a walk
  localparam int FIBER_COUNT_W = $clog2(FIBER_MAX + 1);

  logic [FIBER_COUNT_W-1:0] walked_fibers;

  always_comb begin
    walked_fibers = '0;
    for (int fiber = 0; fiber < FIBER_MAX; fiber++) begin
      walked_fibers = walked_fibers
                    + FIBER_COUNT_W'(i_ctx.fiber_enable[fiber] && (i_sensor_count[fiber] != '0));
    end
  end

  assume property (@(posedge i_clk) !i_walk || (walked_fibers <= FIBER_COUNT_W'(FIBER_LIMIT)));

  // unit invariants, proved with the walk properties to make them inductive
  localparam int LATENCY = 30;
  localparam int DONE_COUNT_START = 29;

  logic                      walked_r = 1'b0;
  logic                      oldest_valid;
  logic                      oldest_first;
  logic [SENSOR_INDEX_W-1:0] oldest_index;
  logic [SENSOR_INDEX_W-1:0] request_index;
  logic [SENSOR_INDEX_W-1:0] out_index;

  always_ff @(posedge i_clk) begin
    if (i_walk) begin
      walked_r <= 1'b1;
    end
  end

  always_comb begin
    oldest_valid = 1'b0;
    oldest_first = 1'b0;
    oldest_index = '0;
    for (int stage = 0; stage < LATENCY; stage++) begin
      if (u_props.sent_r[stage]) begin
        oldest_valid = 1'b1;
        oldest_first = u_props.sent_first_r[stage];
        oldest_index = u_props.sent_index_r[stage];
      end
    end
  end

  assign request_index = {u_props.request_fiber_r, u_props.request_sensor_r};
  assign out_index = {u_phase.g_s.u_phase_s.out_fiber_r, u_phase.g_s.u_phase_s.out_sensor_r};

  lemma_mask :
  assert property (@(posedge i_clk) !i_rst_n
                   || (u_phase.g_s.u_phase_s.fiber_mask_r == u_props.walk_mask_r));
  lemma_marks :
  assert property (@(posedge i_clk) !walked_r
                   || (u_phase.g_s.u_phase_s.marks_r == u_props.walk_marks_r));
  lemma_request :
  assert property (@(posedge i_clk) !i_rst_n || !u_props.request_active_r
                   || (u_phase.g_s.u_phase_s.walk_active_r
                       && !u_phase.g_s.u_phase_s.walk_closing_r
                       && (u_phase.g_s.u_phase_s.walk_second_r == u_props.request_gap_r)
                       && (u_phase.g_s.u_phase_s.walk_fiber_r == u_props.request_fiber_r)
                       && (u_phase.g_s.u_phase_s.walk_sensor_r == u_props.request_sensor_r)));
  lemma_closing :
  assert property (@(posedge i_clk) !i_rst_n || u_props.request_active_r
                   || ((u_phase.g_s.u_phase_s.walk_active_r == u_props.request_gap_r)
                       && (!u_phase.g_s.u_phase_s.walk_active_r
                           || (u_phase.g_s.u_phase_s.walk_closing_r
                               && u_phase.g_s.u_phase_s.walk_second_r))));
  lemma_busy :
  assert property (@(posedge i_clk) !i_rst_n || !u_phase.g_s.u_phase_s.walk_active_r
                   || u_props.pending_requests_r);
  lemma_done_pending :
  assert property (@(posedge i_clk) !i_rst_n
                   || (u_props.pending_r == (u_phase.done_pending_r || u_phase.done_r)));
  lemma_done_frozen :
  assert property (@(posedge i_clk) !i_rst_n || !u_phase.g_s.u_phase_s.walk_active_r
                   || !u_phase.done_pending_r || (u_phase.done_count_r == DONE_COUNT_START));
  lemma_out :
  assert property (@(posedge i_clk) !i_rst_n || (oldest_valid ? ((out_index == oldest_index)
                   && (u_phase.g_s.u_phase_s.out_first_r == oldest_first))
                   : (!u_props.request_active_r || ((out_index == request_index)
                   && (u_phase.g_s.u_phase_s.out_first_r == u_props.request_first_r)))));

  // the pipeline from request to output, stage j holding the request of j + 1 clocks ago
  localparam int TABLE_STAGES = TABLE_READ_LATENCY;
  localparam int SLOT_STAGES = 6;
  localparam int VECTOR_START = TABLE_STAGES + 1 + SLOT_STAGES;
  localparam int NORM_STAGES = 3;
  localparam int CORDIC_STAGES = 14;
  localparam int DONE_LAST = 30;

  logic [LATENCY-1:0]      stage_valid;
  logic [LATENCY-1:0]      stage_ok;
  logic [LATENCY-1:0]      stage_fiber_end;
  logic [LATENCY-1:0]      expect_fiber_end;
  logic [LATENCY-1:0][1:0] vector_flags;
  logic [LATENCY-1:0]      stage_right;

  assign vector_flags[VECTOR_START]   = u_phase.g_s.u_phase_s.u_vector.u_norm.tag_abs_r[1:0];
  assign vector_flags[VECTOR_START+1] = u_phase.g_s.u_phase_s.u_vector.u_norm.tag_shift_r[1:0];
  assign vector_flags[VECTOR_START+2] = u_phase.g_s.u_phase_s.u_vector.u_norm.tag_out_r[1:0];
  assign vector_flags[VECTOR_START+3] =
      u_phase.g_s.u_phase_s.u_vector.u_cordic.g_half_turn.tag_r[1:0];
  for (genvar stage = 0; stage < CORDIC_STAGES; stage++) begin : g_cordic
    assign stage_valid[VECTOR_START+NORM_STAGES+1+stage] =
        u_phase.g_s.u_phase_s.u_vector.u_cordic.g_stage[stage].u_stage.valid_r;
    assign vector_flags[VECTOR_START+NORM_STAGES+1+stage] =
        u_phase.g_s.u_phase_s.u_vector.u_cordic.g_stage[stage].u_stage.tag_r[1:0];
  end
  assign vector_flags[LATENCY-2] = u_phase.g_s.u_phase_s.u_vector.scale_flags_r;
  assign vector_flags[LATENCY-1] = u_phase.g_s.u_phase_s.u_vector.out_flags_r;

  assign stage_valid[TABLE_STAGES-1:0] = u_phase.g_s.u_phase_s.table_valid_r;
  assign stage_valid[TABLE_STAGES] = u_phase.g_s.u_phase_s.entry_valid_r;
  assign stage_valid[VECTOR_START-1:TABLE_STAGES+1] = u_phase.g_s.u_phase_s.slot_valid_r;
  assign stage_valid[VECTOR_START] = u_phase.g_s.u_phase_s.u_vector.u_norm.valid_abs_r;
  assign stage_valid[VECTOR_START+1] = u_phase.g_s.u_phase_s.u_vector.u_norm.valid_shift_r;
  assign stage_valid[VECTOR_START+2] = u_phase.g_s.u_phase_s.u_vector.u_norm.valid_out_r;
  assign stage_valid[VECTOR_START+3] =
      u_phase.g_s.u_phase_s.u_vector.u_cordic.g_half_turn.valid_r;
  assign stage_valid[LATENCY-2] = u_phase.g_s.u_phase_s.u_vector.scale_valid_r;
  assign stage_valid[LATENCY-1] = u_phase.g_s.u_phase_s.u_vector.out_valid_r;

  always_comb begin
    for (int stage = 0; stage < LATENCY; stage++) begin
      expect_fiber_end[stage] = (SENSOR_COUNT_W'(u_props.sent_index_r[stage][7:0]) + 1'b1)
          == u_props.walk_count_r[u_props.sent_index_r[stage][SENSOR_INDEX_W-1-:FIBER_W]];
      stage_ok[stage] = (stage < TABLE_STAGES) ? 1'b1
                      : (stage == TABLE_STAGES) ? u_props.entry_ok_r
                      : u_props.ok_r[stage-TABLE_STAGES-1];
      if (stage < TABLE_STAGES) begin
        stage_fiber_end[stage] = u_phase.g_s.u_phase_s.table_fiber_end_r[stage];
      end else if (stage == TABLE_STAGES) begin
        stage_fiber_end[stage] = u_phase.g_s.u_phase_s.entry_fiber_end_r;
      end else if (stage < VECTOR_START) begin
        stage_fiber_end[stage] = u_phase.g_s.u_phase_s.slot_fiber_end_r[stage-TABLE_STAGES];
      end else begin
        stage_fiber_end[stage] = vector_flags[stage][0];
      end
      stage_right[stage] = stage_fiber_end[stage] == expect_fiber_end[stage];
      if (stage > TABLE_STAGES && stage < VECTOR_START) begin
        stage_right[stage] = stage_right[stage]
                          && (u_phase.g_s.u_phase_s.slot_ok_r[stage-TABLE_STAGES] == stage_ok[stage]);
      end else if (stage >= VECTOR_START) begin
        stage_right[stage] = stage_right[stage] && (vector_flags[stage][1] == !stage_ok[stage]);
      end
      stage_right[stage] = stage_right[stage] || !stage_valid[stage];
    end
  end

  lemma_pipe_valid :
  assert property (@(posedge i_clk) !i_rst_n || (stage_valid == u_props.sent_r[LATENCY-1:0]));
  lemma_pipe_flags :
  assert property (@(posedge i_clk) !i_rst_n || (stage_right == '1));
  lemma_pipe_fiber :
  assert property (@(posedge i_clk) !i_rst_n
                   || (!u_props.sent_r[0] || (u_phase.g_s.u_phase_s.table_fiber_r[0]
                       == u_props.sent_index_r[0][SENSOR_INDEX_W-1-:FIBER_W]))
                   && (!u_props.sent_r[1] || (u_phase.g_s.u_phase_s.table_fiber_r[1]
                       == u_props.sent_index_r[1][SENSOR_INDEX_W-1-:FIBER_W]))
                   && (!u_props.sent_r[2] || (u_phase.g_s.u_phase_s.table_fiber_r[2]
                       == u_props.sent_index_r[2][SENSOR_INDEX_W-1-:FIBER_W])));
  lemma_pipe_entry :
  assert property (@(posedge i_clk) !i_rst_n || !(u_props.sent_r[3] || u_props.sent_r[4])
                   || ((u_phase.g_s.u_phase_s.entry_ok_r == u_props.entry_ok_r)
                       && (u_phase.g_s.u_phase_s.entry_fiber_r == u_props.entry_fiber_r)
                       && (u_phase.g_s.u_phase_s.entry_first_r == u_props.entry_first_r)
                       && (u_phase.g_s.u_phase_s.entry_second_r == u_props.entry_second_r)));

  // requests in flight follow each other in walk order, two clocks apart
  function automatic logic [SENSOR_INDEX_W-1:0] successor(logic [SENSOR_INDEX_W-1:0] index);
    logic [FIBER_W-1:0] fiber;
    logic [        7:0] sensor;
    fiber  = index[SENSOR_INDEX_W-1-:FIBER_W];
    sensor = index[7:0];
    if ((SENSOR_COUNT_W'(sensor) + 1'b1) != u_props.walk_count_r[fiber]) begin
      return {fiber, sensor + 1'b1};
    end
    for (int next = 0; next < FIBER_MAX; next++) begin
      if (u_props.walk_mask_r[next] && (FIBER_W'(next) > fiber)) begin
        return {FIBER_W'(next), 8'd0};
      end
    end
    return '0;
  endfunction

  logic [LATENCY-1:0] in_order;

  always_comb begin
    for (int stage = 0; stage < LATENCY; stage++) begin
      in_order[stage] = 1'b1;
      if (u_props.sent_r[stage]) begin
        if (stage + 1 < LATENCY) begin
          in_order[stage] = in_order[stage] && !u_props.sent_r[stage+1];
        end
        if (stage + 2 < LATENCY) begin
          if (u_props.sent_r[stage+2]) begin
            in_order[stage] = in_order[stage] && !u_props.sent_first_r[stage]
                           && (u_props.sent_index_r[stage]
                               == successor(u_props.sent_index_r[stage+2]));
          end
        end
        if (!u_props.sent_last_r[stage]) begin
          in_order[stage] = in_order[stage] && ((stage >= 2) ? u_props.sent_r[stage-2]
                                                              : u_props.request_active_r);
        end
      end
    end
  end

  function automatic logic in_walk(logic [SENSOR_INDEX_W-1:0] index);
    logic [FIBER_W-1:0] fiber;
    fiber = index[SENSOR_INDEX_W-1-:FIBER_W];
    return u_props.walk_mask_r[fiber]
        && (SENSOR_COUNT_W'(index[7:0]) < u_props.walk_count_r[fiber]);
  endfunction

  // a walked fiber above the given one, or below it
  function automatic logic walked_beyond(logic [FIBER_W-1:0] fiber, logic above);
    logic found;
    found = 1'b0;
    for (int next = 0; next < FIBER_MAX; next++) begin
      if (u_props.walk_mask_r[next] && (above ? (FIBER_W'(next) > fiber) : (FIBER_W'(next) < fiber))) begin
        found = 1'b1;
      end
    end
    return found;
  endfunction

  function automatic logic is_last(logic [SENSOR_INDEX_W-1:0] index);
    logic [FIBER_W-1:0] fiber;
    fiber = index[SENSOR_INDEX_W-1-:FIBER_W];
    return !walked_beyond(
        fiber, 1'b1
    ) && ((SENSOR_COUNT_W'(index[7:0]) + 1'b1) == u_props.walk_count_r[fiber]);
  endfunction

  function automatic logic is_first(logic [SENSOR_INDEX_W-1:0] index);
    logic [FIBER_W-1:0] fiber;
    fiber = index[SENSOR_INDEX_W-1-:FIBER_W];
    return !walked_beyond(fiber, 1'b0) && (index[7:0] == '0);
  endfunction

  logic [FIBER_MAX-1:0] counted;
  logic [  LATENCY-1:0] indexed;

  always_comb begin
    for (int fiber = 0; fiber < FIBER_MAX; fiber++) begin
      counted[fiber] = !u_props.walk_mask_r[fiber] || (u_props.walk_count_r[fiber] != '0);
    end
    for (int stage = 0; stage < LATENCY; stage++) begin
      indexed[stage] = !u_props.sent_r[stage] ||
          (in_walk(u_props.sent_index_r[stage]) &&
           (u_props.sent_last_r[stage] == is_last(u_props.sent_index_r[stage])) &&
           (u_props.sent_first_r[stage] == is_first(u_props.sent_index_r[stage])));
      if (u_props.sent_last_r[stage]) begin
        indexed[stage] = indexed[stage] && u_props.sent_r[stage] && !u_props.request_active_r
                      && ((u_props.sent_r & ((33'd1 << stage) - 1'b1)) == '0);
      end
    end
  end

  lemma_counted :
  assert property (@(posedge i_clk) !i_rst_n || ((counted == '1) && (indexed == '1)
                   && (!u_props.request_active_r || in_walk(
      request_index
  ))));
  lemma_in_order :
  assert property (@(posedge i_clk) !i_rst_n || (in_order == '1));
  lemma_next_request :
  assert property (@(posedge i_clk) !i_rst_n || !u_props.request_active_r
                   || (u_props.request_first_r ? (u_props.sent_r == '0)
                       : (u_props.request_gap_r ? (u_props.sent_r[0] && (request_index
                           == successor(
      u_props.sent_index_r[0]
  ))) : (u_props.sent_r[1] && (request_index == successor(
      u_props.sent_index_r[1]
  ))))));

  // no sum in the store's normalizer once a walk has started
  lemma_no_sums :
  assert property (@(posedge i_clk) !i_rst_n || !u_props.pending_walk_r
                   || ((!u_phase.g_s.u_phase_s.u_norm.valid_abs_r || (u_props.elapsed_r < 5'd1))
                       && (!u_phase.g_s.u_phase_s.u_norm.valid_shift_r || (u_props.elapsed_r < 5'd2))
                       && (!u_phase.g_s.u_phase_s.u_norm.valid_out_r || (u_props.elapsed_r < 5'd3))));

  // the done counter against the walk
  logic [DONE_LAST:1] count_matches;

  always_comb begin
    for (int stage = 1; stage <= DONE_LAST; stage++) begin
      count_matches[stage] = !u_props.sent_last_r[stage]
                          || (u_phase.done_count_r == 5'(DONE_LAST - stage));
    end
  end

  lemma_done_shot :
  assert property (@(posedge i_clk) !i_rst_n || !u_phase.done_pending_r
                   || u_props.pending_requests_r
                   || (u_phase.done_count_r == 5'(DONE_LAST) - 5'(u_props.elapsed_r)));
  lemma_done_walk :
  assert property (@(posedge i_clk) !i_rst_n || !u_phase.done_pending_r
                   || !u_props.pending_requests_r || (count_matches == '1));
  lemma_done_last :
  assert property (@(posedge i_clk) !i_rst_n || !u_props.pending_r
                   || !u_props.pending_requests_r || u_props.request_active_r
                   || (u_props.sent_last_r != '0));
  lemma_active :
  assert property (@(posedge i_clk) !i_rst_n
                   || !(u_props.request_active_r || (u_props.sent_r != '0)
                        || (u_props.sent_last_r != '0))
                   || (u_props.pending_requests_r && u_props.pending_r));
  lemma_pending :
  assert property (@(posedge i_clk) !i_rst_n || !u_props.pending_requests_r
                   || (u_props.pending_walk_r && u_props.pending_r && walked_r));

  mth_phase #(
      .VARIANT (VARIANT_S),
      .MAX_BINS(64)
  ) u_phase (
      .i_clk(i_clk),
      .i_rst_n(i_rst_n),
      .i_valid(i_valid),
      .i_first(1'b0),
      .i_last(1'b0),
      .i_lane(i_lane),
      .i_i(i_i),
      .i_q(i_q),
      .i_ctx(i_ctx),
      .i_shot_end(i_shot_end),
      .i_shot_end_num(i_shot_end_num),
      .i_index(i_index),
      .i_walk(i_walk),
      .i_marks(i_marks),
      .i_sensor_count(i_sensor_count),
      .o_sensor_read(o_sensor_read),
      .o_sensor_addr(o_sensor_addr),
      .i_sensor_data(i_sensor_data),
      .o_valid(o_valid),
      .o_first(o_first),
      .o_last(o_last),
      .o_phase(o_phase),
      .o_mag(o_mag),
      .o_fade(o_fade),
      .o_ctx(o_ctx),
      .o_index(o_index),
      .o_invalid(o_invalid),
      .o_shot_done(o_shot_done),
      .o_shot_done_num(o_shot_done_num)
  );

  mth_phase_walk_props #(
      .SENSOR_LIMIT(SENSOR_LIMIT)
  ) u_props (
      .*,
      .i_store_en  (u_phase.g_s.u_phase_s.u_store.i_en),
      .i_store_we  (u_phase.g_s.u_phase_s.u_store.i_we),
      .i_store_addr(u_phase.g_s.u_phase_s.u_store.i_addr)
  );

endmodule
