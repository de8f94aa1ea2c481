module mth_phase_d
  import mth_pkg::*;
#(
    parameter int LATENCY = 30,
    parameter int VECTOR_CLOCKS = 20
) (
    input  logic                     i_clk,
    input  logic                     i_rst_n,
    input  logic                     i_valid,
    input  logic                     i_first,
    input  logic       [ LANE_W-1:0] i_lane,
    input  logic       [  SUM_W-1:0] i_i,
    input  logic       [  SUM_W-1:0] i_q,
    input  frame_ctx_t               i_ctx,
    input  logic       [  MAG_W-1:0] i_fade_threshold,
    output logic                     o_valid,
    output logic                     o_first,
    output logic                     o_last,
    output logic       [PHASE_W-1:0] o_phase,
    output logic       [  MAG_W-1:0] o_mag,
    output logic                     o_fade
);

  localparam int LANES = sense_lanes(VARIANT_D);
  localparam int FIBERS = fiber_count(VARIANT_D);
  localparam int POS_W = clog2_min1(LANES);
  localparam int FIBER_POS_W = clog2_min1(FIBERS);
  localparam int DEPTH_BINS = GAUGE_MAX;
  localparam int DEPTH_W = $clog2(DEPTH_BINS);
  localparam int ADDR_W = DEPTH_W + POS_W;
  localparam int SHIFT_W = 4;
  localparam int EXP_W_SUM = 5;
  localparam int ENTRY_W = 2 * NORM_W + SHIFT_W;
  localparam int QUAD_W = 32;
  localparam int TAG_W = 4 + ADDR_W;

  // bin and lane position
  logic [      BIN_W-1:0] bin_r;
  logic [      BIN_W-1:0] bin_now;
  logic [      POS_W-1:0] pos;
  logic [FIBER_POS_W-1:0] fiber;
  logic                   is_y;
  logic [FIBER_POS_W-1:0] first_fiber;
  logic [FIBER_POS_W-1:0] last_fiber;
  logic [     FIBERS-1:0] fiber_enable;
  logic                   out_valid;
  logic                   out_first;
  logic                   out_last;

  assign bin_now = i_first ? '0 : bin_r;
  assign pos = POS_W'(i_lane);
  assign fiber = FIBER_POS_W'(pos >> 1);
  assign is_y = pos[0];
  assign fiber_enable = i_ctx.fiber_enable[FIBERS-1:0];

  assign first_fiber = FIBER_POS_W'(end_fiber(FIBER_MAX'(fiber_enable), 1'b0));
  assign last_fiber = FIBER_POS_W'(end_fiber(FIBER_MAX'(fiber_enable), 1'b1));

  assign out_valid = is_y && fiber_enable[fiber] && (bin_now >= BIN_W'(i_ctx.gauge));
  assign out_first = out_valid && (bin_now == BIN_W'(i_ctx.gauge)) && (fiber == first_fiber);
  assign out_last = out_valid && ((bin_now + 1'b1) == i_ctx.bin_count) && (fiber == last_fiber);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      bin_r <= '0;
    end else if (i_valid) begin
      bin_r <= (pos == POS_W'(LANES - 1)) ? bin_now + 1'b1 : bin_now;
    end
  end

  // input stage, with the address of bin c - g
  logic                     in_valid_r;
  logic signed [ SUM_W-1:0] in_re_r;
  logic signed [ SUM_W-1:0] in_im_r;
  logic        [ TAG_W-1:0] in_tag_r;
  logic        [ADDR_W-1:0] in_raddr_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      in_valid_r <= 1'b0;
    end else begin
      in_valid_r <= i_valid;
    end
  end

  always_ff @(posedge i_clk) begin
    if (i_valid) begin
      in_re_r <= i_i;
      in_im_r <= i_q;
      in_tag_r <= {is_y, out_valid, out_first, out_last, bin_now[DEPTH_W-1:0], pos};
      in_raddr_r <= {bin_now[DEPTH_W-1:0] - i_ctx.gauge[DEPTH_W-1:0], pos};
    end
  end

  // normalize
  logic                      norm_valid;
  logic signed [ NORM_W-1:0] norm_re;
  logic signed [ NORM_W-1:0] norm_im;
  logic        [SHIFT_W-1:0] norm_shift;
  logic        [SHIFT_W-1:0] norm_lift;
  logic        [  TAG_W-1:0] norm_tag;

  mth_pair_norm #(
      .IN_W(SUM_W),
      .OUT_W(NORM_W),
      .SHIFT_W(SHIFT_W),
      .TAG_W(TAG_W)
  ) u_norm (
      .i_clk(i_clk),
      .i_rst_n(i_rst_n),
      .i_valid(in_valid_r),
      .i_re(in_re_r),
      .i_im(in_im_r),
      .i_tag(in_tag_r),
      .o_valid(norm_valid),
      .o_re(norm_re),
      .o_im(norm_im),
      .o_shift(norm_shift),
      .o_lift(norm_lift),
      .o_tag(norm_tag)
  );

  // delay store: read ahead of the write, so g = 16 never meets one entry
  logic                      read_valid_r;
  logic        [ ADDR_W-1:0] read_addr_r;
  logic        [ENTRY_W-1:0] stored;
  logic signed [ NORM_W-1:0] stored_re;
  logic signed [ NORM_W-1:0] stored_im;
  logic        [SHIFT_W-1:0] stored_shift;

  mth_ram_1r1w #(
      .WORDS(DEPTH_BINS * LANES),
      .WIDTH(ENTRY_W)
  ) u_delay (
      .i_clk(i_clk),
      .i_we(norm_valid),
      .i_waddr(norm_tag[ADDR_W-1:0]),
      .i_wdata({norm_shift, norm_im, norm_re}),
      .i_re(read_valid_r),
      .i_raddr(read_addr_r),
      .o_rdata(stored)
  );

  assign {stored_shift, stored_im, stored_re} = stored;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      read_valid_r <= 1'b0;
    end else begin
      read_valid_r <= in_valid_r;
    end
  end

  always_ff @(posedge i_clk) begin
    if (in_valid_r) begin
      read_addr_r <= in_raddr_r;
    end
  end

  // conjugate products, real part first, imaginary part next
  logic                        second_r;
  logic                        imag_valid_r;
  logic                        quad_valid_r;
  logic signed [   QUAD_W-1:0] quad_re;
  logic signed [   QUAD_W-1:0] quad_im;
  logic        [EXP_W_SUM-1:0] quad_exp;
  logic        [          3:0] product_flags_r;
  logic        [          3:0] quad_flags_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      second_r <= 1'b0;
      imag_valid_r <= 1'b0;
      quad_valid_r <= 1'b0;
    end else begin
      second_r <= norm_valid;
      imag_valid_r <= second_r;
      quad_valid_r <= imag_valid_r;
    end
  end

  // both factors hold for two clocks: the read data until the next read, the
  // normalized bin until the next bin
  mth_phase_product #(
      .SHIFT_W(SHIFT_W),
      .EXP_W_SUM(EXP_W_SUM),
      .QUAD_W(QUAD_W)
  ) u_product (
      .i_clk(i_clk),
      .i_rst_n(i_rst_n),
      .i_real(norm_valid),
      .i_imag(second_r),
      .i_close(imag_valid_r),
      .i_first_re(stored_re),
      .i_first_im(stored_im),
      .i_first_shift(stored_shift),
      .i_second_re(norm_re),
      .i_second_im(norm_im),
      .i_second_shift(norm_shift),
      .o_re(quad_re),
      .o_im(quad_im),
      .o_exp(quad_exp)
  );

  always_ff @(posedge i_clk) begin
    if (norm_valid) begin
      product_flags_r <= norm_tag[TAG_W-1-:4];
    end
    if (imag_valid_r) begin
      quad_flags_r <= product_flags_r;
    end
  end

  // polarization sum at the larger exponent
  logic                        quad_y;
  logic                        quad_out;
  logic                        quad_first;
  logic                        quad_last;
  logic signed [   QUAD_W-1:0] hold_re_r;
  logic signed [   QUAD_W-1:0] hold_im_r;
  logic        [EXP_W_SUM-1:0] hold_exp_r;

  assign {quad_y, quad_out, quad_first, quad_last} = quad_flags_r;

  always_ff @(posedge i_clk) begin
    if (quad_valid_r && !quad_y) begin
      hold_re_r  <= quad_re;
      hold_im_r  <= quad_im;
      hold_exp_r <= quad_exp;
    end
  end

  logic                        x_larger;
  logic        [EXP_W_SUM-1:0] align;
  logic signed [   QUAD_W-1:0] small_re;
  logic signed [   QUAD_W-1:0] small_im;
  logic        [   QUAD_W-1:0] bias;
  logic                        align_valid_r;
  logic signed [   QUAD_W-1:0] big_re_r;
  logic signed [   QUAD_W-1:0] big_im_r;
  logic signed [   QUAD_W-1:0] small_re_r;
  logic signed [   QUAD_W-1:0] small_im_r;
  logic        [EXP_W_SUM-1:0] align_r;
  logic        [EXP_W_SUM-1:0] align_exp_r;
  logic        [          1:0] align_flags_r;

  assign x_larger = hold_exp_r >= quad_exp;
  assign align = x_larger ? hold_exp_r - quad_exp : quad_exp - hold_exp_r;
  assign small_re = x_larger ? quad_re : hold_re_r;
  assign small_im = x_larger ? quad_im : hold_im_r;
  assign bias = (align == '0) ? '0 : QUAD_W'(1) << (align - 1'b1);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      align_valid_r <= 1'b0;
    end else begin
      align_valid_r <= quad_valid_r && quad_y && quad_out;
    end
  end

  always_ff @(posedge i_clk) begin
    if (quad_valid_r && quad_y && quad_out) begin
      big_re_r <= x_larger ? hold_re_r : quad_re;
      big_im_r <= x_larger ? hold_im_r : quad_im;
      small_re_r <= small_re + $signed(bias) - QUAD_W'(small_re[QUAD_W-1] && (align != '0));
      small_im_r <= small_im + $signed(bias) - QUAD_W'(small_im[QUAD_W-1] && (align != '0));
      align_r <= align;
      align_exp_r <= x_larger ? hold_exp_r : quad_exp;
      align_flags_r <= {quad_first, quad_last};
    end
  end

  logic                        shifted_valid_r;
  logic signed [   QUAD_W-1:0] shifted_big_re_r;
  logic signed [   QUAD_W-1:0] shifted_big_im_r;
  logic signed [   QUAD_W-1:0] shifted_re_r;
  logic signed [   QUAD_W-1:0] shifted_im_r;
  logic        [EXP_W_SUM-1:0] shifted_exp_r;
  logic        [          1:0] shifted_flags_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      shifted_valid_r <= 1'b0;
    end else begin
      shifted_valid_r <= align_valid_r;
    end
  end

  always_ff @(posedge i_clk) begin
    if (align_valid_r) begin
      shifted_big_re_r <= big_re_r;
      shifted_big_im_r <= big_im_r;
      shifted_re_r <= small_re_r >>> align_r;
      shifted_im_r <= small_im_r >>> align_r;
      shifted_exp_r <= align_exp_r;
      shifted_flags_r <= align_flags_r;
    end
  end

  logic                        sum_valid_r;
  logic signed [   QUAD_W-1:0] sum_re_r;
  logic signed [   QUAD_W-1:0] sum_im_r;
  logic        [EXP_W_SUM-1:0] sum_exp_r;
  logic        [          1:0] sum_flags_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      sum_valid_r <= 1'b0;
    end else begin
      sum_valid_r <= shifted_valid_r;
    end
  end

  always_ff @(posedge i_clk) begin
    if (shifted_valid_r) begin
      sum_re_r <= shifted_big_re_r + shifted_re_r;
      sum_im_r <= shifted_big_im_r + shifted_im_r;
      sum_exp_r <= shifted_exp_r;
      sum_flags_r <= shifted_flags_r;
    end
  end

  // phase, magnitude and fade
  logic [1:0] vector_flags;

  mth_phase_vector #(
      .FLAG_W (2),
      .LATENCY(VECTOR_CLOCKS)
  ) u_vector (
      .i_clk(i_clk),
      .i_rst_n(i_rst_n),
      .i_valid(sum_valid_r),
      .i_re(sum_re_r),
      .i_im(sum_im_r),
      .i_exp(sum_exp_r),
      .i_flags(sum_flags_r),
      .i_fade_threshold(i_fade_threshold),
      .o_valid(o_valid),
      .o_flags(vector_flags),
      .o_phase(o_phase),
      .o_mag(o_mag),
      .o_fade(o_fade)
  );

  assign o_first = o_valid && vector_flags[1];
  assign o_last  = o_valid && vector_flags[0];

  logic unused_ctx;
  assign unused_ctx = ^{i_ctx.shot, i_ctx.epoch, i_ctx.layout_epoch, i_ctx.accumulate, i_ctx.fade_threshold,
                        i_ctx.highpass, i_ctx.highpass_shift, i_ctx.fiber_enable[FIBER_MAX-1:FIBERS],
                        i_lane[LANE_W-1:POS_W]};

  // normalized without lift, so the lift is always zero
  logic unused_lift;
  assign unused_lift = ^norm_lift;

`ifndef SYNTHESIS
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_valid |=> !i_valid)
  else $error("mth_phase: lane bins in two consecutive clocks");
  logic [POS_W-1:0] expect_pos_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      expect_pos_r <= '0;
    end else if (i_valid) begin
      expect_pos_r <= (pos == POS_W'(LANES - 1)) ? '0 : pos + 1'b1;
    end
  end

  assert property (@(posedge i_clk) disable iff (!i_rst_n)
                   i_valid |-> (pos == (i_first ? POS_W'(0) : expect_pos_r)))
  else $error("mth_phase: lane bins out of order");

  // an output leaves exactly LATENCY clocks after the Y lane bin that makes it
  logic [LATENCY-1:0] valid_history_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      valid_history_r <= '0;
    end else begin
      valid_history_r <= {valid_history_r[LATENCY-2:0], i_valid && out_valid};
    end
  end

  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_valid == valid_history_r[LATENCY-1])
  else $error("mth_phase: latency differs from %0d", LATENCY);

  // cover points, registered first since the simulator samples input terms late
  logic cover_gauge_16_r;
  logic cover_gauge_1_r;
  logic cover_one_fiber_r;
  logic cover_faded_output_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      cover_gauge_16_r <= 1'b0;
      cover_gauge_1_r <= 1'b0;
      cover_one_fiber_r <= 1'b0;
      cover_faded_output_r <= 1'b0;
    end else begin
      cover_gauge_16_r <= i_valid && i_first && (i_ctx.gauge == GAUGE_W'(GAUGE_MAX));
      cover_gauge_1_r <= i_valid && i_first && (i_ctx.gauge == GAUGE_W'(1));
      cover_one_fiber_r <= i_valid && i_first && (fiber_enable != '1);
      cover_faded_output_r <= o_valid && o_fade;
    end
  end

  cover_gauge_16 :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) cover_gauge_16_r);
  cover_gauge_1 :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) cover_gauge_1_r);
  cover_one_fiber :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) cover_one_fiber_r);
  cover_faded_output :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) cover_faded_output_r);
`endif

endmodule
