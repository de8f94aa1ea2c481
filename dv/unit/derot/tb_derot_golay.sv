module tb_derot_golay
  import mth_pkg::*;
#(
    parameter variant_e VARIANT = VARIANT_D
) (
    input  logic                                         i_clk,
    input  logic                                         i_rst_n,
    input  logic                                         i_launch,
    input  shot_t                                        i_shot,
    input  logic                                         i_valid,
    input  logic                                         i_first,
    input  logic  [sense_lanes(VARIANT)-1:0][CHIP_W-1:0] i_i,
    input  logic  [sense_lanes(VARIANT)-1:0][CHIP_W-1:0] i_q,
    input  logic                                         i_angle_valid,
    input  logic                                         i_angle_first,
    input  logic  [               NCO_W-1:0]             i_angle,
    output logic                                         o_valid,
    output logic                                         o_first,
    output logic  [              LANE_W-1:0]             o_lane,
    output logic  [              CORR_W-1:0]             o_a_i,
    output logic  [              CORR_W-1:0]             o_a_q,
    output logic  [              CORR_W-1:0]             o_b_i,
    output logic  [              CORR_W-1:0]             o_b_q,
    output shot_t                                        o_ctx
);

  logic               derot_valid;
  logic               derot_first;
  logic  [LANE_W-1:0] derot_lane;
  logic  [CHIP_W-1:0] derot_i;
  logic  [CHIP_W-1:0] derot_q;
  shot_t              derot_ctx;

  mth_derot #(
      .VARIANT(VARIANT),
      .MAX_CODE_LOG2(CODE_LOG2_MAX)
  ) u_derot (
      .i_clk(i_clk),
      .i_rst_n(i_rst_n),
      .i_launch(i_launch),
      .i_shot(i_shot),
      .i_valid(i_valid),
      .i_first(i_first),
      .i_i(i_i),
      .i_q(i_q),
      .i_angle_valid(i_angle_valid),
      .i_angle_first(i_angle_first),
      .i_angle(i_angle),
      .o_valid(derot_valid),
      .o_first(derot_first),
      .o_lane(derot_lane),
      .o_i(derot_i),
      .o_q(derot_q),
      .o_ctx(derot_ctx)
  );

  mth_golay #(
      .VARIANT(VARIANT),
      .MAX_CODE_LOG2(CODE_LOG2_MAX)
  ) u_golay (
      .i_clk(i_clk),
      .i_rst_n(i_rst_n),
      .i_valid(derot_valid),
      .i_first(derot_first),
      .i_lane(derot_lane),
      .i_i(derot_i),
      .i_q(derot_q),
      .i_ctx(derot_ctx),
      .o_valid(o_valid),
      .o_first(o_first),
      .o_lane(o_lane),
      .o_a_i(o_a_i),
      .o_a_q(o_a_q),
      .o_b_i(o_b_i),
      .o_b_q(o_b_q),
      .o_ctx(o_ctx)
  );

endmodule
