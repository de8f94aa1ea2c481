module mth_pair
  import mth_pkg::*;
#(
    parameter variant_e VARIANT = VARIANT_D,
    parameter int MAX_BINS = 32768
) (
    input logic i_clk,
    input logic i_rst_n,

    // correlator stream
    input logic               i_valid,
    input logic               i_first,
    input logic  [LANE_W-1:0] i_lane,
    input logic  [CORR_W-1:0] i_a_i,
    input logic  [CORR_W-1:0] i_a_q,
    input logic  [CORR_W-1:0] i_b_i,
    input logic  [CORR_W-1:0] i_b_q,
    input shot_t              i_ctx,

    // reference path result
    input logic   i_burst_valid,
    input burst_t i_burst,

    // S tables
    input  logic [       FIBER_MAX-1:0][SENSOR_COUNT_W-1:0] i_sensor_count,
    output logic                                            o_bitmap_read,
    output logic [   BITMAP_ADDR_W-1:0]                     o_bitmap_addr,
    input  logic [BITMAP_WORD_BINS-1:0]                     i_bitmap_data,

    // bin stream
    output logic                                     o_valid,
    output logic                                     o_first,
    output logic                                     o_last,
    output logic       [     LANE_W-1:0]             o_lane,
    output logic       [      SUM_W-1:0]             o_i,
    output logic       [      SUM_W-1:0]             o_q,
    output frame_ctx_t                               o_ctx,
    output logic       [REFLECTOR_W-1:0]             o_index,
    output logic                                     o_walk,
    output logic       [  FIBER_MAX-1:0][MARK_W-1:0] o_marks,

    // frame header
    output logic                 o_header_valid,
    output header_t              o_header,
    output logic    [SHOT_W-1:0] o_header_shot,

    // shot accounting
    output logic                o_shot_end,
    output logic [  SHOT_W-1:0] o_shot_end_num,
    output logic [EV_COUNT-1:0] o_events
);

  if (VARIANT == VARIANT_D) begin : g_d
    mth_pair_d #(
        .MAX_BINS(MAX_BINS)
    ) u_pair_d (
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
        .o_valid(o_valid),
        .o_first(o_first),
        .o_last(o_last),
        .o_lane(o_lane),
        .o_i(o_i),
        .o_q(o_q),
        .o_ctx(o_ctx),
        .o_header_valid(o_header_valid),
        .o_header(o_header),
        .o_header_shot(o_header_shot),
        .o_shot_end(o_shot_end),
        .o_shot_end_num(o_shot_end_num),
        .o_events(o_events)
    );

    assign o_bitmap_read = 1'b0;
    assign o_bitmap_addr = '0;
    assign o_index = '0;
    assign o_walk = 1'b0;
    assign o_marks = '0;

    logic unused_tables;
    assign unused_tables = ^{i_sensor_count, i_bitmap_data};
  end else begin : g_s
    mth_pair_s #(
        .MAX_BINS(MAX_BINS)
    ) u_pair_s (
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
        .o_lane(o_lane),
        .o_i(o_i),
        .o_q(o_q),
        .o_ctx(o_ctx),
        .o_index(o_index),
        .o_walk(o_walk),
        .o_marks(o_marks),
        .o_header_valid(o_header_valid),
        .o_header(o_header),
        .o_header_shot(o_header_shot),
        .o_shot_end(o_shot_end),
        .o_shot_end_num(o_shot_end_num),
        .o_events(o_events)
    );

    // reflector sums carry no frame flags
    assign o_first = 1'b0;
    assign o_last  = 1'b0;
  end

endmodule
