module mth_carrier_ted
  import mth_pkg::*;
#(
    parameter int XY_W = 24,
    parameter int Z_W = 18,
    parameter int SEGMENT_W = 4,
    parameter int OFFSET_W = 12
) (
    input  logic                       i_clk,
    input  logic                       i_rst_n,
    input  logic                       i_start,
    input  logic        [ SEGMENT_W:0] i_segments,
    input  logic                       i_pilot_valid,
    input  logic                       i_mid_valid,
    input  logic signed [    XY_W-1:0] i_rotated,
    input  logic                       i_angle_valid,
    input  logic signed [     Z_W-1:0] i_angle,
    output logic                       o_request,
    output logic signed [    XY_W-1:0] o_x,
    output logic signed [    XY_W-1:0] o_y,
    output logic                       o_done,
    output logic signed [OFFSET_W-1:0] o_offset
);

  localparam int TED_W = XY_W + SEGMENT_W;
  localparam int TED_IN_W = 20;

  logic        [SEGMENT_W-1:0] ted_segment_r;
  logic signed [    TED_W-1:0] ted_pilot_r;
  logic signed [    TED_W-1:0] ted_mid_r;
  logic                        ted_norm_r;
  logic                        ted_shift_r;
  logic        [          4:0] ted_shift_amount_r;
  logic        [          4:0] ted_shift_amount;
  logic signed [     XY_W-1:0] ted_x_r;
  logic signed [     XY_W-1:0] ted_y_r;
  logic                        ted_request_r;
  logic                        ted_positive_r;
  logic        [          1:0] ted_scale_r;
  logic signed [      Z_W-1:0] ted_angle_r;
  logic signed [      Z_W+1:0] ted_coarse_r;
  logic signed [      Z_W+1:0] ted_fine_r;
  logic signed [      Z_W+1:0] ted_samples;
  logic signed [ OFFSET_W-1:0] offset_r;

  // timing error sums over the burst
  always_comb begin
    ted_shift_amount = '0;
    for (int bit_index = TED_IN_W - 1; bit_index < TED_W - 1; bit_index++) begin
      if ((ted_pilot_r[bit_index] != ted_pilot_r[TED_W-1])
          || (ted_mid_r[bit_index] != ted_mid_r[TED_W-1])) begin
        ted_shift_amount = 5'(bit_index - TED_IN_W + 2);
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      ted_norm_r <= 1'b0;
      ted_shift_r <= 1'b0;
      ted_request_r <= 1'b0;
      ted_segment_r <= '0;
    end else begin
      ted_norm_r <= i_mid_valid && (SEGMENT_W + 1)'(ted_segment_r) == i_segments - 1'b1;
      ted_shift_r <= ted_norm_r;
      ted_request_r <= ted_shift_r;
      if (i_start) begin
        ted_segment_r <= '0;
      end else if (i_mid_valid) begin
        ted_segment_r <= ted_segment_r + 1'b1;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (i_pilot_valid) begin
      ted_pilot_r <= (ted_segment_r == '0 ? '0 : ted_pilot_r) + TED_W'(i_rotated);
    end
    if (i_mid_valid) begin
      ted_mid_r <= (ted_segment_r == '0 ? '0 : ted_mid_r) + TED_W'(i_rotated);
    end
    if (ted_norm_r) begin
      ted_shift_amount_r <= ted_shift_amount;
      ted_positive_r <= !ted_pilot_r[TED_W-1] && ted_pilot_r != '0;
    end
    if (ted_shift_r) begin
      ted_x_r <= XY_W'(ted_pilot_r >>> ted_shift_amount_r);
      ted_y_r <= XY_W'(ted_mid_r >>> (ted_shift_amount_r + 5'd2));
    end
  end

  // a mid-chip dump at a sign change moves by a third of the chip value per
  // sample of offset against the two chips beside it, so the offset is
  // 24 tan(angle) samples; 48 pi 2**8 / 2**18 is close to
  // 1/8 + 1/64 + 1/128 - 1/1024
  assign ted_samples = ted_coarse_r + ted_fine_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      ted_scale_r <= 2'b00;
    end else begin
      ted_scale_r <= {ted_scale_r[0], i_angle_valid};
    end
  end

  always_ff @(posedge i_clk) begin
    if (i_angle_valid) begin
      ted_angle_r <= i_angle;
    end
    if (ted_scale_r[0]) begin
      ted_coarse_r <= (Z_W + 2)'(ted_angle_r >>> 3) + (Z_W + 2)'(ted_angle_r >>> 6);
      ted_fine_r   <= (Z_W + 2)'(ted_angle_r >>> 7) - (Z_W + 2)'(ted_angle_r >>> 10);
    end
    if (ted_scale_r[1]) begin
      if (!ted_positive_r) begin
        offset_r <= '0;
      end else if (ted_samples > (Z_W + 2)'(2 ** (OFFSET_W - 1) - 1)) begin
        offset_r <= OFFSET_W'(2 ** (OFFSET_W - 1) - 1);
      end else if (ted_samples < -(Z_W + 2)'(2 ** (OFFSET_W - 1))) begin
        offset_r <= OFFSET_W'(-(2 ** (OFFSET_W - 1)));
      end else begin
        offset_r <= OFFSET_W'(ted_samples);
      end
    end
  end

  assign o_request = ted_request_r;
  assign o_x = ted_x_r;
  assign o_y = ted_y_r;
  assign o_done = ted_scale_r[1];
  assign o_offset = offset_r;

`ifndef SYNTHESIS
  a_sums_apart :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !(i_pilot_valid && i_mid_valid));

  a_request_one_clock :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) ted_request_r |=> !ted_request_r);

  a_offset_once :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) ted_scale_r[1] |=> !ted_scale_r[1]);
`endif

endmodule
