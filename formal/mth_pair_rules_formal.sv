module mth_pair_rules_formal
  import mth_pkg::*;
#(
    parameter variant_e VARIANT = VARIANT_D,
    parameter int SHOT_GAP_MIN = 3
) (
    input logic                                       i_clk,
    input logic                                       i_rst_n,
    input logic                                       i_shot_start,
    input shot_t                                      i_ctx,
    input logic                                       i_burst_seen,
    input burst_t                                     i_burst,
    input logic   [FIBER_MAX-1:0][SENSOR_COUNT_W-1:0] i_sensor_count,
    input logic                                       i_overflow
);

  logic                   o_keep;
  logic                   o_header_valid;
  header_t                o_header;
  logic    [EV_COUNT-1:0] o_events;

  mth_formal_start u_start (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n)
  );

  mth_pair_rules #(
      .VARIANT(VARIANT)
  ) u_rules (
      .i_clk(i_clk),
      .i_rst_n(i_rst_n),
      .i_shot_start(i_shot_start),
      .i_ctx(i_ctx),
      .i_burst_seen(i_burst_seen),
      .i_burst(i_burst),
      .i_sensor_count(i_sensor_count),
      .i_overflow(i_overflow),
      .o_keep(o_keep),
      .o_header_valid(o_header_valid),
      .o_header(o_header),
      .o_events(o_events)
  );

  mth_pair_rules_props #(
      .VARIANT(VARIANT),
      .SHOT_GAP_MIN(SHOT_GAP_MIN)
  ) u_props (
      .*
  );

endmodule
