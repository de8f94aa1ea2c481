module mth_carrier_clip
  import mth_pkg::*;
#(
    parameter int WINDOW_W = 8,
    parameter int CLIP_W   = 10
) (
    input  logic                  i_clk,
    input  logic                  i_rst_n,
    input  logic                  i_launch,
    input  logic [  SAMPLE_W-1:0] i_lane0,
    input  logic [   DELAY_W-1:0] i_ref_delay,
    input  logic [  WINDOW_W-1:0] i_window,
    input  logic [    CLIP_W-1:0] i_clip_max,
    input  logic [CHIP_INDEX_W:0] i_chips,
    output logic                  o_clipped
);

  localparam int COUNT_W = 16;
  localparam logic [COUNT_W-1:0] COUNT_MAX = '1;
  localparam logic [CLIP_W-1:0] CLIP_MAX = '1;
  localparam logic signed [SAMPLE_W-1:0] FULL_POS = {1'b0, {(SAMPLE_W - 1) {1'b1}}};
  localparam logic signed [SAMPLE_W-1:0] FULL_NEG = {1'b1, {(SAMPLE_W - 1) {1'b0}}};

  logic [  CLIP_W-1:0] clip_max_r;
  logic [ COUNT_W-1:0] clip_start_r;
  logic [ COUNT_W-1:0] clip_end_r;
  logic [SAMPLE_W-1:0] lane_r;
  logic [SAMPLE_W-1:0] lane_late_r;
  logic [ COUNT_W-1:0] sample_r;
  logic [ COUNT_W-1:0] sample_late_r;
  logic [  CLIP_W-1:0] clip_count_r;

  // clip window of the shot, taken in the launch clock
  always_ff @(posedge i_clk) begin
    if (i_launch) begin
      clip_max_r   <= i_clip_max;
      clip_start_r <= i_ref_delay + (COUNT_W'(i_window) << CHIP_SAMPLES_LOG2);
    end
  end

  // clip window, samples from the launch clock
  always_ff @(posedge i_clk) begin
    lane_r <= i_lane0;
    lane_late_r <= lane_r;
    sample_late_r <= sample_r;
    clip_end_r <= clip_start_r + (COUNT_W'(i_chips) << CHIP_SAMPLES_LOG2);
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      sample_r <= COUNT_MAX;
      clip_count_r <= '0;
    end else begin
      if (i_launch) begin
        sample_r <= '0;
      end else if (sample_r != COUNT_MAX) begin
        sample_r <= sample_r + 1'b1;
      end
      if (i_launch) begin
        clip_count_r <= '0;
      end else if (sample_late_r >= clip_start_r && sample_late_r < clip_end_r
          && sample_late_r != COUNT_MAX && clip_count_r != CLIP_MAX
          && (lane_late_r == FULL_POS || lane_late_r == FULL_NEG)) begin
        clip_count_r <= clip_count_r + 1'b1;
      end
    end
  end

  assign o_clipped = clip_count_r > clip_max_r;

`ifndef SYNTHESIS
  a_clip_count_steps :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) $past(
      i_rst_n
  ) && $changed(
      clip_count_r
  ) |-> $past(
      i_launch
  ) || clip_count_r == $past(
      clip_count_r
  ) + 1'b1);
`endif

endmodule
