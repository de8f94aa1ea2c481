module mth_pair_frame_props
  import mth_pkg::*;
(
    input logic                    i_clk,
    input logic                    i_rst_n,
    input logic                    i_valid,
    input logic                    i_first,
    input logic       [LANE_W-1:0] i_lane,
    input shot_t                   i_ctx,
    input logic                    i_burst_valid,
    input logic                    o_valid,
    input logic                    o_first,
    input logic                    o_last,
    input frame_ctx_t              o_ctx,
    input logic                    o_header_valid,
    input logic                    i_keep,
    input logic                    o_shot_end,
    input logic       [SHOT_W-1:0] o_shot_end_num
);

  localparam int POS_W = clog2_min1(sense_lanes(VARIANT_D));

  // the correlator stream and the shot in progress
  logic              shot_start;
  logic              started_r;
  logic  [POS_W-1:0] lane_r;
  logic  [  BIN_W:0] lag_r;
  shot_t             ctx_r;
  logic              busy_r;
  logic              shot_b_r;
  logic              env_lane;
  logic              env_first;
  logic              env_gap;
  logic              env_spacing;
  logic              env_record;
  logic              env_burst;

  mth_pair_stream_props #(
      .VARIANT(VARIANT_D)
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
      .o_lag_now(),
      .o_lag_last(),
      .o_ctx(ctx_r),
      .o_busy(busy_r),
      .o_shot_b(shot_b_r),
      .o_env_lane(env_lane),
      .o_env_first(env_first),
      .o_env_gap(env_gap),
      .o_env_spacing(env_spacing),
      .o_env_record(env_record),
      .o_env_burst(env_burst)
  );

  // frame of the current shot
  logic kept_r;
  logic first_seen_r;
  logic last_seen_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      kept_r <= 1'b0;
      first_seen_r <= 1'b0;
      last_seen_r <= 1'b0;
    end else if (shot_start) begin
      kept_r <= 1'b0;
      first_seen_r <= 1'b0;
      last_seen_r <= 1'b0;
    end else begin
      if (i_keep) begin
        kept_r <= 1'b1;
      end
      if (o_first) begin
        first_seen_r <= 1'b1;
      end
      if (o_last) begin
        last_seen_r <= 1'b1;
      end
    end
  end

  // environment and properties, one term each
  typedef enum int {
    ENV_LANE,
    ENV_FIRST,
    ENV_GAP,
    ENV_SPACING,
    ENV_RECORD,
    ENV_BURST,
    ENV_COUNT
  } env_e;

  typedef enum int {
    FRAME_VALID,
    FRAME_FIRST,
    FRAME_LAST,
    FRAME_SHOT,
    FRAME_COMPLETE,
    FRAME_END_SHOT,
    CHECK_COUNT
  } check_e;

  logic [  ENV_COUNT-1:0] env;
  logic [CHECK_COUNT-1:0] check;

  assign env[ENV_LANE] = env_lane;
  assign env[ENV_FIRST] = env_first;
  assign env[ENV_GAP] = env_gap;
  assign env[ENV_SPACING] = env_spacing;
  assign env[ENV_RECORD] = env_record;
  assign env[ENV_BURST] = env_burst;

  // bins and a header only for a kept shot, one first and one last each
  assign check[FRAME_VALID] = (!o_valid || kept_r) && (!o_header_valid || i_keep);
  assign check[FRAME_FIRST] = !o_first || (kept_r && !first_seen_r);
  assign check[FRAME_LAST] = !o_last || (kept_r && first_seen_r && !last_seen_r);
  assign check[FRAME_SHOT] = !o_valid || (o_ctx.shot == i_ctx.shot);
  assign check[FRAME_COMPLETE] = !o_shot_end || !kept_r || (first_seen_r && last_seen_r);
  assign check[FRAME_END_SHOT] = !o_shot_end || (o_shot_end_num == ctx_r.shot);

`ifdef FORMAL
  assume property (@(posedge i_clk) !i_rst_n || (env == '1));

  frame_valid :
  assert property (@(posedge i_clk) !i_rst_n || check[FRAME_VALID]);
  frame_first :
  assert property (@(posedge i_clk) !i_rst_n || check[FRAME_FIRST]);
  frame_last :
  assert property (@(posedge i_clk) !i_rst_n || check[FRAME_LAST]);
  frame_shot :
  assert property (@(posedge i_clk) !i_rst_n || check[FRAME_SHOT]);
  frame_complete :
  assert property (@(posedge i_clk) !i_rst_n || check[FRAME_COMPLETE]);
  frame_end_shot :
  assert property (@(posedge i_clk) !i_rst_n || check[FRAME_END_SHOT]);

  cover_frame :
  cover property (@(posedge i_clk) i_rst_n && o_last);
`else
  logic [CHECK_COUNT-1:0] check_r;

  mth_props_terms #(
      .NAME("mth_pair_frame_props"),
      .ENV_COUNT(ENV_COUNT),
      .CHECK_COUNT(CHECK_COUNT)
  ) u_terms (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_env  (env),
      .i_check(check),
      .o_check(check_r)
  );

  frame_valid :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) check_r[FRAME_VALID])
  else $error("mth_pair_frame_props: bin of a shot without a header");
  frame_first :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) check_r[FRAME_FIRST])
  else $error("mth_pair_frame_props: second first bin in one shot");
  frame_last :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) check_r[FRAME_LAST])
  else $error("mth_pair_frame_props: last bin out of place");
  frame_shot :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) check_r[FRAME_SHOT])
  else $error("mth_pair_frame_props: bin under another shot record");
  frame_complete :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) check_r[FRAME_COMPLETE])
  else $error("mth_pair_frame_props: kept shot ended without its first and last bin");
  frame_end_shot :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) check_r[FRAME_END_SHOT])
  else $error("mth_pair_frame_props: shot end with another shot number");
`endif

endmodule
