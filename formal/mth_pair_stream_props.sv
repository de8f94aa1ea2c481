module mth_pair_stream_props
  import mth_pkg::*;
#(
    parameter variant_e VARIANT = VARIANT_D
) (
    input  logic                                         i_clk,
    input  logic                                         i_rst_n,
    input  logic                                         i_valid,
    input  logic                                         i_first,
    input  logic  [                          LANE_W-1:0] i_lane,
    input  shot_t                                        i_ctx,
    input  logic                                         i_burst_valid,
    input  logic                                         i_shot_end,
    output logic                                         o_shot_start,
    output logic                                         o_started,
    output logic  [clog2_min1(sense_lanes(VARIANT))-1:0] o_lane,
    output logic  [                             BIN_W:0] o_lag,
    output logic  [                             BIN_W:0] o_lag_now,
    output logic  [                             BIN_W:0] o_lag_last,
    output shot_t                                        o_ctx,
    output logic                                         o_busy,
    output logic                                         o_shot_b,
    output logic                                         o_env_lane,
    output logic                                         o_env_first,
    output logic                                         o_env_gap,
    output logic                                         o_env_spacing,
    output logic                                         o_env_record,
    output logic                                         o_env_burst
);

  localparam int LANES = sense_lanes(VARIANT);
  localparam int POS_W = clog2_min1(LANES);
  localparam int LAG_W = BIN_W + 1;

  logic shot_start;

  assign shot_start = i_valid && i_first && (i_lane == '0);

  // stream position: lanes ascending within a chip, lag counted from the shot start
  logic              started_r;
  logic              valid_prev_r;
  logic  [POS_W-1:0] lane_r;
  logic  [LAG_W-1:0] lag_r;
  logic  [LAG_W-1:0] lag_now;
  shot_t             ctx_r;

  assign lag_now = shot_start ? '0 : lag_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      started_r <= 1'b0;
      valid_prev_r <= 1'b0;
      lane_r <= '0;
      lag_r <= '0;
    end else begin
      valid_prev_r <= i_valid;
      if (i_valid) begin
        started_r <= started_r || shot_start;
        lane_r <= lane_r + 1'b1;
        if (lane_r == POS_W'(LANES - 1)) begin
          lag_r <= (lag_now == '1) ? lag_now : lag_now + 1'b1;
        end else begin
          lag_r <= lag_now;
        end
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (shot_start) begin
      ctx_r <= i_ctx;
    end
  end

  // the shot from its start until the unit reports its end
  logic busy_r;
  logic shot_b_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      busy_r   <= 1'b0;
      shot_b_r <= 1'b0;
    end else if (shot_start) begin
      busy_r   <= 1'b1;
      shot_b_r <= i_ctx.code_b;
    end else if (i_shot_end) begin
      busy_r <= 1'b0;
    end
  end

  assign o_shot_start = shot_start;
  assign o_started = started_r;
  assign o_lane = lane_r;
  assign o_lag = lag_r;
  assign o_lag_now = lag_now;
  assign o_lag_last = LAG_W'(i_ctx.cfg.bin_offset) + LAG_W'(i_ctx.cfg.bin_count) - 1'b1;
  assign o_ctx = ctx_r;
  assign o_busy = busy_r;
  assign o_shot_b = shot_b_r;

  // the correlator stream: lanes in order, the first flag on lag 0, no two
  // samples in consecutive clocks in D, one shot at a time with its record
  // held, and no burst result while a B shot runs
  assign o_env_lane = !i_valid || (i_lane == LANE_W'(lane_r));
  assign o_env_first = !i_valid || (i_first == (shot_start || (started_r && (lag_now == '0))));
  assign o_env_gap = !i_valid || !valid_prev_r;
  assign o_env_spacing = !shot_start || !busy_r;
  assign o_env_record = !started_r || shot_start || (i_ctx == ctx_r);
  assign o_env_burst = !i_burst_valid || !(busy_r && shot_b_r);

endmodule
