module mth_phase_walk_props
  import mth_pkg::*;
#(
    parameter int SENSOR_LIMIT = SENSOR_MAX
) (
    input logic                                                     i_clk,
    input logic                                                     i_rst_n,
    input logic                                                     i_valid,
    input logic       [             LANE_W-1:0]                     i_lane,
    input frame_ctx_t                                               i_ctx,
    input logic                                                     i_shot_end,
    input logic                                                     i_walk,
    input logic       [          FIBER_MAX-1:0][        MARK_W-1:0] i_marks,
    input logic       [          FIBER_MAX-1:0][SENSOR_COUNT_W-1:0] i_sensor_count,
    input logic                                                     o_sensor_read,
    input logic       [      SENSOR_ADDR_W-1:0]                     o_sensor_addr,
    input sensor_t                                                  i_sensor_data,
    input logic                                                     o_valid,
    input logic                                                     o_first,
    input logic                                                     o_last,
    input logic       [     SENSOR_INDEX_W-1:0]                     o_index,
    input logic                                                     o_invalid,
    input logic                                                     o_shot_done,
    input logic                                                     i_store_en,
    input logic                                                     i_store_we,
    input logic       [FIBER_W+REFLECTOR_W-1:0]                     i_store_addr
);

  localparam int SENSOR_W = SENSOR_INDEX_W - FIBER_W;
  localparam int LATENCY = 30;
  localparam int DONE_DELAY = 31;
  localparam int TABLE_STAGE = TABLE_READ_LATENCY - 1;
  localparam int OK_STAGES = LATENCY - TABLE_READ_LATENCY - 1;
  localparam int WRITE_CLOCKS = 3;

  function automatic logic [FIBER_W-1:0] lowest_fiber(logic [FIBER_MAX-1:0] mask);
    logic [FIBER_W-1:0] fiber;
    fiber = '0;
    for (int index = FIBER_MAX - 1; index >= 0; index--) begin
      if (mask[index]) begin
        fiber = FIBER_W'(index);
      end
    end
    return fiber;
  endfunction

  function automatic logic [FIBER_MAX-1:0] fibers_above(logic [FIBER_MAX-1:0] mask,
                                                        logic [FIBER_W-1:0] fiber);
    logic [FIBER_MAX-1:0] above;
    for (int index = 0; index < FIBER_MAX; index++) begin
      above[index] = mask[index] && (FIBER_W'(index) > fiber);
    end
    return above;
  endfunction

  // fibers and sensors of a walk starting now
  logic [FIBER_MAX-1:0] start_mask;

  always_comb begin
    for (int fiber = 0; fiber < FIBER_MAX; fiber++) begin
      start_mask[fiber] = i_ctx.fiber_enable[fiber] && (i_sensor_count[fiber] != '0);
    end
  end

  logic [FIBER_MAX-1:0]                     walk_mask_r;
  logic [FIBER_MAX-1:0][SENSOR_COUNT_W-1:0] walk_count_r;
  logic [FIBER_MAX-1:0][        MARK_W-1:0] walk_marks_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      walk_mask_r <= '0;
    end else if (i_walk) begin
      walk_mask_r <= start_mask;
    end
  end

  always_ff @(posedge i_clk) begin
    if (i_walk) begin
      walk_count_r <= i_sensor_count;
      walk_marks_r <= i_marks;
    end
  end

  // table requests: one every second clock from the clock after the walk
  logic                 request_active_r;
  logic                 request_gap_r;
  logic                 request_first_r;
  logic [  FIBER_W-1:0] request_fiber_r;
  logic [ SENSOR_W-1:0] request_sensor_r;
  logic                 request_due;
  logic                 request_fiber_end;
  logic [FIBER_MAX-1:0] request_next_fibers;
  logic                 request_last;

  assign request_due = request_active_r && !request_gap_r;
  assign request_fiber_end = (SENSOR_COUNT_W'(request_sensor_r) + 1'b1)
                          == walk_count_r[request_fiber_r];
  assign request_next_fibers = fibers_above(walk_mask_r, request_fiber_r);
  assign request_last = request_fiber_end && (request_next_fibers == '0);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      request_active_r <= 1'b0;
      request_gap_r <= 1'b0;
      request_first_r <= 1'b0;
      request_fiber_r <= '0;
      request_sensor_r <= '0;
    end else if (i_walk) begin
      request_active_r <= start_mask != '0;
      request_gap_r <= 1'b0;
      request_first_r <= 1'b1;
      request_fiber_r <= lowest_fiber(start_mask);
      request_sensor_r <= '0;
    end else begin
      request_gap_r <= request_due;
      if (request_due) begin
        request_first_r <= 1'b0;
        if (!request_fiber_end) begin
          request_sensor_r <= request_sensor_r + 1'b1;
        end else if (!request_last) begin
          request_fiber_r  <= lowest_fiber(request_next_fibers);
          request_sensor_r <= '0;
        end else begin
          request_active_r <= 1'b0;
        end
      end
    end
  end

  // requests in flight, [k] holding the request of k + 1 clocks ago
  logic [DONE_DELAY:0]                     sent_r;
  logic [DONE_DELAY:0]                     sent_last_r;
  logic [ LATENCY-1:0]                     sent_first_r;
  logic [ LATENCY-1:0][SENSOR_INDEX_W-1:0] sent_index_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      sent_r <= '0;
      sent_last_r <= '0;
    end else begin
      sent_r <= {sent_r[DONE_DELAY-1:0], request_due};
      sent_last_r <= {sent_last_r[DONE_DELAY-1:0], request_due && request_last};
    end
  end

  always_ff @(posedge i_clk) begin
    sent_first_r <= {sent_first_r[LATENCY-2:0], request_first_r};
    sent_index_r <= {sent_index_r[LATENCY-2:0], {request_fiber_r, request_sensor_r}};
  end

  // shot done: 31 clocks after a shot end, and 32 after the last request of a walk
  localparam int ELAPSED_W = $clog2(DONE_DELAY + 1);

  logic                 pending_r;
  logic                 pending_walk_r;
  logic                 pending_requests_r;
  logic [ELAPSED_W-1:0] elapsed_r;
  logic                 done_due;

  assign done_due = pending_r && (pending_requests_r ? sent_last_r[DONE_DELAY]
                                                     : (elapsed_r == ELAPSED_W'(DONE_DELAY)));

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      pending_r <= 1'b0;
      pending_walk_r <= 1'b0;
      pending_requests_r <= 1'b0;
      elapsed_r <= '0;
    end else if (i_shot_end) begin
      pending_r <= 1'b1;
      pending_walk_r <= i_walk;
      pending_requests_r <= i_walk && (start_mask != '0);
      elapsed_r <= ELAPSED_W'(1);
    end else if (pending_r) begin
      if (done_due) begin
        pending_r <= 1'b0;
        pending_walk_r <= 1'b0;
        pending_requests_r <= 1'b0;
      end
      if (elapsed_r != '1) begin
        elapsed_r <= elapsed_r + 1'b1;
      end
    end
  end

  // the table entry arrives now and is judged against the mark count
  logic                   answer;
  logic [    FIBER_W-1:0] answer_fiber;
  logic                   answer_ok;
  logic [    FIBER_W-1:0] entry_fiber_r;
  logic [REFLECTOR_W-1:0] entry_first_r;
  logic [REFLECTOR_W-1:0] entry_second_r;
  logic                   entry_ok_r;
  logic [  OK_STAGES-1:0] ok_r;

  assign answer = sent_r[TABLE_STAGE];
  assign answer_fiber = sent_index_r[TABLE_STAGE][SENSOR_INDEX_W-1-:FIBER_W];
  assign answer_ok = (MARK_W'(i_sensor_data.first) < walk_marks_r[answer_fiber])
                  && (MARK_W'(i_sensor_data.second) < walk_marks_r[answer_fiber]);

  always_ff @(posedge i_clk) begin
    if (answer) begin
      entry_fiber_r  <= answer_fiber;
      entry_first_r  <= i_sensor_data.first;
      entry_second_r <= i_sensor_data.second;
      entry_ok_r     <= answer_ok;
    end
  end

  always_ff @(posedge i_clk) begin
    ok_r <= {ok_r[OK_STAGES-2:0], entry_ok_r};
  end

  // store reads: FIRST in the clock after the answer, SECOND in the next
  logic read_first_due;
  logic read_second_due;
  logic store_read;
  logic store_write;
  logic reading;

  assign read_first_due = sent_r[TABLE_READ_LATENCY];
  assign read_second_due = sent_r[TABLE_READ_LATENCY+1];
  assign store_read = i_store_en && !i_store_we;
  assign store_write = i_store_en && i_store_we;
  assign reading = pending_walk_r && (elapsed_r >= ELAPSED_W'(WRITE_CLOCKS));

  // walked counts, checked in every clock of the walk
  logic counts_held;

  always_comb begin
    counts_held = 1'b1;
    for (int fiber = 0; fiber < FIBER_MAX; fiber++) begin
      if (walk_mask_r[fiber] && (i_sensor_count[fiber] != walk_count_r[fiber])) begin
        counts_held = 1'b0;
      end
    end
  end

  logic marks_in_range;
  logic counts_in_range;

  always_comb begin
    marks_in_range  = 1'b1;
    counts_in_range = 1'b1;
    for (int fiber = 0; fiber < FIBER_MAX; fiber++) begin
      if (i_marks[fiber] > MARK_W'(REFLECTOR_MAX)) begin
        marks_in_range = 1'b0;
      end
      if (i_sensor_count[fiber] > SENSOR_COUNT_W'(SENSOR_LIMIT)) begin
        counts_in_range = 1'b0;
      end
    end
  end

  // environment and properties, one term each
  typedef enum int {
    ENV_SHOT_END,
    ENV_WALK,
    ENV_SUMS,
    ENV_LANE,
    ENV_MARKS,
    ENV_COUNTS,
    ENV_HELD,
    ENV_COUNT
  } env_e;

  typedef enum int {
    REQUEST_TIME,
    REQUEST_ADDR,
    READ_FIRST,
    READ_SECOND,
    READ_ONLY_DUE,
    NO_WRITE,
    OUTPUT_TIME,
    OUTPUT_EXPECTED,
    OUTPUT_INDEX,
    OUTPUT_FIRST,
    OUTPUT_LAST,
    OUTPUT_INVALID,
    DONE_TIME,
    DONE_COMPLETE,
    CHECK_COUNT
  } check_e;

  logic [  ENV_COUNT-1:0] env;
  logic [CHECK_COUNT-1:0] check;

  assign env[ENV_SHOT_END] = !i_shot_end || !pending_r;
  assign env[ENV_WALK] = !i_walk || i_shot_end;
  assign env[ENV_SUMS] = !i_valid || !(i_walk || pending_walk_r);
  assign env[ENV_LANE] = !i_valid || (i_lane < LANE_W'(FIBER_MAX));
  assign env[ENV_MARKS] = !i_walk || marks_in_range;
  assign env[ENV_COUNTS] = counts_in_range;
  assign env[ENV_HELD] = !pending_walk_r || counts_held;

  // requests in walk order, one every second clock
  assign check[REQUEST_TIME] = o_sensor_read == request_due;
  assign check[REQUEST_ADDR] = !o_sensor_read
                            || (o_sensor_addr == {request_fiber_r, request_sensor_r});

  // store reads of valid sensors only, and no write while the walk reads
  assign check[READ_FIRST] = !read_first_due || ((i_store_en == entry_ok_r) && (!entry_ok_r
                          || (!i_store_we && (i_store_addr == {entry_fiber_r, entry_first_r}))));
  assign check[READ_SECOND] = !read_second_due || ((i_store_en == entry_ok_r) && (!entry_ok_r
                           || (!i_store_we && (i_store_addr == {entry_fiber_r, entry_second_r}))));
  assign check[READ_ONLY_DUE] = !store_read || read_first_due || read_second_due;
  assign check[NO_WRITE] = !store_write || !reading;

  // one output per request, in walk order, with its flags
  assign check[OUTPUT_TIME] = o_valid == sent_r[LATENCY-1];
  assign check[OUTPUT_EXPECTED] = !o_valid || pending_walk_r;
  assign check[OUTPUT_INDEX] = !o_valid || (o_index == sent_index_r[LATENCY-1]);
  assign check[OUTPUT_FIRST] = o_first == (o_valid && sent_first_r[LATENCY-1]);
  assign check[OUTPUT_LAST] = o_last == (o_valid && sent_last_r[LATENCY-1]);
  assign check[OUTPUT_INVALID] = o_invalid == (o_valid && !ok_r[OK_STAGES-1]);

  // the walk ends on time, with every output out
  assign check[DONE_TIME] = o_shot_done == done_due;
  assign check[DONE_COMPLETE] = !o_shot_done || (!request_active_r && (sent_r[LATENCY-1:0] == '0));

`ifdef FORMAL
  assume property (@(posedge i_clk) !i_rst_n || (env == '1));

  walk_request_time :
  assert property (@(posedge i_clk) !i_rst_n || check[REQUEST_TIME]);
  walk_request_addr :
  assert property (@(posedge i_clk) !i_rst_n || check[REQUEST_ADDR]);
  walk_read_first :
  assert property (@(posedge i_clk) !i_rst_n || check[READ_FIRST]);
  walk_read_second :
  assert property (@(posedge i_clk) !i_rst_n || check[READ_SECOND]);
  walk_read_only_due :
  assert property (@(posedge i_clk) !i_rst_n || check[READ_ONLY_DUE]);
  walk_no_write :
  assert property (@(posedge i_clk) !i_rst_n || check[NO_WRITE]);
  walk_output_time :
  assert property (@(posedge i_clk) !i_rst_n || check[OUTPUT_TIME]);
  walk_output_expected :
  assert property (@(posedge i_clk) !i_rst_n || check[OUTPUT_EXPECTED]);
  walk_output_index :
  assert property (@(posedge i_clk) !i_rst_n || check[OUTPUT_INDEX]);
  walk_output_first :
  assert property (@(posedge i_clk) !i_rst_n || check[OUTPUT_FIRST]);
  walk_output_last :
  assert property (@(posedge i_clk) !i_rst_n || check[OUTPUT_LAST]);
  walk_output_invalid :
  assert property (@(posedge i_clk) !i_rst_n || check[OUTPUT_INVALID]);
  walk_done_time :
  assert property (@(posedge i_clk) !i_rst_n || check[DONE_TIME]);
  walk_done_complete :
  assert property (@(posedge i_clk) !i_rst_n || check[DONE_COMPLETE]);

  // reachability
  logic [FIBER_MAX-1:0] several_fibers;

  assign several_fibers = walk_mask_r & (walk_mask_r - 1'b1);

  cover_walk_done :
  cover property (@(posedge i_clk) i_rst_n && o_shot_done && pending_walk_r
                  && pending_requests_r && (several_fibers != '0));
  cover_empty_walk_done :
  cover property (@(posedge i_clk) i_rst_n && o_shot_done && pending_walk_r && (walk_mask_r == '0));
  cover_invalid_last :
  cover property (@(posedge i_clk) i_rst_n && o_last && o_invalid);
  cover_valid_read :
  cover property (@(posedge i_clk) i_rst_n && read_second_due && store_read
                  && (entry_first_r != entry_second_r));
  cover_write_before_read :
  cover property (@(posedge i_clk) i_rst_n && store_write && pending_walk_r);
`else
  logic [CHECK_COUNT-1:0] check_r;

  mth_props_terms #(
      .NAME("mth_phase_walk_props"),
      .ENV_COUNT(ENV_COUNT),
      .CHECK_COUNT(CHECK_COUNT)
  ) u_terms (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_env  (env),
      .i_check(check),
      .o_check(check_r)
  );

  walk_request_time :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) check_r[REQUEST_TIME])
  else $error("mth_phase_walk_props: sensor request out of its clock");
  walk_request_addr :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) check_r[REQUEST_ADDR])
  else $error("mth_phase_walk_props: sensor request out of walk order");
  walk_read_first :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) check_r[READ_FIRST])
  else $error("mth_phase_walk_props: store read of FIRST wrong or of an invalid sensor");
  walk_read_second :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) check_r[READ_SECOND])
  else $error("mth_phase_walk_props: store read of SECOND wrong or of an invalid sensor");
  walk_read_only_due :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) check_r[READ_ONLY_DUE])
  else $error("mth_phase_walk_props: store read outside a sensor slot");
  walk_no_write :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) check_r[NO_WRITE])
  else $error("mth_phase_walk_props: store write during a walk");
  walk_output_time :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) check_r[OUTPUT_TIME])
  else $error("mth_phase_walk_props: output not %0d clocks after its request", LATENCY);
  walk_output_expected :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) check_r[OUTPUT_EXPECTED])
  else $error("mth_phase_walk_props: output beyond the walk");
  walk_output_index :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) check_r[OUTPUT_INDEX])
  else $error("mth_phase_walk_props: output index out of walk order");
  walk_output_first :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) check_r[OUTPUT_FIRST])
  else $error("mth_phase_walk_props: first flag not on the walk's first output");
  walk_output_last :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) check_r[OUTPUT_LAST])
  else $error("mth_phase_walk_props: last flag not on the walk's final output");
  walk_output_invalid :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) check_r[OUTPUT_INVALID])
  else $error("mth_phase_walk_props: invalid flag differs from the mark check");
  walk_done_time :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) check_r[DONE_TIME])
  else $error("mth_phase_walk_props: shot done out of its clock");
  walk_done_complete :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) check_r[DONE_COMPLETE])
  else $error("mth_phase_walk_props: shot done before the walk's last output");
`endif

endmodule
