module mth_pair_limit_formal
  import mth_pkg::*;
#(
    parameter int MAX_BINS = 1024
) (
    input logic                                              i_clk,
    input logic                                              i_rst_n,
    input logic                                              i_valid,
    input logic                                              i_first,
    input logic   [          LANE_W-1:0]                     i_lane,
    input logic   [          CORR_W-1:0]                     i_a_i,
    input logic   [          CORR_W-1:0]                     i_a_q,
    input logic   [          CORR_W-1:0]                     i_b_i,
    input logic   [          CORR_W-1:0]                     i_b_q,
    input shot_t                                             i_ctx,
    input logic                                              i_burst_valid,
    input burst_t                                            i_burst,
    input logic   [       FIBER_MAX-1:0][SENSOR_COUNT_W-1:0] i_sensor_count,
    input logic   [BITMAP_WORD_BINS-1:0]                     i_bitmap_data
);

  // any bitmap, so that a fiber can have more marks than reflectors
  logic                                       o_bitmap_read;
  logic       [BITMAP_ADDR_W-1:0]             o_bitmap_addr;
  logic                                       o_valid;
  logic                                       o_first;
  logic                                       o_last;
  logic       [       LANE_W-1:0]             o_lane;
  logic       [        SUM_W-1:0]             o_i;
  logic       [        SUM_W-1:0]             o_q;
  frame_ctx_t                                 o_ctx;
  logic       [  REFLECTOR_W-1:0]             o_index;
  logic                                       o_walk;
  logic       [    FIBER_MAX-1:0][MARK_W-1:0] o_marks;
  logic                                       o_header_valid;
  header_t                                    o_header;
  logic                                       o_shot_end;
  logic       [       SHOT_W-1:0]             o_shot_end_num;
  logic       [     EV_COUNT-1:0]             o_events;

  // the proof starts in reset
  logic                                       initial_r = 1'b1;

  always_ff @(posedge i_clk) begin
    initial_r <= 1'b0;
  end

  assume property (@(posedge i_clk) !initial_r || !i_rst_n);

  mth_pair #(
      .VARIANT (VARIANT_S),
      .MAX_BINS(MAX_BINS)
  ) u_pair (
      .i_clk(i_clk),
      .i_rst_n(i_rst_n),
      .i_valid(i_valid),
      .i_first(i_first),
      .i_lane(i_lane),
      .i_a_i(i_a_i),
      .i_a_q(i_a_q),
      .i_b_i(i_b_i),
      .i_b_q(i_b_q),
      .i_ctx(i_ctx),
      .i_burst_valid(i_burst_valid),
      .i_burst(i_burst),
      .i_sensor_count(i_sensor_count),
      .o_bitmap_read(o_bitmap_read),
      .o_bitmap_addr(o_bitmap_addr),
      .i_bitmap_data(i_bitmap_data),
      .o_valid(o_valid),
      .o_first(o_first),
      .o_last(o_last),
      .o_lane(o_lane),
      .o_i(o_i),
      .o_q(o_q),
      .o_ctx(o_ctx),
      .o_index(o_index),
      .o_walk(o_walk),
      .o_marks(o_marks),
      .o_header_valid(o_header_valid),
      .o_header(o_header),
      .o_shot_end(o_shot_end),
      .o_shot_end_num(o_shot_end_num),
      .o_events(o_events)
  );

  mth_pair_marks_props u_props (
      .i_clk(i_clk),
      .i_rst_n(i_rst_n),
      .i_valid(i_valid),
      .i_first(i_first),
      .i_lane(i_lane),
      .i_ctx(i_ctx),
      .i_burst_valid(i_burst_valid),
      .o_bitmap_read(o_bitmap_read),
      .o_bitmap_addr(o_bitmap_addr),
      .o_valid(o_valid),
      .o_lane(o_lane),
      .o_index(o_index),
      .o_walk(o_walk),
      .o_marks(o_marks),
      .o_header_valid(o_header_valid),
      .o_shot_end(o_shot_end)
  );

endmodule
